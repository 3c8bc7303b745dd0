// Address-read completion and reconstruction result routing

`include "mdn_assert.svh"

module mdn_rd_route
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Scheduler address-read completions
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

  logic to_recon;
  logic to_host;

  // Send each address-read completion back to its source
  assign to_recon = sched_cpl_valid_i && (sched_cpl_i.src == RSRC_RECON);
  assign gc_cpl_valid_o = sched_cpl_valid_i && !to_recon;
  assign recon_cpl_valid_o = sched_cpl_valid_i && to_recon;
  assign gc_cpl_o = sched_cpl_i;
  assign recon_cpl_o = sched_cpl_i;
  // Raise ready while no completion waits. The GC ready looks at the completion's context, which
  // an empty queue leaves unknown in simulation.
  assign sched_cpl_ready_o = !sched_cpl_valid_i || (to_recon ? recon_cpl_ready_i : gc_cpl_ready_i);

  // Send each reconstruction result to the host path or the relocation engine
  assign to_host = result_valid_i && (result_i.src == RSRC_HOST);
  assign host_result_valid_o = result_valid_i && to_host;
  assign gc_result_valid_o = result_valid_i && !to_host;
  assign host_result_o = result_i;
  assign gc_result_o = result_i;
  assign result_ready_o = to_host ? host_result_ready_i : gc_result_ready_i;

  `MDN_ASSERT(mdn_rd_route_cpl_src, sched_cpl_valid_i |-> sched_cpl_i.src != RSRC_HOST)

endmodule
