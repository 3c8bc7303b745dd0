// Synthesizable sources of mdn_ftl in compile order, paths from the repository root

+incdir+rtl/pkg
+incdir+rtl/lib

// Package
rtl/pkg/mdn_pkg.sv

// Library
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/lib/mdn_rst_sync.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
rtl/lib/mdn_ram_2p.sv
rtl/lib/mdn_axi_rd_arb.sv
rtl/lib/mdn_axi_wr_arb.sv

// Registers (rtl/regs)
-f rtl/regs/regs.f

// Front end (rtl/front)
-f rtl/front/front.f

// Map cache (rtl/mapc)
-f rtl/mapc/mdn_mapc.f

// Allocator (rtl/alloc)
-f rtl/alloc/mdn_alloc.f

// Parity (rtl/parity)
-f rtl/parity/mdn_parity.f

// Scheduler (rtl/sched)
-f rtl/sched/sched.f

// Metadata (rtl/meta)
-f rtl/meta/meta.f

// GC (rtl/gc)
-f rtl/gc/mdn_gc.f

// Reconstruction (rtl/recon)
-f rtl/recon/mdn_recon.f

// Rebuild (rtl/rebuild)
-f rtl/rebuild/mdn_rebuild.f

// Top level (rtl/top)
rtl/top/mdn_rd_route.sv
rtl/top/mdn_ftl.sv
