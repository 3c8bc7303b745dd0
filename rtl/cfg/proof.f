// Proof build
+define+MDN_CHANNELS=2
+define+MDN_WAYS=2
+define+MDN_GROUP_WIDTH=4
+define+MDN_BLOCKS=8
+define+MDN_PAGES=8
+define+MDN_CACHE_LINES=64
