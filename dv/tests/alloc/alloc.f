+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/alloc/mdn_alloc_pkg.sv
rtl/alloc/mdn_alloc_walk.sv
rtl/alloc/mdn_alloc_rec.sv
rtl/alloc/mdn_alloc_rewrite.sv
rtl/alloc/mdn_alloc_close.sv
rtl/alloc/mdn_alloc_stream.sv
rtl/alloc/mdn_alloc_issue.sv
rtl/alloc/mdn_alloc_done_queue.sv
rtl/alloc/mdn_alloc_cpl.sv
rtl/alloc/mdn_alloc_commit.sv
rtl/alloc/mdn_alloc_streams.sv
rtl/alloc/mdn_alloc.sv
dv/tests/alloc/tb_alloc.sv
