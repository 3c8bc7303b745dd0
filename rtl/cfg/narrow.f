// Narrow build: six channels of one die, the last group two dies wide
+define+MDN_CHANNELS=6
+define+MDN_WAYS=1
+define+MDN_GROUP_WIDTH=4
+define+MDN_BLOCKS=64
+define+MDN_PAGES=64
+define+MDN_CACHE_LINES=64
