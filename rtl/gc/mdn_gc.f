rtl/gc/mdn_gc_pkg.sv
rtl/gc/mdn_gc_free_map.sv
rtl/gc/mdn_gc_scan.sv
rtl/gc/mdn_gc_walk.sv
rtl/gc/mdn_gc_l2p_walk.sv
rtl/gc/mdn_gc_fetch.sv
rtl/gc/mdn_gc_reloc.sv
rtl/gc/mdn_gc_pool.sv
rtl/gc/mdn_gc_space.sv
rtl/gc/mdn_gc_next_member.sv
rtl/gc/mdn_gc_erase.sv
rtl/gc/mdn_gc_policy.sv
rtl/gc/mdn_gc.sv
