-f rtl/mdn_ftl.f
-f rtl/macro_models.f
+incdir+dv/models
+incdir+dv/ref
+incdir+dv/tb
+incdir+dv/tests/top
dv/models/mdn_tb_pkg.sv
dv/ref/mdn_ref_pkg.sv
dv/tb/mdn_tb_regs_pkg.sv
dv/models/mdn_tb_fw_pkg.sv
dv/tb/mdn_tb_check_pkg.sv
dv/models/mdn_tb_axi_slave.sv
dv/models/mdn_tb_chan_seq.sv
dv/models/mdn_tb_host.sv
dv/models/mdn_tb_fw.sv
dv/tb/mdn_tb_port_checks.sv
dv/tb/mdn_tb_cover.sv
dv/tests/top/tb.sv
dv/formal/mdn_chk_pkg.sv
dv/formal/mdn_chk_map_order.sv
dv/formal/mdn_chk_valid_count.sv
dv/formal/mdn_chk_stripe_xor.sv
dv/formal/mdn_chk_erase_fence.sv
dv/formal/mdn_chk_map_race.sv
dv/formal/mdn_chk_sched_bound.sv
dv/formal/mdn_chk_sched_parts.sv
dv/formal/mdn_chk_sched_pools.sv
dv/formal/mdn_chk_parity_entry.sv
dv/formal/mdn_chk_replay_order.sv
