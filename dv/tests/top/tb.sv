// Top-level testbench of the block

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb;

  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_ref_pkg::*;
  import mdn_tb_regs_pkg::*;
  import mdn_tb_check_pkg::*;

  // Clock and reset; reset starts high so that a random start state sees an edge
  logic clk = 1'b1;
  logic rst_n = 1'b1;
  bit   enable_allowed;
  bit   quiesced;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    mdn_tb_pkg::cycle <= mdn_tb_pkg::cycle + 1;
  end

  // Ports of the block
  logic                            host_cmd_valid;
  logic                            host_cmd_ready;
  host_cmd_t                       host_cmd;
  logic                            host_cpl_valid;
  logic                            host_cpl_ready;
  host_cpl_t                       host_cpl;
  logic                            host_rel_valid;
  logic                            host_rel_ready;
  host_release_t                   host_rel;

  logic                            dram_arvalid;
  logic                            dram_arready;
  logic          [     AxiIdW-1:0] dram_arid;
  logic          [   AxiAddrW-1:0] dram_araddr;
  logic          [            7:0] dram_arlen;
  logic          [            2:0] dram_arsize;
  logic          [            1:0] dram_arburst;
  logic                            dram_rvalid;
  logic                            dram_rready;
  logic          [     AxiIdW-1:0] dram_rid;
  logic          [   AxiDataW-1:0] dram_rdata;
  logic          [            1:0] dram_rresp;
  logic                            dram_rlast;
  logic                            dram_awvalid;
  logic                            dram_awready;
  logic          [     AxiIdW-1:0] dram_awid;
  logic          [   AxiAddrW-1:0] dram_awaddr;
  logic          [            7:0] dram_awlen;
  logic          [            2:0] dram_awsize;
  logic          [            1:0] dram_awburst;
  logic                            dram_wvalid;
  logic                            dram_wready;
  logic          [   AxiDataW-1:0] dram_wdata;
  logic          [   AxiStrbW-1:0] dram_wstrb;
  logic                            dram_wlast;
  logic                            dram_bvalid;
  logic                            dram_bready;
  logic          [     AxiIdW-1:0] dram_bid;
  logic          [            1:0] dram_bresp;

  logic                            buf_arvalid;
  logic                            buf_arready;
  logic          [     AxiIdW-1:0] buf_arid;
  logic          [   AxiAddrW-1:0] buf_araddr;
  logic          [            7:0] buf_arlen;
  logic          [            2:0] buf_arsize;
  logic          [            1:0] buf_arburst;
  logic                            buf_rvalid;
  logic                            buf_rready;
  logic          [     AxiIdW-1:0] buf_rid;
  logic          [   AxiDataW-1:0] buf_rdata;
  logic          [            1:0] buf_rresp;
  logic                            buf_rlast;
  logic                            buf_awvalid;
  logic                            buf_awready;
  logic          [     AxiIdW-1:0] buf_awid;
  logic          [   AxiAddrW-1:0] buf_awaddr;
  logic          [            7:0] buf_awlen;
  logic          [            2:0] buf_awsize;
  logic          [            1:0] buf_awburst;
  logic                            buf_wvalid;
  logic                            buf_wready;
  logic          [   AxiDataW-1:0] buf_wdata;
  logic          [   AxiStrbW-1:0] buf_wstrb;
  logic                            buf_wlast;
  logic                            buf_bvalid;
  logic                            buf_bready;
  logic          [     AxiIdW-1:0] buf_bid;
  logic          [            1:0] buf_bresp;

  logic          [NumChannels-1:0] chan_cmd_valid;
  logic          [NumChannels-1:0] chan_cmd_ready;
  chan_cmd_t     [NumChannels-1:0] chan_cmd;
  logic          [NumChannels-1:0] chan_cpl_valid;
  logic          [NumChannels-1:0] chan_cpl_ready;
  chan_cpl_t     [NumChannels-1:0] chan_cpl;

  logic                            apb_psel;
  logic                            apb_penable;
  logic                            apb_pwrite;
  logic          [   ApbAddrW-1:0] apb_paddr;
  logic          [   ApbDataW-1:0] apb_pwdata;
  logic          [   ApbDataW-1:0] apb_prdata;
  logic                            apb_pready;
  logic                            apb_pslverr;
  logic                            irq;

  mdn_ftl u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .host_cmd_valid_i(host_cmd_valid),
      .host_cmd_ready_o(host_cmd_ready),
      .host_cmd_i      (host_cmd),
      .host_cpl_valid_o(host_cpl_valid),
      .host_cpl_ready_i(host_cpl_ready),
      .host_cpl_o      (host_cpl),
      .host_rel_valid_i(host_rel_valid),
      .host_rel_ready_o(host_rel_ready),
      .host_rel_i      (host_rel),
      .dram_arvalid_o  (dram_arvalid),
      .dram_arready_i  (dram_arready),
      .dram_arid_o     (dram_arid),
      .dram_araddr_o   (dram_araddr),
      .dram_arlen_o    (dram_arlen),
      .dram_arsize_o   (dram_arsize),
      .dram_arburst_o  (dram_arburst),
      .dram_rvalid_i   (dram_rvalid),
      .dram_rready_o   (dram_rready),
      .dram_rid_i      (dram_rid),
      .dram_rdata_i    (dram_rdata),
      .dram_rresp_i    (dram_rresp),
      .dram_rlast_i    (dram_rlast),
      .dram_awvalid_o  (dram_awvalid),
      .dram_awready_i  (dram_awready),
      .dram_awid_o     (dram_awid),
      .dram_awaddr_o   (dram_awaddr),
      .dram_awlen_o    (dram_awlen),
      .dram_awsize_o   (dram_awsize),
      .dram_awburst_o  (dram_awburst),
      .dram_wvalid_o   (dram_wvalid),
      .dram_wready_i   (dram_wready),
      .dram_wdata_o    (dram_wdata),
      .dram_wstrb_o    (dram_wstrb),
      .dram_wlast_o    (dram_wlast),
      .dram_bvalid_i   (dram_bvalid),
      .dram_bready_o   (dram_bready),
      .dram_bid_i      (dram_bid),
      .dram_bresp_i    (dram_bresp),
      .buf_arvalid_o   (buf_arvalid),
      .buf_arready_i   (buf_arready),
      .buf_arid_o      (buf_arid),
      .buf_araddr_o    (buf_araddr),
      .buf_arlen_o     (buf_arlen),
      .buf_arsize_o    (buf_arsize),
      .buf_arburst_o   (buf_arburst),
      .buf_rvalid_i    (buf_rvalid),
      .buf_rready_o    (buf_rready),
      .buf_rid_i       (buf_rid),
      .buf_rdata_i     (buf_rdata),
      .buf_rresp_i     (buf_rresp),
      .buf_rlast_i     (buf_rlast),
      .buf_awvalid_o   (buf_awvalid),
      .buf_awready_i   (buf_awready),
      .buf_awid_o      (buf_awid),
      .buf_awaddr_o    (buf_awaddr),
      .buf_awlen_o     (buf_awlen),
      .buf_awsize_o    (buf_awsize),
      .buf_awburst_o   (buf_awburst),
      .buf_wvalid_o    (buf_wvalid),
      .buf_wready_i    (buf_wready),
      .buf_wdata_o     (buf_wdata),
      .buf_wstrb_o     (buf_wstrb),
      .buf_wlast_o     (buf_wlast),
      .buf_bvalid_i    (buf_bvalid),
      .buf_bready_o    (buf_bready),
      .buf_bid_i       (buf_bid),
      .buf_bresp_i     (buf_bresp),
      .chan_cmd_valid_o(chan_cmd_valid),
      .chan_cmd_ready_i(chan_cmd_ready),
      .chan_cmd_o      (chan_cmd),
      .chan_cpl_valid_i(chan_cpl_valid),
      .chan_cpl_ready_o(chan_cpl_ready),
      .chan_cpl_i      (chan_cpl),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pwrite_i    (apb_pwrite),
      .apb_paddr_i     (apb_paddr),
      .apb_pwdata_i    (apb_pwdata),
      .apb_prdata_o    (apb_prdata),
      .apb_pready_o    (apb_pready),
      .apb_pslverr_o   (apb_pslverr),
      .irq_o           (irq)
  );

  // Outside world
  mdn_tb_host u_host (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cmd_valid_o(host_cmd_valid),
      .cmd_ready_i(host_cmd_ready),
      .cmd_o      (host_cmd),
      .cpl_valid_i(host_cpl_valid),
      .cpl_ready_o(host_cpl_ready),
      .cpl_i      (host_cpl),
      .rel_valid_o(host_rel_valid),
      .rel_ready_i(host_rel_ready),
      .rel_o      (host_rel)
  );

  mdn_tb_fw u_fw (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  mdn_tb_axi_slave #(
      .IsBuffer(1'b0),
      .Name    ("dram")
  ) u_dram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(dram_arvalid),
      .arready_o(dram_arready),
      .arid_i   (dram_arid),
      .araddr_i (dram_araddr),
      .arlen_i  (dram_arlen),
      .arsize_i (dram_arsize),
      .arburst_i(dram_arburst),
      .rvalid_o (dram_rvalid),
      .rready_i (dram_rready),
      .rid_o    (dram_rid),
      .rdata_o  (dram_rdata),
      .rresp_o  (dram_rresp),
      .rlast_o  (dram_rlast),
      .awvalid_i(dram_awvalid),
      .awready_o(dram_awready),
      .awid_i   (dram_awid),
      .awaddr_i (dram_awaddr),
      .awlen_i  (dram_awlen),
      .awsize_i (dram_awsize),
      .awburst_i(dram_awburst),
      .wvalid_i (dram_wvalid),
      .wready_o (dram_wready),
      .wdata_i  (dram_wdata),
      .wstrb_i  (dram_wstrb),
      .wlast_i  (dram_wlast),
      .bvalid_o (dram_bvalid),
      .bready_i (dram_bready),
      .bid_o    (dram_bid),
      .bresp_o  (dram_bresp)
  );

  mdn_tb_axi_slave #(
      .IsBuffer(1'b1),
      .Name    ("buffer")
  ) u_buf (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(buf_arvalid),
      .arready_o(buf_arready),
      .arid_i   (buf_arid),
      .araddr_i (buf_araddr),
      .arlen_i  (buf_arlen),
      .arsize_i (buf_arsize),
      .arburst_i(buf_arburst),
      .rvalid_o (buf_rvalid),
      .rready_i (buf_rready),
      .rid_o    (buf_rid),
      .rdata_o  (buf_rdata),
      .rresp_o  (buf_rresp),
      .rlast_o  (buf_rlast),
      .awvalid_i(buf_awvalid),
      .awready_o(buf_awready),
      .awid_i   (buf_awid),
      .awaddr_i (buf_awaddr),
      .awlen_i  (buf_awlen),
      .awsize_i (buf_awsize),
      .awburst_i(buf_awburst),
      .wvalid_i (buf_wvalid),
      .wready_o (buf_wready),
      .wdata_i  (buf_wdata),
      .wstrb_i  (buf_wstrb),
      .wlast_i  (buf_wlast),
      .bvalid_o (buf_bvalid),
      .bready_i (buf_bready),
      .bid_o    (buf_bid),
      .bresp_o  (buf_bresp)
  );

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_chan
    mdn_tb_chan_seq #(
        .Channel(channel)
    ) u_seq (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .cmd_valid_i(chan_cmd_valid[channel]),
        .cmd_ready_o(chan_cmd_ready[channel]),
        .cmd_i      (chan_cmd[channel]),
        .cpl_valid_o(chan_cpl_valid[channel]),
        .cpl_ready_i(chan_cpl_ready[channel]),
        .cpl_o      (chan_cpl[channel])
    );
  end

  mdn_tb_port_checks u_checks (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_allowed_i(enable_allowed),
      .quiesced_i      (quiesced),
      .host_cmd_valid_i(host_cmd_valid),
      .host_cmd_ready_i(host_cmd_ready),
      .host_cpl_valid_i(host_cpl_valid),
      .host_cpl_ready_i(host_cpl_ready),
      .host_cpl_i      (host_cpl),
      .host_rel_ready_i(host_rel_ready),
      .dram_arvalid_i  (dram_arvalid),
      .dram_arready_i  (dram_arready),
      .dram_ar_i       ({dram_arid, dram_araddr, dram_arlen, dram_arsize, dram_arburst}),
      .dram_rready_i   (dram_rready),
      .dram_awvalid_i  (dram_awvalid),
      .dram_awready_i  (dram_awready),
      .dram_aw_i       ({dram_awid, dram_awaddr, dram_awlen, dram_awsize, dram_awburst}),
      .dram_wvalid_i   (dram_wvalid),
      .dram_wready_i   (dram_wready),
      .dram_w_i        ({dram_wdata, dram_wstrb, dram_wlast}),
      .dram_bready_i   (dram_bready),
      .buf_arvalid_i   (buf_arvalid),
      .buf_arready_i   (buf_arready),
      .buf_ar_i        ({buf_arid, buf_araddr, buf_arlen, buf_arsize, buf_arburst}),
      .buf_rready_i    (buf_rready),
      .buf_awvalid_i   (buf_awvalid),
      .buf_awready_i   (buf_awready),
      .buf_aw_i        ({buf_awid, buf_awaddr, buf_awlen, buf_awsize, buf_awburst}),
      .buf_wvalid_i    (buf_wvalid),
      .buf_wready_i    (buf_wready),
      .buf_w_i         ({buf_wdata, buf_wstrb, buf_wlast}),
      .buf_bready_i    (buf_bready),
      .chan_cmd_valid_i(chan_cmd_valid),
      .chan_cmd_ready_i(chan_cmd_ready),
      .chan_cmd_i      (chan_cmd),
      .chan_cpl_ready_i(chan_cpl_ready),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_pready_i    (apb_pready),
      .irq_i           (irq)
  );

