// GC unit testbench

module tb;
  import mdn_pkg::*;

  localparam logic [AxiAddrW-1:0] RecordBase = 40'h01_0000_0000;
  localparam logic [AxiAddrW-1:0] BufferBase = 40'h04_0000_0000;
  localparam logic [AxiAddrW-1:0] L2pBase = 40'h02_0000_0000;
  localparam logic [AxiUidW-1:0] RecordReadId = '0;
  localparam logic [AxiUidW-1:0] L2pReadId = AxiUidW'(1);
  localparam logic [HandleW-1:0] GcBase = 20'h00100;
  localparam logic [HandleW-1:0] PadHandle = 20'h00050;
  localparam int unsigned DestSb = NumBlocks - 1;
  localparam int unsigned CommitLag = 30;
  localparam int unsigned ClaimDelay = 8;
  localparam int unsigned SummaryBurstBeats = 4;
  localparam int unsigned ScanLead = 4;
  localparam sb_entry_t PastEntry = '{
      valid_count: '0,
      erase_count: '0,
      state: SB_RETIRED,
      refresh: 1'b0,
      fail_flag: 1'b0,
      unprotected: 1'b0,
      left_open: 1'b0
  };

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;
  int victims_target;
  int victims_done;
  int bp;
  int err_pct;
  int uncorr_pct;
  int lost_pct;
  int erase_fail_pct;
  int fwd_pct;
  bit do_reset;
  bit measure;
  bit directed;
  bit left_open_mode;
  bit opened_mode;
  bit small_open;
  bit need_mode;
  bit need_running;
  bit slow_fetch;
  bit commit_stop;
  int fill_rows;
  int left_open_pct;
  longint unsigned limit;

  initial begin
    rst_n = 1'b1;
    clk   = 1'b0;
    #1 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > limit) begin
      $error("watchdog: %0d of %0d victims after %0d cycles", victims_done, victims_target, cycle);
      $display("alloc %0d uncommitted, pad %0d, committed %0d, idle %0d", alloc_q.size(), pad_req,
               committed, idle);
      $display(
          "fetch %0d sum %0d %0d burst %0d %0d ctx free %0d pool out %0d rd %0d reads %0d recon %0d",
          dut.u_fetch.state_q, dut.u_fetch.sum_state_q[0], dut.u_fetch.sum_state_q[1],
          dut.u_fetch.burst_state_q[0], dut.u_fetch.burst_state_q[1], dut.u_reloc.ctx_free_count,
          dut.u_pool.out_count_q, rd_valid, read_q.size(), recon_q.size());
      for (int sb = 0; sb < NumBlocks; sb++) begin
        $display("sb %0d state %0d valid %0d victim %0d open units %0d pages %0d", sb,
                 table_q[sb].state, table_q[sb].valid_count, sb_victim[sb], sb_open_units[sb],
                 rec_pages[sb]);
      end
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit chance(input int pct);
    chance = ($urandom % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic scan_valid;
  sb_scan_beat_t scan;
  logic [BlockW:0] free_count;
  logic claim_valid;
  logic claim_ready;
  sb_claim_t claim;
  logic claim_rsp_valid;
  logic claim_rsp_ready;
  sb_claim_rsp_t claim_rsp;
  logic credit_valid;
  logic [ValidCountW-1:0] credit;
  logic credit_wait;
  logic sb_wait;
  logic opened_valid;
  logic [NumDies-1:0] opened_member;
  logic [NumDies-1:0] die_excl_mask;
  logic [NumDies-1:0] die_failed_mask;
  logic rec_write_busy;
  logic job_valid;
  logic job_ready;
  reloc_job_t job;
  logic job_done_valid;
  logic job_done_ready;
  reloc_done_t job_done;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  logic map_rsp_ready;
  map_rsp_t map_rsp;
  logic rd_valid;
  logic rd_ready;
  rd_req_t rd;
  logic rd_cpl_valid;
  logic rd_cpl_ready;
  rd_cpl_t rd_cpl;
  logic recon_valid;
  logic recon_ready;
  rd_cpl_t recon;
  logic unit_valid;
  logic unit_ready;
  gc_unit_t unit;
  logic pad_req;
  logic [GcUnitSeqW-1:0] committed;
  logic done_valid;
  logic done_ready;
  gc_page_done_t done_page;
  logic pages_out;
  logic erase_valid;
  logic erase_ready;
  erase_req_t erase;
  logic ecpl_valid;
  logic ecpl_ready;
  erase_cpl_t ecpl;
  logic erased_valid;
  logic erased_ready;
  erase_cpl_t erased;
  logic fwd_valid;
  logic [HandleW-1:0] fwd_handle;
  logic rel_valid;
  logic rel_ready;
  host_release_t rel;
  logic [StampW-1:0] stamp_next;
  logic [StampW-1:0] stamp_oldest;
  logic clean_pass_req;
  logic clean_pass_start;
  logic clean_pass_end;
  logic dram_ar_valid;
  logic dram_ar_ready;
  axi_req_t dram_ar;
  logic dram_r_valid;
  logic dram_r_ready;
  axi_r_t dram_r;
  logic buf_ar_valid;
  logic buf_ar_ready;
  axi_req_t buf_ar;
  logic buf_r_valid;
  logic buf_r_ready;
  axi_r_t buf_r;
  axi_r_t buf_r_dut;
  logic idle;
  logic no_space;
  logic evt_victim;
  logic evt_reloc;
  logic evt_erase;
  logic err_valid;
  logic err_ready;
  err_entry_t err;

  mdn_gc dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .scan_valid_i     (scan_valid),
      .scan_i           (scan),
      .free_count_i     (free_count),
      .claim_valid_o    (claim_valid),
      .claim_ready_i    (claim_ready),
      .claim_o          (claim),
      .claim_rsp_valid_i(claim_rsp_valid),
      .claim_rsp_ready_o(claim_rsp_ready),
      .claim_rsp_i      (claim_rsp),
      .credit_valid_o   (credit_valid),
      .credit_o         (credit),
      .credit_wait_i    (credit_wait),
      .sb_wait_i        (sb_wait),
      .opened_valid_i   (opened_valid),
      .opened_member_i  (opened_member),
      .die_excl_mask_i  (die_excl_mask),
      .die_failed_mask_i(die_failed_mask),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .job_done_valid_o (job_done_valid),
      .job_done_ready_i (job_done_ready),
      .job_done_o       (job_done),
      .map_req_valid_o  (map_req_valid),
      .map_req_ready_i  (map_req_ready),
      .map_req_o        (map_req),
      .map_rsp_valid_i  (map_rsp_valid),
      .map_rsp_ready_o  (map_rsp_ready),
      .map_rsp_i        (map_rsp),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_o             (rd),
      .rd_cpl_valid_i   (rd_cpl_valid),
      .rd_cpl_ready_o   (rd_cpl_ready),
      .rd_cpl_i         (rd_cpl),
      .recon_cpl_valid_i(recon_valid),
      .recon_cpl_ready_o(recon_ready),
      .recon_cpl_i      (recon),
      .gc_unit_valid_o  (unit_valid),
      .gc_unit_ready_i  (unit_ready),
      .gc_unit_o        (unit),
      .gc_pad_req_o     (pad_req),
      .gc_committed_i   (committed),
      .gc_done_valid_i  (done_valid),
      .gc_done_ready_o  (done_ready),
      .gc_done_i        (done_page),
      .gc_pages_out_i   (pages_out),
      .erase_valid_o    (erase_valid),
      .erase_ready_i    (erase_ready),
      .erase_o          (erase),
      .erase_cpl_valid_i(ecpl_valid),
      .erase_cpl_ready_o(ecpl_ready),
      .erase_cpl_i      (ecpl),
      .erased_valid_o   (erased_valid),
      .erased_ready_i   (erased_ready),
      .erased_o         (erased),
      .gc_fwd_valid_i   (fwd_valid),
      .gc_fwd_handle_i  (fwd_handle),
      .rel_valid_i      (rel_valid),
      .rel_ready_o      (rel_ready),
      .rel_i            (rel),
      .stamp_next_i     (stamp_next),
      .stamp_oldest_i   (stamp_oldest),
      .clean_pass_req_o (clean_pass_req),
      .clean_pass_start_i(clean_pass_start),
      .clean_pass_end_i (clean_pass_end),
      .rec_write_busy_i (rec_write_busy),
      .dram_ar_valid_o  (dram_ar_valid),
      .dram_ar_ready_i  (dram_ar_ready),
      .dram_ar_o        (dram_ar),
      .dram_r_valid_i   (dram_r_valid),
      .dram_r_ready_o   (dram_r_ready),
      .dram_r_i         (dram_r),
      .buf_ar_valid_o   (buf_ar_valid),
      .buf_ar_ready_i   (buf_ar_ready),
      .buf_ar_o         (buf_ar),
      .buf_r_valid_i    (buf_r_valid),
      .buf_r_ready_o    (buf_r_ready),
      .buf_r_i          (buf_r_dut),
      .idle_o           (idle),
      .feed_idle_o      (),
      .no_space_o       (no_space),
      .evt_victim_o     (evt_victim),
      .evt_reloc_o      (evt_reloc),
      .evt_erase_o      (evt_erase),
      .err_valid_o      (err_valid),
      .err_ready_i      (err_ready),
      .err_o            (err)
  );

  // ---------------------------------------------------------------------------
  // Scenario: records, placement, summaries, L2P table and superblock table
  // ---------------------------------------------------------------------------

  sb_entry_t table_q[NumBlocks];
  bit [NumDies-1:0] rec_member[NumBlocks];
  bit [NumDies-1:0] rec_retired[NumBlocks];
  int rec_rot[NumBlocks];
  int rec_sum_row[NumBlocks];
  int rec_pages[NumBlocks];
  longint unsigned rec_write_until[NumBlocks];
  int pos_count[NumBlocks];
  int pos_die[NumBlocks][$];
  logic [LbaW-1:0] p2l[longint unsigned];
  logic [EntryW-1:0] l2p[int unsigned];
  int unsigned next_lba;
  int populated;

  // Superblocks that a table load left open: no summary row, and a record as written at open
  bit sb_left_open[NumBlocks];
  bit sb_close_written[NumBlocks];
  int left_open_made;
  int left_open_done;
  int left_open_walks;
  longint unsigned left_open_claimed[NumBlocks];

  // Size of a destination superblock as the last open gives it, and of one with every die
  bit space_known_tb;
  int space_capacity_tb;
  int space_gain_limit_tb;
  int full_units_tb;

  // Data units of a superblock that the next open gives, from the excluded dies
  int next_capacity_tb;

  // Units handed over and not yet seen committed, per superblock
  int sb_open_units[NumBlocks];
  longint unsigned sb_clean_cycle[NumBlocks];
  bit sb_victim[NumBlocks];
  bit sb_fenced[NumBlocks];
  logic [StampW-1:0] sb_fence[NumBlocks];
  longint unsigned sb_zero_cycle[NumBlocks];
  longint unsigned clean_run_start;
  longint unsigned clean_done_start;
  longint unsigned clean_due;
  int unsigned clean_passes_done;
  bit clean_running;
  logic clean_req_seen;
  bit relocated[logic [EntryW-1:0]];
  bit lost_source[logic [EntryW-1:0]];
  int lost_expected;
  int lost_logged;
  int axi_expected;
  int axi_logged;
  bit dram_burst_err;
  bit buf_burst_err[logic [AxiIdW-1:0]];
  int log_bp;
  int units_total;

  // Rebuild job under way in the rebuild phase
  bit rb_active;
  int rb_sb;
  bit rb_taken;
  bit rb_returned;
  bit rb_refused;
  bit rb_accepted;
  bit rb_victim_took;
  int victim_grants;
  int rb_die;
  int rd_seen;
  int buf_seen;
  int map_seen;

  // Whether an L2P entry maps into a superblock
  function automatic bit maps_into(input logic [EntryW-1:0] entry, input int sb);
    maps_into = entry != L2pUnmapped && entry != L2pLost &&
        entry[PageW+SectorW+:BlockW] == BlockW'(sb);
  endfunction

  // Unmap every LBA of a superblock
  function automatic void unmap_superblock(input int sb);
    foreach (l2p[lba]) begin
      if (maps_into(l2p[lba], sb)) begin
        l2p[lba] = L2pUnmapped;
      end
    end
  endfunction

  function automatic longint unsigned p2l_key(input int sb, input int seq, input int sector);
    p2l_key = (longint'(sb) << 24) | (longint'(seq) << 2) | longint'(sector);
  endfunction

  // Data dies of one row in placement order
  function automatic void place(input int sb);
    pos_die[sb].delete();
    for (int base = 0; base < NumDies; base += GroupWidth) begin
      int members[$];
      int parity;
      for (int pos = 0; pos < GroupWidth && base + pos < NumDies; pos++) begin
        if (rec_member[sb][base+pos]) members.push_back(pos);
      end
      if (members.size() < 2) continue;
      parity = -1;
      foreach (members[m]) if (parity < 0 && members[m] >= rec_rot[sb]) parity = members[m];
      if (parity < 0) parity = members[0];
      foreach (members[m]) if (members[m] != parity) pos_die[sb].push_back(base + members[m]);
    end
    pos_count[sb] = pos_die[sb].size();
  endfunction

  function automatic logic [EntryW-1:0] source_of(input int sb, input int seq, input int sector);
    l2p_entry_t entry;
    entry.die = DieW'(pos_die[sb][seq%pos_count[sb]]);
    entry.block = BlockW'(sb);
    entry.page = PageW'(seq / pos_count[sb]);
    entry.sector = SectorW'(sector);
    source_of = entry;
  endfunction

  // Fill one superblock as a closed one with fresh LBAs
  function automatic void populate(input int sb);
    int rows;
    int valid;
    do begin
      rec_member[sb] = '0;
      for (int die = 0; die < NumDies; die++) rec_member[sb][die] = (fill_rows > 0) || chance(85);
      rec_rot[sb] = $urandom % GroupWidth;
      place(sb);
    end while (pos_count[sb] == 0);
    rec_retired[sb] = '0;
    for (int die = 0; die < NumDies; die++) begin
      rec_retired[sb][die] = rec_member[sb][die] && (fill_rows == 0) && chance(5);
    end
    rows = 1 + ($urandom % ((PagesPerBlock > 8) ? 3 : PagesPerBlock - 1));

    // Fill every data row with valid units while commits are held back, because then only the
    // victims already in the engine can hand over units, and they must hold more than the pool
    if (hold_commit && PagesPerBlock <= 8) rows = PagesPerBlock - 1;

    // With +small_open every victim is full, so it holds more than the reported open frees
    if (small_open) rows = PagesPerBlock - 1;

    // A directed fill sets the rows, and every unit of them is valid
    if (fill_rows > 0) rows = fill_rows;
    rec_pages[sb] = (rows - 1) * pos_count[sb] + 1 + ($urandom % pos_count[sb]);
    if (measure) rec_pages[sb] = rows * pos_count[sb];
    rec_sum_row[sb] = (rec_pages[sb] + pos_count[sb] - 1) / pos_count[sb];
    valid = 0;
    for (int seq = 0; seq < rec_pages[sb]; seq++) begin
      for (int sector = 0; sector < SectorsPerPage; sector++) begin
        if (chance((measure || hold_commit || small_open || fill_rows > 0) ? 100 : 85)) begin
          int unsigned lba;
          lba = next_lba++;
          p2l[p2l_key(sb, seq, sector)] = lba;
          if (chance((measure || hold_commit || small_open || fill_rows > 0) ? 100 : 70)) begin
            l2p[lba] = source_of(sb, seq, sector);
            valid++;
          end else if (chance(50)) begin
            l2p[lba] = L2pUnmapped;
          end
        end else begin
          p2l[p2l_key(sb, seq, sector)] = L2pUnmapped;
        end
      end
    end
    table_q[sb].state = SB_CLOSED;
    table_q[sb].valid_count = ValidCountW'(valid);
    rec_write_until[sb] = cycle + 1 + $urandom % 60;
    table_q[sb].refresh = chance(5);
    table_q[sb].fail_flag = 1'b0;
    table_q[sb].unprotected = 1'b0;
    table_q[sb].left_open = 1'b0;
    sb_left_open[sb] = 1'b0;

    // A superblock left open by a reset, as a table load leaves it: open, left open and flagged
    // unprotected, with no summary row. Its record is mostly as written at open, but now and then
    // the reset came after the close's record write and before its claim, so the record names a
    // summary row that the unit must not read either. Now and then every LBA of it has been
    // written elsewhere since.
    sb_close_written[sb] = 1'b0;
    if (left_open_mode && chance(left_open_pct)) begin
      sb_close_written[sb] = chance(30);
      if (chance(15)) begin
        unmap_superblock(sb);
        table_q[sb].valid_count = '0;
      end
      if (next_lba > cfg.capacity) fail($sformatf("LBA %0d past the capacity", next_lba));
      table_q[sb].state = SB_OPEN;
      table_q[sb].left_open = 1'b1;
      table_q[sb].unprotected = 1'b1;
      rec_write_until[sb] = 0;
      sb_left_open[sb] = 1'b1;
      left_open_made++;
    end
    sb_open_units[sb] = 0;
    sb_clean_cycle[sb] = 0;
    sb_victim[sb] = 1'b0;
    sb_fenced[sb] = 1'b0;
    foreach (relocated[src]) begin
      if (src[PageW+SectorW+:BlockW] == BlockW'(sb)) relocated.delete(src);
    end
    foreach (lost_source[src]) begin
      if (src[PageW+SectorW+:BlockW] == BlockW'(sb)) lost_source.delete(src);
    end
    populated++;
  endfunction

  function automatic void scenario();
    next_lba = 16;
    for (int sb = 0; sb < NumBlocks; sb++) begin
      table_q[sb] = '0;
      table_q[sb].erase_count = EraseCountW'($urandom % 40);
      table_q[sb].state = SB_FREE;
      rec_member[sb] = '0;
      rec_retired[sb] = '0;
      rec_pages[sb] = 0;
      sb_open_units[sb] = 0;
      sb_victim[sb] = 1'b0;
    end
    table_q[DestSb].state = SB_OPEN;
    for (int sb = 0; sb < NumBlocks - 1 && sb < 8; sb++) begin
      if (chance(70) || sb < 2) populate(sb);
    end
  endfunction

  function automatic int count_free();
    count_free = 0;
    for (int sb = 0; sb < NumBlocks; sb++) count_free += (table_q[sb].state == SB_FREE);
  endfunction

  // ---------------------------------------------------------------------------
  // Table scan, victim choice model and claims
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned end_cycle;
    longint unsigned start_cycle;
    logic [StampW-1:0] stamp;
    int normal;
    bit normal_flagged;
    int normal_count;
    int plain;
    int plain_count;
    int wl;
    int wl_count;
    int spread;
    bit wear_valid;
    int free_count;
    int gc_start;
    bit credit_wait;
    bit sb_wait;
    bit quiesce;
    bit stable;
    bit rebuild_wait;
    bit gains;
  } pass_t;

  pass_t passes[$];
  pass_t pass_now;
  int word;
  sb_entry_t snap[NumBlocks];
  typedef enum int {
    KIND_NONE,
    KIND_NORMAL,
    KIND_WL,
    KIND_EITHER
  } claim_kind_e;

  // Normal victims granted since the last wear-leveling one. The count is unknown after a
  // granted claim whose kind the ports do not show, until the next wear-leveling victim.
  int normals;
  bit normals_known;
  claim_kind_e claim_kind;
  longint unsigned knob_cycle;
  longint unsigned knob_prev;
  int free_force;
  longint unsigned rb_wait_cycle;
  bit rb_wait_prev;
  int holds_seen;
  int refusals_seen;
  bit hold_phase;
  longint unsigned job_take_cycle;
  int claim_delay;
  bit claim_seen;
  int credit_expect[$];
  int zero_credits;
  int passes_seen;
  longint unsigned scan_from;
  bit scan_restart;
  int table_loads;
  bit claim_rsp_take;
  bit claim_rsp_victim;

  // Load new erase counts, as firmware does with a table load, which restarts the scan at word 0.
  // The counts of a load lie within three of each other, so a pass after it has no spread for
  // wear leveling, but one that kept a count from before the restart can have. Loads alternate
  // between low and high counts, so that every other one raises the minimum past the threshold.
  function automatic void load_table();
    int base;
    base = (table_loads % 2 == 0) ? $urandom % 4 : 40 + $urandom % 4;
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (table_q[sb].state != SB_RETIRED) begin
        table_q[sb].erase_count = EraseCountW'(base + $urandom % 4);
      end
    end
    word = 0;
    table_loads++;
  endfunction

  function automatic bit norm_less(input sb_entry_t b, input int bi, input sb_entry_t a,
                                   input int ai, input bit flags = 1'b1);
    bit bf;
    bit af;
    bf = flags && (b.refresh || b.fail_flag || b.unprotected);
    af = flags && (a.refresh || a.fail_flag || a.unprotected);
    if (bf != af) return bf;
    if (b.valid_count != a.valid_count) return b.valid_count < a.valid_count;
    if (b.erase_count != a.erase_count) return b.erase_count < a.erase_count;
    return bi < ai;
  endfunction

  // Plain search over the snapshot of one pass
  function automatic void judge(ref pass_t p);
    int emax;
    int emin;
    p.normal = -1;
    p.plain = -1;
    p.wl = -1;
    emax = -1;
    emin = 1 << 20;
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (snap[sb].state == SB_CLOSED || (snap[sb].state == SB_OPEN && snap[sb].left_open)) begin
        if (p.normal < 0 || norm_less(snap[sb], sb, snap[p.normal], p.normal)) p.normal = sb;
        if (p.plain < 0 || norm_less(snap[sb], sb, snap[p.plain], p.plain, 1'b0)) p.plain = sb;
        if (p.wl < 0 || snap[sb].erase_count < snap[p.wl].erase_count) p.wl = sb;
      end
      if (snap[sb].state != SB_RETIRED) begin
        if (int'(snap[sb].erase_count) > emax) emax = snap[sb].erase_count;
        if (int'(snap[sb].erase_count) < emin) emin = snap[sb].erase_count;
      end
    end
    p.wear_valid = (emax >= 0);
    p.spread = emax - emin;
    p.gains = 1'b1;
    if (p.normal >= 0) begin
      p.normal_flagged = snap[p.normal].refresh || snap[p.normal].fail_flag ||
          snap[p.normal].unprotected;
      p.normal_count = snap[p.normal].valid_count;
      p.gains = !space_known_tb || (p.normal_count <= space_gain_limit_tb);
    end
    if (p.wl >= 0) p.wl_count = snap[p.wl].valid_count;
    if (p.plain >= 0) p.plain_count = snap[p.plain].valid_count;
  endfunction

  // GC superblocks that a victim's valid units fill, counted up to three
  function automatic int need_tb(input int count);
    if (count <= next_capacity_tb) return 1;
    if (count <= 2 * next_capacity_tb) return 2;
    return 3;
  endfunction

  // The free superblocks take a victim of one superblock into an empty engine, and a larger one
  // only when they hold all it needs
  function automatic bit fits_tb(input int count, input int free);
    return need_tb(count) == 1 || need_tb(count) <= free;
  endfunction

  // Expected claim of a pass, -1 for none; wl tells a wear-leveling pick, and other names a
  // second claim that is also right while the normal count is unknown
  function automatic int expect_pick(input pass_t p, output bit wl, output int other);
    int blocked;
    int normal;
    wl = 1'b0;
    other = -1;
    blocked = -1;
    if (p.quiesce && !p.credit_wait && !p.sb_wait && !(p.rebuild_wait && p.free_count <= 2)) begin
      return -1;
    end

    // A flagged victim that the free superblocks cannot take is passed over, and a pass ordered
    // without flags can pick the first victim of that order instead
    if (p.normal >= 0 && p.normal_flagged) begin
      if (fits_tb(p.normal_count, p.free_count)) return p.normal;
      blocked = p.normal;
      p.normal = p.plain;
      p.normal_flagged = 1'b0;
      p.normal_count = p.plain_count;
      p.gains = !space_known_tb || (p.plain_count <= space_gain_limit_tb);
    end
    if (p.free_count > p.gc_start && !(p.rebuild_wait && p.free_count <= 2)) return -1;

    // A normal victim that is not flagged must gain space
    normal = (p.gains && p.normal != blocked) ? p.normal : -1;
    if (p.wl >= 0 && p.wear_valid && p.spread > int'(cfg.wl_threshold) && !p.credit_wait &&
        fits_tb(p.wl_count, p.free_count)) begin
      if (!normals_known) begin
        other = p.wl;
        return normal;
      end
      if (normals >= int'(cfg.wl_ratio)) begin
        // A victims' need in the engine can still leave the pick to the normal victim
        wl = 1'b1;
        if (need_tb(p.wl_count) > 1) other = normal;
        return p.wl;
      end
    end
    return normal;
  endfunction

  // Credits of a victim: the data units it frees. A superblock left open frees a whole
  // superblock, sized from the last open or from every die, and its record has no data pages.
  function automatic int credit_of(input int sb, input int count);
    int units;
    if (!sb_left_open[sb]) return 4 * rec_pages[sb] - count;
    units = space_known_tb ? space_capacity_tb : full_units_tb;
    return (units > count) ? units - count : 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      claim_ready <= 1'b0;
      claim_rsp_valid <= 1'b0;
      word = 0;
      claim_delay = 0;
      claim_seen = 1'b0;
      passes.delete();
    end else begin
      // Change the free count and credit wait only now and then
      if (cycle >= knob_cycle) begin
        knob_prev  = cycle;
        knob_cycle = cycle + (scan_restart ? 3000 : 300) + ($urandom % 300);
        free_count  <= (BlockW + 1)'((free_force >= 0) ? free_force : count_free());
        credit_wait <= chance(30);
        sb_wait <= chance(20);
      end

      // Stream one word, with gaps
      if (scan_valid) begin
        for (int slot = 0; slot < SbPerWord; slot++) begin
          int sb;
          sb = scan.word * SbPerWord + slot;
          if (sb < NumBlocks) snap[sb] = scan.entry[slot];
        end
        if (scan.word == 0) pass_now.start_cycle = cycle;
        if (scan.word == SbWords - 1) begin
          pass_now.end_cycle = cycle;
          pass_now.stamp = stamp_next;
          pass_now.free_count = free_count;
          pass_now.gc_start = int'(cfg.gc_start);
          pass_now.credit_wait = credit_wait;
          pass_now.sb_wait = sb_wait;
          pass_now.quiesce = cfg.quiesce;
          pass_now.rebuild_wait = job_valid && !job_ready;
          pass_now.stable = (cycle + 20 < knob_cycle) &&
              (scan_restart ? (cycle > knob_prev + 100) : (cycle > knob_cycle - 200)) &&
              (cycle > rb_wait_cycle + 20);
          judge(pass_now);
          for (int sb = 0; sb < NumBlocks; sb++) begin
            if (sb_victim[sb] && !sb_fenced[sb] && sb_open_units[sb] == 0 &&
                sb_clean_cycle[sb] != 0 && pass_now.start_cycle + ScanLead > sb_clean_cycle[sb]) begin
              sb_fenced[sb] = 1'b1;
              sb_fence[sb]  = stamp_next;
              sb_zero_cycle[sb] = cycle;
            end
          end
          passes.push_back(pass_now);
          if (passes.size() > 64) void'(passes.pop_front());
          passes_seen++;
        end
      end
      scan_valid <= 1'b0;
      if ((measure || chance(90)) && cycle >= scan_from) begin
        if (scan_restart && word != 0 && chance(30)) load_table();
        scan_valid <= 1'b1;
        scan.word  <= ($clog2(SbWords))'(word);
        for (int slot = 0; slot < SbPerWord; slot++) begin
          int sb;
          sb = word * SbPerWord + slot;
          scan.entry[slot] <= (sb < NumBlocks) ? table_q[sb] : PastEntry;
        end
        word = (word == SbWords - 1) ? 0 : word + 1;
      end

      // A rebuild job claims its superblock to relocating and back to closed
      if (claim_valid && !claim_seen && rb_active && rb_accepted && int'(claim.sb) == rb_sb &&
          (!sb_victim[rb_sb] || rb_victim_took)) begin
        claim_seen = 1'b1;
        claim_kind = KIND_NONE;
        if (!((claim.from_state == SB_CLOSED && claim.to_state == SB_RELOCATING && !rb_taken) ||
              (claim.from_state == SB_RELOCATING && claim.to_state == SB_CLOSED && rb_taken))) begin
          fail($sformatf("rebuild claim from %0d to %0d, taken %0d", claim.from_state,
                         claim.to_state, rb_taken));
        end
      end

      // Check each claim against the pass that it follows
      if (claim_valid && !claim_seen) begin
        bit found;
        claim_seen = 1'b1;
        claim_kind = KIND_EITHER;
        found = 1'b0;
        foreach (passes[i]) begin
          if (passes[i].end_cycle + ClaimDelay == cycle) begin
            bit wl;
            int pick;
            int other;
            found = 1'b1;
            pick  = expect_pick(passes[i], wl, other);
            if (passes[i].stable && pick != int'(claim.sb) && other != int'(claim.sb)) begin
              fail($sformatf(
                   "claim of %0d, the pass picks %0d (wl %0d normal %0d flagged %0d)",
                   claim.sb,
                   pick,
                   passes[i].wl,
                   passes[i].normal,
                   passes[i].normal_flagged
                   ));
            end
            if (pick == int'(claim.sb) && int'(claim.sb) != passes[i].plain) begin
              credit_expect.push_back(credit_of(
                  claim.sb, wl ? passes[i].wl_count : passes[i].normal_count));
            end else begin
              credit_expect.push_back(credit_of(
                  claim.sb, (int'(claim.sb) == passes[i].normal) ? passes[i].normal_count :
                  (int'(claim.sb) == passes[i].wl) ? passes[i].wl_count : passes[i].plain_count));
            end

            // Note the kind of the claim, counted only once it is granted. The first victim of
            // the order without flags is a normal one, unless it is also the wear-leveling one.
            if (int'(claim.sb) == passes[i].plain && int'(claim.sb) != passes[i].normal) begin
              claim_kind = (int'(claim.sb) == passes[i].wl) ? KIND_EITHER : KIND_NORMAL;
            end else if (int'(claim.sb) == passes[i].wl && int'(claim.sb) != passes[i].normal) begin
              claim_kind = KIND_WL;
            end else if (int'(claim.sb) == passes[i].normal && int'(claim.sb) != passes[i].wl) begin
              claim_kind = KIND_NORMAL;
            end else if (passes[i].stable && pick == int'(claim.sb) && other < 0) begin
              claim_kind = wl ? KIND_WL : KIND_NORMAL;
            end
          end
        end
        if (!found) fail($sformatf("claim of %0d follows no pass end", claim.sb));

        // A superblock left open is claimed from open, every other victim from closed
        if (claim.from_state != (sb_left_open[claim.sb] ? SB_OPEN : SB_CLOSED) ||
            claim.to_state != SB_RELOCATING) begin
          fail($sformatf("claim of %0d from %s to %s, left open %0d", claim.sb,
                         claim.from_state.name(), claim.to_state.name(), sb_left_open[claim.sb]));
        end
      end

      // Test and set
      if (claim_rsp_valid && claim_rsp_ready) claim_rsp_valid <= 1'b0;
      if (claim_valid && claim_ready) begin
        claim_ready <= 1'b0;
        claim_seen  = 1'b0;
        claim_delay = 1 + $urandom % 3;
        claim_rsp.sb <= claim.sb;
        claim_rsp.granted <= (table_q[claim.sb].state == claim.from_state);
        claim_rsp_take = (table_q[claim.sb].state == claim.from_state) &&
            (claim.from_state inside {SB_CLOSED, SB_OPEN}) && (claim.to_state == SB_RELOCATING);
        claim_rsp_victim = 1'b0;
        if (rb_active && rb_accepted && int'(claim.sb) == rb_sb &&
            (!sb_victim[rb_sb] || rb_victim_took)) begin
          // Rebuild claims move the state both ways and leave the victim models alone
          if (table_q[claim.sb].state == claim.from_state) begin
            table_q[claim.sb].state = claim.to_state;
            if (claim.to_state == SB_RELOCATING) rb_taken = 1'b1;
            else rb_returned = 1'b1;
          end else begin
            rb_refused = 1'b1;
          end
        end else if (table_q[claim.sb].state == claim.from_state &&
                     claim.from_state inside {SB_CLOSED, SB_OPEN}) begin
          table_q[claim.sb].state = SB_RELOCATING;
          sb_victim[claim.sb] = 1'b1;
          if (sb_left_open[claim.sb]) left_open_claimed[claim.sb] = cycle;
          claim_rsp_victim = 1'b1;
          victim_grants++;
          if (rb_active && int'(claim.sb) == rb_sb) rb_victim_took = 1'b1;
          sb_clean_cycle[claim.sb] = cycle;

          // Count victims as the unit does, granted claims only
          if (claim_kind == KIND_WL) begin
            normals = 0;
            normals_known = 1'b1;
          end else if (claim_kind == KIND_NORMAL) begin
            if (normals < 255) normals++;
          end else if (claim_kind == KIND_EITHER) begin
            normals_known = 1'b0;
          end
        end else begin
          void'(credit_expect.pop_back());
        end
      end else begin
        claim_ready <= claim_valid && chance(100 - bp);
      end
      if (claim_delay > 0) begin
        claim_delay--;
        if (claim_delay == 0) claim_rsp_valid <= 1'b1;
      end
    end
  end

  // Credits follow the granted victims in order
  always @(posedge clk) begin
    if (rst_n && credit_valid) begin
      if (credit_expect.size() == 0) fail("credit without a victim");
      else begin
        int want;
        want = credit_expect.pop_front();
        if (want == 0) zero_credits++;
        if (credit != ValidCountW'(want)) fail($sformatf("credit %0d, expected %0d", credit, want));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM: superblock records
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    axi_req_t req;
  } burst_t;

  burst_t dram_q[$];
  bit dram_stale[$];
  int dram_beat;
  bit dram_err;
  longint unsigned busy_other_until;
  bit ar_valid_prev;
  bit busy_prev;

  // A read that meets the close's record write unanswered gets the record as written at open
  function automatic logic [AxiDataW-1:0] record_beat(input int sb, input int beat,
                                                      input bit stale_read);
    bit stale;
    sb_record_t record;
    logic [SbRecordBytes*8-1:0] bits;
    stale = stale_read;
    record = '0;
    record.member = MaxDies'(rec_member[sb]);
    record.retired = MaxDies'(rec_retired[sb]);
    record.rotation = GroupPosW'(rec_rot[sb]);
    stale = stale || (sb_left_open[sb] && !sb_close_written[sb]);
    record.summary_row = stale ? '0 : PageW'(rec_sum_row[sb]);
    record.data_pages = stale ? '0 : PageSeqW'(rec_pages[sb]);
    bits = record;
    record_beat = bits[beat*AxiDataW+:AxiDataW];
  endfunction

  // Four entries of the L2P table in DRAM, unmapped where nothing was written
  function automatic logic [AxiDataW-1:0] l2p_beat(input longint unsigned beat);
    for (int lane = 0; lane < SectorsPerPage; lane++) begin
      int unsigned lba;
      lba = int'(beat) * SectorsPerPage + lane;
      l2p_beat[lane*EntryW+:EntryW] = l2p.exists(lba) ? l2p[lba] : L2pUnmapped;
    end
  endfunction

  // Record writes of the metadata unit without a response: the close of each superblock that
  // populate() fills, and others now and then
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_write_busy <= 1'b0;
      busy_other_until = 0;
      ar_valid_prev = 1'b0;
      busy_prev = 1'b0;
    end else begin
      bit busy;
      bit record_ar;
      record_ar = dram_ar_valid && (dram_ar.id == RecordReadId);
      if (record_ar && !ar_valid_prev && busy_prev) begin
        fail("record read sent while a record write was unanswered");
      end
      ar_valid_prev = record_ar;
      busy_prev = rec_write_busy;
      if (chance(2)) busy_other_until = cycle + 1 + $urandom % 40;
      busy = (cycle < busy_other_until);
      for (int sb = 0; sb < NumBlocks; sb++) begin
        if (cycle < rec_write_until[sb]) busy = 1'b1;
      end
      rec_write_busy <= busy;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_ar_ready <= 1'b0;
      dram_r_valid  <= 1'b0;
      dram_q.delete();
      dram_stale.delete();
      dram_beat = 0;
    end else begin
      if (dram_ar_valid && dram_ar_ready && dram_ar.id == L2pReadId) begin
        bit walker;
        longint unsigned offset;

        // An L2P walk stands in for the summary of a superblock left open, and reads the table
        // in bursts that stay inside 256-byte blocks
        walker = 1'b0;
        for (int sb = 0; sb < NumBlocks; sb++) begin
          walker |= sb_victim[sb] && sb_left_open[sb] && table_q[sb].state == SB_RELOCATING;
        end
        if (!walker) fail("L2P walk read while no superblock left open is relocating");
        offset = dram_ar.addr - L2pBase;
        if (dram_ar.addr < L2pBase || offset[3:0] != 0 ||
            offset + 16 * (dram_ar.len + 1) > longint'(cfg.capacity) * 4 + 12 ||
            offset[7:4] + dram_ar.len > 15) begin
          fail($sformatf("L2P walk read at %h, %0d beats", dram_ar.addr, dram_ar.len + 1));
        end
        if (offset == 0) left_open_walks++;
        dram_q.push_back('{due: cycle + 5 + $urandom % 30, req: dram_ar});
        dram_stale.push_back(1'b0);
      end else if (dram_ar_valid && dram_ar_ready) begin
        int sb;
        sb = (dram_ar.addr - RecordBase) >> SbRecordShift;
        if (dram_ar.addr != RecordBase + (AxiAddrW'(sb) << SbRecordShift) || dram_ar.len != 7 ||
            sb >= NumBlocks || dram_ar.id != RecordReadId) begin
          fail($sformatf("record read at %h", dram_ar.addr));
        end
        if (rb_active && sb == rb_sb && !rb_taken && !rb_refused && !rb_victim_took) begin
          fail("rebuild record read before the claim of its superblock was answered");
        end
        dram_q.push_back('{due: cycle + 5 + $urandom % 30, req: dram_ar});
        dram_stale.push_back(cycle < rec_write_until[sb]);
      end
      dram_ar_ready <= chance(100 - bp);
      if (dram_r_valid && dram_r_ready) dram_r_valid <= 1'b0;
      if ((!dram_r_valid || dram_r_ready) && dram_q.size() > 0 && dram_q[0].due <= cycle &&
          (measure || chance(
              100 - bp
          ))) begin
        int sb;
        dram_r_valid <= 1'b1;
        dram_r.id <= dram_q[0].req.id;
        if (dram_q[0].req.id == L2pReadId) begin
          dram_r.data <= l2p_beat(((dram_q[0].req.addr - L2pBase) >> 4) + dram_beat);
        end else begin
          sb = (dram_q[0].req.addr - RecordBase) >> SbRecordShift;
          dram_r.data <= record_beat(sb, dram_beat, dram_stale[0]);
        end
        dram_r.resp <= chance(err_pct) ? AxiRespSlvErr : AxiRespOkay;
        dram_r.last <= (dram_beat == int'(dram_q[0].req.len));
        if (dram_beat == int'(dram_q[0].req.len)) begin
          dram_beat = 0;
          void'(dram_q.pop_front());
          void'(dram_stale.pop_front());
        end else dram_beat++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer: what each GC handle holds
  // ---------------------------------------------------------------------------

  typedef enum int {
    BK_NONE,
    BK_SUMMARY,
    BK_DATA
  } buf_kind_e;

  buf_kind_e buf_kind[int unsigned];
  logic [EntryW-1:0] buf_tag[int unsigned];
  int buf_sb[int unsigned];
  int buf_page[int unsigned];
  int buf_sector[int unsigned];
  burst_t buf_q[$];
  int buf_beat;
  int buf_pick;

  function automatic logic [AxiDataW-1:0] summary_beat(input int unsigned handle, input int beat);
    int sb;
    int seq;
    sb  = buf_sb[handle];
    seq = buf_page[handle] * 1024 + buf_sector[handle] * 256 + beat;
    for (int sector = 0; sector < SectorsPerPage; sector++) begin
      summary_beat[sector*LbaW+:LbaW] = (seq < rec_pages[sb]) ? p2l[p2l_key(sb, seq, sector)] :
          L2pUnmapped;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ar_ready <= 1'b0;
      buf_r_valid  <= 1'b0;
      buf_q.delete();
      buf_beat = 0;
      buf_pick = -1;
    end else begin
      if (buf_ar_valid && buf_ar_ready) begin
        int unsigned handle;
        buf_seen++;
        handle = (buf_ar.addr - BufferBase) >> UnitShift;
        if (buf_ar.len != SummaryBurstBeats - 1 ||
            buf_ar.addr[$clog2(SummaryBurstBeats)+3:0] != 0) begin
          fail("buffer burst not 4 aligned beats");
        end
        if (!buf_kind.exists(handle) || buf_kind[handle] != BK_SUMMARY) begin
          fail($sformatf("buffer read of handle %0h that holds no summary", handle));
        end
        buf_q.push_back('{due: cycle + (slow_fetch ? 200 + $urandom % 600 : 3 + $urandom % 40),
                          req: buf_ar});
      end
      buf_ar_ready <= measure || chance(100 - bp);
      if (buf_r_valid && buf_r_ready) buf_r_valid <= 1'b0;

      // Bursts of different ids may overtake each other
      if (buf_pick < 0 && buf_q.size() > 0) begin
        buf_pick = 0;
        if (buf_q.size() > 1 && buf_q[1].req.id != buf_q[0].req.id && chance(50)) buf_pick = 1;
        if (buf_q[buf_pick].due > cycle) buf_pick = -1;
      end
      if ((!buf_r_valid || buf_r_ready) && buf_pick >= 0 && (measure || chance(100 - bp))) begin
        int unsigned handle;
        int offset;
        handle = (buf_q[buf_pick].req.addr - BufferBase) >> UnitShift;
        offset = ((buf_q[buf_pick].req.addr - BufferBase) & 12'hfff) >> 4;
        buf_r_valid <= 1'b1;
        buf_r.id <= buf_q[buf_pick].req.id;
        buf_r.data <= summary_beat(handle, offset + buf_beat);
        buf_r.resp <= chance(err_pct) ? AxiRespSlvErr : AxiRespOkay;
        buf_r.last <= (buf_beat == SummaryBurstBeats - 1);
        if (buf_beat == SummaryBurstBeats - 1) begin
          buf_beat = 0;
          buf_q.delete(buf_pick);
          buf_pick = -1;
        end else buf_beat++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer: data of error beats
  // ---------------------------------------------------------------------------

  // Invert the data of every beat answered with an error, because such a beat
  // carries no valid data. The inversion draws no random numbers, so the seeds
  // keep their scenarios.
  always_comb begin
    buf_r_dut = buf_r;
    if (buf_r.resp != AxiRespOkay) buf_r_dut.data = ~buf_r.data;
  end

  // ---------------------------------------------------------------------------
  // Map arbiter: lookups answered from the L2P table
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    map_req_t req;
  } map_item_t;

  map_item_t map_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_req_ready <= 1'b0;
      map_rsp_valid <= 1'b0;
      map_q.delete();
    end else begin
      if (map_req_valid && map_req_ready) begin
        map_seen++;
        if (map_req.op != MAP_LOOKUP || map_req.src != MSRC_GC) fail("map request not a GC lookup");
        if (map_req.lba == L2pUnmapped) fail("lookup of an unmapped summary entry");
        map_q.push_back('{due: cycle + 2 + $urandom % (measure ? 4 : 60), req: map_req});
      end
      map_req_ready <= measure || chance(100 - bp);
      if (map_rsp_valid && map_rsp_ready) map_rsp_valid <= 1'b0;
      if (!map_rsp_valid || map_rsp_ready) begin
        foreach (map_q[i]) begin
          if (map_q[i].due <= cycle) begin
            map_rsp_valid <= 1'b1;
            map_rsp.src <= MSRC_GC;
            map_rsp.ctx <= map_q[i].req.ctx;
            map_rsp.op <= MAP_LOOKUP;
            map_rsp.old_entry <= l2p.exists(map_q[i].req.lba) ? l2p[map_q[i].req.lba] : L2pUnmapped;
            map_rsp.applied <= 1'b0;
            map_rsp.error <= 1'b0;
            map_q.delete(i);
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler address reads and reconstruction
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    rd_req_t req;
    logic [SectorsPerPage-1:0] bad;
  } read_t;

  typedef struct {
    longint unsigned due;
    rd_req_t req;
    int sector;
    bit ok;
  } recon_t;

  read_t read_q[$];
  recon_t recon_q[$];

  // Handles busy from their read until the unit's page has programmed and every forward is
  // released
  bit h_busy[int unsigned];
  bit h_programmed[int unsigned];
  longint unsigned h_fwd_cycle[int unsigned];
  int h_fwd[int unsigned];
  bit h_summary[int unsigned];

  // A failed reconstruction frees its handle once the unit has taken the result
  bit recon_lost_pending;
  int unsigned recon_lost_handle;

  function automatic void fill_sector(input rd_req_t req, input int sector);
    int unsigned handle;
    handle = req.handle[sector];
    if (req.ctx[RdCtxW-1]) begin
      buf_kind[handle] = BK_SUMMARY;
      buf_sb[handle] = req.addr.block;
      buf_sector[handle] = sector;
      buf_page[handle] = -1;
      for (int j = 0; j < pos_count[req.addr.block]; j++) begin
        if (pos_die[req.addr.block][j] == int'(req.addr.die)) buf_page[handle] = j;
      end
    end else begin
      buf_kind[handle] = BK_DATA;
      buf_tag[handle]  = {req.addr.die, req.addr.block, req.addr.page, SectorW'(sector)};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready <= 1'b0;
      rd_cpl_valid <= 1'b0;
      recon_valid <= 1'b0;
      recon_lost_pending = 1'b0;
      read_q.delete();
      recon_q.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        read_t item;
        int sb;
        sb = rd.addr.block;
        if (rd.src != RSRC_GC) fail("address read not from GC");
        rd_seen++;
        if (rb_active && sb == rb_sb && !rb_victim_took) begin
          if (!rd.ctx[RdCtxW-1] && int'(rd.addr.die) != rb_die) begin
            fail($sformatf("rebuild read of die %0d, the filter is %0d", rd.addr.die, rb_die));
          end
        end else if (!sb_victim[sb]) begin
          fail($sformatf("address read of superblock %0d, not a victim", sb));
        end
        if (rd.ctx[RdCtxW-1] && sb_left_open[sb]) begin
          fail($sformatf("summary read at row %0d of %0d, which has no summary row", rd.addr.page,
                         sb));
        end else if (rd.ctx[RdCtxW-1]) begin
          if (rd.addr.page != PageW'(rec_sum_row[sb]) || rd.sector_mask != 4'hf) begin
            fail($sformatf("summary read at row %0d of %0d", rd.addr.page, sb));
          end
        end else if (int'(rd.addr.page) >= rec_sum_row[sb]) begin
          fail("source read past the data rows");
        end
        for (int sector = 0; sector < SectorsPerPage; sector++) begin
          if (rd.sector_mask[sector]) begin
            int unsigned handle;
            handle = rd.handle[sector];
            if (handle < GcBase || handle >= GcBase + cfg.gc_handle_count) begin
              fail($sformatf("handle %0h outside the GC range", handle));
            end
            if (h_busy.exists(handle) && h_busy[handle]) begin
              fail($sformatf("handle %0h taken while still in use", handle));
            end
            h_busy[handle] = !rd.ctx[RdCtxW-1];
            h_summary[handle] = rd.ctx[RdCtxW-1];
            h_programmed[handle] = 1'b0;
            buf_kind[handle] = BK_NONE;
          end
        end
        item.due = cycle + 4 + $urandom % (measure ? 8 : 80);
        if (slow_fetch && rd.ctx[RdCtxW-1]) item.due = cycle + 1000 + $urandom % 3000;
        item.req = rd;
        item.bad = '0;
        if (chance(uncorr_pct)) item.bad = rd.sector_mask & SectorsPerPage'($urandom);
        read_q.push_back(item);
      end
      rd_ready <= measure || chance(100 - bp);

      if (rd_cpl_valid && rd_cpl_ready) rd_cpl_valid <= 1'b0;
      if (!rd_cpl_valid || rd_cpl_ready) begin
        foreach (read_q[i]) begin
          if (read_q[i].due <= cycle) begin
            read_t item;
            item = read_q[i];
            read_q.delete(i);
            for (int sector = 0; sector < SectorsPerPage; sector++) begin
              if (item.req.sector_mask[sector] && !item.bad[sector]) fill_sector(item.req, sector);
              if (item.bad[sector]) begin
                recon_q.push_back('{due: cycle + 10 + $urandom % 100, req: item.req,
                                  sector: sector, ok: item.req.ctx[RdCtxW-1] || !chance(lost_pct)
                                  });
              end
            end
            rd_cpl_valid <= 1'b1;
            rd_cpl.src <= RSRC_GC;
            rd_cpl.ctx <= item.req.ctx;
            rd_cpl.status <= (item.bad != '0) ? RD_UNCORR : RD_OK;
            rd_cpl.uncorr_mask <= item.bad;
            rd_cpl.fwd_handle <= '0;
            rd_cpl.fwd_gc <= 1'b0;
            break;
          end
        end
      end

      if (recon_valid && recon_ready) begin
        recon_valid <= 1'b0;
        if (recon_lost_pending) h_busy[recon_lost_handle] = 1'b0;
        recon_lost_pending = 1'b0;
      end
      if (!recon_valid || recon_ready) begin
        foreach (recon_q[i]) begin
          if (recon_q[i].due <= cycle) begin
            recon_t item;
            item = recon_q[i];
            recon_q.delete(i);
            if (item.ok) fill_sector(item.req, item.sector);
            else begin
              logic [EntryW-1:0] src;
              recon_lost_pending = !item.req.ctx[RdCtxW-1];
              recon_lost_handle  = item.req.handle[item.sector];
              src = {
                item.req.addr.die, item.req.addr.block, item.req.addr.page, SectorW'(item.sector)
              };
              lost_source[src] = 1'b1;
            end
            recon_valid <= 1'b1;
            recon.src <= RSRC_GC;
            recon.ctx <= item.req.ctx;
            recon.status <= item.ok ? RD_OK : RD_UNCORR;
            recon.uncorr_mask <= SectorsPerPage'(1) << item.sector;
            recon.fwd_handle <= '0;
            recon.fwd_gc <= 1'b0;
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator: GC units, commit after delays, forwards and releases
  // ---------------------------------------------------------------------------

  typedef struct {
    gc_unit_t unit;
    longint unsigned taken;
    int unsigned seq;
  } taken_t;

  // Units gather in pages of four, or fewer at a pad request. A page reports its handles once
  // it has programmed, in any order, and a unit commits only after that.
  typedef struct {
    gc_unit_t units[$];
    int unsigned seqs[$];
    longint unsigned due;
  } page_t;

  taken_t alloc_q[$];
  page_t open_page;
  page_t issued_q[$];
  page_t sending;
  bit seq_programmed[int unsigned];
  bit offering;

  // With +hold_commit nothing commits until more units than the pool holds have been handed
  // over, lost units aside, which the unit can do only by taking back handles of programmed
  // pages
  localparam longint unsigned HoldLimit = 40000;
  bit hold_commit;
  bit holding;
  int unsigned next_seq;
  int pages_done;
  int unsigned commit_count;
  bit pad_seen;
  bit pad_last;
  logic [HandleW-1:0] fwd_q[$];
  typedef struct {
    longint unsigned due;
    logic [HandleW-1:0] handle;
  } release_t;
  release_t rel_q[$];
  bit rel_stray;
  bit stray_mode;
  bit strays_stopped;
  int unsigned stray_expect[$];
  int strays_sent;
  int strays_logged;
  int pad_count;

  // Pads requested while the job of the last unit taken still had units to come
  int mid_job_pads;
  int filled_pads;
  int last_unit_sb;

  // A source of the superblock that the map still holds and no unit has carried yet
  function automatic bit units_to_come(input int sb);
    foreach (l2p[lba]) begin
      if (l2p[lba] != L2pUnmapped && l2p[lba] != L2pLost &&
          l2p[lba][PageW+SectorW+:BlockW] == BlockW'(sb) && !relocated.exists(l2p[lba])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void commit_unit(input gc_unit_t u);
    int sb;
    sb = u.source.block;
    if (l2p.exists(u.lba) && l2p[u.lba] == u.source) begin
      l2p[u.lba] = u.lost ? L2pLost : {DieW'(0), BlockW'(DestSb), PageW'(0), SectorW'(0)};
      table_q[sb].valid_count = table_q[sb].valid_count - 1'b1;
    end
    sb_open_units[sb]--;
    if (sb_open_units[sb] == 0) sb_clean_cycle[sb] = cycle;
  endfunction

  function automatic void issue_page();
    open_page.due = cycle + 10 + $urandom % (measure ? 20 : 300);
    issued_q.push_back(open_page);
    open_page.units.delete();
    open_page.seqs.delete();
  endfunction

  // A page reports only once its forwards have reached the unit, as the scheduler forwards a
  // read only while the page's program is pending
  function automatic bit page_ready_to_report(input page_t page);
    if (page.due > cycle) return 1'b0;
    foreach (page.units[u]) begin
      logic [HandleW-1:0] handle;
      handle = page.units[u].handle;
      foreach (fwd_q[f]) if (fwd_q[f] == handle) return 1'b0;
      if (h_fwd_cycle.exists(handle) && h_fwd_cycle[handle] + 4 > cycle) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_ready <= 1'b0;
      committed  <= '0;
      commit_count = 0;
      alloc_q.delete();
      open_page.units.delete();
      open_page.seqs.delete();
      issued_q.delete();
      done_valid <= 1'b0;
      pages_out <= 1'b0;
      fwd_q.delete();
      fwd_valid <= 1'b0;
      rel_valid <= 1'b0;
      pad_last = 1'b0;
      pad_seen = 1'b0;
    end else begin
      if (unit_valid && unit_ready) begin
        int sb;
        sb = unit.source.block;
        units_total++;
        if (rb_active && sb == rb_sb && !rb_victim_took) begin
          if (int'(unit.source.die) != rb_die) fail("rebuild unit from another die");
        end else if (!sb_victim[sb]) begin
          fail($sformatf("unit from superblock %0d, not a victim", sb));
        end
        if (relocated.exists(unit.source))
          fail($sformatf("source %h relocated twice", unit.source));
        relocated[unit.source] = 1'b1;
        if (!l2p.exists(unit.lba) || l2p[unit.lba] != unit.source) begin
          fail($sformatf(
               "unit of LBA %0d from %h, which the map does not hold", unit.lba, unit.source));
        end
        if (unit.lost) begin
          lost_expected++;
          if (!lost_source.exists(unit.source)) fail("unit marked lost without a failed rebuild");
          if (unit.handle != PadHandle) fail("lost unit without the pad handle");
        end else begin
          if (lost_source.exists(unit.source)) fail("unit not marked lost after a failed rebuild");
          if (!buf_kind.exists(
                  unit.handle
              ) || buf_kind[unit.handle] != BK_DATA || buf_tag[unit.handle] != unit.source) begin
            fail($sformatf(
                 "handle %0h of LBA %0d does not hold the data of %h",
                 unit.handle,
                 unit.lba,
                 unit.source
                 ));
          end
          if (chance(fwd_pct)) begin
            int reads;
            reads = 1 + $urandom % 3;
            repeat (reads) fwd_q.push_back(unit.handle);
          end
        end
        sb_open_units[sb]++;
        last_unit_sb = sb;
        alloc_q.push_back('{unit: unit, taken: cycle, seq: next_seq});
        open_page.units.push_back(unit);
        open_page.seqs.push_back(next_seq);
        next_seq++;
        if (open_page.units.size() == SectorsPerPage) issue_page();
      end
      unit_ready <= measure || chance(100 - bp);

      // Forward host reads to handles of units not yet committed
      fwd_valid  <= 1'b0;
      if (fwd_q.size() > 0 && chance(50)) begin
        logic [HandleW-1:0] handle;
        handle = fwd_q.pop_front();
        fwd_valid  <= 1'b1;
        fwd_handle <= handle;
        h_fwd[handle] = h_fwd.exists(handle) ? h_fwd[handle] + 1 : 1;
        h_fwd_cycle[handle] = cycle;
        rel_q.push_back('{due: cycle + 20 + $urandom % 3000, handle: handle});
      end

      // Commit whole groups, or everything after a pad request
      if (pad_req && !pad_last) begin
        pad_seen = 1'b1;
        pad_count++;
        if (last_unit_sb >= 0 && sb_victim[last_unit_sb] && units_to_come(last_unit_sb)) begin
          mid_job_pads++;
          if (slow_fetch) begin
            $display("cycle %0d: pad request with units of superblock %0d still to come", cycle,
                     last_unit_sb);
          end
        end
        if (open_page.units.size() != 0) filled_pads++;
        if (open_page.units.size() != 0) issue_page();
      end

      // Report programmed pages, the units outside the pool with the pad handle
      offering = done_valid && !done_ready;
      if (done_valid && done_ready) begin
        done_valid <= 1'b0;
        pages_done++;
        foreach (sending.units[u]) begin
          seq_programmed[sending.seqs[u]] = 1'b1;
          if (!sending.units[u].lost) h_programmed[sending.units[u].handle] = 1'b1;
        end
      end
      if ((!done_valid || done_ready) && issued_q.size() > 0 && (measure || chance(70))) begin
        int pick;
        pick = (issued_q.size() > 1 && chance(30)) ? 1 : 0;
        if (page_ready_to_report(issued_q[pick])) begin
          sending = issued_q[pick];
          issued_q.delete(pick);
          offering = 1'b1;
          done_valid <= 1'b1;
          done_page  <= '0;
          foreach (sending.units[u]) begin
            done_page.handle[u] <= sending.units[u].handle;
            done_page.unit_mask[u] <= 1'b1;
          end
        end
      end
      pages_out <= (issued_q.size() != 0) || offering;
      pad_last = pad_req;
      if (fwd_q.size() == 0 && alloc_q.size() > 0 && alloc_q[0].taken + CommitLag <= cycle &&
          (alloc_q.size() >= 8 || pad_seen) && (measure || chance(
              30
          ))) begin
        int n;
        bit all_programmed;
        if (holding && units_total - lost_expected > int'(cfg.gc_handle_count)) begin
          $display("cycle %0d: %0d units handed over before the first commit, %0d handles",
                   cycle, units_total - lost_expected, cfg.gc_handle_count);
          holding = 1'b0;
        end else if (holding && cycle >= HoldLimit) begin
          fail($sformatf("%0d units handed over and none committed, %0d handles", units_total,
                         cfg.gc_handle_count));
          holding = 1'b0;
        end
        n = (alloc_q.size() >= 8) ? 8 : alloc_q.size();
        all_programmed = 1'b1;
        for (int i = 0; i < n; i++) all_programmed &= seq_programmed.exists(alloc_q[i].seq);
        if (!all_programmed || holding || commit_stop) n = 0;
        for (int i = 0; i < n; i++) commit_unit(alloc_q.pop_front().unit);
        commit_count += n;
        committed <= GcUnitSeqW'(commit_count);
        if (alloc_q.size() == 0) pad_seen = 1'b0;
      end

      // Releases come in any order, often long after the commit
      if (rel_valid && rel_ready) begin
        if (!rel_stray) h_fwd[rel.handle]--;
        rel_valid <= 1'b0;
        rel_stray <= 1'b0;
      end
      if ((!rel_valid || rel_ready) && stray_mode && !strays_stopped && chance(1)) begin
        int unsigned handle;

        // Release a handle with no forward outstanding, as after a reset
        handle = int'(cfg.gc_handle_base) + $urandom % int'(cfg.gc_handle_count);
        if (!h_fwd.exists(handle) || h_fwd[handle] == 0) begin
          rel_valid <= 1'b1;
          rel_stray <= 1'b1;
          rel.handle <= HandleW'(handle);
          stray_expect.push_back(handle);
          strays_sent++;
        end
      end else if (!rel_valid || rel_ready) begin
        foreach (rel_q[i]) begin
          if (rel_q[i].due <= cycle && chance(60)) begin
            rel_valid  <= 1'b1;
            rel.handle <= rel_q[i].handle;
            rel_q.delete(i);
            break;
          end
        end
      end

      // A handle is free once committed and released
      foreach (h_busy[handle]) begin
        if (h_busy[handle] && h_programmed[handle] && (!h_fwd.exists(
                handle
            ) || h_fwd[handle] == 0) && !(rel_valid && rel.handle == handle)) begin
          h_busy[handle] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Erases, erase results and the read stamps
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    erase_req_t req;
    bit ok;
  } erase_item_t;

  erase_item_t erase_q[$];
  bit [NumDies-1:0] erase_sent[NumBlocks];
  bit [NumDies-1:0] erase_failed[NumBlocks];
  int erase_open[NumBlocks];
  longint unsigned stamp_hold;

  // The pass that starts after the commit must end before reads stamped ahead of it finish
  function automatic void check_fence(input int sb);
    bit found;
    found = 1'b0;
    if (sb_open_units[sb] != 0) fail($sformatf("erase of %0d before its units committed", sb));
    if (table_q[sb].valid_count != 0)
      fail($sformatf("erase of %0d with valid count %0d", sb, table_q[sb].valid_count));
    if (sb_fenced[sb]) begin
      logic [StampW-1:0] gap;
      found = 1'b1;
      gap   = stamp_oldest - sb_fence[sb];
      if (gap[StampW-1]) fail($sformatf("erase of %0d before the read stamp fence", sb));
    end
    if (!found) fail($sformatf("erase of %0d without a full pass after its commit", sb));
    if (sb_fenced[sb] && !(clean_passes_done > 0 && clean_done_start > sb_zero_cycle[sb])) begin
      fail($sformatf("erase of %0d before a map-cache clean pass that started after cycle %0d",
                     sb, sb_zero_cycle[sb]));
    end
  endfunction

  // Map-cache clean passes: each starts some cycles after a request, or now and then unasked as
  // a firmware clean does, and lasts up to 300 cycles, or now and then up to 3,000, which is
  // longer than most read stamp fences. Only a pass that started after a victim's
  // count was seen at zero and has ended lets its erase go.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_pass_start <= 1'b0;
      clean_pass_end <= 1'b0;
      clean_running = 1'b0;
      clean_due = 0;
      clean_passes_done = 0;
      clean_done_start = 0;
    end else begin
      clean_pass_start <= 1'b0;
      clean_pass_end <= 1'b0;
      if (clean_running && cycle >= clean_due && !clean_pass_end) begin
        clean_pass_end <= 1'b1;
        clean_running = 1'b0;
        clean_done_start = clean_run_start;
        clean_passes_done++;
        clean_due = cycle + 1 + $urandom % 20;
      end else if (!clean_running && !clean_pass_end && cycle >= clean_due &&
                   (clean_pass_req || chance(1))) begin
        clean_pass_start <= 1'b1;
        clean_running = 1'b1;
        clean_run_start = cycle + 1;
        clean_due = cycle + 2 + (chance(20) ? $urandom % 3000 : $urandom % 300);
      end
    end
  end

  // The request stays up from the first ask until a pass starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_req_seen <= 1'b0;
    end else begin
      if (clean_req_seen && !clean_pass_req && !clean_pass_start) begin
        fail("clean pass request withdrawn before a pass started");
      end
      clean_req_seen <= clean_pass_req && !clean_pass_start;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_ready  <= 1'b0;
      ecpl_valid   <= 1'b0;
      erased_ready <= 1'b0;
      erase_q.delete();
    end else begin
      if (erase_valid && erase_ready) begin
        int sb;
        sb = erase.block;
        if (!sb_victim[sb] || !(table_q[sb].state inside {SB_RELOCATING, SB_RETIRED})) begin
          fail("erase of a superblock not relocating");
        end
        if (erase_sent[sb] == '0 && erase_open[sb] == 0) check_fence(sb);
        if (!rec_member[sb][erase.die] || rec_retired[sb][erase.die])
          fail("erase of a die not in use");
        if (erase_sent[sb][erase.die]) fail("die erased twice");
        erase_sent[sb][erase.die] = 1'b1;
        erase_open[sb]++;
        erase_q.push_back('{due: cycle + 5 + $urandom % 50, req: erase,
                          ok: !chance(erase_fail_pct)});
      end
      erase_ready <= chance(100 - bp);
      if (ecpl_valid && ecpl_ready) ecpl_valid <= 1'b0;
      if ((!ecpl_valid || ecpl_ready) && erase_q.size() > 0 && erase_q[0].due <= cycle) begin
        erase_item_t item;
        item = erase_q.pop_front();
        ecpl_valid <= 1'b1;
        ecpl <= '{die: item.req.die, block: item.req.block, ok: item.ok};
        if (!item.ok) erase_failed[item.req.block][item.req.die] = 1'b1;
        erase_open[item.req.block]--;
      end

      // Erase results as the metadata unit applies them
      if (erased_valid && erased_ready) begin
        int sb;
        sb = erased.block;
        if (!erased.ok) begin
          if (!erase_failed[sb][erased.die])
            fail("erase failure result for a die that did not fail");
          erase_failed[sb][erased.die] = 1'b0;
          rec_retired[sb][erased.die] = 1'b1;
          table_q[sb].state = SB_RETIRED;
        end else begin
          bit [NumDies-1:0] want;
          want = rec_member[sb] & ~rec_retired[sb];
          if (erase_failed[sb] != '0 || erase_open[sb] != 0) fail("erase ok before every result");
          for (int die = 0; die < NumDies; die++) begin
            if (want[die] && !erase_sent[sb][die])
              fail($sformatf("die %0d of %0d not erased", die, sb));
          end
          for (int die = 0; die < NumDies; die++) begin
            if (rec_member[sb][die] && !rec_retired[sb][die] && !erase_sent[sb][die]) begin
              fail("member die left unerased");
            end
          end
          for (int unsigned lba = 0; lba < next_lba; lba++) begin
            if (l2p.exists(lba) && maps_into(l2p[lba], sb)) begin
              fail($sformatf("LBA %0d still maps into erased superblock %0d", lba, sb));
            end
          end
          table_q[sb].state = SB_FREE;
          table_q[sb].valid_count = '0;
          if (table_q[sb].erase_count != '1) table_q[sb].erase_count++;
          table_q[sb].refresh = 1'b0;
          table_q[sb].unprotected = 1'b0;
          table_q[sb].left_open = 1'b0;
          if (sb_left_open[sb]) begin
            left_open_done++;
            $display("cycle %0d: superblock %0d left open erased, %0d cycles after its claim",
                     cycle, sb, cycle - left_open_claimed[sb]);
          end
          sb_left_open[sb] = 1'b0;
          erase_sent[sb] = '0;
          sb_victim[sb] = 1'b0;
          victims_done++;
          if (populated < victims_target + 4 && !need_running) populate(sb);
        end
      end
      erased_ready <= chance(100 - bp);
    end
  end

  // Stamps run ahead while reads are slow to finish. The oldest stamp falls no further behind
  // than the host reads that can be in flight, as in the front end, because an unbounded lag
  // makes every fence of a long run wait longer and at last wraps the stamp compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_next   <= '0;
      stamp_oldest <= '0;
    end else begin
      if (chance(20)) stamp_next <= stamp_next + 1'b1;
      if ((cycle >= stamp_hold || StampW'(stamp_next - stamp_oldest) >= StampW'(NumTags)) &&
          stamp_oldest != stamp_next) begin
        stamp_oldest <= stamp_oldest + 1'b1;
        if (chance(1)) stamp_hold = cycle + 200 + $urandom % 800;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_ready <= 1'b0;
    end else begin
      if (err_valid && err_ready) begin
        if (err.src != ERR_SRC_GC) fail("error entry from another source");
        if (err.code == ERR_AXI) axi_logged++;
        if (err.code == ERR_LOST) lost_logged++;
        else if (err.code == ERR_GC_PINNED && stray_expect.size() > 0 &&
                 int'(err.info) == stray_expect[0]) begin
          void'(stray_expect.pop_front());
          strays_logged++;
        end else if (err.code != ERR_AXI) begin
          fail($sformatf("unexpected error code %0d info %0d", err.code, err.info));
          if (err.code == ERR_NOT_EMPTY) begin
            for (int unsigned lba = 0; lba < next_lba; lba++) begin
              if (l2p.exists(
                      lba
                  ) && l2p[lba] != L2pUnmapped && l2p[lba] != L2pLost &&
                      l2p[lba][PageW+SectorW+:BlockW] == BlockW'(err.info)) begin
                $display("  LBA %0d still at %h", lba, l2p[lba]);
              end
            end
            $display("  table count %0d open units %0d", table_q[err.info].valid_count,
                     sb_open_units[err.info]);
          end
        end
      end
      err_ready <= chance(100 - log_bp);
    end
  end

  // Count the read bursts that end with an error response, each of which must reach the log once
  always @(posedge clk) begin
    if (rst_n && dram_r_valid && dram_r_ready) begin
      dram_burst_err = dram_burst_err || dram_r.resp[1];
      if (dram_r.last) begin
        if (dram_burst_err) axi_expected++;
        dram_burst_err = 1'b0;
      end
    end
    if (rst_n && buf_r_valid && buf_r_ready) begin
      if (!buf_burst_err.exists(buf_r.id)) buf_burst_err[buf_r.id] = 1'b0;
      buf_burst_err[buf_r.id] = buf_burst_err[buf_r.id] || buf_r.resp[1];
      if (buf_r.last) begin
        if (buf_burst_err[buf_r.id]) axi_expected++;
        buf_burst_err[buf_r.id] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && job_done_valid && job_done_ready && !rb_active) fail("job end without a job");
  end

  // ---------------------------------------------------------------------------
  // Victim event and idle
  // ---------------------------------------------------------------------------

  // The victim event pulses once for each victim claim granted, in the cycle after its
  // response. The unit is idle only with no victim between its grant and its erase result and
  // no error waiting on the log port.
  bit evt_due;
  bit evt_allowed;
  bit victim_open[NumBlocks];
  int evt_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_due = 1'b0;
      evt_allowed = 1'b0;
      foreach (victim_open[sb]) victim_open[sb] = 1'b0;
    end else begin
      if (evt_victim) begin
        evt_count++;
        if (!evt_allowed) fail("victim event without a granted claim response before it");
      end else if (evt_due) begin
        fail("no victim event after a granted victim claim");
      end
      if (idle && err_valid) fail("idle while an error waits on the log port");
      foreach (victim_open[sb]) begin
        if (idle && victim_open[sb]) fail($sformatf("idle while victim %0d is not erased", sb));
      end
      evt_due = claim_rsp_valid && claim_rsp_ready && claim_rsp.granted && claim_rsp_victim;
      evt_allowed = claim_rsp_valid && claim_rsp_ready && claim_rsp.granted && claim_rsp_take;
      if (evt_due) victim_open[claim_rsp.sb] = 1'b1;
      if (erased_valid && erased_ready && erased.ok) victim_open[erased.block] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs in reset
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      if (claim_valid || rd_valid || unit_valid || erase_valid || erased_valid || map_req_valid ||
          dram_ar_valid || buf_ar_valid || err_valid || job_ready || rel_ready || credit_valid ||
          claim_rsp_ready || map_rsp_ready || rd_cpl_ready || recon_ready || ecpl_ready ||
          dram_r_ready || buf_r_ready || job_done_valid) begin
        fail("an output is active in reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  longint unsigned units_at;
  longint unsigned first_unit;
  longint unsigned last_unit;
  int units_measured;
  int dut_passes;

  // Passes the unit completed, read at the scan module's result port
  always @(posedge clk) begin
    if (rst_n && dut.pass_valid) dut_passes++;
  end

  always @(posedge clk) begin
    if (rst_n && unit_valid && unit_ready) begin
      if (units_measured == 0) first_unit = cycle;
      last_unit = cycle;
      units_measured++;
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuild job admission
  // ---------------------------------------------------------------------------

  logic [BlockW:0] free_prev;
  logic below_prev;
  logic host_wait_prev;
  bit claim_out;

  // Rebuild jobs wait at two free superblocks or less, and behind a victim claim below the start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_prev  <= '0;
      below_prev <= 1'b0;
      host_wait_prev <= 1'b0;
      claim_out = 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_take_cycle = cycle;
        if (free_prev <= 2) fail($sformatf("rebuild job taken at a free count of %0d", free_prev));
        if (below_prev && (claim_valid || claim_out)) fail("rebuild job taken ahead of a victim claim");
      end
      if (claim_valid && claim_ready) claim_out = 1'b1;
      if (claim_rsp_valid && claim_rsp_ready) claim_out = 1'b0;

      // Note when a rebuild job starts or stops waiting, which moves the pick level
      if ((job_valid && !job_ready) != rb_wait_prev) rb_wait_cycle = cycle;
      rb_wait_prev = job_valid && !job_ready;
      free_prev  <= free_count;
      host_wait_prev <= credit_wait || sb_wait;
      below_prev <= cfg.enable && (!cfg.quiesce || host_wait_prev) &&
          (free_count <= cfg.gc_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic configure();
    cfg = '0;
    cfg.enable = 1'b1;

    // Quiesce for the whole run, so that only host writes waiting for credits or a superblock
    // let victims through
    cfg.quiesce = $test$plusargs("quiesce");
    cfg.record_base = RecordBase;
    cfg.buffer_base = BufferBase;
    cfg.l2p_base = L2pBase;
    cfg.capacity = (NumDies > 8) ? LbaW'(1 << 16) : LbaW'(1 << 13);
    cfg.pad_handle = PadHandle;
    cfg.gc_handle_base = GcBase;
    cfg.gc_handle_count = measure ? HandleW'(GcHandleMax) : HandleW'(16 + $urandom % 113);
    if ($test$plusargs("hold_commit")) cfg.gc_handle_count = HandleW'(16 + $urandom % 8);
    cfg.gc_threshold = 2;
    cfg.gc_start = (BlockW + 1)'(NumBlocks);
    cfg.wl_threshold = EraseCountW'(10 + $urandom % 20);
    cfg.wl_ratio = 8'($urandom % 4);
  endtask

  task automatic reset_models();
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (table_q[sb].state == SB_RELOCATING) begin
        table_q[sb].state = sb_left_open[sb] ? SB_OPEN : SB_CLOSED;
        sb_victim[sb] = 1'b0;
      end
      sb_open_units[sb] = 0;
      sb_fenced[sb] = 1'b0;
      sb_clean_cycle[sb] = 0;
      erase_sent[sb] = '0;
      erase_failed[sb] = '0;
      erase_open[sb] = 0;
    end
    relocated.delete();
    h_busy.delete();
    h_fwd.delete();
    rel_q.delete();
    credit_expect.delete();
    lost_source.delete();
    normals = 0;
    normals_known = 1'b1;
  endtask

  // Data units of a superblock with the given members: four for each data die of a row, in every
  // row but the summary row, and the largest group's data dies for the pad margin
  function automatic void size_of(input bit [NumDies-1:0] member, output int units,
                                  output int widest);
    int data;
    data = 0;
    widest = 0;
    for (int base = 0; base < NumDies; base += GroupWidth) begin
      int members;
      members = 0;
      for (int die = base; die < base + GroupWidth && die < NumDies; die++) begin
        members += member[die];
      end
      if (members >= 2) begin
        data += members - 1;
        if (members - 1 > widest) widest = members - 1;
      end
    end
    units = data * SectorsPerPage * (PagesPerBlock - 1);
  endfunction

  // Report the open of a superblock of every die but one, whose size the unit then takes for
  // credits and the gain limit
  task automatic report_open();
    bit [NumDies-1:0] member;
    int widest;
    member = '1;
    member[$urandom % NumDies] = 1'b0;

    // With +small_open only two dies of the first group, so that a victim left open can hold
    // more valid units than the superblock and grants no credit
    if (small_open) member = NumDies'(3);
    size_of(member, space_capacity_tb, widest);
    space_gain_limit_tb = (space_capacity_tb > widest * SectorsPerPage) ?
        space_capacity_tb - widest * SectorsPerPage : 0;
    @(negedge clk);
    opened_valid = 1'b1;
    opened_member = member;
    @(negedge clk);
    opened_valid = 1'b0;
    space_known_tb = 1'b1;
    $display("open reported: %0d data units a superblock, gain limit %0d, %0d with every die",
             space_capacity_tb, space_gain_limit_tb, full_units_tb);
  endtask

  // Closed superblock that no victim pass will take, filled afresh
  function automatic int rebuild_target();
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (table_q[sb].state == SB_CLOSED && !sb_victim[sb]) return sb;
    end
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (table_q[sb].state == SB_FREE) begin
        populate(sb);
        table_q[sb].refresh = 1'b0;
        return sb;
      end
    end
    return -1;
  endfunction

  // Send one rebuild job and wait for its end; a die outside the member mask reads nothing
  task automatic rebuild_job(input int sb, input int die, input bit refuse = 1'b0);
    bit member;
    int reads;
    int bursts;
    int lookups;
    longint unsigned start;
    logic [EntryW-1:0] expect_src[$];
    member = (die < NumDies) && rec_member[sb][die] && !refuse;
    for (int seq = 0; seq < rec_pages[sb]; seq++) begin
      if (pos_die[sb][seq%pos_count[sb]] == die) begin
        for (int sector = 0; sector < SectorsPerPage; sector++) begin
          logic [  LbaW-1:0] lba;
          logic [EntryW-1:0] src;
          lba = p2l[p2l_key(sb, seq, sector)];
          src = source_of(sb, seq, sector);
          if (lba != L2pUnmapped && l2p.exists(lba) && l2p[lba] == src) expect_src.push_back(src);
        end
      end
    end
    $display("rebuild job: superblock %0d die %0d, member %0d, %0d valid sectors", sb, die, member,
             expect_src.size());
    rb_taken = 1'b0;
    rb_returned = 1'b0;
    rb_refused = 1'b0;
    rb_accepted = 1'b0;
    rb_victim_took = 1'b0;
    // Move the superblock on as a victim claim would, so the job's claim is refused
    if (refuse) table_q[sb].state = SB_ERASING;
    rb_active = 1'b1;
    rb_sb = sb;
    rb_die = die;
    reads = rd_seen;
    bursts = buf_seen;
    lookups = map_seen;
    start = cycle;
    @(negedge clk);
    job_valid = 1'b1;
    job = '{
        kind: JOB_REBUILD,
        sb: BlockW'(sb),
        row_first: '0,
        row_last: PageW'(PagesPerBlock - 1),
        die_filter_en: 1'b1,
        die_filter: DieW'(die)
    };
    do @(posedge clk); while (!job_ready);
    rb_accepted = 1'b1;
    @(negedge clk);
    job_valid = 1'b0;
    while (!(job_done_valid && job_done_ready) && cycle < start + 200000) @(posedge clk);
    if (!job_done_valid) fail($sformatf("rebuild job of %0d never ended", sb));
    else if (job_done.kind != JOB_REBUILD || int'(job_done.sb) != sb) begin
      fail($sformatf("job end for superblock %0d kind %0d", job_done.sb, job_done.kind));
    end
    if (!member && !rb_victim_took) begin
      if (rd_seen != reads || buf_seen != bursts || map_seen != lookups) begin
        fail($sformatf(
             "job for a die outside the members read %0d pages, %0d bursts, %0d lookups",
             rd_seen - reads,
             buf_seen - bursts,
             map_seen - lookups
             ));
      end
      if (cycle - start > 400)
        fail($sformatf("job for a die outside the members took %0d cycles", cycle - start));
    end
    if (rb_victim_took) begin
      // A victim picked while the job waited for space owns the superblock, so the job's claim
      // is refused and the victim relocates the die's sectors
      if (!rb_refused || rb_taken) fail("rebuild claim of a victim's superblock was not refused");
      $display("rebuild job of %0d met a victim pick of its superblock", sb);
    end else if (refuse) begin
      if (!rb_refused || rb_taken) fail("rebuild claim of an erasing superblock was not refused");
      table_q[sb].state = SB_CLOSED;
      refusals_seen++;
    end else begin
      foreach (expect_src[i]) begin
        if (!relocated.exists(expect_src[i])) fail($sformatf("source %h not rebuilt", expect_src[i]));
      end
      if (!rb_taken || !rb_returned || table_q[sb].state != SB_CLOSED) begin
        fail($sformatf("rebuild job of %0d ended with taken %0d returned %0d state %0d", sb,
                       rb_taken, rb_returned, table_q[sb].state));
      end
    end
    @(negedge clk);
    rb_active = 1'b0;
    $display("rebuild job ended after %0d cycles", cycle - start);
  endtask

  task automatic rebuild_phase();
    for (int sb = 0; sb < NumBlocks; sb++) table_q[sb].refresh = 1'b0;
    repeat (4) begin
      int sb;
      int die;
      bit [NumDies-1:0] outside;
      sb = rebuild_target();
      if (sb < 0) begin
        fail("no closed superblock for the rebuild phase");
        return;
      end
      outside = ~rec_member[sb];
      die = -1;
      if (NumDies < 256) die = NumDies + $urandom % (256 - NumDies);
      if (outside != '0 && (die < 0 || chance(70))) begin
        do die = $urandom % NumDies; while (!outside[die]);
      end
      if (die >= 0) rebuild_job(sb, die);
      do die = $urandom % NumDies; while (!rec_member[sb][die]);

      // A job whose superblock has been taken by a victim ends at once
      rebuild_job(sb, die, 1'b1);

      // Hold the free count at two for a while; the job must wait for it to rise
      if (hold_phase) begin
        longint unsigned release_cycle;
        int grants;
        bit closed;
        closed = 1'b0;
        for (int index = 0; index < NumBlocks; index++) begin
          closed |= (table_q[index].state == SB_CLOSED);
        end
        grants = victim_grants;
        free_force = 2;
        knob_cycle = cycle;
        repeat (4) @(posedge clk);
        release_cycle = cycle + 2000;
        fork
          begin
            while (cycle < release_cycle) @(posedge clk);
            free_force = 3 + $urandom % 4;
            knob_cycle = cycle;
          end
        join_none
        rebuild_job(sb, die);
        if (job_take_cycle <= release_cycle) fail("rebuild job taken while the free count was two");
        if (closed && victim_grants == grants) begin
          fail("no victim picked while a rebuild job waited at a free count of two");
        end
        holds_seen++;

        // Run a job through the engine once more when a victim took the held job's superblock
        if (rb_victim_took) begin
          sb = rebuild_target();
          if (sb >= 0) begin
            do die = $urandom % NumDies; while (!rec_member[sb][die]);
            rebuild_job(sb, die);
          end
        end
        free_force = -1;
        knob_cycle = cycle;
      end else begin
        rebuild_job(sb, die);
      end
    end
  endtask

  // Keep a rebuild job in the engine with nothing committing, then flag a light closed
  // superblock. The job's reserve and the victim's need take two superblocks, so the victim must
  // wait at a free count of 1 and be picked at 2.
  // Valid sectors of one die in a superblock, as a rebuild job of that die finds them
  function automatic int valid_on_die(input int sb, input int die);
    int count;
    count = 0;
    for (int seq = 0; seq < rec_pages[sb]; seq++) begin
      if (pos_die[sb][seq%pos_count[sb]] == die) begin
        for (int sector = 0; sector < SectorsPerPage; sector++) begin
          logic [LbaW-1:0] lba;
          lba = p2l[p2l_key(sb, seq, sector)];
          if (lba != L2pUnmapped && l2p.exists(lba) && l2p[lba] == source_of(sb, seq, sector)) begin
            count++;
          end
        end
      end
    end
    return count;
  endfunction

  task automatic reserve_phase();
    int sb;
    int die;
    int best;
    int flagged;
    int grants;
    bit seen;
    for (int index = 0; index < NumBlocks; index++) table_q[index].refresh = 1'b0;

    // Take the closed superblock and die with the most valid sectors, so that the job hands over
    // units to hold, filling free superblocks until one has some
    sb = -1;
    die = -1;
    best = 0;
    for (int pass = 0; pass < 2 && sb < 0; pass++) begin
      for (int index = 0; index < NumBlocks; index++) begin
        if (pass == 1 && table_q[index].state == SB_FREE && sb < 0) begin
          populate(index);
          table_q[index].refresh = 1'b0;
        end
        if (table_q[index].state == SB_CLOSED && !sb_victim[index]) begin
          for (int d = 0; d < NumDies; d++) begin
            if (rec_member[index][d] && valid_on_die(index, d) > best) begin
              best = valid_on_die(index, d);
              sb = index;
              die = d;
            end
          end
        end
      end
    end
    flagged = -1;
    for (int index = 0; index < NumBlocks && flagged < 0; index++) begin
      if (index != sb && table_q[index].state == SB_CLOSED && !sb_victim[index] &&
          need_tb(int'(table_q[index].valid_count)) == 1) begin
        flagged = index;
      end
    end
    for (int index = 0; index < NumBlocks && flagged < 0; index++) begin
      if (table_q[index].state == SB_FREE) begin
        populate(index);
        table_q[index].refresh = 1'b0;
        if (need_tb(int'(table_q[index].valid_count)) == 1) flagged = index;
      end
    end
    if (sb < 0 || flagged < 0) begin
      fail("no closed superblocks for the reserve phase");
      return;
    end
    $display("reserve phase: rebuild job of superblock %0d die %0d, victim %0d of %0d units", sb,
             die, flagged, table_q[flagged].valid_count);

    // Start the job at a free count of 3 and hold its commit
    need_knob(3);
    commit_stop = 1'b1;
    fork
      rebuild_job(sb, die);
    join_none
    wait (rb_taken);
    repeat (1000) @(posedge clk);

    // Only the job's reserve is in the engine; a free count of 1 cannot take the victim too
    need_knob(1);
    grants = victim_grants;
    table_q[flagged].refresh = 1'b1;
    wait_passes(8);
    if (victim_grants != grants || sb_victim[flagged]) begin
      fail("victim picked beside a rebuild job's reserve at a free count of 1");
    end

    // A second free superblock covers both
    need_knob(2);
    wait_victim(flagged, 40000, seen);
    if (!seen) fail("victim not picked once the free count covered the rebuild job's reserve");
    else $display("reserve phase: victim %0d picked at a free count of 2", flagged);
    commit_stop = 1'b0;
    wait (!rb_active || cycle > limit);
    if (rb_active) fail("rebuild job of the reserve phase never ended");
    free_force = -1;
    knob_cycle = cycle;
    wait (idle || cycle > limit);
    if (!idle) fail("the unit is not idle after the reserve phase");
  endtask

  // Wait for a number of pass ends of the bench's scan
  task automatic wait_passes(input int count);
    int last;
    last = passes_seen + count;
    while (passes_seen < last) @(posedge clk);
  endtask

  // Wait for a superblock to be claimed, or give up after the given cycles
  task automatic wait_victim(input int sb, input longint unsigned cycles, output bit seen);
    longint unsigned last;
    last = cycle + cycles;
    while (!sb_victim[sb] && cycle < last) @(posedge clk);
    seen = sb_victim[sb];
  endtask

  // Change the free count now, and take the passes that ended just before out of the claim check,
  // because the unit decides a few cycles after the bench sees a pass end
  task automatic need_knob(input int free);
    free_force = free;
    knob_cycle = cycle;
    foreach (passes[i]) begin
      if (passes[i].end_cycle + 50 > cycle) passes[i].stable = 1'b0;
    end
  endtask

  // Exclude every die but the first two, so that the next superblocks hold one data die, and
  // hold the free count at two. A full flagged victim then needs three superblocks and must be
  // passed over with GC_NO_SPACE raised, a light victim made afterwards must be picked ahead of
  // it, and the flagged one must be picked once three superblocks are free.
  task automatic need_phase();
    bit [NumDies-1:0] member;
    int widest;
    int flagged;
    int light;
    int done_before;
    longint unsigned deadline;
    bit seen;
    need_running = 1'b1;
    deadline = cycle + 400000;
    member = NumDies'(3);
    die_excl_mask = ~member;
    size_of(member, next_capacity_tb, widest);
    cfg.wl_threshold = '1;
    cfg.gc_start = (BlockW + 1)'(NumBlocks);
    need_knob(2);

    // Trim the data of every other candidate and take it out of use
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (table_q[sb].state == SB_CLOSED || (table_q[sb].state == SB_OPEN && sb_left_open[sb])) begin
        unmap_superblock(sb);
        table_q[sb].state = SB_FREE;
        table_q[sb].left_open = 1'b0;
        sb_left_open[sb] = 1'b0;
      end
    end
    repeat (4 * NumDies + 200) @(posedge clk);

    // Make the flagged victim
    flagged = -1;
    for (int sb = NumBlocks - 1; sb >= 0; sb--) begin
      if (table_q[sb].state == SB_FREE) flagged = sb;
    end
    fill_rows = PagesPerBlock - 1;
    populate(flagged);
    fill_rows = 0;
    table_q[flagged].refresh = 1'b1;
    $display("need phase: %0d data units a next superblock, flagged victim %0d of %0d valid units needs %0d",
             next_capacity_tb, flagged, table_q[flagged].valid_count,
             need_tb(table_q[flagged].valid_count));
    if (need_tb(table_q[flagged].valid_count) < 3) begin
      fail("the flagged victim of the need phase needs fewer than three superblocks");
    end
    wait_passes(40);
    if (sb_victim[flagged]) fail("flagged victim picked while two superblocks are free");
    if (!no_space) fail("GC_NO_SPACE not raised while the only victim needs three superblocks");

    // A light victim fits and is picked first
    light = -1;
    for (int sb = NumBlocks - 1; sb >= 0; sb--) begin
      if (table_q[sb].state == SB_FREE) light = sb;
    end
    fill_rows = 1;
    populate(light);
    fill_rows = 0;
    table_q[light].refresh = 1'b0;
    $display("need phase: light victim %0d of %0d valid units", light,
             table_q[light].valid_count);
    done_before = victims_done;
    wait_victim(light, 40000, seen);
    if (!seen) fail("light victim not picked beside a flagged victim that does not fit");
    if (sb_victim[flagged]) fail("flagged victim picked while two superblocks are free");
    repeat (20) @(posedge clk);
    if (no_space) fail("GC_NO_SPACE still raised after a victim was granted");
    while (victims_done == done_before && cycle < deadline) @(posedge clk);
    wait_passes(20);
    if (sb_victim[flagged]) fail("flagged victim picked while two superblocks are free");

    // Three free superblocks take the flagged victim
    need_knob(3);
    wait_victim(flagged, 40000, seen);
    if (!seen) fail("flagged victim not picked once three superblocks are free");
    while (victims_done < done_before + 2 && cycle < deadline) @(posedge clk);
    if (victims_done < done_before + 2) fail("flagged victim of the need phase not erased");
    $display("need phase: flagged victim %0d erased at cycle %0d", flagged, cycle);

    // Go back to every die
    die_excl_mask = '0;
    next_capacity_tb = full_units_tb;
    cfg.gc_start = '0;
    need_knob(-1);
    need_running = 1'b0;
    repeat (4 * NumDies + 200) @(posedge clk);
    wait (idle || cycle > deadline);
    if (!idle) fail("the unit is not idle after the need phase");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    victims_done = 0;
    populated = 0;
    normals = 0;
    normals_known = 1'b1;
    lost_expected = 0;
    lost_logged = 0;
    axi_expected = 0;
    axi_logged = 0;
    dram_burst_err = 1'b0;
    units_total = 0;
    units_measured = 0;
    pad_count = 0;
    mid_job_pads = 0;
    filled_pads = 0;
    last_unit_sb = -1;
    slow_fetch = $test$plusargs("slow_fetch");
    passes_seen = 0;
    dut_passes = 0;
    knob_cycle = 0;
    knob_prev = 0;
    free_force = -1;
    rb_wait_cycle = 0;
    rb_wait_prev = 1'b0;
    job_take_cycle = 0;
    holds_seen = 0;
    victim_grants = 0;
    evt_count = 0;
    refusals_seen = 0;
    stray_mode = $test$plusargs("stray");
    scan_restart = $test$plusargs("scan_restart");
    table_loads = 0;
    hold_commit = $test$plusargs("hold_commit");
    holding = hold_commit;
    strays_sent = 0;
    strays_logged = 0;
    rel_stray = 1'b0;
    hold_phase = $test$plusargs("rebuild_hold");
    stamp_hold = 0;
    left_open_mode = $test$plusargs("left_open");
    opened_mode = $test$plusargs("opened");
    small_open = $test$plusargs("small_open");
    need_mode = $test$plusargs("need");
    need_running = 1'b0;
    commit_stop = 1'b0;
    fill_rows = 0;
    if (!$value$plusargs("left_open_pct=%d", left_open_pct)) left_open_pct = 40;
    left_open_made = 0;
    left_open_done = 0;
    left_open_walks = 0;
    zero_credits = 0;
    space_known_tb = 1'b0;
    opened_valid = 1'b0;
    opened_member = '0;
    die_excl_mask = '0;
    die_failed_mask = '0;
    scan_from = 0;
    begin
      int widest;
      size_of('1, full_units_tb, widest);
    end
    next_capacity_tb = full_units_tb;
    if (!$value$plusargs("victims=%d", victims_target)) victims_target = 24;
    if (!$value$plusargs("bp=%d", bp)) bp = 30;
    if (!$value$plusargs("err_pct=%d", err_pct)) err_pct = 2;
    if (!$value$plusargs("log_bp=%d", log_bp)) log_bp = bp;
    if (!$value$plusargs("uncorr_pct=%d", uncorr_pct)) uncorr_pct = 8;
    if (!$value$plusargs("lost_pct=%d", lost_pct)) lost_pct = 30;
    if (!$value$plusargs("erase_fail_pct=%d", erase_fail_pct)) erase_fail_pct = 10;
    if (!$value$plusargs("fwd_pct=%d", fwd_pct)) fwd_pct = 30;
    do_reset = $test$plusargs("reset");
    measure  = $test$plusargs("measure");
    if (slow_fetch) fwd_pct = 0;
    if (measure) begin
      bp = 0;
      log_bp = 0;
      err_pct = 0;
      uncorr_pct = 0;
      erase_fail_pct = 0;
      fwd_pct = 0;
      victims_target = 4;
    end
    if (!$value$plusargs("limit=%d", limit)) limit = 400000 + 40000 * victims_target;
    configure();
    scenario();
    job_valid = 1'b0;
    job = '0;
    job_done_ready = 1'b1;
    free_count = (BlockW + 1)'(count_free());
    credit_wait = 1'b0;
    sb_wait = 1'b0;
    for (int sb = 0; sb < NumBlocks; sb++) begin
      erase_sent[sb]   = '0;
      erase_failed[sb] = '0;
      erase_open[sb]   = 0;
    end
    $display("gc test: %0d superblocks, %0d dies, %0d handles, target %0d victims", NumBlocks,
             NumDies, cfg.gc_handle_count, victims_target);
    repeat (3) @(posedge clk);

    // The scan starts once the unit knows the size of the reported open
    if (opened_mode) scan_from = cycle + 2 * NumDies + 40;
    rst_n = 1'b1;
    if (opened_mode) begin
      repeat (2) @(posedge clk);
      report_open();
    end

    // Reset in the middle of traffic, then go on
    if (do_reset) begin
      wait (units_total > 40);
      repeat ($urandom % 50) @(posedge clk);
      $display("reset under traffic at cycle %0d", cycle);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (4) @(posedge clk);
      reset_models();
      @(negedge clk);
      rst_n = 1'b1;
    end

    wait (victims_done >= victims_target);
    $display("%0d victims erased, %0d units relocated, %0d lost, %0d pad requests", victims_done,
             units_total, lost_expected, pad_count);
    $display("%0d victim events, %0d victim claims granted", evt_count, victim_grants);
    $display("%0d pad requests with units of the last job still to come, %0d pads of a page with units",
             mid_job_pads, filled_pads);
    if (slow_fetch) begin
      if (mid_job_pads != 0) fail($sformatf("%0d pad requests in the middle of a job", mid_job_pads));
      if (filled_pads == 0) fail("no pad request ended a job");
      if (filled_pads > victim_grants) begin
        fail($sformatf("%0d pages padded for %0d jobs", filled_pads, victim_grants));
      end
    end
    if (scan_restart) begin
      $display("%0d table loads restarted the scan", table_loads);
      if (table_loads == 0) fail("no table load restarted the scan");
    end
    if (left_open_mode) begin
      $display("%0d superblocks left open, %0d of them erased, %0d L2P walks, %0d grants of no credit",
               left_open_made, left_open_done, left_open_walks, zero_credits);
      if (left_open_done == 0) fail("no superblock left open was relocated and erased");
      if (left_open_walks < left_open_done) fail("a superblock left open was erased unwalked");
      if (small_open && zero_credits == 0) fail("no victim left open held more than it frees");
    end

    // Let the outstanding work drain, then check the end state
    repeat (200) @(posedge clk);
    cfg.gc_start = '0;
    wait (idle || cycle > limit);
    if (!idle) fail("the unit is not idle after the last victim");

    // Stop stray releases, so that the last one is logged before the count is checked
    strays_stopped = 1'b1;
    repeat (3000) @(posedge clk);
    if ($test$plusargs("rebuild")) rebuild_phase();
    if (need_mode) need_phase();
    if ($test$plusargs("rebuild_reserve")) reserve_phase();
    if (hold_phase && holds_seen == 0) fail("no rebuild job was held at a low free count");
    if ($test$plusargs("rebuild") && refusals_seen == 0) fail("no rebuild claim was refused");
    if (stray_mode) begin
      $display("%0d stray releases sent, %0d logged", strays_sent, strays_logged);
      if (strays_sent == 0 || strays_logged != strays_sent) begin
        fail($sformatf("%0d stray releases logged of %0d", strays_logged, strays_sent));
      end
    end
    if (lost_logged != lost_expected && !do_reset) begin
      fail($sformatf("%0d lost units logged, %0d handed over", lost_logged, lost_expected));
    end
    $display("%0d AXI error entries logged, %0d read bursts ended with an error", axi_logged,
             axi_expected);
    if (axi_logged != axi_expected && !do_reset) begin
      fail($sformatf("%0d AXI error entries logged, %0d expected", axi_logged, axi_expected));
    end
    if (measure) begin
      $display("MEASURE gc_scan_superblocks_per_cycle %0.2f",
               real'(dut_passes) * SbWords * SbPerWord / real'(cycle));
      $display("MEASURE gc_reloc_units_per_cycle %0.3f",
               real'(units_measured) / real'(last_unit - first_unit + 1));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
