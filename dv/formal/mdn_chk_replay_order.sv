// Map cache replay order checker

module mdn_chk_replay_order
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
#(
    parameter int unsigned Mshrs = NumMshrs
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  alloc_valid_i,
    input logic [ReplayIdxW-1:0] alloc_idx_i,
    input replay_rec_t           alloc_rec_i,
    input logic                  append_valid_i,
    input logic [  MshrIdxW-1:0] append_mshr_i,
    input logic [ReplayIdxW-1:0] append_idx_i,
    input logic                  start_valid_i,
    input logic [  MshrIdxW-1:0] start_mshr_i,
    input logic [ReplayIdxW-1:0] start_idx_i,
    input logic                  pop_valid_i,
    input logic [  MshrIdxW-1:0] pop_mshr_i,
    input logic [ReplayIdxW-1:0] pop_idx_i,
    input logic                  pop_last_i,
    input replay_rec_t           pop_rec_i
);

  int unsigned lists[Mshrs][$];
  replay_rec_t records[ReplayDepth];
  logic head_ok;
  logic last_ok;
  replay_rec_t expect_rec;

  // Compare each pop with the oldest slot of its list
  always_comb begin
    head_ok = 1'b1;
    last_ok = 1'b1;
    expect_rec = '0;
    if (pop_valid_i) begin
      if (lists[pop_mshr_i].size() == 0) begin
        head_ok = 1'b0;
      end else begin
        head_ok = (lists[pop_mshr_i][0] == 32'(pop_idx_i));
        last_ok = (pop_last_i == (lists[pop_mshr_i].size() == 1
                   && !(append_valid_i && append_mshr_i == pop_mshr_i)));
        expect_rec = records[pop_idx_i];
      end
    end
  end

  // Keep each list as the slots appended to it, oldest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int mshr = 0; mshr < Mshrs; mshr++) begin
        lists[mshr].delete();
      end
    end else begin
      if (alloc_valid_i) begin
        records[alloc_idx_i] <= alloc_rec_i;
      end
      if (pop_valid_i && lists[pop_mshr_i].size() != 0) begin
        void'(lists[pop_mshr_i].pop_front());
      end
      if (start_valid_i) begin
        lists[start_mshr_i].push_back(32'(start_idx_i));
      end
      if (append_valid_i) begin
        lists[append_mshr_i].push_back(32'(append_idx_i));
      end
    end
  end

  // Records leave each list in the order they joined it, and the last one frees the MSHR
  mdn_chk_replay_order_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> head_ok)
  else $error("mdn replay order: MSHR %0d popped slot %0d out of order", pop_mshr_i, pop_idx_i);

  mdn_chk_replay_order_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_i |=> pop_rec_i == $past(expect_rec))
  else $error("mdn replay order: replayed record differs from the one stored");

  mdn_chk_replay_order_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_i |-> last_ok)
  else $error("mdn replay order: MSHR %0d freed with requests left, or kept empty", pop_mshr_i);

endmodule

bind mdn_mapc mdn_chk_replay_order #(
    .Mshrs(Mshrs)
) u_chk_replay_order (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (rq_alloc_valid),
    .alloc_idx_i   (rq_alloc_idx),
    .alloc_rec_i   (s2_rec_q),
    .append_valid_i(rq_append_valid),
    .append_mshr_i (s2_mshr_idx),
    .append_idx_i  (rq_alloc_idx),
    .start_valid_i (rq_start_valid),
    .start_mshr_i  (rq_start_mshr),
    .start_idx_i   (rq_start_idx),
    .pop_valid_i   (issue_pop),
    .pop_mshr_i    (issue_mshr),
    .pop_idx_i     (u_replay.pop_idx),
    .pop_last_i    (issue_op.last),
    .pop_rec_i     (rq_pop_rec)
);
