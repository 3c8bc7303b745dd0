// Protocol assertions on the ports of the block

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

`define MDN_TB_CHECK(name, prop) \
  name: assert property (prop) \
  else begin \
    failures++; \
    $error("ports: %s failed", `"name`"); \
  end

module mdn_tb_port_checks
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_allowed_i,
    input logic quiesced_i,

    input logic      host_cmd_valid_i,
    input logic      host_cmd_ready_i,
    input logic      host_cpl_valid_i,
    input logic      host_cpl_ready_i,
    input host_cpl_t host_cpl_i,
    input logic      host_rel_ready_i,

    input logic                             dram_arvalid_i,
    input logic                             dram_arready_i,
    input logic [AxiIdW+AxiAddrW+8+3+2-1:0] dram_ar_i,
    input logic                             dram_rready_i,
    input logic                             dram_awvalid_i,
    input logic                             dram_awready_i,
    input logic [AxiIdW+AxiAddrW+8+3+2-1:0] dram_aw_i,
    input logic                             dram_wvalid_i,
    input logic                             dram_wready_i,
    input logic [      AxiDataW+AxiStrbW:0] dram_w_i,
    input logic                             dram_bready_i,

    input logic                             buf_arvalid_i,
    input logic                             buf_arready_i,
    input logic [AxiIdW+AxiAddrW+8+3+2-1:0] buf_ar_i,
    input logic                             buf_rready_i,
    input logic                             buf_awvalid_i,
    input logic                             buf_awready_i,
    input logic [AxiIdW+AxiAddrW+8+3+2-1:0] buf_aw_i,
    input logic                             buf_wvalid_i,
    input logic                             buf_wready_i,
    input logic [      AxiDataW+AxiStrbW:0] buf_w_i,
    input logic                             buf_bready_i,

    input logic      [NumChannels-1:0] chan_cmd_valid_i,
    input logic      [NumChannels-1:0] chan_cmd_ready_i,
    input chan_cmd_t [NumChannels-1:0] chan_cmd_i,
    input logic      [NumChannels-1:0] chan_cpl_ready_i,

    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pready_i,
    input logic irq_i
);

  int unsigned failures;

  // Everything that leaves the block as a valid or a ready
  logic [NumChannels*2+13-1:0] quiet_outputs;
  assign quiet_outputs = {
    chan_cmd_valid_i,
    chan_cpl_ready_i,
    host_cmd_ready_i,
    host_cpl_valid_i,
    host_rel_ready_i,
    dram_arvalid_i,
    dram_awvalid_i,
    dram_wvalid_i,
    dram_rready_i,
    dram_bready_i,
    buf_arvalid_i,
    buf_awvalid_i,
    buf_wvalid_i,
    buf_rready_i,
    buf_bready_i
  };

  // No transfer while reset is asserted, checked on both clock edges once a
  // rising edge has passed in reset: a flop that starts from a random value
  // with its reset net already low sees the reset only at that edge
  bit reset_seen;
  bit reset_edge_seen;
  always @(posedge clk_i or negedge clk_i) begin
    if (rst_ni === 1'b0 && reset_seen && reset_edge_seen && quiet_outputs !== '0) begin
      failures++;
      $error("ports: valid or ready %b high during reset", quiet_outputs);
    end
    reset_seen = rst_ni === 1'b0;
  end

  always @(posedge clk_i) begin
    #0 reset_edge_seen = rst_ni === 1'b0;
  end

  // Valid outputs hold their payload until the transfer
  property hold_p(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  property known_p(logic valid, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        valid
    ) && (!valid || !$isunknown(
        payload
    ));
  endproperty

  `MDN_TB_CHECK(a_cpl_hold, hold_p(host_cpl_valid_i, host_cpl_ready_i, 1024'(host_cpl_i)))
  `MDN_TB_CHECK(a_cpl_known, known_p(host_cpl_valid_i, 1024'(host_cpl_i)))
  `MDN_TB_CHECK(a_dram_ar_hold, hold_p(dram_arvalid_i, dram_arready_i, 1024'(dram_ar_i)))
  `MDN_TB_CHECK(a_dram_aw_hold, hold_p(dram_awvalid_i, dram_awready_i, 1024'(dram_aw_i)))
  `MDN_TB_CHECK(a_dram_w_hold, hold_p(dram_wvalid_i, dram_wready_i, 1024'(dram_w_i)))
  `MDN_TB_CHECK(a_buf_ar_hold, hold_p(buf_arvalid_i, buf_arready_i, 1024'(buf_ar_i)))
  `MDN_TB_CHECK(a_buf_aw_hold, hold_p(buf_awvalid_i, buf_awready_i, 1024'(buf_aw_i)))
  `MDN_TB_CHECK(a_buf_w_hold, hold_p(buf_wvalid_i, buf_wready_i, 1024'(buf_w_i)))
  `MDN_TB_CHECK(a_dram_ar_known, known_p(dram_arvalid_i, 1024'(dram_ar_i)))
  `MDN_TB_CHECK(a_dram_aw_known, known_p(dram_awvalid_i, 1024'(dram_aw_i)))
  `MDN_TB_CHECK(a_dram_w_known, known_p(dram_wvalid_i, 1024'(dram_w_i)))
  `MDN_TB_CHECK(a_buf_ar_known, known_p(buf_arvalid_i, 1024'(buf_ar_i)))
  `MDN_TB_CHECK(a_buf_aw_known, known_p(buf_awvalid_i, 1024'(buf_aw_i)))
  `MDN_TB_CHECK(a_buf_w_known, known_p(buf_wvalid_i, 1024'(buf_w_i)))

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    `MDN_TB_CHECK(a_chan_hold, hold_p(
                  chan_cmd_valid_i[channel], chan_cmd_ready_i[channel], 1024'(chan_cmd_i[channel])))
    `MDN_TB_CHECK(a_chan_known, known_p(chan_cmd_valid_i[channel], 1024'(chan_cmd_i[channel])))
  end

  // At most one command every second cycle, and none before enable
  `MDN_TB_CHECK(
      a_cmd_rate,
      @(posedge clk_i) disable iff (!rst_ni) host_cmd_valid_i && host_cmd_ready_i |=> !(host_cmd_valid_i && host_cmd_ready_i))
  `MDN_TB_CHECK(a_cmd_closed,
                @(posedge clk_i) disable iff (!rst_ni) host_cmd_ready_i |-> enable_allowed_i)

  // Quiesce stops host intake; report the first cycle it does not
  bit quiesce_reported;
  always @(posedge clk_i) begin
    if (rst_ni && quiesced_i && host_cmd_ready_i === 1'b1 && !quiesce_reported) begin
      quiesce_reported = 1'b1;
      failures++;
      $error("ports: command port ready while CTRL.QUIESCE is set");
    end
  end

  // Every APB access completes in its first access cycle, except that pready
  // may stay low for the two cycles in which the internal reset is released
  int unsigned cycles_out_of_reset;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < 8) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  `MDN_TB_CHECK(
      a_apb_ready,
      @(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i && cycles_out_of_reset >= 2 |-> apb_pready_i)
  `MDN_TB_CHECK(a_irq_known, @(posedge clk_i) disable iff (!rst_ni) !$isunknown(irq_i))

endmodule

`undef MDN_TB_CHECK
