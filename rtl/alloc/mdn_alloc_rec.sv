// Superblock claims and records

`include "mdn_assert.svh"

module mdn_alloc_rec
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Opens requested by the streams
    input  logic [          1:0] open_req_i,
    output logic [          1:0] open_done_o,
    output logic [   BlockW-1:0] open_sb_o,
    output logic [  NumDies-1:0] open_member_o,
    output logic [GroupPosW-1:0] open_rotation_o,
    input  logic                 free_cand_valid_i,
    input  logic [   BlockW-1:0] free_cand_i,
    input  logic [     BlockW:0] free_count_i,
    input  logic [  NumDies-1:0] die_excl_mask_i,
    input  logic [  NumDies-1:0] die_failed_mask_i,

    // Retired blocks and closes
    input  logic                retire_valid_i,
    output logic                retire_ready_o,
    input  alloc_retire_t       retire_i,
    input  logic          [1:0] close_req_i,
    input  alloc_close_t  [1:0] close_i,
    output logic          [1:0] close_done_o,
    output logic                held_close_o,
    output logic   [BlockW-1:0] held_close_sb_o,
    output logic                unprot_done_o,
    output logic   [BlockW-1:0] unprot_done_sb_o,

    // Metadata ports
    output logic          claim_valid_o,
    input  logic          claim_ready_i,
    output sb_claim_t     claim_o,
    input  logic          claim_rsp_valid_i,
    output logic          claim_rsp_ready_o,
    input  sb_claim_rsp_t claim_rsp_i,
    output logic          rec_req_valid_o,
    input  logic          rec_req_ready_i,
    output sb_rec_req_t   rec_req_o,
    input  logic          rec_rsp_valid_i,
    output logic          rec_rsp_ready_o,
    input  sb_rec_rsp_t   rec_rsp_i,

    // Record read errors
    output logic       err_valid_o,
    output err_entry_t err_o,

    // Host stream held by the superblocks kept for GC
    output logic host_sb_wait_o
);

  typedef enum logic [2:0] {
    RecIdle      = 3'd0,
    RecClaimReq  = 3'd1,
    RecClaimWait = 3'd2,
    RecReadReq   = 3'd3,
    RecReadWait  = 3'd4,
    RecWriteReq  = 3'd5,
    RecDone      = 3'd6,
    RecPick      = 3'd7
  } rec_state_e;

  localparam int unsigned HostReserve = 2;
  localparam logic [GroupPosW-1:0] LastRotation = GroupPosW'(GroupWidth - 1);

  rec_state_e state_q;
  alloc_rec_op_e op_q;
  logic stream_q;
  logic [BlockW-1:0] sb_q;
  logic [DieW-1:0] die_q;
  logic block_fail_q;
  logic unprotect_q;
  logic held_q;
  logic check_q;
  alloc_close_t close_q;
  logic [MaxDies-1:0] member_q;
  logic [MaxDies-1:0] retired_q;
  logic [GroupPosW-1:0] rec_rotation_q;
  logic [PageW-1:0] summary_row_q;
  logic [PageSeqW-1:0] data_pages_q;
  logic [7:0] flags_q;
  rec_stripe_t [UnprotListMax-1:0] unprot_list_q;
  logic [UnprotCountW-1:0] unprot_count_q;
  rec_stripe_t unprot_stripe_q;
  logic [GroupPosW-1:0] rotation_q;
  logic refused_valid_q;
  logic [BlockW-1:0] refused_sb_q;
  logic err_valid_q;
  err_entry_t err_q;

  logic cand_usable;
  logic host_open_ok;
  logic host_opening;
  logic gc_open_ok;
  logic [NumDies-1:0] strict_member;
  logic [NumDies-1:0] loose_member;
  logic [NumGroups-1:0] group_pair;
  logic strict_usable;
  sb_record_t rsp_record;
  logic [RecGroupW-1:0] retire_group;

  assign cand_usable = free_cand_valid_i && !(refused_valid_q && refused_sb_q == free_cand_i);
  assign host_open_ok = open_req_i[STREAM_HOST] && cand_usable &&
                        (free_count_i > (BlockW + 1)'(HostReserve));
  assign gc_open_ok = open_req_i[STREAM_GC] && cand_usable && (free_count_i != '0);

  // Report a host wait only while no open of the host stream is under way. The claim of an open
  // lowers the free count before the open is done, which is no wait.
  assign host_opening = (state_q != RecIdle) && (op_q == ROP_OPEN) && !stream_q;
  assign host_sb_wait_o = open_req_i[STREAM_HOST] && !host_opening &&
                          (free_count_i <= (BlockW + 1)'(HostReserve));
  assign rsp_record = rec_rsp_i.error ? '0 : rec_rsp_i.record;

  // Check that the excluded dies leave a group of two members. A group with more than one
  // member has a bit left after its lowest set bit is cleared.
  assign strict_member = member_q[NumDies-1:0] & ~die_excl_mask_i;
  assign loose_member = member_q[NumDies-1:0] & ~die_failed_mask_i;
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [GroupWidth-1:0] group_bits;
      group_bits = '0;
      for (int p = 0; p < GroupWidth; p++) begin
        if (g * GroupWidth + p < NumDies) begin
          group_bits[p] = strict_member[g*GroupWidth+p];
        end
      end
      group_pair[g] = (group_bits & (group_bits - 1'b1)) != '0;
    end
  end
  assign strict_usable = (group_pair != '0);

  // Find the group of the unprotected stripe by comparing its die against the group bases
  always_comb begin
    retire_group = '0;
    for (int g = 1; g < NumGroups; g++) begin
      if (retire_i.stripe_die >= DieW'(g * GroupWidth)) begin
        retire_group = RecGroupW'(g);
      end
    end
  end

  // Run one claim or record operation at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecIdle;
      op_q <= ROP_OPEN;
      stream_q <= 1'b0;
      sb_q <= '0;
      die_q <= '0;
      block_fail_q <= 1'b0;
      unprotect_q <= 1'b0;
      held_q <= 1'b0;
      check_q <= 1'b0;
      close_q <= '0;
      member_q <= '0;
      retired_q <= '0;
      rec_rotation_q <= '0;
      summary_row_q <= '0;
      data_pages_q <= '0;
      flags_q <= '0;
      unprot_list_q <= '0;
      unprot_count_q <= '0;
      unprot_stripe_q <= '0;
      rotation_q <= '0;
      refused_valid_q <= 1'b0;
      refused_sb_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= 1'b0;
      if (refused_valid_q && free_cand_i != refused_sb_q) begin
        refused_valid_q <= 1'b0;
      end

      unique case (state_q)
        RecIdle: begin
          if (close_req_i[0] || close_req_i[1]) begin
            op_q <= ROP_CLOSE;
            stream_q <= !close_req_i[0];
            close_q <= close_req_i[0] ? close_i[0] : close_i[1];
            sb_q <= close_req_i[0] ? close_i[0].sb : close_i[1].sb;
            state_q <= RecReadReq;
          end else if (retire_valid_i) begin
            op_q <= ROP_RETIRE;
            sb_q <= retire_i.sb;
            die_q <= retire_i.die;
            block_fail_q <= retire_i.block_fail;
            unprotect_q <= retire_i.unprotect;
            held_q <= retire_i.held;
            unprot_stripe_q.row <= retire_i.row;
            unprot_stripe_q.group <= retire_group;
            state_q <= RecReadReq;
          end else if (gc_open_ok || host_open_ok) begin
            op_q <= ROP_OPEN;
            stream_q <= gc_open_ok;
            sb_q <= free_cand_i;
            state_q <= RecClaimReq;
          end
        end

        RecClaimReq: begin
          if (claim_ready_i) begin
            state_q <= RecClaimWait;
          end
        end

        RecClaimWait: begin
          if (claim_rsp_valid_i) begin
            if (op_q == ROP_CLOSE) begin
              state_q <= RecDone;
            end else if (claim_rsp_i.granted) begin
              state_q <= RecReadReq;
            end else begin
              refused_valid_q <= 1'b1;
              refused_sb_q <= sb_q;
              state_q <= RecIdle;
            end
          end
        end

        RecReadReq: begin
          if (rec_req_ready_i) begin
            state_q <= RecReadWait;
          end
        end

        RecReadWait: begin
          if (rec_rsp_valid_i && check_q) begin
            check_q <= 1'b0;
            if (rec_rsp_i.error) begin
              err_valid_q <= 1'b1;
              err_q.src   <= ERR_SRC_ALLOC;
              err_q.code  <= ERR_AXI;
              err_q.info  <= 32'(sb_q);
            end
            state_q <= RecIdle;
          end else if (rec_rsp_valid_i) begin
            retired_q <= rsp_record.retired;
            member_q <= rsp_record.member;
            rec_rotation_q <= rsp_record.rotation;
            summary_row_q <= rsp_record.summary_row;
            data_pages_q <= rsp_record.data_pages;
            flags_q <= rsp_record.flags;
            unprot_list_q <= rsp_record.unprot_list;
            unprot_count_q <= rsp_record.unprot_count;
            unique case (op_q)
              ROP_OPEN: begin
                // Leave the exclusions to the next cycle
                member_q <= ~rsp_record.retired & MaxDies'({NumDies{1'b1}});
                rec_rotation_q <= rotation_q;
                summary_row_q <= '0;
                data_pages_q <= '0;
                flags_q <= rsp_record.flags & ~(8'(1) << RecFlagUnprotected);
                unprot_list_q <= '0;
                unprot_count_q <= '0;
                rotation_q <= (rotation_q == LastRotation) ? '0 : rotation_q + 1'b1;
              end
              ROP_RETIRE: begin
                retired_q <= rsp_record.retired | (MaxDies'(block_fail_q) << die_q);
                flags_q <= rsp_record.flags | (8'(unprotect_q) << RecFlagUnprotected);
                if (unprotect_q) begin
                  for (int i = 0; i < UnprotListMax; i++) begin
                    if (rsp_record.unprot_count == UnprotCountW'(i)) begin
                      unprot_list_q[i] <= unprot_stripe_q;
                    end
                  end
                  if (rsp_record.unprot_count <= UnprotCountW'(UnprotListMax)) begin
                    unprot_count_q <= rsp_record.unprot_count + 1'b1;
                  end
                end
              end
              default: begin
                summary_row_q <= close_q.summary_row;
                data_pages_q  <= close_q.data_pages;
              end
            endcase
            if (rec_rsp_i.error) begin
              err_valid_q <= 1'b1;
              err_q.src   <= ERR_SRC_ALLOC;
              err_q.code  <= ERR_AXI;
              err_q.info  <= 32'(sb_q);
            end
            state_q <= (op_q == ROP_OPEN) ? RecPick : RecWriteReq;
          end
        end

        // Leave the excluded dies out only while a group of two members remains, because a
        // superblock without one takes no data and the rewrites of the failures that excluded
        // them would wait for good
        RecPick: begin
          member_q <= MaxDies'(strict_usable ? strict_member : loose_member);
          state_q  <= RecWriteReq;
        end

        RecWriteReq: begin
          if (rec_req_ready_i) begin
            unique case (op_q)
              ROP_OPEN: state_q <= RecDone;
              ROP_RETIRE: begin
                // Read an unprotected record back, because a read is answered only after every
                // earlier record write has its response. A held stripe's slot waits for no
                // record, and the commit tracker would match its answer to another slot.
                check_q <= unprotect_q && !held_q;
                state_q <= (unprotect_q && !held_q) ? RecReadReq : RecIdle;
              end
              default: state_q <= RecClaimReq;
            endcase
          end
        end

        default: begin
          state_q <= RecIdle;
        end
      endcase
    end
  end

  // Claim and record requests
  assign claim_valid_o = (state_q == RecClaimReq);
  assign claim_o.sb = sb_q;
  assign claim_o.from_state = (op_q == ROP_CLOSE) ? SB_OPEN : SB_FREE;
  assign claim_o.to_state = (op_q != ROP_CLOSE) ? SB_OPEN : close_q.held ? SB_HELD : SB_CLOSED;
  assign claim_rsp_ready_o = 1'b1;

  assign rec_req_valid_o = (state_q == RecReadReq) || (state_q == RecWriteReq);
  assign rec_req_o.sb = sb_q;
  assign rec_req_o.write = (state_q == RecWriteReq);
  always_comb begin
    rec_req_o.record = '0;
    rec_req_o.record.member = member_q;
    rec_req_o.record.retired = retired_q;
    rec_req_o.record.rotation = rec_rotation_q;
    rec_req_o.record.summary_row = summary_row_q;
    rec_req_o.record.data_pages = data_pages_q;
    rec_req_o.record.flags = flags_q;
    rec_req_o.record.unprot_list = unprot_list_q;
    rec_req_o.record.unprot_count = unprot_count_q;
  end
  assign rec_rsp_ready_o = 1'b1;

  // Results to the streams
  assign open_done_o[0] = (state_q == RecDone) && (op_q == ROP_OPEN) && !stream_q;
  assign open_done_o[1] = (state_q == RecDone) && (op_q == ROP_OPEN) && stream_q;
  assign close_done_o[0] = (state_q == RecDone) && (op_q == ROP_CLOSE) && !stream_q;
  assign close_done_o[1] = (state_q == RecDone) && (op_q == ROP_CLOSE) && stream_q;
  assign held_close_o = (state_q == RecDone) && (op_q == ROP_CLOSE) && close_q.held;
  assign held_close_sb_o = sb_q;
  assign open_sb_o = sb_q;
  assign open_member_o = member_q[NumDies-1:0];
  assign open_rotation_o = rec_rotation_q;
  assign unprot_done_o = (state_q == RecReadWait) && check_q && rec_rsp_valid_i;
  assign unprot_done_sb_o = sb_q;
  assign retire_ready_o = (state_q == RecIdle) && !(close_req_i[0] || close_req_i[1]);

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  logic unused_in;
  assign unused_in = ^{claim_rsp_i.sb, rec_rsp_i.sb, rsp_record.spare, close_q.sb};

  `MDN_ASSERT(
      mdn_alloc_rec_list_count,
      (state_q == RecWriteReq) && (op_q == ROP_RETIRE) && unprotect_q |-> (unprot_count_q != '0))

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_rec_claim, claim_valid_o, claim_ready_i, claim_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_rec_req, rec_req_valid_o, rec_req_ready_i, rec_req_o)
  `MDN_ASSERT(mdn_alloc_rec_rsp_expected, rec_rsp_valid_i |-> state_q == RecReadWait)
  `MDN_ASSERT(mdn_alloc_rec_claim_expected, claim_rsp_valid_i |-> state_q == RecClaimWait)
  `MDN_ASSERT(mdn_alloc_rec_close_granted,
              claim_rsp_valid_i && op_q == ROP_CLOSE |-> claim_rsp_i.granted)
  `MDN_ASSERT_KNOWN(mdn_alloc_rec_claim_valid_known, claim_valid_o)

endmodule
