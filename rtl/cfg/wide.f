// Widest build
+define+MDN_CHANNELS=16
+define+MDN_WAYS=16
+define+MDN_GROUP_WIDTH=32
+define+MDN_BLOCKS=4096
+define+MDN_PAGES=64
+define+MDN_CACHE_LINES=64
