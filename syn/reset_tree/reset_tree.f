// Reset tree timing harness
+incdir+rtl/lib
rtl/lib/mdn_rst_sync.sv
syn/reset_tree/mdn_reset_tree.sv