`ifndef MDN_GATES
  // Functional cover points, some of them on the units' own signals
  mdn_tb_cover u_cover (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .host_cmd_fire_i    (host_cmd_valid && host_cmd_ready),
      .host_cmd_i         (host_cmd),
      .host_cpl_fire_i    (host_cpl_valid && host_cpl_ready),
      .host_cpl_i         (host_cpl),
      .map_valid_i        (u_dut.u_mapc.s2_valid_q),
      .map_kind_i         (u_dut.u_mapc.s2_q.kind),
      .map_op_i           (u_dut.u_mapc.s2_q.op),
      .map_hit_i          (u_dut.u_mapc.s2_hit),
      .map_merge_i        (u_dut.u_mapc.s2_merge),
      .map_miss_i         (u_dut.u_mapc.s2_need_mshr),
      .map_gc_fire_i      (u_dut.map_src_req_valid[MSRC_GC] && u_dut.map_src_req_ready[MSRC_GC]),
      .map_gc_i           (u_dut.map_src_req[MSRC_GC]),
      .err_valid_i        (u_dut.err_valid),
      .err_ready_i        (u_dut.err_ready),
      .err_i              (u_dut.err),
      .slot_state_i       (u_dut.u_parity.u_pool.state_q),
      .slot_stripe_i      (u_dut.slot_stripe),
      .held_valid_i       (u_dut.held_valid),
      .lend_fire_i        (u_dut.qtr_req_valid && u_dut.qtr_req_ready),
      .prog_fire_i        (u_dut.prog_valid && u_dut.prog_ready),
      .prog_i             (u_dut.prog),
      .prog_final_i       (u_dut.u_alloc.u_issue.page_q.final_page),
      .prog_cpl_fire_i    (u_dut.prog_cpl_valid && u_dut.prog_cpl_ready),
      .prog_cpl_i         (u_dut.prog_cpl),
      .job_fire_i         (u_dut.job_valid && u_dut.job_ready),
      .job_i              (u_dut.job),
      .gc_unit_fire_i     (u_dut.gc_unit_valid && u_dut.gc_unit_ready),
      .gc_unit_i          (u_dut.gc_unit),
      .victim_evt_i       (u_dut.evt_victim),
      .credit_throttle_i  (u_dut.u_alloc.active_q && u_dut.u_alloc.throttle),
      .credit_empty_i     (u_dut.u_alloc.credit_q == '0),
      .credit_wait_i      (u_dut.credit_wait),
      .rebuild_state_i    (u_dut.u_rebuild.state_q),
      .rebuild_busy_i     (u_dut.rebuild_status.busy),
      .rebuild_resume_i   (u_dut.u_rebuild.start && u_dut.u_rebuild.start_pos != '0),
      .die_failed_mask_i  (u_dut.die_failed_mask),
      .die_fail_evt_i     (u_dut.die_fail_evt),
      .die_declare_valid_i(u_dut.die_declare_valid)
  );
`else
  // Control outputs known after reset. The netlist has no internal names, so the cover points
  // above are left out, and every cycle after the first reset checks the handshake outputs.
  bit reset_seen;
  bit known_reported;

  always @(negedge rst_n) begin
    reset_seen = 1'b1;
  end

  always @(negedge clk) begin
    if (reset_seen && rst_n) begin
      if ($isunknown({host_cmd_ready, host_cpl_valid, host_rel_ready, dram_arvalid, dram_rready,
                      dram_awvalid, dram_wvalid, dram_bready, buf_arvalid, buf_rready,
                      buf_awvalid, buf_wvalid, buf_bready, chan_cmd_valid, chan_cpl_ready,
                      apb_pready, irq})) begin
        report_error("tb: a control output is unknown after reset");
      end else if (!known_reported) begin
        known_reported = 1'b1;
        $display("tb: control outputs known after reset");
      end
    end
  end
