// Address-read sharing and completion routing

`include "mdn_assert.svh"

module mdn_rd_route
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Address reads of the GC and reconstruction units
    input  logic    gc_rd_valid_i,
    output logic    gc_rd_ready_o,
    input  rd_req_t gc_rd_i,
    input  logic    recon_rd_valid_i,
    output logic    recon_rd_ready_o,
    input  rd_req_t recon_rd_i,

    // Scheduler address-read port
    output logic    sched_rd_valid_o,
    input  logic    sched_rd_ready_i,
    output rd_req_t sched_rd_o,
    input  logic    sched_cpl_valid_i,
    output logic    sched_cpl_ready_o,
    input  rd_cpl_t sched_cpl_i,

    // Address-read completions by source
    output logic    gc_cpl_valid_o,
    input  logic    gc_cpl_ready_i,
    output rd_cpl_t gc_cpl_o,
    output logic    recon_cpl_valid_o,
    input  logic    recon_cpl_ready_i,
    output rd_cpl_t recon_cpl_o,

    // Reconstruction results by source
    input  logic    result_valid_i,
    output logic    result_ready_o,
    input  rd_cpl_t result_i,
    output logic    host_result_valid_o,
    input  logic    host_result_ready_i,
    output rd_cpl_t host_result_o,
    output logic    gc_result_valid_o,
    input  logic    gc_result_ready_i,
    output rd_cpl_t gc_result_o
);

  localparam int unsigned GcPort = 0;
  localparam int unsigned ReconPort = 1;

  logic [1:0] request;
  logic [1:0] grant;
  logic lock_q;
  logic [1:0] lock_grant_q;
  logic [1:0] pick;
  logic to_recon;
  logic to_host;

  // Share the read port round-robin and hold a choice until it is taken
  assign request = {recon_rd_valid_i, gc_rd_valid_i};

  mdn_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (request),
      .gnt_o    (grant),
      .advance_i(sched_rd_valid_o && sched_rd_ready_i)
  );

  assign pick = lock_q ? lock_grant_q : grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_grant_q <= '0;
    end else begin
      lock_q <= sched_rd_valid_o && !sched_rd_ready_i;
      lock_grant_q <= pick;
    end
  end

  assign sched_rd_valid_o = (pick & request) != '0;
  assign sched_rd_o = pick[ReconPort] ? recon_rd_i : gc_rd_i;
  assign gc_rd_ready_o = sched_rd_ready_i && pick[GcPort];
  assign recon_rd_ready_o = sched_rd_ready_i && pick[ReconPort];

  // Send each address-read completion back to its source
  assign to_recon = sched_cpl_valid_i && (sched_cpl_i.src == RSRC_RECON);
  assign gc_cpl_valid_o = sched_cpl_valid_i && !to_recon;
  assign recon_cpl_valid_o = sched_cpl_valid_i && to_recon;
  assign gc_cpl_o = sched_cpl_i;
  assign recon_cpl_o = sched_cpl_i;
  assign sched_cpl_ready_o = to_recon ? recon_cpl_ready_i : gc_cpl_ready_i;

  // Send each reconstruction result to the host path or the relocation engine
  assign to_host = result_valid_i && (result_i.src == RSRC_HOST);
  assign host_result_valid_o = result_valid_i && to_host;
  assign gc_result_valid_o = result_valid_i && !to_host;
  assign host_result_o = result_i;
  assign gc_result_o = result_i;
  assign result_ready_o = to_host ? host_result_ready_i : gc_result_ready_i;

  `MDN_ASSERT_HANDSHAKE(mdn_rd_route_sched_rd, sched_rd_valid_o, sched_rd_ready_i, sched_rd_o)
  `MDN_ASSERT(mdn_rd_route_one_pick, $onehot0(pick))
  `MDN_ASSERT(mdn_rd_route_lock_held, lock_q |-> (lock_grant_q & request) != '0)
  `MDN_ASSERT(mdn_rd_route_gc_src,
              gc_rd_valid_i |-> gc_rd_i.src == RSRC_GC || gc_rd_i.src == RSRC_REBUILD)
  `MDN_ASSERT(mdn_rd_route_recon_src, recon_rd_valid_i |-> recon_rd_i.src == RSRC_RECON)
  `MDN_ASSERT(mdn_rd_route_cpl_src, sched_cpl_valid_i |-> sched_cpl_i.src != RSRC_HOST)

endmodule
