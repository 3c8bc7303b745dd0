// Reconstruction stand-in

`include "mdn_assert.svh"

module mdn_recon_absent
  import mdn_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       recon_valid_i,
    output logic       recon_ready_o,
    input  recon_req_t recon_i,
    output logic       recon_cpl_valid_o,
    input  logic       recon_cpl_ready_i,
    output rd_cpl_t    recon_cpl_o
);

  logic    held_q;
  rd_cpl_t cpl_q;
  logic    unused_request;

  // Only the context and sector are needed for the answer
  assign unused_request = ^{recon_i.addr.die, recon_i.addr.block, recon_i.addr.page, recon_i.handle,
                            recon_i.die_failed};

  // Answer each sector uncorrectable, one at a time
  assign recon_ready_o = !held_q;
  assign recon_cpl_valid_o = held_q;
  assign recon_cpl_o = cpl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      cpl_q  <= '0;
    end else if (recon_valid_i && recon_ready_o) begin
      held_q <= 1'b1;
      cpl_q.src <= recon_i.src;
      cpl_q.ctx <= recon_i.ctx;
      cpl_q.status <= RD_UNCORR;
      cpl_q.uncorr_mask <= SectorsPerPage'(1) << recon_i.addr.sector;
      cpl_q.fwd_handle <= '0;
      cpl_q.fwd_gc <= 1'b0;
    end else if (recon_cpl_ready_i) begin
      held_q <= 1'b0;
    end
  end

  `MDN_ASSERT_HANDSHAKE(mdn_recon_cpl, recon_cpl_valid_o, recon_cpl_ready_i, recon_cpl_o)

endmodule
