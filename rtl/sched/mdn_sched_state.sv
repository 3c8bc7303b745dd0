// Scheduler state stage

`include "mdn_assert.svh"

module mdn_sched_state
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [    BurstW-1:0] read_burst_i,
    input logic [FailCountW-1:0] fail_threshold_i,

    // Operation and the flags of its die
    input logic                     b_valid_i,
    input op_t                      b_i,
    input logic                     b_state_init_i,
    input logic [RecordsPerDie-1:0] b_rec_valid_i,
    input logic                     b_rd_ne_i,
    input logic                     b_pg_ne_i,
    input logic                     b_failed_i,
    input logic [       BurstW-1:0] b_burst_i,
    input par_wait_t                b_par_i,

    // Die state read for it, and the word written last cycle
    input die_state_t state_rdata_i,
    input rec_addr_t  rec_rdata_i,
    input logic       wr_hit_i,
    input die_state_t wr_state_i,
    input rec_addr_t  wr_rec_i,

    // Pool flags, queue links and rewrite queue
    input logic [ProgPoolDepth-1:0] pg_parity_i,
    input logic [ProgPoolDepth-1:0] pg_erase_i,
    input logic [ProgPoolDepth-1:0] pg_data_i,
    input logic [ProgPoolDepth-1:0] pg_live_i,
    input logic [ProgPoolDepth-1:0] pg_await_i,
    input logic [ ReadPoolIdxW-1:0] rd_next_i,
    input logic [ ProgPoolIdxW-1:0] pg_next_i,
    input logic                     rw_hit_i,
    input logic [ ProgPoolIdxW-1:0] rw_pool_i,
    input logic                     rw_ref_i,
    input logic                     rw_room_i,
    input logic                     rw_clear_hit_i,
    input logic [ ProgPoolIdxW-1:0] rw_clear_idx_i,
    input logic                     rw_ref_other_i,

    // Owed reports, and whether a report can leave at once
    input logic [ProgPoolDepth-1:0] rep_owed_i,
    input logic [ProgPoolDepth-1:0] rep_fail_i,
    input logic [ProgPoolDepth-1:0] rep_drain_i,
    input logic                     rep_direct_prog_i,
    input logic                     rep_direct_erase_i,

    // Rewrite write-back of the output cycle
    input logic                          c_rewrite_i,
    input logic       [ProgPoolIdxW-1:0] c_rewrite_idx_i,
    input prog_desc_t                    c_rewrite_desc_i,
    input prog_desc_t                    pg_desc_i,

    // Die state write
    output logic       [ReadPoolIdxW-1:0] rd_head_o,
    output logic       [ProgPoolIdxW-1:0] pg_head_o,
    output logic       [  FailCountW-1:0] fail_count_o,
    output logic                          state_we_o,
    output logic                          burst_we_o,
    output logic       [      BurstW-1:0] burst_wdata_o,
    output logic                          par_we_o,
    output par_wait_t                     par_wdata_o,
    output die_state_t                    state_wdata_o,
    output rec_addr_t                     rec_wdata_o,
    output logic       [ProgPoolIdxW-1:0] park_wait_idx_o,
    output logic       [ProgPoolIdxW-1:0] b_pg_idx_o,

    // Die flag changes
    output logic                     set_rd_ne_o,
    output logic                     clr_rd_ne_o,
    output logic                     set_pg_ne_o,
    output logic                     clr_pg_ne_o,
    output logic                     clr_busy_o,
    output logic                     set_failed_o,
    output logic                     set_excl_o,
    output logic [RecordsPerDie-1:0] rec_set_o,
    output logic [RecordsPerDie-1:0] rec_clr_o,

    // Pool changes
    output logic                          rd_next_we_o,
    output logic       [ReadPoolIdxW-1:0] rd_next_addr_o,
    output logic                          pg_next_we_o,
    output logic       [ProgPoolIdxW-1:0] pg_next_addr_o,
    output logic       [ProgPoolIdxW-1:0] pg_next_data_o,
    output logic                          rd_free_o,
    output logic       [ReadPoolIdxW-1:0] rd_free_idx_o,
    output logic                          pg_free_o,
    output logic       [ProgPoolIdxW-1:0] pg_free_idx_o,
    output logic                          pg_live_set_o,
    output logic                          pg_live_clr_o,
    output logic                          pg_await_set_o,
    output logic                          rep_set_o,
    output logic                          rep_set_fail_o,
    output logic                          rep_set_drain_o,
    output logic                          rw_push_o,
    output page_addr_t                    rw_push_addr_o,
    output logic                          park_push_o,
    output logic                          park_wake_o,
    output logic       [ProgPoolIdxW-1:0] park_wake_idx_o,

    // Descriptor reads and writes
    output logic                    rd_desc_re_o,
    output logic [ReadPoolIdxW-1:0] rd_desc_raddr_o,
    output logic                    pg_req_o,
    output logic                    pg_we_o,
    output logic [ProgPoolIdxW-1:0] pg_addr_o,
    output logic [     PgWordW-1:0] pg_wdata_o,

    // Operation for the output stage
    output logic      c_valid_o,
    output out_info_t c_info_o
);

  die_state_t                     st;
  logic       [ ProgPoolSpan-1:0] pg_parity_span;
  logic       [ ProgPoolSpan-1:0] pg_erase_span;
  logic       [ ProgPoolSpan-1:0] pg_data_span;
  logic       [ ProgPoolSpan-1:0] pg_live_span;
  logic       [ ProgPoolSpan-1:0] pg_await_span;
  logic       [ ProgPoolSpan-1:0] rep_owed_span;
  logic       [ ProgPoolSpan-1:0] rep_fail_span;
  logic       [ ProgPoolSpan-1:0] rep_drain_span;
  logic                           rep_direct;
  rec_addr_t                      ra;
  logic       [     RecAddrW-1:0] b_rd_addr;
  logic       [RecordsPerDie-1:0] rec_match;
  logic                           par_any;
  logic       [   RecordIdxW-1:0] par_slot;
  logic       [   RecordIdxW-1:0] new_slot;
  logic                           burst_due;
  logic                           pick_other;
  logic                           pick_parity;
  logic                           choose_prog;
  logic                           b_empty;
  logic       [ ProgPoolIdxW-1:0] b_pg_idx;
  logic       [ ReadPoolIdxW-1:0] b_rd_idx;
  logic                           rec_found;
  logic       [RecordsPerDie-1:0] rec_free_mask;
  page_addr_t                     rec_page;
  logic       [       BurstW-1:0] burst_next;
  logic       [   FailCountW-1:0] fail_next;
  logic                           failure;
  logic                           threshold_hit;
  logic                           read_failed;

  die_state_t                     state_wdata;
  rec_addr_t                      rec_wdata;
  logic                           state_we;
  logic                           burst_we;
  logic       [       BurstW-1:0] burst_wdata;
  logic                           par_we;
  par_wait_t                      par_wdata;
  logic                           set_rd_ne;
  logic                           clr_rd_ne;
  logic                           set_pg_ne;
  logic                           clr_pg_ne;
  logic                           clr_busy_b;
  logic                           set_failed_b;
  logic                           set_excl_b;
  logic       [RecordsPerDie-1:0] rec_set;
  logic       [RecordsPerDie-1:0] rec_clr;
  logic                           rd_next_we;
  logic       [ ReadPoolIdxW-1:0] rd_next_addr;
  logic                           pg_next_we;
  logic       [ ProgPoolIdxW-1:0] pg_next_addr;
  logic       [ ProgPoolIdxW-1:0] pg_next_data;
  logic                           rd_free_b;
  logic       [ ReadPoolIdxW-1:0] rd_free_b_idx;
  logic                           pg_free_b;
  logic       [ ProgPoolIdxW-1:0] pg_free_b_idx;
  logic                           pg_live_set;
  logic                           pg_live_clr;
  logic                           pg_await_set;
  logic                           rep_set;
  logic                           rep_set_fail;
  logic                           rep_set_drain;
  logic                           rw_push;
  page_addr_t                     rw_push_addr;
  logic                           park_push;
  logic                           park_wake;
  logic       [ ProgPoolIdxW-1:0] park_wake_idx;
  logic                           rd_desc_re;
  logic       [ ReadPoolIdxW-1:0] rd_desc_raddr;
  logic                           pg_req;
  logic                           pg_we;
  logic       [ ProgPoolIdxW-1:0] pg_addr;
  logic       [      PgWordW-1:0] pg_wdata;
  out_info_t                      c_info_d;
  logic                           c_valid_d;

  // Take the state written last cycle, which the register file read missed. A word
  // not written since reset reads as zero, because the register file keeps no reset.
  always_comb begin
    if (!b_state_init_i) begin
      st = '0;
    end else if (wr_hit_i) begin
      st = wr_state_i;
    end else begin
      st = state_rdata_i;
    end
  end

  assign ra = wr_hit_i ? wr_rec_i : rec_rdata_i;

  assign pg_parity_span = ProgPoolSpan'(pg_parity_i);
  assign pg_erase_span = ProgPoolSpan'(pg_erase_i);
  assign pg_data_span = ProgPoolSpan'(pg_data_i);
  assign pg_live_span = ProgPoolSpan'(pg_live_i);
  assign pg_await_span = ProgPoolSpan'(pg_await_i);
  assign rep_owed_span = ProgPoolSpan'(rep_owed_i);
  assign rep_fail_span = ProgPoolSpan'(rep_fail_i);
  assign rep_drain_span = ProgPoolSpan'(rep_drain_i);

  // A report leaves at once only when its queue has room and no report of its kind is owed
  assign rep_direct = pg_erase_span[b_pg_idx] ? rep_direct_erase_i : rep_direct_prog_i;

  assign b_rd_addr = {b_i.rd.addr.block, b_i.rd.addr.page};

  // Choose the queue to dispatch from
  assign par_any = |b_par_i.waiting;
  assign par_slot = (&b_par_i.waiting) ? b_par_i.oldest : RecordIdxW'(!b_par_i.waiting[0]);
  assign burst_due = b_burst_i >= read_burst_i;
  assign pick_other = b_pg_ne_i && (burst_due || (!b_rd_ne_i && !par_any));
  assign pick_parity = !pick_other && par_any && (!b_rd_ne_i || b_par_i.read_passed);
  assign choose_prog = pick_other || pick_parity;
  assign b_empty = !b_rd_ne_i && !b_pg_ne_i && !par_any;
  assign new_slot = RecordIdxW'(b_rec_valid_i[0]);

  always_comb begin
    for (int unsigned slot = 0; slot < RecordsPerDie; slot++) begin
      rec_match[slot] = b_rec_valid_i[slot] && (ra[slot] == b_rd_addr);
    end
  end

  // Record of the program that completes or drains
  always_comb begin
    rec_found = 1'b0;
    rec_free_mask = '0;
    rec_page = '0;
    for (int unsigned slot = 0; slot < RecordsPerDie; slot++) begin
      if (b_rec_valid_i[slot] && st.rec_idx[slot] == b_pg_idx && !rec_found) begin
        rec_found = 1'b1;
        rec_free_mask[slot] = 1'b1;
        rec_page = {DieW'(b_i.die), ra[slot]};
      end
    end
  end

  assign failure = (b_i.status == CST_UNCORR) || (b_i.status == CST_PROG_FAIL)
      || (b_i.status == CST_ERASE_FAIL);
  assign fail_next = failure ? ((st.fail_count == '1) ? st.fail_count : st.fail_count + 1'b1) : '0;
  assign threshold_hit = failure && (fail_threshold_i != '0)
      && (fail_next >= fail_threshold_i) && !b_failed_i;
  assign read_failed = (b_i.status != CST_OK) && (b_i.status != CST_CORR_HIGH);
  assign burst_next = (b_burst_i == '1) ? b_burst_i : b_burst_i + 1'b1;

  // Pool entry the state stage works on
  always_comb begin
    b_pg_idx = b_i.pg_idx;
    b_rd_idx = b_i.rd_idx;
    if (b_i.op == OP_DISPATCH) begin
      b_pg_idx = pick_parity ? st.rec_idx[par_slot] : st.pg_head;
      b_rd_idx = st.rd_head;
    end else if (b_i.op == OP_COMPLETE) begin
      b_pg_idx = ProgPoolIdxW'(st.out_idx);
      b_rd_idx = st.out_idx;
    end
  end

  // Apply the operation to the die state
  always_comb begin
    state_wdata = st;
    rec_wdata = ra;
    state_we = 1'b0;
    burst_we = 1'b0;
    burst_wdata = '0;
    par_we = 1'b0;
    par_wdata = b_par_i;
    set_rd_ne = 1'b0;
    clr_rd_ne = 1'b0;
    set_pg_ne = 1'b0;
    clr_pg_ne = 1'b0;
    clr_busy_b = 1'b0;
    set_failed_b = 1'b0;
    set_excl_b = 1'b0;
    rec_set = '0;
    rec_clr = '0;
    rd_next_we = 1'b0;
    rd_next_addr = st.rd_tail;
    pg_next_we = 1'b0;
    pg_next_addr = st.pg_tail;
    pg_next_data = b_i.pg_idx;
    rd_free_b = 1'b0;
    rd_free_b_idx = b_rd_idx;
    pg_free_b = 1'b0;
    pg_free_b_idx = b_pg_idx;
    pg_live_set = 1'b0;
    pg_live_clr = 1'b0;
    pg_await_set = 1'b0;
    rep_set = 1'b0;
    rep_set_fail = 1'b0;
    rep_set_drain = 1'b0;
    rw_push = 1'b0;
    rw_push_addr = rec_page;
    park_push = 1'b0;
    park_wake = 1'b0;
    park_wake_idx = b_pg_idx;
    rd_desc_re = 1'b0;
    rd_desc_raddr = b_rd_idx;
    pg_req = 1'b0;
    pg_we = 1'b0;
    pg_addr = b_pg_idx;
    pg_wdata = '0;
    c_valid_d = 1'b0;
    c_info_d = '0;
    c_info_d.kind = OUT_NONE;
    c_info_d.die = DieW'(b_i.die);
    c_info_d.chan = b_i.chan;
    c_info_d.way = b_i.way;
    c_info_d.status = b_i.status;
    c_info_d.uncorr_mask = b_i.uncorr_mask;
    c_info_d.fwd_sector = sector_of(b_i.rd.sector_mask);
    c_info_d.fwd_ctx = b_i.rd.ctx;
    c_info_d.rd_idx = b_rd_idx;

    if (b_valid_i) begin
      unique case (b_i.op)
        OP_HOST_RD, OP_ADDR_RD, OP_REQUEUE: begin
          if (b_i.op == OP_HOST_RD && (rec_match != '0 || rw_hit_i)) begin
            // Forward to the program's handle without a NAND read
            rd_free_b = 1'b1;
            pg_req = 1'b1;
            pg_addr = rec_match[0] ? st.rec_idx[0] : rec_match[1] ? st.rec_idx[1] : rw_pool_i;
            c_valid_d = 1'b1;
            c_info_d.kind = OUT_FORWARD;
          end else if (b_i.op == OP_ADDR_RD && rec_match != '0) begin
            // Wait for the program of this page to report
            park_push = 1'b1;
          end else begin
            state_we = 1'b1;
            set_rd_ne = 1'b1;
            state_wdata.rd_tail = b_i.rd_idx;
            if (!b_rd_ne_i) begin
              state_wdata.rd_head = b_i.rd_idx;
            end else begin
              rd_next_we = 1'b1;
            end
          end
        end

        OP_PARITY, OP_PROGRAM, OP_ERASE: begin
          state_we = 1'b1;
          pg_live_set = 1'b1;
          pg_req = 1'b1;
          pg_we = 1'b1;
          pg_wdata = PgWordW'(stored_desc(b_i.prog, b_i.pg_idx));
          if (b_i.op != OP_ERASE) begin
            rec_set = b_rec_valid_i[0] ? 2'b10 : 2'b01;
            if (!b_rec_valid_i[0]) begin
              state_wdata.rec_idx[0] = b_i.pg_idx;
              rec_wdata[0] = {b_i.prog.addr.block, b_i.prog.addr.page};
            end else begin
              state_wdata.rec_idx[1] = b_i.pg_idx;
              rec_wdata[1] = {b_i.prog.addr.block, b_i.prog.addr.page};
            end
          end
          if (b_i.op == OP_PARITY) begin
            // Mark the parity program in its record and keep it off the queue
            par_we = 1'b1;
            par_wdata.waiting[new_slot] = 1'b1;
            par_wdata.oldest = b_par_i.waiting[!new_slot] ? !new_slot : new_slot;
          end else begin
            set_pg_ne = 1'b1;
            state_wdata.pg_tail = b_i.pg_idx;
            if (!b_pg_ne_i) begin
              state_wdata.pg_head = b_i.pg_idx;
            end else begin
              pg_next_we = 1'b1;
            end
          end
        end

        OP_REWRITE: begin
          state_we = 1'b1;
          set_pg_ne = 1'b1;
          pg_live_set = 1'b1;
          pg_req = 1'b1;
          c_valid_d = 1'b1;
          c_info_d.kind = OUT_REWRITE;
          rec_set = b_rec_valid_i[0] ? 2'b10 : 2'b01;
          if (!b_rec_valid_i[0]) begin
            state_wdata.rec_idx[0] = b_i.pg_idx;
            rec_wdata[0] = {b_i.prog.addr.block, b_i.prog.addr.page};
          end else begin
            state_wdata.rec_idx[1] = b_i.pg_idx;
            rec_wdata[1] = {b_i.prog.addr.block, b_i.prog.addr.page};
          end
          state_wdata.pg_tail = b_i.pg_idx;
          if (!b_pg_ne_i) begin
            state_wdata.pg_head = b_i.pg_idx;
          end else begin
            pg_next_we = 1'b1;
          end
        end

        OP_DISPATCH: begin
          state_we  = 1'b1;
          c_valid_d = !b_empty;
          if (b_i.drain || b_empty) begin
            clr_busy_b = 1'b1;
          end
          if (pick_parity) begin
            // Take the oldest parity program, counted in the burst like a read
            par_we = 1'b1;
            par_wdata.waiting[par_slot] = 1'b0;
            par_wdata.read_passed = 1'b0;
            burst_we = 1'b1;
            burst_wdata = b_pg_ne_i ? burst_next : '0;
          end else if (choose_prog) begin
            // Pop the program queue
            state_wdata.pg_head = pg_next_i;
            burst_we = 1'b1;
            burst_wdata = '0;
            if (st.pg_head == st.pg_tail) begin
              clr_pg_ne = 1'b1;
            end
          end
          if (choose_prog) begin
            pg_req = 1'b1;
            state_wdata.out_prog = 1'b1;
            state_wdata.out_idx = ReadPoolIdxW'(b_pg_idx);
            if (b_i.drain) begin
              pg_live_clr   = 1'b1;
              c_info_d.kind = pg_erase_span[b_pg_idx] ? OUT_ER_DRAIN : OUT_PG_DRAIN;
              if (!pg_erase_span[b_pg_idx]) begin
                rec_clr   = rec_free_mask;
                park_wake = 1'b1;
              end
              pg_await_set = pg_data_span[b_pg_idx] && !pg_erase_span[b_pg_idx];
              if (pg_data_span[b_pg_idx] && !pg_erase_span[b_pg_idx] && rw_room_i) begin
                rw_push = 1'b1;
              end else if (pg_data_span[b_pg_idx] && !pg_erase_span[b_pg_idx]) begin
                c_info_d.rewrite_full = 1'b1;
              end else if (!rw_ref_i && rep_direct) begin
                pg_free_b = 1'b1;
              end
              // Keep the report in the entry when its queue has no room
              if (!rep_direct) begin
                c_info_d.report_owed = 1'b1;
                rep_set = 1'b1;
                rep_set_drain = 1'b1;
              end
            end else begin
              c_info_d.kind = pg_erase_span[b_pg_idx] ? OUT_CHAN_ER : OUT_CHAN_PG;
            end
          end else if (b_rd_ne_i) begin
            // Pop the read queue
            state_wdata.rd_head = rd_next_i;
            burst_we = 1'b1;
            burst_wdata = b_pg_ne_i ? burst_next : '0;
            par_we = par_any;
            par_wdata.read_passed = 1'b1;
            if (st.rd_head == st.rd_tail) begin
              clr_rd_ne = 1'b1;
            end
            rd_desc_re = 1'b1;
            state_wdata.out_prog = 1'b0;
            state_wdata.out_idx = st.rd_head;
            if (b_i.drain) begin
              // The output stage frees the entry or holds it for reconstruction
              c_info_d.rd_late_free = 1'b1;
              c_info_d.kind = OUT_RD_DRAIN;
            end else begin
              c_info_d.kind = OUT_CHAN_RD;
            end
          end
        end

        OP_COMPLETE: begin
          state_we = 1'b1;
          c_valid_d = 1'b1;
          state_wdata.fail_count = fail_next;
          set_failed_b = threshold_hit;
          c_info_d.die_fail_evt = threshold_hit;
          if (st.out_prog) begin
            pg_req = 1'b1;
            pg_live_clr = 1'b1;
            if (pg_erase_span[b_pg_idx]) begin
              c_info_d.kind = OUT_ER_DONE;
              pg_free_b = rep_direct;
            end else begin
              c_info_d.kind = OUT_PG_DONE;
              rec_clr = rec_free_mask;
              park_wake = 1'b1;
              set_excl_b = failure;
              pg_await_set = failure && pg_data_span[b_pg_idx];
              if (failure && pg_data_span[b_pg_idx] && rw_room_i) begin
                rw_push = 1'b1;
              end else if (failure && pg_data_span[b_pg_idx]) begin
                c_info_d.rewrite_full = 1'b1;
              end else if (!rw_ref_i && rep_direct) begin
                pg_free_b = 1'b1;
              end
            end
            // The record is free and the page no longer pending either way. A report that
            // finds no room waits in the entry, so a completion never waits for the queue.
            if (!rep_direct) begin
              c_info_d.report_owed = 1'b1;
              rep_set = 1'b1;
              rep_set_fail = read_failed;
            end
          end else begin
            // The output stage frees the entry or keeps it for the outputs that find no room
            rd_desc_re = 1'b1;
            c_info_d.rd_late_free = 1'b1;
            c_info_d.kind = OUT_RD_DONE;
          end
        end

        OP_RECON: begin
          rd_desc_re = 1'b1;
          rd_free_b = 1'b1;
          c_valid_d = 1'b1;
          c_info_d.kind = OUT_RECON;
          c_info_d.recon_failed = b_i.drain;
        end

        OP_HELD_CPL: begin
          // Free the read unless its reconstruction requests are still to go
          rd_desc_re = 1'b1;
          rd_free_b = !b_i.drain;
          c_valid_d = 1'b1;
          c_info_d.kind = OUT_HELD_CPL;
        end

        OP_REPORT: begin
          // Send an owed report, and free the entry as its completion would have
          pg_req = 1'b1;
          c_valid_d = 1'b1;
          c_info_d.report_late = 1'b1;
          if (pg_erase_span[b_pg_idx]) begin
            c_info_d.kind = rep_drain_span[b_pg_idx] ? OUT_ER_DRAIN : OUT_ER_DONE;
            c_info_d.status = rep_fail_span[b_pg_idx] ? CST_ERASE_FAIL : CST_OK;
            pg_free_b = 1'b1;
          end else begin
            c_info_d.kind = rep_drain_span[b_pg_idx] ? OUT_PG_DRAIN : OUT_PG_DONE;
            c_info_d.status = rep_fail_span[b_pg_idx] ? CST_PROG_FAIL : CST_OK;
            pg_free_b = !pg_await_span[b_pg_idx] && !rw_ref_i;
          end
        end

        OP_SPURIOUS: begin
          c_valid_d = 1'b1;
          c_info_d.kind = OUT_SPURIOUS;
        end

        OP_FAIL_CLEAR: begin
          // Free only after the rewrite has run, because a fail_clear may overtake a
          // rewrite still waiting in the program input queue
          if (rw_clear_hit_i && !rw_ref_other_i && !pg_live_span[rw_clear_idx_i]
              && !pg_await_span[rw_clear_idx_i] && !rep_owed_span[rw_clear_idx_i]) begin
            pg_free_b = 1'b1;
            pg_free_b_idx = rw_clear_idx_i;
          end
        end

        default: begin
        end
      endcase
    end

    // The rewrite write-back owns the port in its output cycle
    if (c_rewrite_i) begin
      pg_req = 1'b1;
      pg_we = 1'b1;
      pg_addr = c_rewrite_idx_i;
      pg_wdata = PgWordW'(merge_rewrite(pg_desc_i, c_rewrite_desc_i, c_rewrite_idx_i));
    end
  end

  // Keep the stored copy's pool index, so a rewrite can refer to it
  function automatic prog_desc_t stored_desc(prog_desc_t desc, logic [ProgPoolIdxW-1:0] idx);
    prog_desc_t result;
    result = desc;
    result.pool_idx = idx;
    result.rewrite = 1'b0;
    return result;
  endfunction

  // A rewrite keeps the handles, units and tags of the failed page
  function automatic prog_desc_t merge_rewrite(prog_desc_t stored, prog_desc_t fresh,
                                               logic [ProgPoolIdxW-1:0] idx);
    prog_desc_t result;
    logic unused_fields;
    result = stored;
    result.kind = fresh.kind;
    result.stream = fresh.stream;
    result.addr = fresh.addr;
    result.slot = fresh.slot;
    result.page_seq = fresh.page_seq;
    result.rewrite = 1'b1;
    result.pool_idx = idx;
    unused_fields = ^{fresh.handle, fresh.unit_mask, fresh.tag, fresh.pool_idx, fresh.rewrite};
    return result;
  endfunction

  function automatic logic [SectorW-1:0] sector_of(logic [SectorsPerPage-1:0] mask);
    logic [SectorW-1:0] sector;
    sector = '0;
    for (int sec = SectorsPerPage - 1; sec >= 0; sec--) begin
      if (mask[sec]) begin
        sector = SectorW'(sec);
      end
    end
    return sector;
  endfunction

  // Outputs
  assign rd_head_o = st.rd_head;
  assign pg_head_o = st.pg_head;
  assign fail_count_o = st.fail_count;
  assign state_we_o = state_we;
  assign burst_we_o = burst_we;
  assign burst_wdata_o = burst_wdata;
  assign par_we_o = par_we;
  assign par_wdata_o = par_wdata;
  assign state_wdata_o = state_wdata;
  assign rec_wdata_o = rec_wdata;
  assign park_wait_idx_o = rec_match[0] ? st.rec_idx[0] : st.rec_idx[1];
  assign b_pg_idx_o = b_pg_idx;
  assign set_rd_ne_o = set_rd_ne;
  assign clr_rd_ne_o = clr_rd_ne;
  assign set_pg_ne_o = set_pg_ne;
  assign clr_pg_ne_o = clr_pg_ne;
  assign clr_busy_o = clr_busy_b;
  assign set_failed_o = set_failed_b;
  assign set_excl_o = set_excl_b;
  assign rec_set_o = rec_set;
  assign rec_clr_o = rec_clr;
  assign rd_next_we_o = rd_next_we;
  assign rd_next_addr_o = rd_next_addr;
  assign pg_next_we_o = pg_next_we;
  assign pg_next_addr_o = pg_next_addr;
  assign pg_next_data_o = pg_next_data;
  assign rd_free_o = rd_free_b;
  assign rd_free_idx_o = rd_free_b_idx;
  assign pg_free_o = pg_free_b;
  assign pg_free_idx_o = pg_free_b_idx;
  assign pg_live_set_o = pg_live_set;
  assign pg_live_clr_o = pg_live_clr;
  assign pg_await_set_o = pg_await_set;
  assign rep_set_o = rep_set;
  assign rep_set_fail_o = rep_set_fail;
  assign rep_set_drain_o = rep_set_drain;
  assign rw_push_o = rw_push;
  assign rw_push_addr_o = rw_push_addr;
  assign park_push_o = park_push;
  assign park_wake_o = park_wake;
  assign park_wake_idx_o = park_wake_idx;
  assign rd_desc_re_o = rd_desc_re;
  assign rd_desc_raddr_o = rd_desc_raddr;
  assign pg_req_o = pg_req;
  assign pg_we_o = pg_we;
  assign pg_addr_o = pg_addr;
  assign pg_wdata_o = pg_wdata;
  assign c_valid_o = c_valid_d;
  assign c_info_o = c_info_d;

  // The output stage takes its queue use straight from the operation
  logic unused_use;
  assign unused_use = ^b_i.use_out;

  // Assertions
  `MDN_ASSERT(
      mdn_sched_state_record_found,
      b_valid_i && b_i.op == OP_COMPLETE && st.out_prog && !pg_erase_span[b_pg_idx] |-> rec_found)
  `MDN_ASSERT(
      mdn_sched_state_record_room,
      b_valid_i && (b_i.op == OP_PROGRAM || b_i.op == OP_PARITY || b_i.op == OP_REWRITE) |-> !(&b_rec_valid_i))
  `MDN_ASSERT(mdn_sched_state_dispatch_work, b_valid_i && b_i.op == OP_DISPATCH |-> !b_empty)
  `MDN_ASSERT(mdn_sched_state_parity_record, b_valid_i |-> (b_par_i.waiting & ~b_rec_valid_i) == '0)
  `MDN_ASSERT(mdn_sched_state_parity_slot_free,
              b_valid_i && b_i.op == OP_PARITY |-> !b_par_i.waiting[new_slot])
  `MDN_ASSERT(mdn_sched_state_report_owed,
              b_valid_i && b_i.op == OP_REPORT |-> !rep_owed_span[b_pg_idx] && !pg_live_span[b_pg_idx])
  `MDN_ASSERT(mdn_sched_state_report_kind, rep_set |-> c_valid_d && (c_info_d.kind == OUT_PG_DONE
              || c_info_d.kind == OUT_PG_DRAIN || c_info_d.kind == OUT_ER_DONE
              || c_info_d.kind == OUT_ER_DRAIN) && !pg_free_b)
  `MDN_ASSERT(mdn_sched_state_parity_marked,
              b_valid_i && b_i.op == OP_DISPATCH && choose_prog |-> pg_parity_span[b_pg_idx] == pick_parity)

endmodule
