// Parity slot entry checker

module mdn_chk_parity_entry
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                take_i,
    input logic [   SlotW-1:0] take_slot_i,
    input logic                xor_take_i,
    input xor_req_t            xor_i,
    input logic                rx_take_i,
    input quarter_t            rx_qtr_i,
    input logic                again_valid_i,
    input logic [   SlotW-1:0] again_slot_i,
    input logic [QuarterW-1:0] again_quarter_i,
    input logic                done_valid_i,
    input logic [   SlotW-1:0] done_slot_i,
    input logic [QuarterW-1:0] done_quarter_i,
    input logic                job_pop_i,
    input wr_job_t             job_head_i,
    input logic                wt_done_i,
    input wr_job_t             wt_job_i,
    input logic                desc_fire_i,
    input logic [   SlotW-1:0] desc_slot_i,
    input logic                prog_fire_i,
    input logic [   SlotW-1:0] prog_slot_i
);

  localparam int unsigned CountW = 7;

  logic [NumSlots-1:0][QuartersPerSlot-1:0] xor_hit;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] rx_hit;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] again_hit;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] done_hit;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] pop_hit;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] answer_hit;
  logic [NumSlots-1:0][QuartersPerSlot-1:0][CountW-1:0] open_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0][CountW-1:0] open_d;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] popped_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] answered_q;
  logic [NumSlots-1:0] desc_seen_q;
  logic [NumSlots-1:0] slot_open;

  // Find the quarter of each event
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_open[s] = 1'b1;
      for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
        xor_hit[s][q] = xor_take_i && !xor_i.pad && xor_i.slot == SlotW'(s)
                        && xor_i.sector == QuarterW'(q);
        rx_hit[s][q] = rx_take_i && rx_qtr_i.slot == SlotW'(s) && rx_qtr_i.quarter == QuarterW'(q);
        again_hit[s][q] = again_valid_i && again_slot_i == SlotW'(s)
                          && again_quarter_i == QuarterW'(q);
        done_hit[s][q] = done_valid_i && done_slot_i == SlotW'(s)
                         && done_quarter_i == QuarterW'(q);
        pop_hit[s][q] = job_pop_i && !job_head_i.fill && job_head_i.slot == SlotW'(s)
                        && job_head_i.quarter == QuarterW'(q);
        answer_hit[s][q] = wt_done_i && wt_job_i.slot == SlotW'(s)
                           && wt_job_i.quarter == QuarterW'(q);
        open_d[s][q] = open_q[s][q] + CountW'(xor_hit[s][q]) + CountW'(rx_hit[s][q])
                       + CountW'(again_hit[s][q]) - CountW'(done_hit[s][q]);
        if (open_q[s][q] != '0) begin
          slot_open[s] = 1'b0;
        end
      end
    end
  end

  // Count the units still to be summed, reconstruction XORs of lent quarters included, and the write-throughs made and answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      popped_q    <= '0;
      answered_q  <= '0;
      desc_seen_q <= '0;
    end else begin
      open_q <= open_d;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (take_i && take_slot_i == SlotW'(s)) begin
          popped_q[s]   <= '0;
          answered_q[s] <= '0;
        end else begin
          popped_q[s]   <= popped_q[s] | pop_hit[s];
          answered_q[s] <= answered_q[s] | answer_hit[s];
        end
        if ((take_i || prog_fire_i) && (take_i ? take_slot_i : prog_slot_i) == SlotW'(s)) begin
          desc_seen_q[s] <= 1'b0;
        end else if (desc_fire_i && desc_slot_i == SlotW'(s)) begin
          desc_seen_q[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    for (genvar q = 0; q < QuartersPerSlot; q++) begin : gen_quarter
      mdn_chk_parity_entry_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni) done_hit[s][q] |-> open_q[s][q] != '0)
      else $error("mdn parity entry: slot %0d quarter %0d summed a unit it did not take", s, q);

      mdn_chk_parity_entry_all :
      assert property (@(posedge clk_i) disable iff (!rst_ni) pop_hit[s][q] |-> open_d[s][q] == '0)
      else $error("mdn parity entry: slot %0d quarter %0d written through with units left", s, q);
    end

    mdn_chk_parity_entry_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_i && take_slot_i == SlotW'(s) |-> slot_open[s])
    else $error("mdn parity entry: slot %0d taken with units left", s);

    mdn_chk_parity_entry_program :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prog_fire_i && prog_slot_i == SlotW'(s)
        |-> desc_seen_q[s] && answered_q[s] == '1 && popped_q[s] == '1 && slot_open[s])
    else $error("mdn parity entry: parity program of slot %0d before its stripe was summed", s);
  end

endmodule

bind mdn_parity mdn_chk_parity_entry u_chk_parity_entry (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .take_i         (take),
    .take_slot_i    (take_slot),
    .xor_take_i     (xor_take),
    .xor_i          (xor_i),
    .rx_take_i      (rx_take),
    .rx_qtr_i       (rx_i.qtr),
    .again_valid_i  (again_valid),
    .again_slot_i   (again_slot),
    .again_quarter_i(again_quarter),
    .done_valid_i   (done_valid),
    .done_slot_i    (done_slot),
    .done_quarter_i (done_quarter),
    .job_pop_i      (job_pop),
    .job_head_i     (job_head),
    .wt_done_i      (wt_done),
    .wt_job_i       (u_write.bp_head),
    .desc_fire_i    (par_desc_valid_i && par_desc_ready_o),
    .desc_slot_i    (par_desc_i.slot),
    .prog_fire_i    (prog_valid_o && prog_ready_i),
    .prog_slot_i    (prog_o.slot)
);
