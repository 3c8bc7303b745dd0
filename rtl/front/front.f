rtl/front/mdn_front_pkg.sv
rtl/front/mdn_front_stamps.sv
rtl/front/mdn_front_intake.sv
rtl/front/mdn_front_splitter.sv
rtl/front/mdn_front_window.sv
rtl/front/mdn_front_write_queue.sv
rtl/front/mdn_front_slots.sv
rtl/front/mdn_front_lookups.sv
rtl/front/mdn_front_tagpipe.sv
rtl/front/mdn_front_fence.sv
rtl/front/mdn_front_cpl.sv
rtl/front/mdn_front_route.sv
rtl/front/mdn_front_done.sv
rtl/front/mdn_front.sv