`endif

  `include "tb_env.svh"
  `include "tb_tests_basic.svh"
  `include "tb_tests_faults.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_review.svh"
  `include "tb_gc_env.svh"
  `include "tb_tests_gc.svh"
  `include "tb_tests_rebuild.svh"
  `include "tb_tests_hazard.svh"
  `include "tb_tests_pairs.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_spec.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_table.svh"

  // Pick the test named by +test=
  bit test_chosen;
  bit test_claimed;

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "smoke";
    end
    test_name = name;
    start_watchdog();
    $display("tb: test %s, build of %0d channels x %0d ways, W %0d, %0d superblocks of %0d pages",
             name, NumChannels, WaysPerChannel, GroupWidth, NumBlocks, PagesPerBlock);
    test_chosen = 1'b1;
    #1;
    if (!test_claimed) begin
      report_error($sformatf("tb: no test named %s", name));
      finish_test();
    end
  end

  // Give every test a process of its own. Verilator inlines each task into its
  // caller, and one process that calls every test compiles as one function too
  // large to build.
`define MDN_TB_TEST(NAME) \
  initial begin \
    wait (test_chosen); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

  `MDN_TB_TEST(smoke)
  `MDN_TB_TEST(registers)
  `MDN_TB_TEST(port_held_off)
  `MDN_TB_TEST(seq_write_read)
  `MDN_TB_TEST(rand_rw)
  `MDN_TB_TEST(overwrite)
  `MDN_TB_TEST(trim)
  `MDN_TB_TEST(flush_pad)
  `MDN_TB_TEST(holes)
  `MDN_TB_TEST(rejects)
  `MDN_TB_TEST(forward)
  `MDN_TB_TEST(interrupt)
  `MDN_TB_TEST(prog_fail)
  `MDN_TB_TEST(read_fault)
  `MDN_TB_TEST(axi_error)
  `MDN_TB_TEST(parity_buf_retry)
  `MDN_TB_TEST(backpressure)
  `MDN_TB_TEST(staging_order)
  `MDN_TB_TEST(die_fail)
  `MDN_TB_TEST(short_group)
  `MDN_TB_TEST(reset_alone)
  `MDN_TB_TEST(reset_traffic)
  `MDN_TB_TEST(parity_latency)
  `MDN_TB_TEST(read_rate)
  `MDN_TB_TEST(seq_write_rate)
  `MDN_TB_TEST(random_read_iops)
  `MDN_TB_TEST(tr_lone_write)
  `MDN_TB_TEST(tr_trims_behind_write)
  `MDN_TB_TEST(tr_fwd_handle)
  `MDN_TB_TEST(tr_two_fails)
  `MDN_TB_TEST(tr_pool_full)
  `MDN_TB_TEST(tr_slot_bound)
  `MDN_TB_TEST(gc_fill)
  `MDN_TB_TEST(gc_race)
  `MDN_TB_TEST(gc_erase_fence)
  `MDN_TB_TEST(gc_early_close)
  `MDN_TB_TEST(gc_late_release)
  `MDN_TB_TEST(gc_lone_sector)
  `MDN_TB_TEST(gc_wear_credit)
  `MDN_TB_TEST(gc_prog_fail)
  `MDN_TB_TEST(gc_erase_fail)
  `MDN_TB_TEST(gc_uncorr_source)
  `MDN_TB_TEST(rb_degraded_read)
  `MDN_TB_TEST(rb_slot_pressure)
  `MDN_TB_TEST(rb_rebuild)
  `MDN_TB_TEST(rb_prog_fail_last)
  `MDN_TB_TEST(rb_parity_held)
  `MDN_TB_TEST(rb_parity_second)
  `MDN_TB_TEST(rb_reloc_race)
  `MDN_TB_TEST(rb_second_failure)
  `MDN_TB_TEST(rb_reset_resume)
  `MDN_TB_TEST(rb_read_throughput)
  `MDN_TB_TEST(gc_quiesce)
  `MDN_TB_TEST(gc_wide_stripes)
  `MDN_TB_TEST(gc_uncorr_many)
  `MDN_TB_TEST(rb_held_release)
  `MDN_TB_TEST(rb_unprot_relocate)
  `MDN_TB_TEST(rb_queued_open)
  `MDN_TB_TEST(hz_gc_uncorr_many)
  `MDN_TB_TEST(hz_rb_uncorr_many)
  `MDN_TB_TEST(hz_held_slot_reopen)
  `MDN_TB_TEST(hz_flag_prompt)
  `MDN_TB_TEST(hz_gc_wide_fill)
  `MDN_TB_TEST(hz_rb_idle_close)
  `MDN_TB_TEST(hz_recon_axi_error)
  `MDN_TB_TEST(hz_rb_resume_two_dies)
  `MDN_TB_TEST(hz_recon_sector_mix)
  `MDN_TB_TEST(hz_rb_two_members)

  // Requests that meet on one address or resource
  `MDN_TB_TEST(pr_read_trim)
  `MDN_TB_TEST(pr_two_reads)
  `MDN_TB_TEST(pr_config_live)
  `MDN_TB_TEST(pr_table_commands)
  `MDN_TB_TEST(pr_rebuild_registers)
  `MDN_TB_TEST(pr_completion_stall)
  `MDN_TB_TEST(pr_l2p_writeback)
  `MDN_TB_TEST(pr_read_burst)
  `MDN_TB_TEST(pr_irq_same_cycle)
  `MDN_TB_TEST(pr_reset_first_cycle)
  `MDN_TB_TEST(pr_degraded_relocation)
  `MDN_TB_TEST(pr_rewrite_race)
  `MDN_TB_TEST(pr_parity_first)
  `MDN_TB_TEST(pr_error_log)
  `MDN_TB_TEST(pr_record_order)
  `MDN_TB_TEST(pr_read_queued_program)
  `MDN_TB_TEST(pr_queue_same_lba)
  `MDN_TB_TEST(pr_flush_credit_wait)

  // GC space and credits
  `MDN_TB_TEST(gc_no_space)
  `MDN_TB_TEST(gc_failed_die)

  // Error paths for cover points
  `MDN_TB_TEST(cv_record_read_error)
  `MDN_TB_TEST(cv_gc_dram_error)
  `MDN_TB_TEST(cv_fail_burst)
  `MDN_TB_TEST(cv_meta_errors)
  `MDN_TB_TEST(cv_spurious_cpl)
  `MDN_TB_TEST(cv_cond_update_evict)
  `MDN_TB_TEST(cv_gc_not_empty)
  `MDN_TB_TEST(cv_fail_repeat)
  `MDN_TB_TEST(parity_two_streams)
  `MDN_TB_TEST(parity_gc_host_padded)

  // Failed page whose staged LBAs cannot be read back
  `MDN_TB_TEST(fail_staging_lost)

  // Scheduling, write queue and XOR port rules
  `MDN_TB_TEST(sp_fail_last_rewrite)
  `MDN_TB_TEST(sp_gc_no_space_trim)
  `MDN_TB_TEST(sp_parity_priority)
  `MDN_TB_TEST(sp_reads_past_credit_wait)
  `MDN_TB_TEST(sp_read_in_waiting_write)
  `MDN_TB_TEST(sp_wait_superblock)
  `MDN_TB_TEST(sp_two_streams_close)
  `MDN_TB_TEST(sp_seq_write_degraded)

  // Reset without quiesce and the table load after it
  `MDN_TB_TEST(reset_reload)

  // Table commands against running work
  `MDN_TB_TEST(pr_save_erase)
  `MDN_TB_TEST(pr_table_live)
  `MDN_TB_TEST(pr_reset_open_stripe)
  `MDN_TB_TEST(pr_open_die_mask)

  // Fault cases seen at the ports
  `MDN_TB_TEST(fence_many_tags)
  `MDN_TB_TEST(quiesce_credit_wait)
  `MDN_TB_TEST(gc_record_race)
  `MDN_TB_TEST(flush_spill_pad)
  `MDN_TB_TEST(parity_stripe_loss)
  `MDN_TB_TEST(no_space_trims)
  `MDN_TB_TEST(parity_gc_host_latency)
  `MDN_TB_TEST(quiesce_credit_trim)
  `MDN_TB_TEST(quiesce_superblock_trim)
  `MDN_TB_TEST(parity_padded_latency)

  // L2P write-back against program reports
  `MDN_TB_TEST(l2p_evict_pending)
  `MDN_TB_TEST(l2p_victim_erased)

  // Port fault cases and their monitors stand after the other tests' processes, so that they
  // leave the random streams of the earlier tests as they were
  `include "tb_tests_ports.svh"
  `include "tb_tests_l2p_order.svh"
  `include "tb_tests_meet.svh"
  `include "tb_tests_guide.svh"

  `include "tb_cover_probes.svh"
  `include "tb_tests_slots.svh"

  // Tests added later stand last for the same reason
  `MDN_TB_TEST(rb_held_reset)
  `MDN_TB_TEST(parity_unprot_pair)

  // Held slots, unprotected stripes and GC progress, standing last so that the random streams
  // of the tests above stay as they were
  `include "tb_tests_held.svh"

  `MDN_TB_TEST(held_given_up)
  `MDN_TB_TEST(held_close_reset)
  `MDN_TB_TEST(held_superblock_slot)
  `MDN_TB_TEST(gc_pad_degraded)
  `MDN_TB_TEST(held_given_up_gc)

  // Parity programs behind slow dies, commands that make space and a lost summary page,
  // standing last so that the random streams of the tests above stay as they were
  `include "tb_tests_progress.svh"

  `MDN_TB_TEST(parity_prog_wait)
  `MDN_TB_TEST(summary_lost_parity)
  `MDN_TB_TEST(port_no_space_trims)

  // Reset without quiesce after a clean and a save, standing last so that the random streams of
  // the tests above stay as they were
  `include "tb_tests_save_reset.svh"

  `MDN_TB_TEST(reset_clean_traffic)
  `MDN_TB_TEST(reset_after_open)
  `MDN_TB_TEST(reset_after_erase)

  // Host reads while a line waits for a program report
  `include "tb_tests_read_held.svh"

  `MDN_TB_TEST(read_after_write_held)

  // Space of superblocks left open by a reset without quiesce
  `include "tb_tests_open_reclaim.svh"

  `MDN_TB_TEST(reset_open_reclaim)

  // Rewrites of a failed last data row that wait for GC to erase emptied superblocks, and writes
  // behind a failed middle row
  `include "tb_tests_last_row.svh"

  `MDN_TB_TEST(gc_failed_last_row)
  `MDN_TB_TEST(gc_failed_mid_row)

  // Clean passes under map traffic
  `include "tb_tests_clean.svh"

  `MDN_TB_TEST(clean_pass_bound)
  `MDN_TB_TEST(clean_snapshot)

  // Victims written before a die failure or exclusion and relocated into narrower superblocks
  `include "tb_tests_narrow.svh"

  `MDN_TB_TEST(gc_narrow_declared)
  `MDN_TB_TEST(gc_narrow_excluded)

  // Overwrites whose programs fail before a reset without quiesce
  `include "tb_tests_failed_overwrite.svh"

  `MDN_TB_TEST(reset_failed_overwrite)

  // GC victims under DRAM and buffer error responses
  `include "tb_tests_dram_err.svh"

  `MDN_TB_TEST(gc_dram_err_commit)

  // GC stream pads and free superblocks under degraded reads
  `include "tb_tests_gc_degraded.svh"

  `MDN_TB_TEST(gc_degraded_pad)

`undef MDN_TB_TEST

endmodule
