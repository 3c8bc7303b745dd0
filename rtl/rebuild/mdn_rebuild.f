rtl/rebuild/mdn_rebuild_queue.sv
rtl/rebuild/mdn_rebuild.sv
