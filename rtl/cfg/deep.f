// Deep build: eight channels of eight dies in two groups of 32
+define+MDN_CHANNELS=8
+define+MDN_WAYS=8
+define+MDN_GROUP_WIDTH=32
+define+MDN_BLOCKS=1024
+define+MDN_PAGES=1024
+define+MDN_CACHE_LINES=512
