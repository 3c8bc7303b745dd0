// Program completion handling

`include "mdn_assert.svh"

module mdn_alloc_cpl
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Completions from the scheduler
    input  logic      prog_cpl_valid_i,
    output logic      prog_cpl_ready_o,
    input  prog_cpl_t prog_cpl_i,

    // Map updates still owed by accepted descriptors
    input logic [MapPendW-1:0] map_pending_i,
    input logic                map_acc_i,

    // Host completions and flushes
    output logic                wr_done_valid_o,
    input  logic                wr_done_ready_i,
    output wr_done_t            wr_done_o,
    input  logic                flush_done_valid_i,
    output logic                flush_done_ready_o,
    input  logic     [TagW-1:0] flush_tag_i,

    // Slots, flags and retired blocks
    output logic          slot_free_valid_o,
    input  logic          slot_free_ready_i,
    output slot_free_t    slot_free_o,
    output logic          flag_valid_o,
    input  logic          flag_ready_i,
    output sb_flag_t      flag_o,
    output logic          retire_valid_o,
    input  logic          retire_ready_i,
    output alloc_retire_t retire_o,

    // Failed data pages back to their stream
    output logic           [1:0] rewrite_valid_o,
    input  logic           [1:0] rewrite_ready_i,
    output alloc_rewrite_t       rewrite_o,

    // Finished completions reported to the streams
    output logic                    done_valid_o,
    output stream_e                 done_stream_o,
    output logic       [BlockW-1:0] done_sb_o,
    output prog_kind_e              done_kind_o,
    output logic                    done_fail_o,
    output logic                    done_set_o,

    // Error entries
    output logic       err_valid_o,
    output err_entry_t err_o
);

  prog_cpl_t cpl_q;
  logic busy_q;
  logic wait_q;
  logic [MapPendW-1:0] wait_count_q;
  logic wr_done_q;
  logic slot_free_q;
  logic slot_hold_q;
  logic flag_q;
  logic flag_unprot_q;
  logic retire_q;
  logic rewrite_q;
  logic held_q;
  logic flush_sel_q;
  logic err_valid_q;
  err_entry_t err_q;

  logic take;
  logic fail;
  logic is_data;
  logic is_parity;
  logic all_done;
  logic cpl_wr_done;
  logic [HandleW-1:0] summary_offset;

  assign take = prog_cpl_valid_i && prog_cpl_ready_o;
  assign fail = (prog_cpl_i.status != PS_OK);
  assign is_data = (prog_cpl_i.desc.kind == PK_DATA);
  assign is_parity = (prog_cpl_i.desc.kind == PK_PARITY);
  assign all_done = busy_q && !wait_q && !wr_done_q && !slot_free_q && !flag_q &&
                    !flag_unprot_q && !retire_q && !rewrite_q;
  assign prog_cpl_ready_o = !busy_q;
  assign cpl_wr_done = wr_done_q && !wait_q && !flush_sel_q;

  // Take one completion and work out what it owes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q <= '0;
      busy_q <= 1'b0;
      wait_q <= 1'b0;
      wait_count_q <= '0;
      wr_done_q <= 1'b0;
      slot_free_q <= 1'b0;
      slot_hold_q <= 1'b0;
      flag_q <= 1'b0;
      flag_unprot_q <= 1'b0;
      retire_q <= 1'b0;
      rewrite_q <= 1'b0;
      held_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= 1'b0;
      if (take) begin
        cpl_q <= prog_cpl_i;
        busy_q <= 1'b1;
        wait_q <= 1'b0;
        wr_done_q <= 1'b0;
        slot_free_q <= 1'b0;
        slot_hold_q <= 1'b0;
        flag_q <= 1'b0;
        flag_unprot_q <= 1'b0;
        retire_q <= 1'b0;
        rewrite_q <= 1'b0;
        err_q.src <= ERR_SRC_ALLOC;
        err_q.info <= 32'(prog_cpl_i.desc.addr);

        // Data page: complete it, or send it back for a rewrite
        if (is_data && !fail) begin
          if (prog_cpl_i.desc.stream == STREAM_HOST && prog_cpl_i.desc.unit_mask != '0) begin
            wait_count_q <= map_pending_i - MapPendW'(map_acc_i);
            wait_q <= (map_pending_i - MapPendW'(map_acc_i)) != '0;
            wr_done_q <= 1'b1;
          end
        end else if (is_data) begin
          rewrite_q <= 1'b1;
          retire_q <= 1'b1;
          flag_q <= 1'b1;
          err_valid_q <= 1'b1;
          err_q.code <= ERR_PROG_FAIL;
        end

        // Parity page: free the slot, or hold it as the stripe's parity
        if (is_parity) begin
          slot_free_q <= 1'b1;
          if (fail) begin
            retire_q <= 1'b1;
            flag_q <= 1'b1;
            err_valid_q <= 1'b1;
            if (held_q) begin
              flag_unprot_q <= 1'b1;
              err_q.code <= ERR_UNPROTECTED;
            end else begin
              slot_hold_q <= 1'b1;
              err_q.code  <= ERR_PARITY_FAIL;
            end
          end
        end
      end else begin
        if (wait_q) begin
          if (map_acc_i) begin
            wait_count_q <= wait_count_q - 1'b1;
            if (wait_count_q == MapPendW'(1)) begin
              wait_q <= 1'b0;
            end
          end
        end
        if (cpl_wr_done && wr_done_ready_i) begin
          wr_done_q <= 1'b0;
        end
        if (slot_free_valid_o && slot_free_ready_i) begin
          slot_free_q <= 1'b0;
          if (slot_hold_q) begin
            held_q <= 1'b1;
          end
        end
        if (flag_valid_o && flag_ready_i) begin
          if (flag_q) begin
            flag_q <= 1'b0;
          end else begin
            flag_unprot_q <= 1'b0;
          end
        end
        if (retire_valid_o && retire_ready_i) begin
          retire_q <= 1'b0;
        end
        if ((rewrite_valid_o & rewrite_ready_i) != '0) begin
          rewrite_q <= 1'b0;
        end
        if (all_done) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Completed host units, or a finished flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_sel_q <= 1'b0;
    end else if (flush_sel_q) begin
      if (wr_done_ready_i) begin
        flush_sel_q <= 1'b0;
      end
    end else if (flush_done_valid_i && !cpl_wr_done) begin
      flush_sel_q <= 1'b1;
    end
  end

  assign wr_done_valid_o = cpl_wr_done || flush_sel_q;
  always_comb begin
    wr_done_o = '0;
    if (flush_sel_q) begin
      wr_done_o.kind   = WD_FLUSH;
      wr_done_o.tag[0] = flush_tag_i;
    end else begin
      wr_done_o.kind = WD_UNITS;
      wr_done_o.mask = cpl_q.desc.unit_mask;
      wr_done_o.tag  = cpl_q.desc.tag;
    end
  end
  assign flush_done_ready_o = flush_sel_q && wr_done_ready_i;

  // Slot release and flags
  assign slot_free_valid_o = slot_free_q && !wait_q;
  assign slot_free_o.slot = cpl_q.desc.slot;
  assign slot_free_o.hold = slot_hold_q;

  assign flag_valid_o = flag_q || flag_unprot_q;
  assign flag_o.sb = cpl_q.desc.addr.block;
  assign flag_o.flag = flag_q ? SF_FAIL : SF_UNPROTECTED;

  assign retire_valid_o = retire_q;
  assign retire_o.sb = cpl_q.desc.addr.block;
  assign retire_o.die = cpl_q.desc.addr.die;

  assign rewrite_valid_o[STREAM_HOST] = rewrite_q && (cpl_q.desc.stream == STREAM_HOST);
  assign rewrite_valid_o[STREAM_GC] = rewrite_q && (cpl_q.desc.stream == STREAM_GC);
  assign rewrite_o.pool_idx = cpl_q.desc.pool_idx;
  assign rewrite_o.addr = cpl_q.desc.addr;
  assign rewrite_o.page_seq = cpl_q.desc.page_seq;
  assign rewrite_o.unit_mask = cpl_q.desc.unit_mask;
  assign rewrite_o.handle = cpl_q.desc.handle;
  assign rewrite_o.tag = cpl_q.desc.tag;

  // Report the completion once everything it owes has gone out
  assign done_valid_o = all_done;
  assign done_stream_o = cpl_q.desc.stream;
  assign done_sb_o = cpl_q.desc.addr.block;
  assign done_kind_o = cpl_q.desc.kind;
  assign done_fail_o = (cpl_q.status != PS_OK) &&
                       (cpl_q.desc.kind == PK_DATA || cpl_q.desc.kind == PK_PARITY);
  assign summary_offset = cpl_q.desc.handle[0] - cfg_i.summary_handle_base;
  assign done_set_o = summary_offset[2];

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  logic unused_in;
  assign unused_in = ^{cfg_i, summary_offset};

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_wr_done, wr_done_valid_o, wr_done_ready_i, wr_done_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_slot_free, slot_free_valid_o, slot_free_ready_i, slot_free_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_flag, flag_valid_o, flag_ready_i, flag_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_retire, retire_valid_o, retire_ready_i, retire_o)
  `MDN_ASSERT(mdn_alloc_cpl_one_rewrite, $onehot0(rewrite_valid_o))
  `MDN_ASSERT(mdn_alloc_cpl_one_held, slot_free_valid_o && slot_hold_q |-> !held_q)
  `MDN_ASSERT_KNOWN(mdn_alloc_cpl_valid_known, prog_cpl_valid_i)

  `MDN_COVER(mdn_alloc_cpl_cover_hold, slot_free_valid_o && slot_free_ready_i && slot_hold_q)
  `MDN_COVER(mdn_alloc_cpl_cover_unprotected, flag_valid_o && flag_ready_i && !flag_q)
  `MDN_COVER(mdn_alloc_cpl_cover_wait, wait_q && wr_done_q)

endmodule
