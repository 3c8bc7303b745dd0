// Allocator unit test

`include "mdn_assert.svh"

module tb;
  import mdn_pkg::*;

  localparam int unsigned Width = GroupWidth;
  localparam int unsigned Rows = PagesPerBlock;
  localparam logic [HandleW-1:0] PadHandle = 20'hFFF00;
  localparam logic [HandleW-1:0] ParityBase = 20'hFFE00;
  localparam logic [HandleW-1:0] SummaryBase = 20'hFFD00;
  localparam int unsigned Stride = 1024;
  localparam int unsigned SlotCount = NumSlots;

  typedef logic [1:0][XorSeqW-1:0] xor_seq_pair_t;

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------

  string                                       test_name;
  int unsigned                                 seed;
  int                                          bp_pct;
  int                                          host_total;
  int                                          gc_total;
  int                                          flush_pct;
  int                                          data_fail_pct;
  int                                          fail_list        [$];
  int                                          parity_fail_list [$];
  int                                          twofail;
  int                                          reset_at;
  int                                          watchdog_limit;
  int                                          measure;
  int                                          reserve_test;
  int                                          credit_test;
  int                                          pad_req_test;
  int                                          close_at;
  int                                          early_close_test;
  int                                          gc_pad_at;
  int                                          cpl_delay_max;
  int                                          gap_pct;
  int                                          lost_pct;
  int                                          final_flush;
  int                                          quiesce_test;
  int                                          xor_lat_max;
  int                                          parity_fail_pct;
  int                                          release_after;
  int                                          release_delay;
  int                                          handoff_test;
  int                                          sum_hold;
  int                                          second_test;
  int                                          gc_gap_cycles;
  int                                          gc_next_at;
  int                                          gc_short_early;
  int                                          map_hold;
  int                                          commit_test;

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------

  logic                                        clk;
  logic                                        rst_n;
  cfg_t                                        cfg;

  logic                                        wr_unit_valid;
  logic                                        wr_unit_ready;
  wr_unit_t                                    wr_unit;
  logic                                        pad_req;
  logic                                        win_retire_valid;
  logic          [    WinIdxW-1:0]             win_retire_idx;
  logic                                        wr_done_valid;
  logic                                        wr_done_ready;
  wr_done_t                                    wr_done;
  logic                                        gc_unit_valid;
  logic                                        gc_unit_ready;
  gc_unit_t                                    gc_unit;
  logic                                        gc_pad_req;
  logic                                        gc_pad_model;
  logic          [ GcUnitSeqW-1:0]             gc_taken;
  int                                          gc_stall_count;
  logic                                        gc_idle;
  logic [GcUnitSeqW-1:0]                       gc_committed;
  logic                                        gc_done_valid;
  logic                                        gc_done_ready;
  gc_page_done_t                               gc_done;
  logic                                        gc_pages_out;
  slot_stripe_t [NumSlots-1:0]                 slot_stripe;
  logic                                        credit_wait;
  logic                                        map_req_valid;
  logic                                        map_req_ready;
  map_req_t                                    map_req;
  logic                                        map_rsp_valid;
  logic                                        map_rsp_ready;
  map_rsp_t                                    map_rsp;
  logic                                        prog_valid;
  logic                                        prog_ready;
  prog_desc_t                                  prog;
  logic                                        prog_cpl_valid;
  logic                                        prog_cpl_ready;
  prog_cpl_t                                   prog_cpl;
  logic                                        fail_clear_valid;
  logic                                        fail_clear_ready;
  page_addr_t                                  fail_clear;
  logic                                        slot_want;
  logic                                        slot_valid;
  logic          [      SlotW-1:0]             slot;
  logic                                        slot_take;
  logic                                        xor_valid;
  logic                                        xor_ready;
  xor_req_t                                    xor_req;
  logic                                        par_desc_valid;
  logic                                        par_desc_ready;
  prog_desc_t                                  par_desc;
  logic                                        slot_free_valid;
  logic                                        slot_free_ready;
  slot_free_t                                  slot_free;
  logic                                        p2l_valid;
  logic                                        p2l_ready;
  p2l_beat_t                                   p2l;
  logic                                        p2l_query_valid;
  logic                                        p2l_query_ready;
  p2l_query_t                                  p2l_query;
  logic                                        p2l_answer_valid;
  logic                                        p2l_answer_ready;
  p2l_answer_t                                 p2l_answer;
  logic                                        sum_req_valid;
  logic                                        sum_req_ready;
  summary_req_t                                sum_req;
  logic                                        sum_done_valid;
  logic                                        sum_done_ready;
  logic                                        rec_req_valid;
  logic                                        rec_req_ready;
  sb_rec_req_t                                 rec_req;
  logic                                        rec_rsp_valid;
  logic                                        rec_rsp_ready;
  sb_rec_rsp_t                                 rec_rsp;
  logic                                        claim_valid;
  logic                                        claim_ready;
  sb_claim_t                                   claim;
  logic                                        claim_rsp_valid;
  logic                                        claim_rsp_ready;
  sb_claim_rsp_t                               claim_rsp;
  logic                                        flag_valid;
  logic                                        flag_ready;
  sb_flag_t                                    flag;
  logic                                        free_cand_valid;
  logic          [     BlockW-1:0]             free_cand;
  logic          [       BlockW:0]             free_count;
  logic          [    NumDies-1:0]             die_excl_mask;
  logic          [    NumDies-1:0]             die_failed_mask;
  logic                                        credit_valid;
  logic          [ValidCountW-1:0]             credit;
  logic                                        close_req_valid;
  logic                                        close_req_ready;
  logic          [       DieW-1:0]             close_req_die;
  logic          [            1:0]             open_valid;
  logic          [            1:0][BlockW-1:0] open_sb;
  logic [1:0] open_failed;
  logic                                        evt_stripe_close;
  logic                                        evt_pad_page;
  logic                                        host_idle;
  logic                                        err_valid;
  logic                                        err_ready;
  err_entry_t                                  err;

  // Parity unit status
  xor_seq_pair_t                               xor_retired;
  logic                                        held_valid;
  logic                                        erased_valid;
  erase_cpl_t                                  erased;

  mdn_alloc u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .wr_unit_valid_i   (wr_unit_valid),
      .wr_unit_ready_o   (wr_unit_ready),
      .wr_unit_i         (wr_unit),
      .pad_req_i         (pad_req),
      .win_retire_valid_o(win_retire_valid),
      .win_retire_idx_o  (win_retire_idx),
      .wr_done_valid_o   (wr_done_valid),
      .wr_done_ready_i   (wr_done_ready),
      .wr_done_o         (wr_done),
      .gc_unit_valid_i   (gc_unit_valid),
      .gc_unit_ready_o   (gc_unit_ready),
      .gc_unit_i         (gc_unit),
      .gc_pad_req_i      (gc_pad_req || gc_pad_model),
      .gc_feed_idle_i    (1'b1),
      .gc_idle_o         (gc_idle),
      .gc_committed_o    (gc_committed),
      .gc_done_valid_o   (gc_done_valid),
      .gc_done_ready_i   (gc_done_ready),
      .gc_done_o         (gc_done),
      .gc_pages_out_o    (gc_pages_out),
      .stripe_pad_req_i  ('0),
      .map_req_valid_o   (map_req_valid),
      .map_req_ready_i   (map_req_ready),
      .map_req_o         (map_req),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_ready_o   (map_rsp_ready),
      .map_rsp_i         (map_rsp),
      .prog_valid_o      (prog_valid),
      .prog_ready_i      (prog_ready),
      .prog_o            (prog),
      .prog_cpl_valid_i  (prog_cpl_valid),
      .prog_cpl_ready_o  (prog_cpl_ready),
      .prog_cpl_i        (prog_cpl),
      .fail_clear_valid_o(fail_clear_valid),
      .fail_clear_ready_i(fail_clear_ready),
      .fail_clear_o      (fail_clear),
      .slot_want_o       (slot_want),
      .slot_valid_i      (slot_valid),
      .slot_i            (slot),
      .slot_take_o       (slot_take),
      .xor_valid_o       (xor_valid),
      .xor_ready_i       (xor_ready),
      .xor_o             (xor_req),
      .xor_retired_i     (xor_retired),
      .par_desc_valid_o  (par_desc_valid),
      .par_desc_ready_i  (par_desc_ready),
      .par_desc_o        (par_desc),
      .slot_free_valid_o (slot_free_valid),
      .slot_free_ready_i (slot_free_ready),
      .slot_free_o       (slot_free),
      .held_valid_i      (held_valid),
      .slot_stripe_o     (slot_stripe),
      .unprot_valid_i    (unprot_valid),
      .unprot_ready_o    (unprot_ready),
      .unprot_slot_i     (unprot_slot),
      .erased_valid_i    (erased_valid),
      .erased_i          (erased),
      .p2l_valid_o       (p2l_valid),
      .p2l_ready_i       (p2l_ready),
      .p2l_o             (p2l),
      .p2l_query_valid_o (p2l_query_valid),
      .p2l_query_ready_i (p2l_query_ready),
      .p2l_query_o       (p2l_query),
      .p2l_answer_valid_i(p2l_answer_valid),
      .p2l_answer_ready_o(p2l_answer_ready),
      .p2l_answer_i      (p2l_answer),
      .sum_req_valid_o   (sum_req_valid),
      .sum_req_ready_i   (sum_req_ready),
      .sum_req_o         (sum_req),
      .sum_done_valid_i  (sum_done_valid),
      .sum_done_ready_o  (sum_done_ready),
      .rec_req_valid_o   (rec_req_valid),
      .rec_req_ready_i   (rec_req_ready),
      .rec_req_o         (rec_req),
      .rec_rsp_valid_i   (rec_rsp_valid),
      .rec_rsp_ready_o   (rec_rsp_ready),
      .rec_rsp_i         (rec_rsp),
      .claim_valid_o     (claim_valid),
      .claim_ready_i     (claim_ready),
      .claim_o           (claim),
      .claim_rsp_valid_i (claim_rsp_valid),
      .claim_rsp_ready_o (claim_rsp_ready),
      .claim_rsp_i       (claim_rsp),
      .flag_valid_o      (flag_valid),
      .flag_ready_i      (flag_ready),
      .flag_o            (flag),
      .free_cand_valid_i (free_cand_valid),
      .free_cand_i       (free_cand),
      .free_count_i      (free_count),
      .die_excl_mask_i   (die_excl_mask),
      .die_failed_mask_i (die_failed_mask),
      .die_room_i        ('1),
      .credit_valid_i    (credit_valid),
      .credit_i          (credit),
      .credit_wait_o     (credit_wait),
      .close_req_valid_i (close_req_valid),
      .close_req_ready_o (close_req_ready),
      .close_req_die_i   (close_req_die),
      .open_valid_o      (open_valid),
      .open_sb_o         (open_sb),
      .open_failed_o     (open_failed),
      .evt_stripe_close_o(evt_stripe_close),
      .evt_pad_page_o    (evt_pad_page),
      .host_idle_o       (host_idle),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err)
  );

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [LbaW-1:0]    lba;
    logic [HandleW-1:0] handle;
    logic [TagW-1:0]    tag;
    logic [WinIdxW-1:0] win;
    logic [EntryW-1:0]  source;
    logic               lost;
    int                 cycle;
    int                 seq;
  } tb_unit_t;

  typedef struct packed {
    prog_desc_t desc;
    int         due;
  } tb_pend_t;

  typedef struct packed {
    map_op_e            op;
    logic [LbaW-1:0]    lba;
    l2p_entry_t         new_entry;
    l2p_entry_t         expect_entry;
    logic [MapCtxW-1:0] ctx;
    logic               retire;
    logic               clear;
    int                 page_id;
    int                 unit_seq;
  } tb_map_t;

  typedef struct packed {
    prog_desc_t desc;
    int         page_id;
    int         units_cycle;
    logic       full;
    logic       data_row;
  } tb_par_t;

  typedef struct packed {
    prog_desc_t desc;
    int         cycle;
  } tb_rx_par_t;

  int cycle;
  int errors;

  // Stimulus
  wr_unit_t host_todo[$];
  gc_unit_t gc_todo[$];
  tb_unit_t host_acc[$];
  tb_unit_t gc_acc[$];
  int host_sent;
  int gc_sent;
  int host_units_acc;
  int host_units_done;
  int flush_sent;
  int flush_done;
  int flush_queued;
  int flush_units_before[$];
  logic [TagW-1:0] flush_tags[$];
  int unit_cycle[int];

  // Superblock model
  sb_state_e sb_state[NumBlocks];
  sb_record_t records[NumBlocks];
  logic [MaxDies-1:0] exp_retired[NumBlocks];
  bit opening[NumBlocks];
  int rotation_exp;
  int tmpl_len[NumBlocks];
  int tmpl_die[int];
  bit tmpl_first[int];
  bit tmpl_last[int];
  int tmpl_par[int];
  int sb_out[int];
  int sb_rw[int];
  bit sb_sum_placed[int];
  int sb_sum_row[int];
  int sb_data_pages[int];

  // Stream position
  int cur_sb[2];
  int row[2];
  int kpos[2];
  int pseq[2];
  bit in_sum[2];
  int sum_row[2];
  int nsum[2];
  int sumj[2];
  int sum_reqs[2];
  int data_pages[2];
  int stripe_slot[2];
  bit boundary[2];
  // Stripe sealed by a stripe pad, and the page that sealed it
  bit sealed[2];
  int seal_page[2];
  int seals = 0;

  // Expected and received streams
  xor_req_t exp_xor[$];
  int exp_xor_page[$];
  bit exp_xor_data_row[$];
  xor_req_t rx_xor[$];
  int rx_xor_seq[$];
  p2l_beat_t exp_p2l[$];
  p2l_beat_t rx_p2l[$];
  tb_par_t exp_par[$];
  tb_rx_par_t rx_par[$];
  tb_map_t exp_map[$];
  wr_done_t exp_wd[$];
  int exp_wd_page[$];

  // GC pages whose handles go back to the GC pool, in completion order
  gc_page_done_t exp_gd[$];
  int exp_gd_page[$];
  int early_gc_count;
  int gc_pages_reported;
  slot_free_t exp_sf[$];
  // Slot releases owed after a parity report, and the pages of each slot's stripe still out
  bit sf_owed[NumSlots];
  bit sf_owed_hold[NumSlots];
  int slot_pages[NumSlots];
  bit hold_sent;
  bit hold_pend_now;
  sb_flag_t exp_flag[$];
  page_addr_t exp_clear[$];
  int map_left[int];
  prog_desc_t failed[int];
  logic [SectorsPerPage-1:0][LbaW-1:0] staging[int];
  logic [SectorsPerPage-1:0][LbaW-1:0] page_lba[int];
  int page_count;
  int data_count;
  int parity_count;
  // Held slot of the parity model, released later as a stripe repair would
  int held_idx;
  int release_at;
  int release_count;
  int parity_acc;
  int hold_count;
  int unprot_count;

  // Unprotected slots, their record flag answers and held slots freed by an erase
  bit exp_unprot[NumSlots];
  int unprot_sb[NumSlots];
  rec_stripe_t unprot_stripe[NumSlots];
  int hold_sb[NumSlots];
  bit rec_unprot_answered[int];
  // Stripes of each superblock that a record read answer has listed, keyed by row and group
  bit rec_listed[int][int];
  int unprot_marked;
  int unprot_released;
  int given_up_fails;
  bit given_up_picked;
  bit erase_test;
  int erase_at = -1;
  int held_sb;
  int held_erased;

  // Stripes the parity unit reports unprotected before their parity programs
  logic unprot_valid;
  logic unprot_ready;
  logic [SlotW-1:0] unprot_slot;
  int unsigned unprot_pct;
  int unsigned notices_sent;
  prog_desc_t notice_desc[$];
  bit exp_rec_unprot[int];

  // Stripes marked unprotected since each superblock's open, and those not yet listed
  rec_stripe_t list_marked[int][$];
  rec_stripe_t list_owed[int][$];

  function automatic rec_stripe_t stripe_of(page_addr_t where);
    rec_stripe_t stripe;
    stripe.row = where.page;
    stripe.group = RecGroupW'(where.die / GroupWidth);
    return stripe;
  endfunction

  function automatic void mark_stripe(int sb, page_addr_t where);
    list_marked[sb].push_back(stripe_of(where));
    list_owed[sb].push_back(stripe_of(where));
  endfunction

  // Note the stripes a record read answer lists. A count past the list stands for every stripe.
  function automatic void note_listed(sb_rec_rsp_t rsp);
    int unsigned listed;
    int sb;
    sb = int'(rsp.sb);
    listed = (rsp.record.unprot_count < UnprotListMax) ? rsp.record.unprot_count : UnprotListMax;
    for (int unsigned i = 0; i < listed; i++) begin
      rec_listed[sb][int'(rsp.record.unprot_list[i])] = 1;
    end
    if (rsp.record.unprot_count > UnprotListMax) rec_listed[sb][-1] = 1;
  endfunction

  function automatic bit stripe_listed(int sb, rec_stripe_t stripe);
    if (!rec_listed.exists(sb)) return 0;
    return rec_listed[sb].exists(int'(stripe)) || rec_listed[sb].exists(-1);
  endfunction

  // Each listed stripe was marked, and a write lists the stripes owed
  function automatic void check_list(int sb, sb_record_t record);
    int unsigned listed;
    listed = (record.unprot_count < UnprotListMax) ? record.unprot_count : UnprotListMax;
    for (int unsigned i = 0; i < listed; i++) begin
      int found[$];
      found = list_marked[sb].find_index() with (item == record.unprot_list[i]);
      if (found.size() == 0) begin
        fail($sformatf("record of superblock %0d lists row %0d group %0d, never marked", sb,
                       record.unprot_list[i].row, record.unprot_list[i].group));
      end
      found = list_owed[sb].find_index() with (item == record.unprot_list[i]);
      foreach (found[k]) list_owed[sb].delete(found[k]);
    end
    if (record.unprot_count < records[sb].unprot_count) begin
      fail($sformatf("unprotected count of superblock %0d falls from %0d to %0d", sb,
                     records[sb].unprot_count, record.unprot_count));
    end
  endfunction
  int twofail_die;
  int twofail_left;
  // Host parity programs of data rows, which a flush must wait for. Summary-row stripes may
  // start behind a flush after an early close.
  int host_parity_out;
  bit par_data_row[int];
  int max_latency;
  int latency_samples;

  // Parity model: XOR requests finish out of order, and the retired pointer names the oldest
  // one not finished. Sequence numbers here count from reset without wrapping.
  int xor_sent[2];
  int xor_ptr[2];
  int xor_due[2][$];
  logic [1:0] xor_room;
  logic xor_ready_rand;
  int xor_seq_of[int];
  int host_row_xor_end;
  int xor_full_cycles;
  int early_cpl_count;

  // Scheduler, parity and metadata models
  tb_pend_t pend[$];
  int next_pool;
  // Program pool entries in use. A failed data page keeps its entry until its rewrite
  // completes, so a new page never takes the index that a pending rewrite names.
  bit pool_busy[ProgPoolDepth];
  logic pool_room;
  logic prog_ready_rand;
  bit slot_busy[SlotCount];
  int rsp_delay_q[$];
  int ans_due;
  bit ans_pending;
  logic [SectorsPerPage-1:0][LbaW-1:0] ans_lba;
  logic ans_error;
  int sum_due;
  bit sum_pending;
  int rec_due;
  bit rec_pending;
  sb_rec_rsp_t rec_rsp_hold;
  int claim_due;
  bit claim_pending;
  sb_claim_rsp_t claim_rsp_hold;
  // Map responses owed, each with the GC unit it answers (-1 for none). With map_hold they are
  // held for up to that many cycles and answered out of order.
  map_rsp_t rsp_q[$];
  int rsp_due[$];
  int rsp_unit[$];
  int rsp_unit_out;
  // GC units by acceptance number since reset: updates still unanswered (or a rewrite still
  // owed), whether the unit was placed, and the commit count seen so far, not wrapped
  int gc_acc_count;
  int unit_owed[int];
  bit unit_placed[int];
  int page_seqs[int][SectorsPerPage];
  int commit_seen;
  int commit_checked;
  int commit_waits;
  int err_count;
  err_entry_t exp_err[$];

  // P2L answers with an error and the rewrites left unmapped for them
  int p2l_err_every;
  int p2l_queries;
  bit lost_query[longint];
  bit [31:0] exp_lost[$];
  bit exp_held[int];
  page_addr_t exp_clear_unmapped[$];
  int lost_rewrites;
  int held_closes;
  int mapped_rewrites;
  int pad_events;
  int first_desc_cycle;
  int last_desc_cycle;
  int pad_pages;
  int last_page_of[int];
  int recycle_at[int];
  bit sb_fresh[int];
  int close_count;
  // Early closes by close request: cycle of the request per superblock, and the member masks
  // the model computed at open
  int closed_at[int];
  logic [MaxDies-1:0] sb_member[int];
  int early_hits;
  int last_close_cycle;
  int units_after_close;
  summary_req_t rx_sum[$];
  bit rx_sum_done[$];
  int data_cpl_count;
  int parity_cpl_count;
  // Superblock handoff: the superblock a stream placed into next, the cycle of each
  // superblock's first page and of the first completion in its summary row, and one data page
  // held back and failed after its superblock was handed off
  int next_sb[int];
  int first_page_at[int];
  int sum_cpl_at[int];
  bit late_armed;
  bit late_released;
  bit late_failed;
  page_addr_t late_addr;
  // Held-slot windows: a data page of the first failing stripe is held back so that its hold
  // stays owed while a second parity program fails, and a third fails once the hold is shown
  int second_step;
  page_addr_t second_page;
  logic [SlotW-1:0] second_slot;
  int owed_hits;
  int shown_hits;
  // Two stripes of one superblock reported unprotected. The first one's read back is held until
  // the second report has been taken, and the superblock's record reads answer late, so the
  // second slot owes nothing but its own record for a while.
  bit pair_test;
  int pair_count;
  int pair_sb;
  int pair_slot[2];
  int pair_taken_at;
  bit pair_held;
  bit pair_hold;
  int pair_hold_at;
  bit pair_window;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Pick the first host stripe and the next one of its superblock for an unprotected report
  function automatic bit pair_pick(prog_desc_t d);
    if (!pair_test || pair_count == 2 || d.stream != STREAM_HOST) return 0;
    if (pair_count == 1 && int'(d.addr.block) != pair_sb) return 0;
    pair_sb = int'(d.addr.block);
    pair_slot[pair_count] = int'(d.slot);
    pair_count++;
    $display("[%0d] stripe row %0d of superblock %0d in slot %0d to be reported unprotected",
             cycle, d.addr.page, pair_sb, d.slot);
    return 1;
  endfunction

  // Take the next free program pool entry in turn, or -1 when every entry is in use
  function automatic int take_pool_entry();
    for (int i = 0; i < ProgPoolDepth; i++) begin
      int entry;
      entry = (next_pool + i) % ProgPoolDepth;
      if (!pool_busy[entry]) begin
        pool_busy[entry] = 1;
        next_pool = (entry + 1) % ProgPoolDepth;
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic bit pool_has_room();
    foreach (pool_busy[i]) begin
      if (!pool_busy[i]) return 1;
    end
    return 0;
  endfunction

  function automatic void fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endfunction

  // Oldest expected parity descriptor of a stream, or -1. The streams' descriptors may leave
  // in either order.
  function automatic int par_front(stream_e stream);
    foreach (exp_par[i]) begin
      if (exp_par[i].desc.stream == stream) return i;
    end
    return -1;
  endfunction

  // Whether a stream's next parity descriptor closes a data row (true when none is expected)
  function automatic bit par_front_data_row(stream_e stream);
    int at;
    at = par_front(stream);
    return (at < 0) || exp_par[at].data_row;
  endfunction

  // Build the data positions of one row from the member mask and rotation
  function automatic void build_template(int sb, logic [MaxDies-1:0] member, int rot);
    int len;
    len = 0;
    for (int g = 0; g < NumGroups; g++) begin
      int base;
      int size;
      int members[$];
      int par;
      base = g * Width;
      size = (base + Width <= NumDies) ? Width : NumDies - base;
      members = {};
      for (int o = 0; o < size; o++) begin
        if (member[base+o]) members.push_back(o);
      end
      if (members.size() < 2) continue;
      par = -1;
      foreach (members[i]) begin
        if (par < 0 && members[i] >= rot) par = members[i];
      end
      if (par < 0) par = members[0];
      begin
        int k;
        int dcount;
        k = 0;
        dcount = members.size() - 1;
        foreach (members[i]) begin
          if (members[i] == par) continue;
          tmpl_die[sb*Stride+len]   = base + members[i];
          tmpl_first[sb*Stride+len] = (k == 0);
          tmpl_last[sb*Stride+len]  = (k == dcount - 1);
          tmpl_par[sb*Stride+len]   = base + par;
          len++;
          k++;
        end
      end
    end
    tmpl_len[sb] = len;
  endfunction

  function automatic l2p_entry_t entry_of(page_addr_t a, int s);
    l2p_entry_t e;
    e.die = a.die;
    e.block = a.block;
    e.page = a.page;
    e.sector = SectorW'(s);
    return e;
  endfunction

  function automatic int popcount4(logic [SectorsPerPage-1:0] m);
    int n;
    n = 0;
    for (int s = 0; s < SectorsPerPage; s++) n += m[s];
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Descriptor check against the reference walk
  // ---------------------------------------------------------------------------

  function automatic void check_desc(prog_desc_t d);
    int s;
    int sb;
    int idx;
    int page_id;
    bit pad_x[SectorsPerPage];
    logic [SectorsPerPage-1:0][LbaW-1:0] lbas;
    tb_unit_t page_units[SectorsPerPage];
    int nunits;
    s = int'(d.stream);
    sb = int'(d.addr.block);
    page_id = page_count++;
    if (d.kind == PK_DATA && d.stream == STREAM_GC && !d.rewrite && d.unit_mask != '1 &&
        (gc_todo.size() > 0 || gc_unit_valid)) begin
      gc_short_early++;
    end
    last_page_of[{d.addr.die, d.addr.block, d.addr.page}] = page_id;

    if (d.kind == PK_PARITY) begin
      fail("parity kind on the data descriptor port");
      return;
    end
    if (tmpl_len[sb] == 0) begin
      fail($sformatf("descriptor for superblock %0d with no reference walk", sb));
      return;
    end

    // Start of a new superblock for this stream
    if (sb != cur_sb[s] || sb_fresh[sb]) begin
      if (cur_sb[s] >= 0 && cur_sb[s] != sb) next_sb[cur_sb[s]] = sb;
      first_page_at[sb] = cycle;
      sb_fresh[sb] = 0;
      cur_sb[s] = sb;
      row[s] = 0;
      kpos[s] = 0;
      pseq[s] = 0;
      in_sum[s] = 0;
      sum_reqs[s] = 0;
      boundary[s] = 1;
      if (sealed[s]) fail($sformatf("stream %0d left a sealed stripe before its end", s));
      sealed[s] = 0;
      sb_sum_placed[sb] = 0;
    end

    // Summary row entry at a stripe boundary
    if (!in_sum[s] && boundary[s] && (d.kind != PK_DATA || row[s] == Rows - 1)) begin
      if (kpos[s] != 0 && !d.rewrite) begin
        row[s]++;
        kpos[s] = 0;
      end
      in_sum[s] = 1;
      sum_row[s] = row[s];
      data_pages[s] = pseq[s];
      nsum[s] = (pseq[s] + 1023) / 1024;
      sumj[s] = 0;
      sb_sum_row[sb] = row[s];
      sb_data_pages[sb] = pseq[s];
      if (d.kind == PK_DATA) begin
        fail($sformatf("stream %0d placed data in the summary row %0d", s, row[s]));
      end
    end

    idx = sb * Stride + kpos[s];
    if (int'(d.addr.die) != tmpl_die[idx] || int'(d.addr.page) != row[s]) begin
      fail($sformatf(
           "stream %0d page at die %0d row %0d, expected die %0d row %0d",
           s,
           d.addr.die,
           d.addr.page,
           tmpl_die[idx],
           row[s]
           ));
    end
    if (tmpl_first[idx]) begin
      stripe_slot[s] = int'(d.slot);
      if (!slot_busy[d.slot]) fail($sformatf("stripe opened on slot %0d not taken", d.slot));
    end else if (int'(d.slot) != stripe_slot[s]) begin
      fail($sformatf("slot %0d inside a stripe of slot %0d", d.slot, stripe_slot[s]));
    end

    for (int q = 0; q < SectorsPerPage; q++) pad_x[q] = 0;
    nunits = 0;

    if (in_sum[s]) begin
      if (sumj[s] < nsum[s]) begin
        if (d.kind != PK_SUMMARY || int'(d.page_seq) != sumj[s]) begin
          fail($sformatf(
               "expected summary page %0d, got kind %0d seq %0d", sumj[s], d.kind, d.page_seq));
        end
        for (int q = 0; q < SectorsPerPage; q++) begin
          if (d.handle[q] != SummaryBase + HandleW'(s * 8 + (sumj[s] % 2) * 4 + q)) begin
            fail("summary handle");
          end
        end
        begin
          int r;
          r = -1;
          foreach (rx_sum[i]) if (r < 0 && rx_sum[i].stream == d.stream) r = i;
          if (r < 0) begin
            fail("summary page placed with no summary copy");
          end else begin
            if (int'(rx_sum[r].sb) != sb || int'(rx_sum[r].data_pages) != data_pages[s] ||
                int'(rx_sum[r].summary_page) != sumj[s] ||
                rx_sum[r].handle_base != SummaryBase + HandleW'(s * 8 + (sumj[s] % 2) * 4)) begin
              fail($sformatf(
                   "summary request %p, expected page %0d of %0d data pages",
                   rx_sum[r],
                   sumj[s],
                   data_pages[s]
                   ));
            end
            if (!rx_sum_done[r]) fail("summary page placed before its copy finished");
            rx_sum.delete(r);
            rx_sum_done.delete(r);
          end
        end
      end else begin
        if (d.kind != PK_PAD) fail("expected a pad page in the summary row");
        for (int q = 0; q < SectorsPerPage; q++) pad_x[q] = 1;
      end
      sumj[s]++;
    end else begin
      if (int'(d.page_seq) != pseq[s]) begin
        fail($sformatf("page_seq %0d, expected %0d", d.page_seq, pseq[s]));
      end
      if (d.kind == PK_PAD) begin
        if (tmpl_first[idx]) fail("pad page opened a stripe");
        if (d.unit_mask != '0) fail("pad page with units");
        for (int q = 0; q < SectorsPerPage; q++) begin
          pad_x[q] = 1;
          lbas[q]  = '1;
          if (d.handle[q] != PadHandle) fail("pad page handle");
        end
        exp_p2l.push_back('{stream: d.stream, sb: d.addr.block, page_seq: d.page_seq, lba: lbas
                          });
      end else if (d.kind == PK_DATA && d.rewrite) begin
        prog_desc_t f;
        bit unmapped;
        longint query_key;
        if (!failed.exists(int'(d.pool_idx))) begin
          fail($sformatf("rewrite of pool entry %0d that did not fail", d.pool_idx));
          return;
        end
        f = failed[int'(d.pool_idx)];
        failed.delete(int'(d.pool_idx));
        if (f.handle != d.handle || f.tag != d.tag || f.unit_mask != d.unit_mask ||
            f.stream != d.stream) begin
          fail("rewrite does not carry the failed page's units");
        end
        // A rewrite must carry the LBAs the failed page was written with
        lbas = page_lba[{f.addr.die, f.addr.block, f.addr.page}];
        // Without its LBAs (an answer with error, or a unit staged as all ones) a rewrite maps
        // nothing, stages all ones, clears the failure and logs the failed page as lost
        query_key = longint'(f.stream) * (1 << 22) + longint'(f.page_seq);
        unmapped = lost_query.exists(query_key);
        if (unmapped) begin
          // The failed page keeps its units, so its superblock must close held
          lost_query.delete(query_key);
          exp_held[int'(f.addr.block)] = 1;
        end
        for (int q = 0; q < SectorsPerPage; q++) begin
          if (d.unit_mask[q] && lbas[q] == '1) unmapped = 1'b1;
        end
        if (unmapped) begin
          for (int q = 0; q < SectorsPerPage; q++) lbas[q] = '1;
          exp_clear_unmapped.push_back(f.addr);
          exp_lost.push_back(32'(f.addr));
          lost_rewrites++;
        end else begin
          mapped_rewrites++;
        end
        page_lba[{d.addr.die, d.addr.block, d.addr.page}] = lbas;
        // A GC rewrite carries the units of the failed page, which owe its map updates now
        if (f.stream == STREAM_GC) begin
          page_seqs[{d.addr.die, d.addr.block, d.addr.page}] =
              page_seqs[{f.addr.die, f.addr.block, f.addr.page}];
        end
        for (int q = 0; q < SectorsPerPage; q++) begin
          int useq;
          useq = -1;
          if (f.stream == STREAM_GC && d.unit_mask[q]) begin
            useq = page_seqs[{f.addr.die, f.addr.block, f.addr.page}][q];
            unit_owed[useq]--;
          end
          pad_x[q] = !d.unit_mask[q];
          if (d.unit_mask[q] && !unmapped) begin
            exp_map.push_back('{op: MAP_COND_UPDATE, lba: lbas[q],
                              new_entry: entry_of(d.addr, q), expect_entry: entry_of(f.addr, q),
                              ctx: '0, retire: 0, clear: (d.unit_mask >> (q + 1)) == '0,
                              page_id: page_id, unit_seq: useq});
            if (useq >= 0) unit_owed[useq]++;
          end
        end
        map_left[page_id] = unmapped ? 0 : popcount4(d.unit_mask);
        exp_p2l.push_back('{stream: d.stream, sb: d.addr.block, page_seq: d.page_seq, lba: lbas
                          });
      end else if (d.kind == PK_DATA) begin
        nunits = popcount4(d.unit_mask);
        if (d.unit_mask != SectorsPerPage'((1 << nunits) - 1) || nunits == 0) begin
          fail($sformatf("unit mask %b not filled from sector 0", d.unit_mask));
        end
        for (int q = 0; q < SectorsPerPage; q++) begin
          pad_x[q] = !d.unit_mask[q];
          lbas[q]  = '1;
          if (d.unit_mask[q]) begin
            if (s == 0) begin
              if (host_acc.size() == 0) begin
                fail("host page with no unit accepted");
                return;
              end
              page_units[q] = host_acc.pop_front();
            end else begin
              if (gc_acc.size() == 0) begin
                fail("GC page with no unit accepted");
                return;
              end
              page_units[q] = gc_acc.pop_front();
            end
            // A unit accepted after the early close of this superblock belongs to a new one
            if (closed_at.exists(sb) && page_units[q].cycle > closed_at[sb] + 1) begin
              fail($sformatf(
                   "stream %0d unit accepted at %0d placed into superblock %0d, closed at %0d",
                   s,
                   page_units[q].cycle,
                   sb,
                   closed_at[sb]
                   ));
            end
            if (d.handle[q] != page_units[q].handle || d.tag[q] != page_units[q].tag) begin
              fail($sformatf(
                   "stream %0d sector %0d handle %h tag %h, expected %h %h",
                   s,
                   q,
                   d.handle[q],
                   d.tag[q],
                   page_units[q].handle,
                   page_units[q].tag
                   ));
            end
            lbas[q] = page_units[q].lost ? '1 : page_units[q].lba;
            if (s == 0) begin
              exp_map.push_back('{op: MAP_UPDATE, lba: page_units[q].lba,
                                new_entry: entry_of(d.addr, q), expect_entry: '0,
                                ctx: MapCtxW'(page_units[q].win), retire: 1, clear: 0,
                                page_id: page_id, unit_seq: -1});
            end else begin
              exp_map.push_back(
                  '{op: MAP_COND_UPDATE, lba: page_units[q].lba,
                  new_entry: page_units[q].lost ? l2p_entry_t'(L2pLost) : entry_of(d.addr, q),
                  expect_entry: page_units[q].source, ctx: '0, retire: 0, clear: 0,
                  page_id: page_id, unit_seq: page_units[q].seq});
              page_seqs[{d.addr.die, d.addr.block, d.addr.page}][q] = page_units[q].seq;
              unit_owed[page_units[q].seq]++;
              unit_placed[page_units[q].seq] = 1;
            end
          end else if (d.handle[q] != PadHandle || d.tag[q] != '0) begin
            fail("pad unit handle or tag");
          end
        end
        map_left[page_id] = nunits;
        page_lba[{d.addr.die, d.addr.block, d.addr.page}] = lbas;
        if (nunits != SectorsPerPage) pad_pages++;
        exp_p2l.push_back('{stream: d.stream, sb: d.addr.block, page_seq: d.page_seq, lba: lbas
                          });
      end else begin
        fail($sformatf("kind %0d outside the summary row", d.kind));
      end
      pseq[s]++;
    end

    // XOR requests of the page. The pad pages after a seal send none.
    if (sealed[s]) begin
      if (d.kind != PK_PAD || in_sum[s]) begin
        fail($sformatf("stream %0d placed kind %0d in a sealed stripe", s, d.kind));
      end
    end else for (int q = 0; q < SectorsPerPage; q++) begin
      xor_req_t x;
      x.handle = d.handle[q];
      x.slot = d.slot;
      x.sector = SectorW'(q);
      x.first = tmpl_first[idx];
      x.final_member = tmpl_last[idx];
      x.pad = pad_x[q];
      x.stream = d.stream;
      x.seq = '0;
      exp_xor.push_back(x);
      exp_xor_page.push_back(page_id);
      exp_xor_data_row.push_back(!in_sum[s]);
    end

    // Parity descriptor after the stripe's last data page
    if (tmpl_last[idx]) begin
      prog_desc_t pd;
      int ucyc;
      pd = '0;
      pd.kind = PK_PARITY;
      pd.stream = d.stream;
      pd.addr.die = DieW'(tmpl_par[idx]);
      pd.addr.block = d.addr.block;
      pd.addr.page = d.addr.page;
      pd.slot = d.slot;
      ucyc = 0;
      for (int q = 0; q < nunits; q++) if (page_units[q].cycle > ucyc) ucyc = page_units[q].cycle;
      exp_par.push_back('{desc: pd, page_id: page_id, units_cycle: ucyc,
                        full: (nunits == SectorsPerPage && !d.rewrite), data_row: !in_sum[s]});
    end

    boundary[s] = tmpl_last[idx];
    if (tmpl_last[idx]) sealed[s] = 0;
    kpos[s]++;
    if (kpos[s] == tmpl_len[sb]) begin
      kpos[s] = 0;
      if (in_sum[s]) sb_sum_placed[sb] = 1;
      row[s]++;
    end
    if (!sb_out.exists(sb)) sb_out[sb] = 0;
    sb_out[sb]++;
    if (d.kind == PK_DATA) data_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and configuration
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic clear_model();
    host_acc = {};
    gc_acc = {};
    exp_xor = {};
    exp_xor_page = {};
    exp_xor_data_row = {};
    rx_xor = {};
    rx_xor_seq = {};
    for (int i = 0; i < 2; i++) begin
      xor_sent[i] = 0;
      xor_ptr[i]  = 0;
      xor_due[i]  = {};
      xor_room[i] <= 1'b1;
    end
    host_row_xor_end = 0;
    exp_p2l = {};
    rx_p2l = {};
    exp_par = {};
    rx_par = {};
    exp_map = {};
    exp_wd = {};
    exp_wd_page = {};
    exp_gd = {};
    exp_gd_page = {};
    exp_sf = {};
    foreach (sf_owed[i]) begin
      sf_owed[i] = 0;
      sf_owed_hold[i] = 0;
      exp_unprot[i] = 0;
      slot_pages[i] = 0;
    end
    hold_sent = 0;
    exp_flag = {};
    exp_clear = {};
    map_left.delete();
    failed.delete();
    foreach (pool_busy[i]) pool_busy[i] = 0;
    pool_room <= 1'b1;
    pend = {};
    flush_units_before = {};
    flush_tags = {};
    rx_sum = {};
    rx_sum_done = {};
    for (int i = 0; i < SlotCount; i++) slot_busy[i] = 0;
    for (int i = 0; i < NumBlocks; i++) opening[i] = 0;
    for (int i = 0; i < 2; i++) begin
      cur_sb[i] = -1;
      in_sum[i] = 0;
      sealed[i] = 0;
      seal_page[i] = -1;
    end
    sb_out.delete();
    sb_rw.delete();
    closed_at.delete();
    ans_pending = 0;
    sum_pending = 0;
    rec_pending = 0;
    claim_pending = 0;
    release_at = -1;
    release_count = -1;
    host_parity_out = 0;
    host_units_acc = 0;
    host_units_done = 0;
    flush_sent = 0;
    flush_done = 0;
    rsp_q = {};
    rsp_due = {};
    rsp_unit = {};
    rsp_unit_out = -1;
    gc_acc_count = 0;
    unit_owed.delete();
    unit_placed.delete();
    page_seqs.delete();
    commit_seen = 0;
    exp_err = {};
    pad_events = 0;
    pad_pages = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Front and GC drivers
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      // Keep a unit presented through reset, so the first cycle after it is tried
      wr_unit_valid <= host_todo.size() > 0;
      if (host_todo.size() > 0) wr_unit <= host_todo[0];
      gc_unit_valid <= gc_todo.size() > 0;
      if (gc_todo.size() > 0) gc_unit <= gc_todo[0];
    end else begin
      // Host units and flush markers
      if (wr_unit_valid && wr_unit_ready) begin
        if (wr_unit.kind == WU_FLUSH) begin
          flush_units_before.push_back(host_units_acc);
          flush_tags.push_back(wr_unit.tag);
          flush_sent++;
        end else begin
          host_acc.push_back('{lba: wr_unit.lba, handle: wr_unit.handle, tag: wr_unit.tag,
                             win: wr_unit.win, source: '0, lost: 0, cycle: cycle, seq: -1});
          host_units_acc++;
          if (last_close_cycle >= 0 && cycle > last_close_cycle + 1) units_after_close++;
        end
        void'(host_todo.pop_front());
        wr_unit_valid <= 1'b0;
        if (host_todo.size() > 0 && !chance(gap_pct)) begin
          wr_unit_valid <= 1'b1;
          wr_unit <= host_todo[0];
        end
      end else if (!wr_unit_valid && host_todo.size() > 0 && !chance(gap_pct)) begin
        wr_unit_valid <= 1'b1;
        wr_unit <= host_todo[0];
      end

      // Relocated units
      if (gc_unit_valid && gc_unit_ready) begin
        gc_acc.push_back('{lba: gc_unit.lba, handle: gc_unit.handle, tag: '0, win: '0,
                         source: gc_unit.source, lost: gc_unit.lost, cycle: cycle,
                         seq: gc_acc_count});
        gc_acc_count++;
        if (last_close_cycle >= 0 && cycle > last_close_cycle + 1) units_after_close++;
        void'(gc_todo.pop_front());
        gc_unit_valid <= 1'b0;
        gc_next_at = cycle + gc_gap_cycles;
        if (gc_todo.size() > 0 && !chance(gap_pct) && gc_gap_cycles == 0) begin
          gc_unit_valid <= 1'b1;
          gc_unit <= gc_todo[0];
        end
      end else if (!gc_unit_valid && gc_todo.size() > 0 && !chance(gap_pct) &&
                   cycle >= gc_next_at) begin
        gc_unit_valid <= 1'b1;
        gc_unit <= gc_todo[0];
      end
    end
  end

  // Ask for a GC pad as the relocation engine does: units wait for their commit, no more are
  // coming and no GC page is owed, for 32 cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      gc_taken <= '0;
      gc_stall_count <= 0;
      gc_pad_model <= 1'b0;
    end else begin
      if (gc_unit_valid && gc_unit_ready) gc_taken <= gc_taken + 1'b1;
      if (gc_todo.size() == 0 && !gc_unit_valid && gc_taken != gc_committed && !gc_pages_out) begin
        if (gc_stall_count < 32) gc_stall_count <= gc_stall_count + 1;
        else gc_pad_model <= 1'b1;
      end else begin
        gc_stall_count <= 0;
        gc_pad_model <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checkers and models of the neighbours
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      prog_cpl_valid <= 1'b0;
      map_rsp_valid <= 1'b0;
      p2l_answer_valid <= 1'b0;
      sum_done_valid <= 1'b0;
      rec_rsp_valid <= 1'b0;
      claim_rsp_valid <= 1'b0;
      slot_valid <= 1'b0;
      credit_valid <= 1'b0;
      xor_retired <= '0;
      held_valid <= 1'b0;
      unprot_valid <= 1'b0;
      erased_valid <= 1'b0;
      erase_at = -1;
      unprot_slot <= '0;
      if (wr_unit_ready || gc_unit_ready || prog_cpl_ready || close_req_ready) begin
        fail("ready asserted during reset");
      end
    end else begin
      // Close requests close each placing superblock that has the die as a member
      if (close_req_valid && close_req_ready) begin
        last_close_cycle = cycle;
        for (int st = 0; st < 2; st++) begin
          int sb;
          sb = int'(open_sb[st]);
          if (open_valid[st] && sb_member.exists(sb) && sb_member[sb][close_req_die]) begin
            if (sb_state[sb] != SB_OPEN) fail($sformatf("placing superblock %0d not open", sb));
            $display("[%0d] close request for die %0d closes superblock %0d of stream %0d", cycle,
                     close_req_die, sb, st);
            if (!closed_at.exists(sb)) closed_at[sb] = cycle;
            early_hits++;
          end
        end
      end

      // Descriptors
      if (prog_valid && prog_ready) begin
        check_desc(prog);
        if (prog.kind != PK_PARITY) slot_pages[prog.slot]++;
        if (page_count == 1) first_desc_cycle = cycle;
        last_desc_cycle = cycle;
        pend.push_back('{desc: prog, due: cycle + 1 + $urandom_range(cpl_delay_max)});
        if (!prog.rewrite) begin
          int entry;
          entry = take_pool_entry();
          if (entry < 0) fail("program pool of the scheduler model is full");
          pend[$].desc.pool_idx = ProgPoolIdxW'(entry);
        end
        // Hold the summary row's programs, and hold the first data page until released
        if (sum_hold > 0 && in_sum[int'(prog.stream)]) pend[$].due = cycle + sum_hold;
        if (handoff_test && !late_armed && prog.kind == PK_DATA && !prog.rewrite) begin
          late_armed  = 1;
          late_addr   = prog.addr;
          pend[$].due = watchdog_limit;
        end
        if (second_test && second_step == 0 && prog.kind == PK_DATA && !prog.rewrite &&
            prog.stream == STREAM_HOST) begin
          second_page = prog.addr;
          second_slot = prog.slot;
          pend[$].due = watchdog_limit;
          second_step = 1;
          $display("[%0d] data page %p of slot %0d held back", cycle, prog.addr, prog.slot);
        end
      end

      // XOR requests, numbered per stream, finish after a random time
      if (xor_valid && xor_ready) begin
        int st;
        st = int'(xor_req.stream);
        rx_xor.push_back(xor_req);
        rx_xor_seq.push_back(xor_sent[st]);
        if (xor_req.seq != XorSeqW'(xor_sent[st])) begin
          fail($sformatf(
               "stream %0d XOR seq %0d, expected %0d", st, xor_req.seq, XorSeqW'(xor_sent[st])));
        end
        xor_due[st].push_back(cycle + $urandom_range(xor_lat_max));
        xor_sent[st]++;
      end
      // The streams' requests interleave at the port, so match each against its own stream
      while (rx_xor.size() > 0) begin
        xor_req_t e;
        xor_req_t r;
        int page_id;
        int seq_full;
        bit data_row;
        int at;
        at = -1;
        foreach (exp_xor[i]) begin
          if (at < 0 && exp_xor[i].stream == rx_xor[0].stream) at = i;
        end
        if (at < 0) break;
        e = exp_xor[at];
        page_id = exp_xor_page[at];
        data_row = exp_xor_data_row[at];
        exp_xor.delete(at);
        exp_xor_page.delete(at);
        exp_xor_data_row.delete(at);
        r = rx_xor.pop_front();
        seq_full = rx_xor_seq.pop_front();
        e.seq = r.seq;
        // A stripe pad may seal its stripe at this page: all four requests are final, and the
        // stripe's later pages must be pad pages
        if (data_row && !e.final_member && r.final_member &&
            ((r.sector == '0 && !sealed[int'(r.stream)]) ||
             (sealed[int'(r.stream)] && seal_page[int'(r.stream)] == page_id))) begin
          e.final_member = 1'b1;
          if (r.sector == '0) seals++;
          sealed[int'(r.stream)] = 1;
          seal_page[int'(r.stream)] = page_id;
        end else if (sealed[int'(r.stream)] && seal_page[int'(r.stream)] == page_id) begin
          fail("sealing page with a request that is not final");
        end
        if (e != r) begin
          fail($sformatf("XOR request %p, expected %p", r, e));
        end
        xor_seq_of[page_id*SectorsPerPage+int'(r.sector)] = seq_full;
        if (r.stream == STREAM_HOST && data_row) host_row_xor_end = seq_full + 1;
      end

      // P2L beats
      if (p2l_valid && p2l_ready) begin
        rx_p2l.push_back(p2l);
        staging[int'(p2l.stream)*(1<<22)+int'(p2l.page_seq)] = p2l.lba;
        // A data page of an older superblock may still fail and read its beat back
        foreach (pend[i]) begin
          if (pend[i].desc.kind == PK_DATA && pend[i].desc.stream == p2l.stream &&
              pend[i].desc.addr.block != p2l.sb && pend[i].desc.page_seq == p2l.page_seq) begin
            fail($sformatf(
                 "P2L beat %0d of superblock %0d while data page %p is outstanding",
                 p2l.page_seq,
                 p2l.sb,
                 pend[i].desc.addr
                 ));
            break;
          end
        end
      end

      // Release the held data page once its superblock has placed the summary row
      if (late_armed && !late_released && sb_sum_placed.exists(int'(late_addr.block))) begin
        if (sb_sum_placed[int'(late_addr.block)]) begin
          foreach (pend[i]) begin
            if (pend[i].desc.kind == PK_DATA && pend[i].desc.addr == late_addr) begin
              pend[i].due = cycle + 300;
            end
          end
          late_released = 1;
          $display("[%0d] held data page %p released, to fail", cycle, late_addr);
        end
      end
      while (exp_p2l.size() > 0 && rx_p2l.size() > 0) begin
        p2l_beat_t e;
        p2l_beat_t r;
        e = exp_p2l.pop_front();
        r = rx_p2l.pop_front();
        if (e != r) fail($sformatf("P2L beat %p, expected %p", r, e));
      end

      // Check the unprotected bit of every slot
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_stripe[s].unprotected !== exp_unprot[s]) begin
          fail($sformatf("slot %0d unprotected bit %b, expected %b", s,
                         slot_stripe[s].unprotected, exp_unprot[s]));
        end
      end

      // Free the held slot when its superblock's erase result is taken
      if (erased_valid && held_valid && int'(erased.block) == held_sb) begin
        $display("[%0d] erase of superblock %0d frees held slot %0d", cycle, held_sb, held_idx);
        sf_owed[held_idx] = 1;
        sf_owed_hold[held_idx] = 0;
        held_erased++;
      end

      // Send an erase result of another superblock, then of the held slot's own
      erased_valid <= 1'b0;
      if (erase_test && held_valid) begin
        if (erase_at < 0) begin
          erase_at = cycle + 20 + $urandom_range(200);
        end else if (cycle == erase_at) begin
          erased_valid <= 1'b1;
          erased <= '{die: '0, block: BlockW'(held_sb ^ 1), ok: 1'b1};
        end else if (cycle == erase_at + 2) begin
          erased_valid <= 1'b1;
          erased <= '{die: '0, block: BlockW'(held_sb), ok: 1'b1};
          erase_at = -1;
        end
      end

      // Parity descriptors become parity programs
      if (unprot_valid && unprot_ready) begin
        automatic prog_desc_t nd = notice_desc.pop_front();
        automatic page_addr_t where = '0;
        where.block = nd.addr.block;
        where.page = nd.addr.page;
        notices_sent++;
        exp_flag.push_back('{sb: nd.addr.block, flag: SF_UNPROTECTED});
        exp_err.push_back('{src: ERR_SRC_ALLOC, code: ERR_UNPROTECTED, info: 32'(where)});
        exp_rec_unprot[int'(nd.addr.block)] = 1'b1;
        mark_stripe(int'(nd.addr.block), nd.addr);
        exp_unprot[nd.slot] = 1;
        unprot_sb[nd.slot] = int'(nd.addr.block);
        unprot_stripe[nd.slot] = stripe_of(nd.addr);
        if (pair_count == 2 && int'(nd.slot) == pair_slot[1]) pair_taken_at = cycle;
        unprot_marked++;
        pend.push_back('{desc: nd, due: cycle + 1 + $urandom_range(cpl_delay_max)});
        unprot_valid <= 1'b0;
      end
      if (!unprot_valid && notice_desc.size() != 0 && chance(50)) begin
        unprot_valid <= 1'b1;
        unprot_slot <= notice_desc[0].slot;
      end

      if (par_desc_valid && par_desc_ready) begin
        rx_par.push_back('{desc: par_desc, cycle: cycle});
        // The parity unit reports a stripe it could not protect before its parity program
        if (unprot_pct != 0 && chance(unprot_pct)) begin
          notice_desc.push_back(par_desc);
        end else if (pair_pick(par_desc)) begin
          notice_desc.push_back(par_desc);
        end else begin
          pend.push_back('{desc: par_desc, due: cycle + 1 + $urandom_range(cpl_delay_max)});
        end
        par_data_row[{
          par_desc.addr.die, par_desc.addr.block, par_desc.addr.page
        }] = par_front_data_row(par_desc.stream);
        if (sum_hold > 0 && !par_front_data_row(par_desc.stream)) begin
          pend[$].due = cycle + sum_hold;
        end

        // Hold the first stripe's parity program until a later stripe's is queued behind it
        if (second_test && second_step == 1 && par_desc.slot == second_slot) begin
          pend[$].due = watchdog_limit;
          second_step = 2;
        end else if (second_test && second_step == 2 && par_desc.slot != second_slot) begin
          foreach (pend[i]) begin
            if (pend[i].desc.kind == PK_PARITY && pend[i].desc.slot == second_slot) begin
              pend[i].due = cycle;
            end
          end
          pend[$].due = cycle + 200;
          second_step = 3;
        end
        if (par_desc.stream == STREAM_HOST && par_front_data_row(STREAM_HOST)) begin
          host_parity_out++;
        end
        sb_out[int'(par_desc.addr.block)]++;
      end
      while (rx_par.size() > 0 && par_front(rx_par[0].desc.stream) >= 0) begin
        tb_par_t e;
        tb_rx_par_t r;
        int at;
        at = par_front(rx_par[0].desc.stream);
        e = exp_par[at];
        exp_par.delete(at);
        r = rx_par.pop_front();
        if (e.desc != r.desc) fail($sformatf("parity descriptor %p, expected %p", r.desc, e.desc));
        if (e.full && e.units_cycle > 0) begin
          if (r.cycle - e.units_cycle > max_latency) max_latency = r.cycle - e.units_cycle;
          latency_samples++;
        end
      end

      // Map updates, retires and cleared failures
      if (map_req_valid && map_req_ready) begin
        tb_map_t e;
        if (exp_map.size() == 0) begin
          fail("map update with no accepted descriptor");
          rsp_unit.push_back(-1);
        end else begin
          e = exp_map.pop_front();
          if (map_req.op != e.op || map_req.lba != e.lba || map_req.new_entry != e.new_entry ||
              (e.op == MAP_COND_UPDATE && map_req.expect_entry != e.expect_entry) ||
              (e.op == MAP_UPDATE && map_req.ctx != e.ctx)) begin
            fail($sformatf("map update %p, expected %p", map_req, e));
          end
          if (win_retire_valid != e.retire || (e.retire && MapCtxW'(win_retire_idx) != e.ctx)) begin
            fail("window retire does not match the accepted update");
          end
          map_left[e.page_id]--;
          if (e.clear) exp_clear.push_back(e.expect_entry[EntryW-1:SectorW]);
          rsp_unit.push_back(e.unit_seq);
        end
        rsp_q.push_back('{
            src: MSRC_ALLOC,
            ctx: map_req.ctx,
            op: map_req.op,
            old_entry: L2pUnmapped,
            applied: 1'b1,
            error: 1'b0
        });
        rsp_due.push_back(cycle + (map_hold > 0 ? $urandom_range(map_hold) : 0));
      end else if (win_retire_valid) begin
        fail("window retire without a map update");
      end

      // Map responses, in order unless held, and the GC units they answer
      if (map_rsp_valid && map_rsp_ready && rsp_unit_out >= 0) begin
        unit_owed[rsp_unit_out]--;
      end
      if (!map_rsp_valid || map_rsp_ready) begin
        int pick;
        pick = -1;
        if (map_hold > 0) begin
          int due_at[$];
          due_at = {};
          foreach (rsp_due[i]) if (rsp_due[i] <= cycle) due_at.push_back(i);
          if (due_at.size() > 0) pick = due_at[$urandom_range(due_at.size() - 1)];
        end else if (rsp_q.size() > 0) begin
          pick = 0;
        end
        map_rsp_valid <= 1'b0;
        if (pick >= 0 && chance(70)) begin
          map_rsp_valid <= 1'b1;
          map_rsp <= rsp_q[pick];
          rsp_unit_out = rsp_unit[pick];
          rsp_q.delete(pick);
          rsp_due.delete(pick);
          rsp_unit.delete(pick);
        end
      end

      // A GC unit counts as committed only once every map update of it has been answered
      if (GcUnitSeqW'(gc_committed - GcUnitSeqW'(commit_seen)) != '0) begin
        int upto;
        upto = commit_seen + int'(GcUnitSeqW'(gc_committed - GcUnitSeqW'(commit_seen)));
        if (upto > gc_acc_count) begin
          fail($sformatf("commit count %0d passes the %0d GC units accepted", upto, gc_acc_count));
        end
        for (int k = commit_seen; k < upto; k++) begin
          if (!unit_placed.exists(k)) begin
            fail($sformatf("GC unit %0d committed before it was placed", k));
          end else if (unit_owed[k] != 0) begin
            fail($sformatf("GC unit %0d committed with %0d map updates unanswered", k,
                           unit_owed[k]));
          end
          commit_checked++;
        end
        commit_seen = upto;
      end
      if (unit_placed.exists(commit_seen) && unit_owed[commit_seen] != 0) commit_waits++;

      if (fail_clear_valid && fail_clear_ready) begin
        int unmapped_at;
        unmapped_at = -1;
        foreach (exp_clear_unmapped[i]) begin
          if (unmapped_at < 0 && exp_clear_unmapped[i] == fail_clear) unmapped_at = i;
        end
        if (unmapped_at >= 0) begin
          exp_clear_unmapped.delete(unmapped_at);
          sb_rw[int'(fail_clear.block)]--;
        end else if (exp_clear.size() == 0 || exp_clear[0] != fail_clear) begin
          fail($sformatf("fail_clear %p unexpected", fail_clear));
        end else begin
          void'(exp_clear.pop_front());
          sb_rw[int'(fail_clear.block)]--;
        end
      end

      // Host completions
      if (wr_done_valid && wr_done_ready) begin
        if (wr_done.kind == WD_FLUSH) begin
          if (flush_tags.size() == 0 || wr_done.tag[0] != flush_tags[0]) begin
            fail($sformatf("flush completion with tag %h, expected %p", wr_done.tag[0], flush_tags
                 ));
          end else begin
            if (host_units_done != flush_units_before[0]) begin
              fail($sformatf(
                   "flush done with %0d of %0d earlier units complete",
                   host_units_done,
                   flush_units_before[0]
                   ));
            end
            if (host_parity_out != 0) fail("flush done with host data-row parity outstanding");
            foreach (exp_xor[i]) begin
              if (exp_xor[i].stream == STREAM_HOST && exp_xor_data_row[i]) begin
                fail("flush done before a host XOR request of a data row was sent");
                break;
              end
            end
            if (host_row_xor_end > xor_ptr[STREAM_HOST]) begin
              fail($sformatf(
                   "flush done with host XOR request %0d not retired (pointer %0d)",
                   host_row_xor_end - 1,
                   xor_ptr[STREAM_HOST]
                   ));
            end
            void'(flush_tags.pop_front());
            void'(flush_units_before.pop_front());
            flush_done++;
          end
        end else if (exp_wd.size() == 0 || exp_wd[0] != wr_done) begin
          fail($sformatf("wr_done %p unexpected", wr_done));
        end else begin
          if (map_left[exp_wd_page[0]] != 0) fail("wr_done before the page's map updates");
          check_retired(exp_wd_page[0], wr_done.mask, STREAM_HOST);
          host_units_done += popcount4(wr_done.mask);
          void'(exp_wd.pop_front());
          void'(exp_wd_page.pop_front());
        end
      end

      // GC handles go back once their page has programmed ok and its XOR requests have retired
      if (gc_done_valid && gc_done_ready) begin
        if (exp_gd.size() == 0 || exp_gd[0] != gc_done) begin
          fail($sformatf("GC page report %p unexpected", gc_done));
        end else begin
          check_retired(exp_gd_page[0], gc_done.unit_mask, STREAM_GC);
          gc_pages_reported++;
          void'(exp_gd.pop_front());
          void'(exp_gd_page.pop_front());
        end
      end

      // Slot frees, each once its parity and every page of its stripe have reported, and the
      // held slot of the parity model. A hold owed or sent last cycle counts as held.
      hold_pend_now = hold_sent;
      foreach (sf_owed[i]) if (sf_owed[i] && sf_owed_hold[i]) hold_pend_now = 1;
      hold_sent = 0;
      if (slot_free_valid && slot_free_ready) begin
        if (!sf_owed[slot_free.slot] || sf_owed_hold[slot_free.slot] != slot_free.hold ||
            slot_pages[slot_free.slot] != 0) begin
          fail($sformatf("slot_free %p unexpected (owed %0d, pages out %0d)", slot_free,
                         sf_owed[slot_free.slot], slot_pages[slot_free.slot]));
        end else begin
          sf_owed[slot_free.slot] = 0;
          if (!slot_free.hold) slot_busy[slot_free.slot] = 0;
          if (exp_unprot[slot_free.slot]) begin
            if (!rec_unprot_answered.exists(unprot_sb[slot_free.slot])) begin
              fail($sformatf("slot %0d released before the unprotected flag of superblock %0d",
                             slot_free.slot, unprot_sb[slot_free.slot]));
            end else if (!stripe_listed(unprot_sb[slot_free.slot], unprot_stripe[slot_free.slot]))
            begin
              fail($sformatf(
                   "slot %0d released before a record read of superblock %0d lists row %0d group %0d",
                   slot_free.slot, unprot_sb[slot_free.slot], unprot_stripe[slot_free.slot].row,
                   unprot_stripe[slot_free.slot].group));
            end
            exp_unprot[slot_free.slot] = 0;
            unprot_released++;
          end
          if (!slot_free.hold && held_valid && held_idx == int'(slot_free.slot)) begin
            held_valid <= 1'b0;
            erase_at = -1;
          end
        end
        hold_sent = slot_free.hold;
        if (slot_free.hold) begin
          if (held_valid) fail("slot held while another slot is held");
          held_valid <= 1'b1;
          held_idx = int'(slot_free.slot);
          held_sb = hold_sb[slot_free.slot];
          hold_count++;
          release_at = (release_delay > 0) ? cycle + 1 + $urandom_range(release_delay) : -1;
          release_count = (release_after > 0) ? parity_acc + release_after : -1;
        end
      end
      if (held_valid && ((release_at >= 0 && cycle >= release_at) ||
                         (release_count >= 0 && parity_acc >= release_count))) begin
        $display("[%0d] parity model releases held slot %0d", cycle, held_idx);
        held_valid <= 1'b0;
        slot_busy[held_idx] = 0;
        release_at = -1;
        release_count = -1;
      end

      // Flags
      if (flag_valid && flag_ready) begin
        if (exp_flag.size() == 0 || exp_flag[0] != flag) begin
          fail($sformatf("flag %p unexpected", flag));
        end else begin
          void'(exp_flag.pop_front());
        end
      end

      // Program completions
      if (prog_cpl_valid && prog_cpl_ready) begin
        prog_desc_t d;
        int sb;
        d  = prog_cpl.desc;
        sb = int'(d.addr.block);
        sb_out[sb]--;
        if (d.kind != PK_PARITY && (d.kind != PK_DATA || prog_cpl.status == PS_OK)) begin
          pool_busy[int'(d.pool_idx)] = 0;
        end
        if (d.kind != PK_PARITY) slot_pages[d.slot]--;
        if (d.kind != PK_DATA && sb_sum_row.exists(sb) && !sum_cpl_at.exists(sb)) begin
          if (int'(d.addr.page) == sb_sum_row[sb]) sum_cpl_at[sb] = cycle;
        end
        if (d.kind == PK_DATA && prog_cpl.status == PS_OK) begin
          if (d.stream == STREAM_HOST && d.unit_mask != '0) begin
            exp_wd.push_back('{kind: WD_UNITS, mask: d.unit_mask, tag: d.tag});
            exp_wd_page.push_back(find_page(d));
            if (!page_retired(find_page(d), d.unit_mask, STREAM_HOST)) early_cpl_count++;
          end
          if (d.stream == STREAM_GC && d.unit_mask != '0) begin
            exp_gd.push_back('{handle: d.handle, unit_mask: d.unit_mask});
            exp_gd_page.push_back(find_page(d));
            if (!page_retired(find_page(d), d.unit_mask, STREAM_GC)) early_gc_count++;
          end
        end else if (d.kind == PK_DATA) begin
          failed[int'(d.pool_idx)] = d;
          if (d.stream == STREAM_GC) begin
            for (int q = 0; q < SectorsPerPage; q++) begin
              if (d.unit_mask[q]) unit_owed[page_seqs[{d.addr.die, d.addr.block, d.addr.page}][q]]++;
            end
          end
          exp_err.push_back('{src: ERR_SRC_ALLOC, code: ERR_PROG_FAIL, info: 32'(d.addr)});
          exp_flag.push_back('{sb: d.addr.block, flag: SF_FAIL});
          exp_retired[sb][d.addr.die] = 1'b1;
          if (!sb_rw.exists(sb)) sb_rw[sb] = 0;
          sb_rw[sb]++;
        end else if (d.kind == PK_PARITY) begin
          if (d.stream == STREAM_HOST && par_data_row[{d.addr.die, d.addr.block, d.addr.page}]) begin
            host_parity_out--;
          end
          parity_acc++;
          sf_owed[d.slot] = 1;
          sf_owed_hold[d.slot] = 0;
          if (prog_cpl.status != PS_OK) begin
            exp_flag.push_back('{sb: d.addr.block, flag: SF_FAIL});
            exp_retired[sb][d.addr.die] = 1'b1;
            // The rule follows the held slot as the DUT sees it in this cycle. A stripe the
            // parity unit gave up is listed already and its slot lacks a unit, so it is freed.
            exp_err.push_back('{src: ERR_SRC_ALLOC,
                              code: (!exp_unprot[d.slot] && (held_valid || hold_pend_now)) ?
                                  ERR_UNPROTECTED : ERR_PARITY_FAIL,
                              info: 32'(d.addr)});
            if (exp_unprot[d.slot]) begin
              given_up_fails++;
            end else if (held_valid || hold_pend_now) begin
              exp_flag.push_back('{sb: d.addr.block, flag: SF_UNPROTECTED});
              exp_rec_unprot[int'(d.addr.block)] = 1'b1;
              mark_stripe(sb, d.addr);
              exp_unprot[d.slot] = 1;
              unprot_sb[d.slot] = sb;
              unprot_stripe[d.slot] = stripe_of(d.addr);
              unprot_marked++;
              unprot_count++;
            end else begin
              // A held stripe is listed too, for the time after a reset
              sf_owed_hold[d.slot] = 1;
              hold_sb[d.slot] = sb;
              exp_rec_unprot[int'(d.addr.block)] = 1'b1;
              mark_stripe(sb, d.addr);
            end

            // The second failure must meet the hold owed and not yet sent, the third the hold
            // shown by the parity unit
            if (second_test && second_step == 5) begin
              if (held_valid || !sf_owed[second_slot] || !sf_owed_hold[second_slot]) begin
                fail("second parity failure outside the window of the owed hold");
              end else begin
                owed_hits++;
              end
              foreach (pend[i]) begin
                if (pend[i].desc.kind == PK_DATA && pend[i].desc.addr == second_page) begin
                  pend[i].due = cycle + 50;
                end
              end
              second_step = 6;
              $display("[%0d] parity failure of slot %0d while the hold of slot %0d is owed",
                       cycle, d.slot, second_slot);
            end else if (second_test && second_step == 7) begin
              if (!held_valid) begin
                fail("third parity failure while no slot is shown held");
              end else begin
                shown_hits++;
              end
              second_step = 8;
              $display("[%0d] parity failure of slot %0d while slot %0d is held", cycle, d.slot,
                       held_idx);
            end
          end
        end
        prog_cpl_valid <= 1'b0;
      end
      if (!prog_cpl_valid || prog_cpl_ready) begin
        int pick;
        pick = -1;
        foreach (pend[i]) begin
          if (pick < 0 && pend[i].due <= cycle && chance(50)) pick = i;
        end
        if (pick >= 0) begin
          prog_cpl_valid <= 1'b1;
          prog_cpl <= '{desc: pend[pick].desc, status: choose_status(pend[pick].desc)};
          pend.delete(pick);
        end
      end

      // Slot offers
      slot_valid <= 1'b0;
      if (slot_take) begin
        if (!slot_valid) fail("slot taken while none offered");
        slot_busy[slot] = 1;
      end
      for (int i = SlotCount - 1; i >= 0; i--) begin
        if (!slot_busy[i] && !(slot_take && slot == SlotW'(i))) begin
          slot_valid <= chance(80);
          slot <= SlotW'(i);
        end
      end

      // P2L queries
      p2l_answer_valid <= 1'b0;
      if (p2l_query_valid && p2l_query_ready) begin
        if (ans_pending) fail("second P2L query in flight");
        ans_pending = 1;
        ans_due = cycle + 2 + $urandom_range(6);
        ans_lba = staging[int'(p2l_query.stream)*(1<<22)+int'(p2l_query.page_seq)];
        ans_error = 1'b0;
        p2l_queries++;
        // Answer every few queries with an error and LBAs that must not be used
        if (p2l_err_every != 0 && (p2l_queries % p2l_err_every) == 0) begin
          ans_error = 1'b1;
          for (int q = 0; q < SectorsPerPage; q++) ans_lba[q] = $urandom();
          lost_query[longint'(p2l_query.stream)*(1<<22)+longint'(p2l_query.page_seq)] = 1'b1;
        end
      end
      if (ans_pending && cycle >= ans_due) begin
        p2l_answer_valid <= 1'b1;
        p2l_answer <= '{lba: ans_lba, error: ans_error};
        ans_pending = 0;
      end

      // Summary copies, checked when their page is placed
      sum_done_valid <= 1'b0;
      if (sum_req_valid && sum_req_ready) begin
        if (sum_pending) fail("second summary copy in flight");
        rx_sum.push_back(sum_req);
        rx_sum_done.push_back(0);
        sum_pending = 1;
        sum_due = cycle + 4 + $urandom_range(20);
      end
      if (sum_pending && cycle >= sum_due) begin
        sum_done_valid <= 1'b1;
        rx_sum_done[rx_sum_done.size()-1] = 1;
        sum_pending = 0;
      end

      // Records. A read is answered only after every earlier write, as in the metadata unit.
      if (rec_rsp_valid && rec_rsp.record.flags[RecFlagUnprotected]) begin
        rec_unprot_answered[int'(rec_rsp.sb)] = 1;
      end
      if (rec_rsp_valid) note_listed(rec_rsp);
      rec_rsp_valid <= 1'b0;
      if (rec_req_valid && rec_req_ready) begin
        int sb;
        sb = int'(rec_req.sb);
        if (rec_req.write) begin
          if (opening[sb]) begin
            logic [MaxDies-1:0] member;
            member = ~records[sb].retired & ~MaxDies'(die_excl_mask) & MaxDies'({NumDies{1'b1}});
            if (rec_req.record.member !== member) fail("member mask of the opened superblock");
            if (int'(rec_req.record.rotation) != rotation_exp) begin
              fail($sformatf("rotation %0d, expected %0d", rec_req.record.rotation, rotation_exp));
            end
            if (rec_req.record.retired != records[sb].retired) fail("retired mask changed at open");
            if (rec_req.record.flags[RecFlagUnprotected]) fail("unprotected flag kept at open");
            if (rec_req.record.unprot_count != '0) fail("unprotected stripes kept at open");
            list_marked.delete(sb);
            list_owed.delete(sb);
            records[sb].unprot_count = '0;
            build_template(sb, member, rotation_exp);
            rec_unprot_answered.delete(sb);
            rec_listed.delete(sb);
            sb_fresh[sb] = 1;
            sb_member[sb] = member;
            closed_at.delete(sb);
            rotation_exp = (rotation_exp + 1) % Width;
            opening[sb]  = 0;
          end else if (rec_req.record.member != records[sb].member) begin
            fail("member mask changed after open");
          end
          // Only a failed data or parity program retires a block
          if ((rec_req.record.retired & ~records[sb].retired & ~exp_retired[sb]) != '0) begin
            fail($sformatf("record of superblock %0d retires a block that did not fail", sb));
          end
          if (!opening[sb]) check_list(sb, rec_req.record);
          records[sb] = rec_req.record;
          if (rec_req.record.flags[RecFlagUnprotected] && exp_rec_unprot.exists(sb)) begin
            exp_rec_unprot.delete(sb);
          end
        end else begin
          if (rec_pending) fail("second record read in flight");
          rec_pending = 1;
          rec_due = cycle + 2 + $urandom_range(10);
          rec_rsp_hold = '{sb: rec_req.sb, record: records[sb], error: 1'b0};
          if (pair_test && pair_count != 0 && sb == pair_sb) begin
            rec_due += 100;
            // The first read after the list write is the first stripe's read back
            if (!pair_held && records[sb].unprot_count != '0) begin
              pair_held = 1;
              pair_hold = 1;
              pair_hold_at = cycle;
              $display("[%0d] holding the read back of superblock %0d", cycle, sb);
            end
          end
        end
      end
      if (pair_hold && ((pair_taken_at >= 0 && cycle >= pair_taken_at + 100) ||
                        cycle >= pair_hold_at + 50000)) begin
        $display("[%0d] answering the held read back", cycle);
        pair_hold = 0;
      end
      if (pair_count == 2 && exp_unprot[pair_slot[1]] && sf_owed[pair_slot[1]] &&
          slot_pages[pair_slot[1]] == 0 && !pair_window &&
          !stripe_listed(pair_sb, unprot_stripe[pair_slot[1]])) begin
        $display("[%0d] slot %0d owes only its record", cycle, pair_slot[1]);
        pair_window = 1;
      end
      if (rec_pending && cycle >= rec_due && !pair_hold) begin
        rec_rsp_valid <= 1'b1;
        rec_rsp <= rec_rsp_hold;
        rec_pending = 0;
      end

      // Claims by test and set
      claim_rsp_valid <= 1'b0;
      if (claim_valid && claim_ready) begin
        int sb;
        bit granted;
        sb = int'(claim.sb);
        if (claim_pending) fail("second claim in flight");
        granted = (sb_state[sb] == claim.from_state);
        if (claim.from_state == SB_FREE) begin
          if (reserve_test && free_count <= 2) fail("host stream claimed a reserved superblock");
          if (granted) opening[sb] = 1;
        end else if (claim.from_state == SB_OPEN) begin
          if (tmpl_len[sb] != 0 && (!sb_sum_placed.exists(sb) || !sb_sum_placed[sb])) begin
            fail($sformatf("superblock %0d closed before its summary row", sb));
          end
          if (sb_out.exists(sb) && sb_out[sb] != 0) begin
            fail($sformatf("superblock %0d closed with %0d programs out", sb, sb_out[sb]));
          end
          if (sb_rw.exists(sb) && sb_rw[sb] != 0) fail("superblock closed with a rewrite pending");
          if (tmpl_len[sb] != 0 && (int'(records[sb].summary_row) != sb_sum_row[sb] ||
                                    int'(records[sb].data_pages) != sb_data_pages[sb])) begin
            fail("close record does not hold the summary row");
          end
          if ((records[sb].retired & exp_retired[sb]) != exp_retired[sb]) begin
            fail("retired blocks missing from the record");
          end
          if (claim.to_state != (exp_held.exists(sb) ? SB_HELD : SB_CLOSED)) begin
            fail($sformatf("superblock %0d closed to state %s, held expected %0d", sb,
                           claim.to_state.name(), exp_held.exists(sb)));
          end
          if (granted && claim.to_state == SB_HELD) held_closes++;
          exp_held.delete(sb);
        end
        if (granted) sb_state[sb] = claim.to_state;
        if (granted && claim.to_state inside {SB_CLOSED, SB_HELD}) close_count++;
        if (granted && claim.to_state inside {SB_CLOSED, SB_HELD})
          recycle_at[sb] = cycle + 50 + $urandom_range(200);
        claim_pending = 1;
        claim_due = cycle + 1 + $urandom_range(6);
        claim_rsp_hold = '{sb: claim.sb, granted: granted};
      end
      if (claim_pending && cycle >= claim_due) begin
        claim_rsp_valid <= 1'b1;
        claim_rsp <= claim_rsp_hold;
        claim_pending = 0;
      end

      // Error entries, of which some may be dropped while the port is busy
      if (err_valid && err_ready && err.code == ERR_LOST) begin
        int lost_at;
        err_count++;
        lost_at = -1;
        foreach (exp_lost[i]) begin
          if (lost_at < 0 && exp_lost[i] == err.info) lost_at = i;
        end
        if (err.src != ERR_SRC_ALLOC || lost_at < 0) begin
          fail($sformatf("lost rewrite entry %p unexpected", err));
        end else begin
          exp_lost.delete(lost_at);
        end
      end else if (err_valid && err_ready) begin
        err_count++;
        while (exp_err.size() > 0 && exp_err[0] != err) void'(exp_err.pop_front());
        if (exp_err.size() == 0) fail($sformatf("error entry %p unexpected", err));
        else void'(exp_err.pop_front());
      end

      // Events
      if (evt_stripe_close != (par_desc_valid && par_desc_ready)) begin
        fail("stripe close event does not match the parity descriptor");
      end
      if (evt_pad_page) pad_events++;

      // Erase closed superblocks again after a while, as GC would
      foreach (recycle_at[i]) begin
        // A held superblock comes back only when firmware initializes the table, which this
        // bench does at the same pace, or small builds run out of superblocks
        if (recycle_at[i] <= cycle && sb_state[i] inside {SB_CLOSED, SB_HELD}) begin
          sb_state[i]   = SB_FREE;
          recycle_at[i] = watchdog_limit * 2;
          // Replace the retired blocks now and then, or small builds run out of live groups
          if (chance(50)) begin
            records[i].retired = '0;
            exp_retired[i] = '0;
          end
        end
      end

      // Retire finished XOR requests in order and allow at most 64 outstanding per stream
      for (int st = 0; st < 2; st++) begin
        while (xor_due[st].size() > 0 && xor_due[st][0] <= cycle) begin
          void'(xor_due[st].pop_front());
          xor_ptr[st]++;
        end
        xor_room[st] <= (xor_sent[st] - xor_ptr[st]) < 64;
        if ((xor_sent[st] - xor_ptr[st]) >= 64) xor_full_cycles++;
        xor_retired[st] <= XorSeqW'(xor_ptr[st]);
      end

      // Take no descriptor while every program pool entry is in use
      pool_room <= pool_has_room();
    end
  end

  assign xor_ready = xor_ready_rand && xor_room[int'(xor_req.stream)];
  assign prog_ready = prog_ready_rand && pool_room;

  function automatic bit page_retired(int page_id, logic [SectorsPerPage-1:0] mask,
                                      stream_e stream);
    for (int q = 0; q < SectorsPerPage; q++) begin
      if (!mask[q]) continue;
      if (!xor_seq_of.exists(page_id * SectorsPerPage + q)) return 0;
      if (xor_seq_of[page_id*SectorsPerPage+q] >= xor_ptr[stream]) return 0;
    end
    return 1;
  endfunction

  // Every XOR request of the page's units must be retired when its report is accepted
  function automatic void check_retired(int page_id, logic [SectorsPerPage-1:0] mask,
                                        stream_e stream);
    for (int q = 0; q < SectorsPerPage; q++) begin
      if (!mask[q]) continue;
      if (!xor_seq_of.exists(page_id * SectorsPerPage + q)) begin
        fail($sformatf("wr_done before the XOR request of sector %0d was sent", q));
      end else if (xor_seq_of[page_id*SectorsPerPage+q] >= xor_ptr[stream]) begin
        fail($sformatf(
             "wr_done with XOR request %0d not retired (pointer %0d)",
             xor_seq_of[page_id*SectorsPerPage+q],
             xor_ptr[STREAM_HOST]
             ));
      end
    end
  endfunction

  function automatic int find_page(prog_desc_t d);
    return last_page_of[{d.addr.die, d.addr.block, d.addr.page}];
  endfunction

  // Inject program failures
  function automatic prog_status_e choose_status(prog_desc_t d);
    if (d.kind == PK_DATA) begin
      int n;
      n = data_cpl_count++;
      if (late_armed && !late_failed && d.addr == late_addr) begin
        late_failed = 1;
        return PS_FAIL;
      end
      foreach (fail_list[i]) begin
        if (fail_list[i] == n) begin
          if (twofail) twofail_die = int'(d.addr.die);
          return PS_FAIL;
        end
      end
      if (twofail && twofail_left > 0 && int'(d.addr.die) == twofail_die && n > fail_list[0]) begin
        twofail_left--;
        return PS_FAIL;
      end
      if (chance(data_fail_pct)) return chance(20) ? PS_DIE_FAIL : PS_FAIL;
    end else if (d.kind == PK_PARITY) begin
      int n;
      n = parity_cpl_count++;
      foreach (parity_fail_list[i]) if (parity_fail_list[i] == n) return PS_FAIL;
      // Fail the parity program of the first stripe given up, so its slot must be freed
      if (test_name == "parfail" && unprot_pct != 0 && !given_up_picked && exp_unprot[d.slot])
      begin
        given_up_picked = 1;
        return PS_FAIL;
      end
      if (second_test) begin
        if (second_step == 3 && d.slot == second_slot) begin
          second_step = 4;
          return PS_FAIL;
        end
        if (second_step == 4 && d.slot != second_slot) begin
          second_step = 5;
          return PS_FAIL;
        end
        if (second_step == 6 && held_valid) begin
          second_step = 7;
          return PS_FAIL;
        end
      end
      if (chance(parity_fail_pct)) return PS_FAIL;
    end
    return PS_OK;
  endfunction

  // Free candidate and count
  always_comb begin
    free_cand_valid = 1'b0;
    free_cand = '0;
    free_count = '0;
    for (int i = NumBlocks - 1; i >= 0; i--) begin
      if (sb_state[i] == SB_FREE) begin
        free_cand_valid = 1'b1;
        free_cand = BlockW'(i);
        free_count++;
      end
    end
  end

  // Random backpressure on every output
  always @(posedge clk) begin
    prog_ready_rand <= chance(100 - bp_pct);
    xor_ready_rand <= chance(100 - bp_pct);
    par_desc_ready <= chance(100 - bp_pct);
    p2l_ready <= chance(100 - bp_pct);
    map_req_ready <= chance(100 - bp_pct);
    wr_done_ready <= chance(100 - bp_pct);
    gc_done_ready <= chance(100 - bp_pct);
    slot_free_ready <= chance(100 - bp_pct);
    flag_ready <= chance(100 - bp_pct);
    rec_req_ready <= chance(100 - bp_pct);
    claim_ready <= chance(100 - bp_pct);
    sum_req_ready <= chance(100 - bp_pct);
    p2l_query_ready <= chance(100 - bp_pct);
    fail_clear_ready <= chance(100 - bp_pct);
    err_ready <= chance(100 - bp_pct);
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic queue_host(int n, int flush_every);
    for (int i = 0; i < n; i++) begin
      wr_unit_t u;
      u.kind = WU_DATA;
      u.lba = $urandom();
      u.handle = HandleW'(host_sent + 1);
      u.tag = TagW'(host_sent);
      u.win = WinIdxW'(host_sent);
      host_todo.push_back(u);
      unit_cycle[host_sent+1] = 0;
      host_sent++;
      if (flush_every > 0 && chance(flush_every)) queue_flush();
    end
  endtask

  task automatic queue_flush();
    wr_unit_t u;
    u = '0;
    u.kind = WU_FLUSH;
    u.tag = TagW'(8'h80 + (flush_queued % 128));
    flush_queued++;
    host_todo.push_back(u);
  endtask

  task automatic queue_gc(int n);
    for (int i = 0; i < n; i++) begin
      gc_unit_t u;
      u.lba = $urandom();
      u.handle = HandleW'(20'h80000 + gc_sent);
      u.source = $urandom();
      u.lost = chance(lost_pct);
      gc_todo.push_back(u);
      gc_sent++;
    end
  endtask

  function automatic bit any_open();
    for (int i = 0; i < NumBlocks; i++) if (sb_state[i] == SB_OPEN) return 1;
    return 0;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(n);
    clear_model();
    rotation_exp = 0;
    // Superblocks open at the reset are returned, as a reloaded table would
    for (int i = 0; i < NumBlocks; i++) begin
      if (sb_state[i] == SB_OPEN) sb_state[i] = SB_FREE;
      exp_retired[i] = records[i].retired;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until every queued unit is placed and completed
  task automatic drain(string what);
    int start;
    start = cycle;
    $display("[%0d] draining %s", cycle, what);
    while (!(host_todo.size() == 0 && gc_todo.size() == 0 && !wr_unit_valid && !gc_unit_valid &&
             host_idle && gc_idle && pend.size() == 0 && !prog_cpl_valid &&
             exp_wd.size() == 0 && exp_gd.size() == 0 && flush_tags.size() == 0)) begin
      @(posedge clk);
    end
    wait_cycles(20);
    $display("[%0d] drained %s in %0d cycles", cycle, what, cycle - start);
  endtask

  task automatic final_checks();
    if (host_units_done != host_units_acc) begin
      fail($sformatf("%0d host units completed of %0d", host_units_done, host_units_acc));
    end
    if (flush_done != flush_sent)
      fail($sformatf("%0d flushes done of %0d", flush_done, flush_sent));
    if (exp_map.size() != 0) fail($sformatf("%0d map updates never sent", exp_map.size()));
    if (exp_xor.size() != 0 || rx_xor.size() != 0) begin
      fail($sformatf(
           "XOR requests unmatched: %0d expected, %0d received", exp_xor.size(), rx_xor.size()));
      foreach (exp_xor[i]) $display("  expected %p page %0d", exp_xor[i], exp_xor_page[i]);
      foreach (rx_xor[i]) $display("  received %p", rx_xor[i]);
    end
    if (exp_p2l.size() != 0 || rx_p2l.size() != 0) fail("P2L beats unmatched");
    if (exp_par.size() != 0 || rx_par.size() != 0) fail("parity descriptors unmatched");
    foreach (sf_owed[i]) if (sf_owed[i]) fail($sformatf("slot %0d free missing", i));
    if (exp_flag.size() != 0) fail("flags missing");
    if (exp_rec_unprot.size() != 0) begin
      fail($sformatf("%0d superblocks never had the unprotected flag written to their records",
                     exp_rec_unprot.size()));
    end
    if (notice_desc.size() != 0) fail("unprotected reports never taken");
    foreach (list_owed[sb]) begin
      if (list_owed[sb].size() != 0) begin
        fail($sformatf("%0d unprotected stripes of superblock %0d never listed in its record",
                       list_owed[sb].size(), sb));
      end
    end
    if (exp_clear.size() != 0) fail("fail_clear missing");
    if (exp_clear_unmapped.size() != 0) fail("fail_clear of an unmapped rewrite missing");
    if (exp_lost.size() != 0) fail($sformatf("%0d lost rewrites never logged", exp_lost.size()));
    if (failed.size() != 0) fail($sformatf("%0d failed pages never rewritten", failed.size()));
    if (host_acc.size() != 0 || gc_acc.size() != 0) fail("accepted units never placed");
    if (rx_sum.size() != 0) fail("summary copies never programmed");
    if (pad_events != pad_pages)
      fail($sformatf("%0d page pad events for %0d padded pages", pad_events, pad_pages));
  endtask

  initial begin
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    unprot_pct = 0;
    notices_sent = 0;
    p2l_err_every = 0;
    p2l_queries = 0;
    lost_rewrites = 0;
    held_closes = 0;
    mapped_rewrites = 0;
    void'($value$plusargs("unprot=%d", unprot_pct));
    bp_pct = 30;
    host_total = 200;
    gc_total = 0;
    flush_pct = 0;
    data_fail_pct = 0;
    twofail = 0;
    twofail_left = 0;
    reset_at = 0;
    watchdog_limit = 400000;
    measure = 0;
    reserve_test = 0;
    credit_test = 0;
    pad_req_test = 0;
    close_at = 0;
    early_close_test = 0;
    early_hits = 0;
    last_close_cycle = -1;
    units_after_close = 0;
    gc_pad_at = 0;
    gc_gap_cycles = 0;
    gc_next_at = 0;
    gc_short_early = 0;
    cpl_delay_max = 40;
    gap_pct = 20;
    lost_pct = 0;
    final_flush = 1;
    quiesce_test = 0;
    xor_lat_max = 250;
    early_cpl_count = 0;
    early_gc_count = 0;
    gc_pages_reported = 0;
    xor_full_cycles = 0;
    errors = 0;
    cycle = 0;
    rotation_exp = 0;
    next_pool = 0;
    page_count = 0;
    data_count = 0;
    max_latency = 0;
    latency_samples = 0;
    err_count = 0;
    data_cpl_count = 0;
    parity_cpl_count = 0;
    parity_fail_pct = 0;
    release_after = 0;
    release_delay = 0;
    handoff_test = 0;
    second_test = 0;
    second_step = 0;
    map_hold = 0;
    commit_test = 0;
    commit_checked = 0;
    commit_waits = 0;
    owed_hits = 0;
    shown_hits = 0;
    pair_test = 0;
    pair_count = 0;
    pair_sb = -1;
    pair_taken_at = -1;
    pair_held = 0;
    pair_hold = 0;
    pair_window = 0;
    sum_hold = 0;
    late_armed = 0;
    late_released = 0;
    late_failed = 0;
    parity_acc = 0;
    hold_count = 0;
    unprot_count = 0;
    given_up_fails = 0;
    given_up_picked = 0;
    host_sent = 0;
    gc_sent = 0;
    close_count = 0;

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.pad_handle = PadHandle;
    cfg.parity_handle_base = ParityBase;
    cfg.summary_handle_base = SummaryBase;
    cfg.pad_idle = 16'd64;
    cfg.gc_threshold = '0;
    pad_req = 1'b0;
    gc_pad_req = 1'b0;
    close_req_valid = 1'b0;
    close_req_die = '0;
    credit = '0;
    die_excl_mask = '0;
    die_failed_mask = '0;
    for (int i = 0; i < NumBlocks; i++) begin
      sb_state[i] = SB_FREE;
      records[i] = '0;
      exp_retired[i] = '0;
      tmpl_len[i] = 0;
    end

    // Scenario settings
    case (test_name)
      "lone": begin
        host_total = 1;
        final_flush = 0;
        bp_pct = 0;
      end
      "flush": begin
        host_total = 40;
        flush_pct  = 10;
      end
      "holes": begin
        host_total = 300;
        // Retire one die of group 0 in every superblock and leave group 1 one member
        for (int i = 0; i < NumBlocks; i++) begin
          records[i].retired[1] = 1'b1;
          for (int d = Width + 1; d < 2 * Width && d < NumDies; d++) records[i].retired[d] = 1'b1;
        end
        die_excl_mask[NumDies-1] = 1'b1;
        die_failed_mask[NumDies-1] = 1'b1;
      end
      "exclshort": begin
        host_total = 40;
        // Exclude every die of group 0 but one, with none of them failed. A later group of two
        // members remains, so the exclusions apply.
        for (int d = 0; d < Width - 1; d++) die_excl_mask[d] = 1'b1;
      end
      "fail": begin
        host_total = 300;
        fail_list  = '{3, 10, 25};
      end
      "p2lerr": begin
        host_total = 300;
        fail_list = '{3, 10, 25, 40};
        p2l_err_every = 2;
      end
      "twofail": begin
        host_total = 300;
        fail_list = '{2};
        twofail = 1;
        twofail_left = 1;
      end
      "parfail": begin
        host_total = 300;
        parity_fail_list = '{1, 3};
      end
      "parsecond": begin
        host_total = 600;
        second_test = 1;
      end
      "unprotpair": begin
        host_total = 300;
        pair_test = 1;
      end
      "helderase": begin
        host_total = 500;
        parity_fail_list = '{1, 6, 12};
        erase_test = 1;
      end
      "parrelease": begin
        host_total = 400;
        parity_fail_list = '{1, 2, 5, 9, 10};
        release_after = 2;
      end
      "summary": begin
        host_total = 4 * (Rows * NumDies) + 50;
        gc_total = 150;
        bp_pct = 10;
        cpl_delay_max = 20;
        watchdog_limit = 2000000;
        // Keep the parity model fast enough for a full superblock in the cycle budget
        xor_lat_max = 40;
      end
      "reserve": begin
        host_total = 8;
        bp_pct = 0;
        for (int i = 2; i < NumBlocks; i++) sb_state[i] = SB_CLOSED;
        reserve_test = 1;
      end
      "credit": begin
        host_total  = 60;
        credit_test = 1;
      end
      "padreq": begin
        host_total   = 30;
        pad_req_test = 1;
        cfg.pad_idle = 16'hFFFF;
      end
      "close": begin
        host_total = 200;
        gc_total   = 200;
        close_at   = 300;
      end
      "earlyclose": begin
        host_total = 400;
        gc_total = 400;
        early_close_test = 1;
      end
      "commit": begin
        host_total = 100;
        gc_total = 600;
        map_hold = 1500;
        lost_pct = 5;
        commit_test = 1;
      end
      "gcpad": begin
        host_total = 0;
        gc_total = 30;
        gc_pad_at = 1;
        final_flush = 0;
      end
      "gcslow": begin
        // GC units further apart than the idle pad, as reads held behind host reads give them
        host_total = 8;
        gc_total = 48;
        gc_gap_cycles = 3 * 64;
        final_flush = 0;
      end
      "quiesce": begin
        host_total = 200;
        gc_total = 100;
        quiesce_test = 1;
      end
      "handoff": begin
        // One full superblock and two stripes of the next, with the summary row's programs
        // completing late
        host_total = (Rows - 1) * NumGroups * (Width - 1) * SectorsPerPage +
                     2 * (Width - 1) * SectorsPerPage;
        bp_pct = 0;
        gap_pct = 0;
        sum_hold = 3000;
        handoff_test = 1;
      end
      "latency": begin
        host_total = 16 * NumDies;
        bp_pct = 0;
        gap_pct = 0;
        measure = 1;
        final_flush = 0;
        xor_lat_max = 20;
      end
      "reset": begin
        host_total = 300;
        gc_total = 200;
        reset_at = 700;
        data_fail_pct = 3;
      end
      default: begin
        host_total = 600;
        gc_total = 400;
        flush_pct = 2;
        data_fail_pct = 3;
        lost_pct = 5;
        parity_fail_pct = 3;
        release_delay = 800;
      end
    endcase
    void'($value$plusargs("bp=%d", bp_pct));
    void'($value$plusargs("map_hold=%d", map_hold));
    void'($value$plusargs("data_fail=%d", data_fail_pct));
    void'($value$plusargs("xor_lat=%d", xor_lat_max));
    $display("[0] test %s: %0d host units, %0d GC units, backpressure %0d%%", test_name,
             host_total, gc_total, bp_pct);

    // Drop reset after time zero, so that the asynchronous reset sees an edge
    clear_model();
    #1 rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    queue_host(host_total, flush_pct);
    if (final_flush) queue_flush();
    queue_gc(gc_total);

    if (reserve_test) begin
      wait_cycles(2000);
      if (wr_done_valid || prog_valid) fail("host stream wrote with only two free superblocks");
      $display("[%0d] host stream held off the reserve, freeing a superblock", cycle);
      sb_state[2] = SB_FREE;
    end

    if (credit_test) begin
      cfg.gc_threshold = (BlockW + 1)'(NumBlocks);
      wait_cycles(500);
      if (host_units_acc != 0) fail("host units accepted with no credit");
      $display("[%0d] host stream stalled with no credit, granting credits", cycle);
      repeat (host_total) begin
        @(negedge clk);
        credit_valid = 1'b1;
        credit = ValidCountW'(1);
        @(negedge clk);
        credit_valid = 1'b0;
        wait_cycles(3);
      end
    end

    if (pad_req_test) begin
      wait_cycles(200);
      $display("[%0d] raising pad_req", cycle);
      pad_req = 1'b1;
    end

    if (gc_pad_at > 0 || commit_test) begin
      while (gc_todo.size() > 0) @(posedge clk);
      wait_cycles(20);
      $display("[%0d] GC pad request", cycle);
      gc_pad_req = 1'b1;
    end

    if (close_at > 0) begin
      wait_cycles(close_at);
      @(negedge clk);
      close_req_valid = 1'b1;
      close_req_die   = DieW'(tmpl_len[open_sb[0]] > 0 ? tmpl_die[int'(open_sb[0])*Stride] : 0);
      $display("[%0d] close request for die %0d", cycle, close_req_die);
      @(negedge clk);
      close_req_valid = 1'b0;
    end

    // Close a member die of each stream's placing superblock in turn, with traffic behind it
    if (early_close_test) begin
      for (int k = 0; k < 4; k++) begin
        int st;
        int sb;
        int waited;
        int dies[$];
        st = k % 2;
        wait_cycles(200 + $urandom_range(200));
        waited = 0;
        while (!open_valid[st] && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        @(negedge clk);
        sb = int'(open_sb[st]);
        if (!open_valid[st] || !sb_member.exists(sb)) begin
          $display("[%0d] stream %0d places into no superblock, no close request", cycle, st);
          continue;
        end
        dies = {};
        for (int d = 0; d < NumDies; d++) if (sb_member[sb][d]) dies.push_back(d);
        close_req_valid = 1'b1;
        close_req_die   = DieW'(dies[$urandom_range(dies.size() - 1)]);
        $display("[%0d] close request for die %0d of superblock %0d", cycle, close_req_die, sb);
        @(negedge clk);
        close_req_valid = 1'b0;
      end
    end

    if (reset_at > 0) begin
      wait_cycles(reset_at);
      $display("[%0d] reset in mid-traffic", cycle);
      @(negedge clk);
      rst_n = 1'b0;
      host_todo = {};
      gc_todo = {};
      queue_host(200, 2);
      queue_flush();
      queue_gc(100);
      do_reset(7);
      $display("[%0d] traffic again after reset", cycle);
    end

    if (quiesce_test) begin
      int waited;
      drain("before quiesce");
      cfg.quiesce = 1'b1;
      $display("[%0d] quiesce set", cycle);
      waited = 0;
      while ((open_valid != '0 || !host_idle || !gc_idle || pend.size() != 0 || any_open()) &&
             waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(50);
      for (int i = 0; i < NumBlocks; i++) begin
        if (sb_state[i] == SB_OPEN) fail($sformatf("superblock %0d still open after quiesce", i));
      end
      if (open_valid != '0) fail("stream still open after quiesce");
      $display("[%0d] quiesce closed every open superblock (%0d closes)", cycle, close_count);
      cfg.quiesce = 1'b0;
      queue_host(100, 0);
      queue_flush();
      queue_gc(50);
    end

    drain(test_name);
    final_checks();

    // With every response given, the padded GC stream commits every unit it took
    if (commit_test) begin
      while (rsp_q.size() != 0 || map_rsp_valid) @(posedge clk);
      wait_cycles(50);
      $display("[%0d] %0d GC units accepted, %0d committed, %0d cycles with the oldest waiting",
               cycle, gc_acc_count, commit_seen, commit_waits);
      if (commit_seen != gc_acc_count) begin
        fail($sformatf("%0d of %0d GC units committed after every response", commit_seen,
                       gc_acc_count));
      end
    end

    if (early_close_test) begin
      $display("[%0d] %0d early closes by request, %0d units accepted after a close", cycle,
               early_hits, units_after_close);
      if (early_hits < 2) fail("close requests closed fewer than two superblocks");
      if (units_after_close == 0) fail("no unit arrived after a close request");
    end
    // The next superblock starts while the summary row of the one before is still programming
    if (handoff_test) begin
      int pairs;
      int done_at;
      pairs = 0;
      if (!late_failed) fail("the held data page was never failed");
      foreach (next_sb[a]) begin
        pairs++;
        done_at = sum_cpl_at.exists(a) ? sum_cpl_at[a] : -1;
        $display("[%0d] superblock %0d starts at %0d, summary row of %0d first completes at %0d",
                 cycle, next_sb[a], first_page_at[next_sb[a]], a, done_at);
        if (!sum_cpl_at.exists(a)) begin
          fail($sformatf("no summary-row program of superblock %0d completed", a));
        end else if (first_page_at[next_sb[a]] >= sum_cpl_at[a]) begin
          fail($sformatf(
               "superblock %0d placed its first page only after the summary row of %0d completed",
               next_sb[a],
               a
               ));
        end
      end
      if (pairs == 0) fail("no superblock followed another");
    end
    if (test_name == "gcpad" && gc_acc.size() == 0 && data_count == 0)
      fail("GC stream wrote nothing");
    if (gc_gap_cycles > 0) begin
      $display("[%0d] %0d GC data pages placed short while units were still coming", cycle,
               gc_short_early);
      if (gc_short_early != 0) fail("GC page padded before the pad request");
    end
    if (test_name == "summary") begin
      int closes;
      closes = close_count;
      $display("[%0d] %0d superblocks closed", cycle, closes);
      if (closes == 0) fail("no superblock reached its close");
    end
    if (measure) begin
      $display("MEASURE alloc_last_unit_to_par_desc=%0d", max_latency);
      $display("MEASURE alloc_cycles_per_page=%0.2f",
               real'(last_desc_cycle - first_desc_cycle) / real'(page_count - 1));
      if (latency_samples == 0) fail("no full final page measured");
      if (max_latency > 16)
        fail($sformatf("parity descriptor %0d cycles after the last unit", max_latency));
    end
    $display("[%0d] %0d pages, %0d data pages, %0d error entries", cycle, page_count, data_count,
             err_count);
    $display("[%0d] %0d GC units checked at their commit", cycle, commit_checked);
    $display("[%0d] %0d host pages completed before their XOR requests retired", cycle,
             early_cpl_count);
    $display("[%0d] %0d GC pages reported, %0d programmed before their XOR requests retired",
             cycle, gc_pages_reported, early_gc_count);
    $display("[%0d] %0d stream cycles at the XOR request limit", cycle, xor_full_cycles);
    $display("[%0d] %0d parity slots held, %0d parity failures unprotected", cycle, hold_count,
             unprot_count);
    if (unprot_pct != 0) begin
      $display("[%0d] %0d stripes reported unprotected by the parity unit", cycle, notices_sent);
      if (notices_sent == 0) fail("no unprotected stripe was reported");
    end
    if (second_test) begin
      $display("[%0d] parity failures with the hold owed %0d, with the hold shown %0d", cycle,
               owed_hits, shown_hits);
      if (owed_hits != 1 || shown_hits != 1 || hold_count != 1 || unprot_count != 2) begin
        fail("parsecond: expected one hold, then one failure in each held-slot window");
      end
    end
    $display("[%0d] %0d slots marked unprotected, %0d released after their record flag", cycle,
             unprot_marked, unprot_released);
    $display("[%0d] %0d failed parity programs of stripes given up", cycle, given_up_fails);
    if (test_name == "parfail" && unprot_pct != 0 && given_up_fails == 0) begin
      fail("no parity program of a stripe given up failed, so its release went unchecked");
    end
    if ((unprot_pct != 0 || unprot_count != 0) && unprot_released == 0) begin
      fail("no unprotected slot was released, so the flag order went unchecked");
    end
    if (pair_test && (!pair_window || unprot_released < 2)) begin
      fail("unprotpair: the second slot never owed only its record, or a slot was not released");
    end
    if (test_name == "helderase" && held_erased == 0) begin
      fail("no held slot was freed by an erase result");
    end
    if (test_name == "parrelease" && (hold_count < 2 || unprot_count == 0)) begin
      fail("the held slot was not both released and found held at a later failure");
    end
    if (exp_gd.size() != 0) fail($sformatf("%0d GC pages never reported", exp_gd.size()));
    if (test_name == "random" && early_cpl_count == 0) begin
      fail("no host page completed ahead of its XOR requests, so the wait went unchecked");
    end
    $display("[%0d] %0d stripes sealed by a stripe pad", cycle, seals);
    if (test_name == "p2lerr") begin
      $display("[%0d] rewrites mapped %0d, left unmapped %0d, superblocks closed held %0d", cycle,
               mapped_rewrites, lost_rewrites, held_closes);
      if (lost_rewrites == 0 || mapped_rewrites == 0) fail("p2lerr: both kinds of rewrite needed");
      if (held_closes == 0) fail("p2lerr: no superblock closed held");
    end
    if (test_name == "flush" && seals == 0) begin
      fail("no flush sealed its stripe");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $error("watchdog: %0d cycles", cycle);
      $display("  host: todo %0d acc %0d done %0d/%0d flush %0d/%0d idle %0b pend %0d exp_wd %0d",
               host_todo.size(), host_acc.size(), host_units_done, host_units_acc, flush_done,
               flush_sent, host_idle, pend.size(), exp_wd.size());
      $display("  meta: free %0d cand %0d/%0b states %p rec state %0d", free_count, free_cand,
               free_cand_valid, sb_state, u_dut.u_rec.state_q);
      $display("  gc: todo %0d acc %0d idle %0b failed %0d exp_map %0d", gc_todo.size(),
               gc_acc.size(), gc_idle, failed.size(), exp_map.size());
      $display(
          "  host stream: state %0d count %0d out %0d rw %0d cls %0b/%0d/%0d sp %0b ce %0b flush %0b sum %0b",
          u_dut.u_streams.u_host.state_q, u_dut.u_streams.u_host.count_q,
          u_dut.u_streams.u_host.u_close.cur_out_q, u_dut.u_streams.u_host.u_close.cur_rw_q,
          u_dut.u_streams.u_host.u_close.cls_valid_q, u_dut.u_streams.u_host.u_close.cls_out_q,
          u_dut.u_streams.u_host.u_close.cls_rw_q, u_dut.u_streams.u_host.stripe_pad_q,
          u_dut.u_streams.u_host.close_early_q, u_dut.u_streams.u_host.flush_q,
          u_dut.u_streams.u_host.sum_mode_q);
      $display(
          "  host walk: slot %0b first %0b row %0d exh %0b stripe_slot %0b want %0b busy %p out_valid %0b issue busy %0b",
          u_dut.u_streams.u_host.slot_valid, u_dut.u_streams.u_host.slot_first,
          u_dut.u_streams.u_host.slot_row, u_dut.u_streams.u_host.exhausted,
          u_dut.u_streams.u_host.stripe_slot_valid_q, slot_want, slot_busy,
          u_dut.u_streams.u_host.out_valid_q, u_dut.u_issue.busy_q);
      $display(
          "  gc stream: state %0d count %0d out %0d rw %0d cls %0b/%0d/%0d sp %0b ce %0b sum %0b",
          u_dut.u_streams.u_gc.state_q, u_dut.u_streams.u_gc.count_q,
          u_dut.u_streams.u_gc.u_close.cur_out_q, u_dut.u_streams.u_gc.u_close.cur_rw_q,
          u_dut.u_streams.u_gc.u_close.cls_valid_q, u_dut.u_streams.u_gc.u_close.cls_out_q,
          u_dut.u_streams.u_gc.u_close.cls_rw_q, u_dut.u_streams.u_gc.stripe_pad_q,
          u_dut.u_streams.u_gc.close_early_q, u_dut.u_streams.u_gc.sum_mode_q);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
  end

endmodule
