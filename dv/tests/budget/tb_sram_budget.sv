// SRAM budget of the whole block

module tb;
  import mdn_pkg::*;

  // Limit of the specification: 128 KiB of SRAM in the default build
  localparam longint unsigned LimitBits = 128 * 1024 * 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Hold the block in reset; only its elaborated macros matter here
  initial rst_n = 1'b0;

  mdn_ftl u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .host_cmd_valid_i(1'b0),
    .host_cmd_ready_o(),
    .host_cmd_i      ('0),
    .host_cpl_valid_o(),
    .host_cpl_ready_i(1'b1),
    .host_cpl_o      (),
    .host_rel_valid_i(1'b0),
    .host_rel_ready_o(),
    .host_rel_i      ('0),
    .dram_arvalid_o  (),
    .dram_arready_i  (1'b0),
    .dram_arid_o     (),
    .dram_araddr_o   (),
    .dram_arlen_o    (),
    .dram_arsize_o   (),
    .dram_arburst_o  (),
    .dram_rvalid_i   (1'b0),
    .dram_rready_o   (),
    .dram_rid_i      ('0),
    .dram_rdata_i    ('0),
    .dram_rresp_i    ('0),
    .dram_rlast_i    (1'b0),
    .dram_awvalid_o  (),
    .dram_awready_i  (1'b0),
    .dram_awid_o     (),
    .dram_awaddr_o   (),
    .dram_awlen_o    (),
    .dram_awsize_o   (),
    .dram_awburst_o  (),
    .dram_wvalid_o   (),
    .dram_wready_i   (1'b0),
    .dram_wdata_o    (),
    .dram_wstrb_o    (),
    .dram_wlast_o    (),
    .dram_bvalid_i   (1'b0),
    .dram_bready_o   (),
    .dram_bid_i      ('0),
    .dram_bresp_i    ('0),
    .buf_arvalid_o   (),
    .buf_arready_i   (1'b0),
    .buf_arid_o      (),
    .buf_araddr_o    (),
    .buf_arlen_o     (),
    .buf_arsize_o    (),
    .buf_arburst_o   (),
    .buf_rvalid_i    (1'b0),
    .buf_rready_o    (),
    .buf_rid_i       ('0),
    .buf_rdata_i     ('0),
    .buf_rresp_i     ('0),
    .buf_rlast_i     (1'b0),
    .buf_awvalid_o   (),
    .buf_awready_i   (1'b0),
    .buf_awid_o      (),
    .buf_awaddr_o    (),
    .buf_awlen_o     (),
    .buf_awsize_o    (),
    .buf_awburst_o   (),
    .buf_wvalid_o    (),
    .buf_wready_i    (1'b0),
    .buf_wdata_o     (),
    .buf_wstrb_o     (),
    .buf_wlast_o     (),
    .buf_bvalid_i    (1'b0),
    .buf_bready_o    (),
    .buf_bid_i       ('0),
    .buf_bresp_i     ('0),
    .chan_cmd_valid_o(),
    .chan_cmd_ready_i('0),
    .chan_cmd_o      (),
    .chan_cpl_valid_i('0),
    .chan_cpl_ready_o(),
    .chan_cpl_i      ('0),
    .apb_psel_i      (1'b0),
    .apb_penable_i   (1'b0),
    .apb_pwrite_i    (1'b0),
    .apb_paddr_i     ('0),
    .apb_pwdata_i    ('0),
    .apb_prdata_o    (),
    .apb_pready_o    (),
    .apb_pslverr_o   (),
    .irq_o           ()
  );

  // Sum the macros that elaborated and compare with the limit
  initial begin
    #5;
    foreach (mdn_macro_tally_pkg::shape_count[shape]) begin
      $display("  %s: %0d", shape, mdn_macro_tally_pkg::shape_count[shape]);
    end
    $display("SRAM macros: %0d instances, %0d bits", mdn_macro_tally_pkg::macro_count,
             mdn_macro_tally_pkg::macro_bits);
    $display("MEASURE sram_kib=%0.2f", real'(mdn_macro_tally_pkg::macro_bits) / 8192.0);
    if (mdn_macro_tally_pkg::macro_count == 0) begin
      $error("no SRAM macro elaborated, the tally cannot be trusted");
      $display("TEST FAILED");
    end else if (mdn_macro_tally_pkg::macro_bits > LimitBits) begin
      $error("SRAM %0d bits is over the limit of %0d bits", mdn_macro_tally_pkg::macro_bits,
             LimitBits);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
