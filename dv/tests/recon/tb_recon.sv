// Reconstruction unit test

`include "mdn_assert.svh"

module tb;
  import mdn_pkg::*;

  localparam logic [HandleW-1:0] ParityBase = 20'h00100;
  localparam logic [HandleW-1:0] ReconBase = 20'h04000;
  localparam logic [HandleW-1:0] ReqHandleBase = 20'h10000;
  localparam logic [AxiAddrW-1:0] RecordBase = 40'h20_0000_0000;
  localparam longint unsigned Poison = 64'hDEAD_BEEF_0BAD_F00D;
  localparam longint unsigned Erased = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned NumSb = (NumBlocks < 16) ? NumBlocks : 16;
  localparam int unsigned LastGroupSize = NumDies - (NumGroups - 1) * GroupWidth;
  localparam int unsigned RecordBeats = SbRecordBytes * 8 / AxiDataW;
  // Decoy slots use the last page, which no request reads
  localparam int unsigned DecoyPage = PagesPerBlock - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;
  int unsigned errors = 0;
  string mode = "random";

  // Percentages and latencies of the models
  int unsigned rd_ready_pct = 70;
  int unsigned rd_lat_min = 10;
  int unsigned rd_lat_max = 300;
  int unsigned ar_ready_pct = 70;
  int unsigned r_gap_pct = 20;
  int unsigned dram_lat_min = 5;
  int unsigned dram_lat_max = 80;
  int unsigned r_err_per1k = 0;
  int r_err_beat = -1;
  int unsigned qtr_ready_pct = 60;
  int unsigned rx_ready_pct = 60;
  int unsigned xor_busy_min = 0;
  int unsigned xor_busy_max = 20;
  int unsigned done_lat_min = 1;
  int unsigned done_lat_max = 40;
  int unsigned rx_err_pct = 0;
  int unsigned cpl_ready_pct = 70;
  int unsigned err_ready_pct = 60;
  int unsigned bad_pct = 0;
  int unsigned slot_pct = 0;
  int unsigned hole_req_pct = 0;
  int unsigned gap_max = 10;
  int unsigned max_outstanding = 12;
  bit stream_want = 1'b0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  function automatic void fail(string what);
    errors++;
    $display("ERROR at cycle %0d: %s", cyc, what);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic req_valid = 1'b0;
  logic req_ready;
  recon_req_t req = '0;
  logic cpl_valid;
  logic cpl_ready = 1'b0;
  rd_cpl_t cpl;
  logic rd_valid;
  logic rd_ready = 1'b0;
  rd_req_t rd;
  logic rd_cpl_valid = 1'b0;
  logic rd_cpl_ready;
  rd_cpl_t rd_cpl = '0;
  logic qtr_req_valid;
  logic qtr_req_ready = 1'b0;
  quarter_t qtr = '0;
  logic qtr_ret_valid;
  quarter_t qtr_ret;
  logic rx_valid;
  logic rx_ready = 1'b0;
  recon_xor_t rx;
  logic rx_done_valid = 1'b0;
  logic rx_done_ready;
  recon_xor_done_t rx_done = '0;
  slot_stripe_t slot_stripe[NumSlots];
  logic [1:0] stripe_pad;
  logic [NumDies-1:0] die_failed = '0;
  logic rec_write_busy = 1'b0;
  logic dram_ar_valid;
  logic dram_ar_ready = 1'b0;
  axi_req_t dram_ar;
  logic dram_r_valid = 1'b0;
  logic dram_r_ready;
  axi_r_t dram_r = '0;
  logic idle;
  logic evt_recon;
  logic err_valid;
  logic err_ready = 1'b0;
  err_entry_t err;

  mdn_recon u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_i            (req),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_o             (rd),
      .rd_cpl_valid_i   (rd_cpl_valid),
      .rd_cpl_ready_o   (rd_cpl_ready),
      .rd_cpl_i         (rd_cpl),
      .qtr_req_valid_o  (qtr_req_valid),
      .qtr_req_ready_i  (qtr_req_ready),
      .qtr_i            (qtr),
      .qtr_ret_valid_o  (qtr_ret_valid),
      .qtr_ret_o        (qtr_ret),
      .rx_valid_o       (rx_valid),
      .rx_ready_i       (rx_ready),
      .rx_o             (rx),
      .rx_done_valid_i  (rx_done_valid),
      .rx_done_ready_o  (rx_done_ready),
      .rx_done_i        (rx_done),
      .slot_stripe_i    (slot_stripe),
      .stripe_pad_o     (stripe_pad),
      .die_failed_mask_i(die_failed),
      .rec_write_busy_i (rec_write_busy),
      .dram_ar_valid_o  (dram_ar_valid),
      .dram_ar_ready_i  (dram_ar_ready),
      .dram_ar_o        (dram_ar),
      .dram_r_valid_i   (dram_r_valid),
      .dram_r_ready_o   (dram_r_ready),
      .dram_r_i         (dram_r),
      .idle_o           (idle),
      .evt_recon_o      (evt_recon),
      .err_valid_o      (err_valid),
      .err_ready_i      (err_ready),
      .err_o            (err)
  );

  `MDN_ASSERT_HANDSHAKE(tb_req_in, req_valid, req_ready, req, clk, rst_n)
  `MDN_ASSERT_HANDSHAKE(tb_rx_done_in, rx_done_valid, rx_done_ready, rx_done, clk, rst_n)

  // ---------------------------------------------------------------------------
  // Superblock records and stored sectors
  // ---------------------------------------------------------------------------

  logic [NumDies-1:0] rec_member[NumSb];
  int unsigned rec_rotation[NumSb];
  // Stripes each record lists as unprotected, and its count, which may pass the list
  rec_stripe_t rec_list[NumSb][$];
  int unsigned rec_count[NumSb];
  longint unsigned salt;

  // Sectors that read back uncorrectable, and stripes whose parity program failed
  bit bad_sector[longint unsigned];
  bit parity_failed[longint unsigned];

  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned sector_key(int unsigned die, int unsigned sb,
                                                 int unsigned page, int unsigned sector);
    return (longint'(die) << 40) | (longint'(sb) << 24) | (longint'(page) << 4) | sector;
  endfunction

  function automatic longint unsigned stripe_key(int unsigned sb, int unsigned page,
                                                 int unsigned group);
    return (longint'(sb) << 32) | (longint'(page) << 8) | group;
  endfunction

  function automatic int unsigned group_of(int unsigned die);
    return die / GroupWidth;
  endfunction

  function automatic int unsigned group_size(int unsigned group);
    return (group == NumGroups - 1) ? LastGroupSize : GroupWidth;
  endfunction

  function automatic bit is_member(int unsigned sb, int unsigned die);
    return rec_member[sb][die];
  endfunction

  // Parity goes to position r, or to the next member above it, wrapping to the lowest
  function automatic int parity_die(int unsigned sb, int unsigned group);
    int unsigned base = group * GroupWidth;
    int unsigned size = group_size(group);
    for (int unsigned p = rec_rotation[sb]; p < size; p++) begin
      if (is_member(sb, base + p)) return int'(base + p);
    end
    for (int unsigned p = 0; p < size && p < rec_rotation[sb]; p++) begin
      if (is_member(sb, base + p)) return int'(base + p);
    end
    return -1;
  endfunction

  function automatic longint unsigned data_value(int unsigned die, int unsigned sb,
                                                 int unsigned page, int unsigned sector);
    return mix(salt ^ sector_key(die, sb, page, sector));
  endfunction

  // Sector as the stripe stores it, the parity page being the XOR of the data pages
  function automatic longint unsigned stored_value(int unsigned die, int unsigned sb,
                                                   int unsigned page, int unsigned sector);
    int unsigned group = group_of(die);
    int par = parity_die(sb, group);
    longint unsigned value = 0;
    if (int'(die) != par) return data_value(die, sb, page, sector);
    for (int unsigned p = 0; p < group_size(group); p++) begin
      int unsigned member = group * GroupWidth + p;
      if (is_member(sb, member) && int'(member) != par) begin
        value ^= data_value(member, sb, page, sector);
      end
    end
    return value;
  endfunction

  function automatic sb_record_t make_record(int unsigned sb);
    sb_record_t record = '0;
    record.member = MaxDies'(rec_member[sb]);
    record.retired = ~MaxDies'(rec_member[sb]);
    record.rotation = GroupPosW'(rec_rotation[sb]);
    record.summary_row = PageW'(PagesPerBlock - 1);
    record.data_pages = PageSeqW'($urandom);
    record.flags = 8'($urandom);
    record.spare = '1;
    record.unprot_count = UnprotCountW'(rec_count[sb]);
    for (int unsigned i = 0; i < UnprotListMax; i++) begin
      record.unprot_list[i] = (i < rec_list[sb].size()) ? rec_list[sb][i] : rec_stripe_t'($urandom);
    end
    return record;
  endfunction

  function automatic rec_stripe_t rec_stripe(int unsigned page, int unsigned group);
    rec_stripe_t stripe;
    stripe.row = PageW'(page);
    stripe.group = RecGroupW'(group);
    return stripe;
  endfunction

  // A stripe is unprotected when its record lists it or the list has overflowed
  function automatic bit rec_listed(int unsigned sb, int unsigned page, int unsigned group);
    if (rec_count[sb] > UnprotListMax) return 1'b1;
    foreach (rec_list[sb][i]) begin
      if (rec_list[sb][i] == rec_stripe(page, group)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Land a given-up stripe in its record
  function automatic void rec_unprotect(int unsigned sb, int unsigned page, int unsigned group);
    if (rec_list[sb].size() < UnprotListMax) rec_list[sb].push_back(rec_stripe(page, group));
    rec_count[sb]++;
  endfunction

  // Every eighth superblock lists a few unprotected stripes, one in sixteen has overflowed its
  // list, and another leaves group 0 one member
  task automatic build_records();
    for (int unsigned sb = 0; sb < NumSb; sb++) begin
      for (int unsigned die = 0; die < NumDies; die++) begin
        rec_member[sb][die] = !chance(12);
      end
      rec_rotation[sb] = $urandom_range(GroupWidth - 1);
      rec_list[sb].delete();
      rec_count[sb] = 0;
      if (sb % 16 == 13) begin
        for (int unsigned i = 0; i < UnprotListMax; i++) begin
          rec_list[sb].push_back(rec_stripe_t'($urandom));
        end
        rec_count[sb] = UnprotListMax + 1 + $urandom_range(3);
      end else if (sb % 8 == 5) begin
        repeat ($urandom_range(UnprotListMax, 1)) begin
          rec_unprotect(sb, $urandom_range(PagesPerBlock - 2), $urandom_range(NumGroups - 1));
        end
      end
      if (sb % 8 == 7) begin
        for (int unsigned p = 0; p < group_size(0); p++) begin
          rec_member[sb][p] = (p == 1);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------

  longint unsigned buffer[logic [HandleW-1:0]];

  function automatic longint unsigned buffer_read(logic [HandleW-1:0] handle);
    return buffer.exists(handle) ? buffer[handle] : Poison;
  endfunction

  // ---------------------------------------------------------------------------
  // Slots of open stripes
  // ---------------------------------------------------------------------------

  typedef enum int {
    SlotNone,
    SlotDecoy,
    SlotOpen,
    SlotHeld,
    SlotUnprot
  } slot_kind_e;

  slot_kind_e slot_kind[NumSlots];
  longint unsigned slot_key[NumSlots];
  longint unsigned slot_resolve_at[NumSlots];
  int unsigned pad_pulses[2];
  int unsigned slot_pad_mark[NumSlots];
  int unsigned opens_released = 0;
  int unsigned opens_held = 0;
  int unsigned held_freed = 0;
  int unsigned opens_unprot = 0;
  bit gave_up[longint unsigned];
  longint unsigned last_open[2] = '{0, 0};

  function automatic bit unprot_slot_of(longint unsigned key);
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_kind[s] == SlotUnprot && slot_key[s] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Give a stripe up only while its record has room to list it, so no list overflows here
  function automatic bit unprot_room(int unsigned sb);
    int unsigned pending = 0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_kind[s] == SlotUnprot && slot_stripe[s].sb == BlockW'(sb)) pending++;
    end
    return rec_count[sb] + pending < UnprotListMax;
  endfunction

  function automatic int open_slot_of(longint unsigned key);
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_kind[s] == SlotOpen && slot_key[s] == key) return s;
    end
    return -1;
  endfunction

  function automatic int held_slot_of(longint unsigned key);
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_kind[s] == SlotHeld && slot_key[s] == key) return s;
    end
    return -1;
  endfunction

  function automatic bit any_held();
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_kind[s] == SlotHeld) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic slot_stripe_t slot_word(int unsigned sb, int unsigned page, int unsigned group,
                                             bit held, stream_e stream);
    slot_stripe_t word;
    word.valid = 1'b1;
    word.held = held;
    word.unprotected = 1'b0;
    word.stream = stream;
    word.sb = BlockW'(sb);
    word.row = PageW'(page);
    word.group_base = DieW'(group * GroupWidth);
    return word;
  endfunction

  // The held slot stands for the parity page, which failed to program
  function automatic void fill_parity_handles(int unsigned slot, int unsigned sb, int unsigned page,
                                              int unsigned group);
    int par = parity_die(sb, group);
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      buffer[ParityBase+HandleW'(slot*4+sector)] = stored_value(par, sb, page, sector);
    end
    parity_failed[stripe_key(sb, page, group)] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests and the reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    recon_req_t request;
    int unsigned sb;
    int unsigned page;
    int unsigned group;
    longint unsigned accepted;
    bit sent;
  } request_t;

  request_t requests[int unsigned];
  int unsigned next_id = 0;
  int unsigned outstanding = 0;
  int unsigned sent_count = 0;
  int unsigned completed = 0;
  int unsigned generate_left = 0;
  bit rx_error_dest[logic [HandleW-1:0]];
  longint unsigned latency_sum = 0;
  int unsigned latency_count = 0;
  longint unsigned last_progress = 0;

  // Outcome counters of the reference model
  int unsigned n_ok = 0;
  int unsigned n_ok_held = 0;
  int unsigned n_ok_waited = 0;
  int unsigned n_unprotected = 0;
  int unsigned n_gave_up = 0;
  int unsigned n_single = 0;
  int unsigned n_hole = 0;
  int unsigned n_failed_member = 0;
  int unsigned n_bad_member = 0;
  int unsigned n_rx_error = 0;
  int unsigned uncorr_expected[logic [29:0]];
  int unsigned uncorr_logged[logic [29:0]];
  int unsigned axi_logged = 0;
  int unsigned axi_injected = 0;
  bit waited[int unsigned];

  // Predict the result: 0 ok, else the first second-erasure reason
  function automatic int expect_result(request_t item, output longint unsigned value);
    int unsigned die = item.request.addr.die;
    int unsigned sector = item.request.addr.sector;
    int unsigned others = 0;
    longint unsigned key = stripe_key(item.sb, item.page, item.group);
    int par = parity_die(item.sb, item.group);
    bit held = (held_slot_of(key) >= 0);
    value = 0;
    // A held slot stands for the parity page even where the record lists the stripe
    if ((rec_listed(item.sb, item.page, item.group) || gave_up.exists(key)) && !held) return 1;
    if (!is_member(item.sb, die)) return 3;
    for (int unsigned p = 0; p < group_size(item.group); p++) begin
      int unsigned member = item.group * GroupWidth + p;
      if (member != die && is_member(item.sb, member)) begin
        others++;
      end
    end
    if (others == 0) return 2;
    for (int unsigned p = 0; p < group_size(item.group); p++) begin
      int unsigned member = item.group * GroupWidth + p;
      if (member != die && is_member(item.sb, member) && die_failed[member]) return 4;
    end
    for (int unsigned p = 0; p < group_size(item.group); p++) begin
      int unsigned member = item.group * GroupWidth + p;
      if (member == die || !is_member(item.sb, member)) continue;
      if (int'(member) == par && held) begin
        value ^= stored_value(member, item.sb, item.page, sector);
        continue;
      end
      if (bad_sector.exists(sector_key(member, item.sb, item.page, sector))) return 5;
      if (int'(member) == par && parity_failed.exists(key)) return 5;
      value ^= stored_value(member, item.sb, item.page, sector);
    end
    if (rx_error_dest.exists(item.request.handle)) return 6;
    return 0;
  endfunction

  function automatic void check_completion(rd_cpl_t answer);
    int unsigned id = answer.ctx;
    request_t item;
    longint unsigned value;
    int outcome;
    logic [29:0] info;
    if (!requests.exists(id) || !requests[id].sent) begin
      fail($sformatf("completion for unknown context %0d", id));
      return;
    end
    item = requests[id];
    requests.delete(id);
    outstanding--;
    completed++;
    last_progress = cyc;
    latency_sum += cyc - item.accepted;
    latency_count++;
    if (answer.src != item.request.src) begin
      fail($sformatf("request %0d: source %0d, expected %0d", id, answer.src, item.request.src));
    end
    outcome = expect_result(item, value);
    info = {item.request.addr.die, item.request.addr.block, item.request.addr.page};
    if (outcome == 0) begin
      if (value != stored_value(
              item.request.addr.die, item.sb, item.page, item.request.addr.sector
          )) begin
        fail($sformatf("request %0d: reference XOR differs from the stored sector", id));
      end
      if (answer.status != RD_OK) begin
        fail($sformatf(
             "request %0d: status %0d, expected ok (die %0d sb %0d page %0d)",
             id,
             answer.status,
             item.request.addr.die,
             item.sb,
             item.page
             ));
      end else if (buffer_read(item.request.handle) != value) begin
        fail(
            $sformatf(
            "request %0d: handle holds %h, expected %h", id, buffer_read(item.request.handle), value
            ));
      end
      if (answer.uncorr_mask != SectorsPerPage'(1 << item.request.addr.sector)) begin
        fail($sformatf("request %0d: ok with sector mask %b", id, answer.uncorr_mask));
      end
      n_ok++;
      if (held_slot_of(stripe_key(item.sb, item.page, item.group)) >= 0) n_ok_held++;
      if (waited.exists(id)) n_ok_waited++;
    end else begin
      if (answer.status != RD_UNCORR) begin
        fail($sformatf(
             "request %0d: status %0d, expected uncorrectable (reason %0d)",
             id,
             answer.status,
             outcome
             ));
      end
      if (answer.uncorr_mask != SectorsPerPage'(1 << item.request.addr.sector)) begin
        fail($sformatf("request %0d: uncorrectable mask %b", id, answer.uncorr_mask));
      end
      uncorr_expected[info] = uncorr_expected.exists(info) ? uncorr_expected[info] + 1 : 1;
      case (outcome)
        1: begin
          n_unprotected++;
          if (gave_up.exists(stripe_key(item.sb, item.page, item.group))) n_gave_up++;
        end
        2: n_single++;
        3: n_hole++;
        4: n_failed_member++;
        5: n_bad_member++;
        default: n_rx_error++;
      endcase
    end
    waited.delete(id);
  endfunction

  // Draw a request and set up its stripe: bad members, a held slot or an open one
  function automatic request_t draw_request(int unsigned id);
    request_t item;
    int unsigned die;
    int unsigned tries = 0;
    item.sb = $urandom_range(NumSb - 1);
    item.page = $urandom_range(PagesPerBlock - 2);
    item.group = $urandom_range(NumGroups - 1);
    // Aim at a listed stripe or its neighbours half the time
    if (rec_list[item.sb].size() != 0 && rec_count[item.sb] <= UnprotListMax && chance(50)) begin
      rec_stripe_t aim;
      aim = rec_list[item.sb][$urandom_range(rec_list[item.sb].size() - 1)];
      item.page = aim.row;
      item.group = aim.group;
      if (chance(30) && item.page > 0) item.page--;
      else if (chance(30) && NumGroups > 1) item.group = (item.group + 1) % NumGroups;
    end
    do begin
      die = item.group * GroupWidth + $urandom_range(group_size(item.group) - 1);
      tries++;
    end while (!is_member(
        item.sb, die
    ) && !chance(
        hole_req_pct
    ) && tries < 64);
    item.request.src =
        rd_src_e'($urandom_range(1) ? RSRC_GC : (chance(50) ? RSRC_HOST : RSRC_REBUILD));
    item.request.ctx = RdCtxW'(id);
    item.request.addr.die = DieW'(die);
    item.request.addr.block = BlockW'(item.sb);
    item.request.addr.page = PageW'(item.page);
    item.request.addr.sector = SectorW'($urandom_range(SectorsPerPage - 1));
    item.request.handle = ReqHandleBase + HandleW'(id % 32768);
    item.request.die_failed = die_failed[die];
    item.accepted = 0;
    item.sent = 1'b0;
    // Mark a bad sector only in a stripe no other request reads, whose result would change
    if (chance(bad_pct) && !stripe_in_use(stripe_key(item.sb, item.page, item.group))) begin
      int unsigned victim = item.group * GroupWidth + $urandom_range(group_size(item.group) - 1);
      bad_sector[sector_key(victim, item.sb, item.page, item.request.addr.sector)] = 1'b1;
    end
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Request driver and slot model
  // ---------------------------------------------------------------------------

  int unsigned gap_left = 0;
  bit clear_slots = 1'b0;
  bit decoys_on = 1'b0;

  // Offer the next request, with its stripe set up first
  function automatic void offer_request();
    request_t item;
    longint unsigned key;
    stream_e stream;
    bit reopen_ok;
    item = draw_request(next_id);
    key = stripe_key(item.sb, item.page, item.group);
    // Open a stripe only while no earlier request reads it, because the unit reads the record
    // between its slot wait and its walk
    reopen_ok = !stripe_in_use(key);
    requests[next_id] = item;
    if (chance(slot_pct) && reopen_ok && open_slot_of(key) < 0 && held_slot_of(key) < 0 &&
        !unprot_slot_of(key)) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_kind[s] == SlotNone || slot_kind[s] == SlotDecoy) begin
          stream = stream_e'($urandom_range(1));
          if (chance(50) && !any_held()) begin
            slot_kind[s] = SlotHeld;
            fill_parity_handles(s, item.sb, item.page, item.group);
            slot_stripe[s] <= slot_word(item.sb, item.page, item.group, 1'b1, stream);
          end else begin
            slot_kind[s] = SlotOpen;
            slot_pad_mark[s] = pad_pulses[stream];
            slot_resolve_at[s] = 0;
            slot_stripe[s] <= slot_word(item.sb, item.page, item.group, 1'b0, stream);
            waited[next_id] = 1'b1;
          end
          slot_key[s] = key;
          break;
        end
      end
    end else if (open_slot_of(key) >= 0) begin
      waited[next_id] = 1'b1;
    end
    req <= item.request;
    req_valid <= 1'b1;
    next_id++;
    outstanding++;
    generate_left--;
  endfunction

  // Resolve an open stripe after its stream was padded, by release or by hold
  function automatic void resolve_slot(int s);
    int unsigned sb;
    int unsigned page;
    int unsigned group;
    sb = slot_stripe[s].sb;
    page = slot_stripe[s].row;
    group = slot_stripe[s].group_base / GroupWidth;
    if (sb % 8 == 3 && chance(50) && unprot_room(sb)) begin
      // Give the stripe up, in superblocks kept for it so the other cases stay reachable. Its
      // record flag lands only at the release, sometimes a cycle later.
      slot_kind[s] = SlotUnprot;
      slot_stripe[s].unprotected <= 1'b1;
      gave_up[slot_key[s]] = 1'b1;
      slot_resolve_at[s] = cyc + (chance(30) ? between(1, 2) : between(20, 300));
      opens_unprot++;
    end else if (chance(50) && !any_held()) begin
      slot_kind[s] = SlotHeld;
      fill_parity_handles(s, sb, page, group);
      slot_stripe[s].held <= 1'b1;
      opens_held++;
    end else begin
      slot_kind[s] = SlotNone;
      slot_stripe[s] <= '0;
      opens_released++;
    end
  endfunction

  function automatic bit stripe_in_use(longint unsigned key);
    foreach (requests[id]) begin
      if (stripe_key(requests[id].sb, requests[id].page, requests[id].group) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The unit sees the slots through a register, so a pad can follow a release by two cycles
  function automatic void check_pads();
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_kind[s] == SlotOpen) last_open[slot_stripe[s].stream] = cyc;
    end
    for (int st = 0; st < 2; st++) begin
      if (stripe_pad[st]) begin
        pad_pulses[st]++;
        if (cyc > last_open[st] + 3) begin
          fail($sformatf("stripe pad of stream %0d with no open stripe", st));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || clear_slots) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_kind[s] == SlotUnprot) begin
          rec_unprotect(slot_stripe[s].sb, slot_stripe[s].row,
                        slot_stripe[s].group_base / GroupWidth);
        end
        slot_kind[s] = SlotNone;
        slot_stripe[s] <= '0;
      end
      pad_pulses[0] = 0;
      pad_pulses[1] = 0;
    end
    if (!rst_n) begin
      req_valid <= 1'b0;
      gap_left = 0;
    end else begin
      // Hand over an accepted request
      if (req_valid && req_ready) begin
        requests[req.ctx].sent = 1'b1;
        requests[req.ctx].accepted = cyc;
        sent_count++;
        req_valid <= 1'b0;
      end
      if ((!req_valid || req_ready) && generate_left != 0 && outstanding < max_outstanding) begin
        if (gap_left != 0) begin
          gap_left--;
        end else begin
          offer_request();
          gap_left = $urandom_range(gap_max);
        end
      end

      // Slots
      check_pads();
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_kind[s] == SlotOpen) begin
          if (slot_resolve_at[s] == 0 && pad_pulses[slot_stripe[s].stream] != slot_pad_mark[s]) begin
            slot_resolve_at[s] = cyc + between(20, 400);
          end else if (slot_resolve_at[s] != 0 && cyc >= slot_resolve_at[s]) begin
            resolve_slot(s);
          end
        end else if (slot_kind[s] == SlotUnprot && cyc >= slot_resolve_at[s]) begin
          // Land the record flag, then release the slot
          rec_unprotect(slot_stripe[s].sb, slot_stripe[s].row,
                        slot_stripe[s].group_base / GroupWidth);
          slot_kind[s] = SlotNone;
          slot_stripe[s] <= '0;
        end else if (slot_kind[s] == SlotHeld && chance(1) && !stripe_in_use(slot_key[s])) begin
          // Free a held slot only while no request reads its stripe
          slot_kind[s] = SlotNone;
          slot_stripe[s] <= '0;
          held_freed++;
        end else if (slot_kind[s] == SlotNone && decoys_on && !clear_slots && chance(2)) begin
          // Same superblocks and groups as real stripes, but a page nobody reads
          slot_kind[s] = SlotDecoy;
          slot_stripe[s] <= slot_word(
              $urandom_range(
                  NumSb - 1
              ),
              DecoyPage,
              $urandom_range(
                  NumGroups - 1
              ),
              chance(
                  30
              ),
              stream_e'($urandom_range(
                  1))
          );
        end else if (slot_kind[s] == SlotDecoy && chance(1)) begin
          slot_kind[s] = SlotNone;
          slot_stripe[s] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler: address reads answered from the stored stripes
  // ---------------------------------------------------------------------------

  typedef struct {
    rd_cpl_t answer;
    logic [HandleW-1:0] handle;
    longint unsigned value;
    longint unsigned due;
  } read_t;

  read_t reads[$];
  bit handle_busy[logic [HandleW-1:0]];
  int unsigned reads_issued = 0;

  function automatic void take_read(rd_req_t request);
    read_t item;
    int unsigned die = request.addr.die;
    int unsigned sb = request.addr.block;
    int unsigned page = request.addr.page;
    int unsigned sector = 0;
    int unsigned group = group_of(die);
    longint unsigned key = stripe_key(sb, page, group);
    int par;
    logic [HandleW-1:0] handle;
    if (request.src != RSRC_RECON) fail("address read without the reconstruction source");
    if (!$onehot(request.sector_mask)) fail("address read of more than one sector");
    for (int s = 0; s < SectorsPerPage; s++) begin
      if (request.sector_mask[s]) sector = s;
    end
    handle = request.handle[sector];
    if (handle < ReconBase || handle >= ReconBase + ReconHandles) begin
      fail($sformatf("address read into handle %h outside the reconstruction range", handle));
    end
    if (handle_busy.exists(handle)) fail($sformatf("handle %h read twice at once", handle));
    handle_busy[handle] = 1'b1;
    buffer[handle] = Poison;
    if (sb >= NumSb || die >= NumDies) begin
      fail("address read outside the bench's superblocks");
      return;
    end
    if (!is_member(sb, die)) fail($sformatf("read of die %0d, not a member of sb %0d", die, sb));
    if (die_failed[die])
      fail($sformatf("read of failed die %0d, which the unit should answer", die));
    par = parity_die(sb, group);
    item.answer = '0;
    item.answer.src = RSRC_RECON;
    item.answer.ctx = request.ctx;
    item.answer.status = RD_OK;
    item.value = stored_value(die, sb, page, sector);
    if (int'(die) == par && open_slot_of(key) >= 0) begin
      fail($sformatf("parity page of open stripe sb %0d page %0d read", sb, page));
      item.value = Erased;
    end
    if (int'(die) == par && held_slot_of(key) >= 0) begin
      fail($sformatf("parity page of sb %0d page %0d read while its slot is held", sb, page));
    end
    if (die_failed[die] || bad_sector.exists(
            sector_key(die, sb, page, sector)
        ) || (int'(die) == par && parity_failed.exists(
            key
        ))) begin
      item.answer.status = RD_UNCORR;
      item.answer.uncorr_mask = request.sector_mask;
    end
    item.handle = handle;
    item.due = cyc + between(rd_lat_min, rd_lat_max);
    reads.push_back(item);
    reads_issued++;
  endfunction

  function automatic void complete_read();
    int pick;
    read_t item;
    pick = -1;
    for (int k = 0; k < reads.size(); k++) begin
      if (reads[k].due <= cyc && (pick < 0 || chance(30))) pick = k;
    end
    if (pick >= 0) begin
      item = reads[pick];
      reads.delete(pick);
      if (item.answer.status == RD_OK) buffer[item.handle] = item.value;
      handle_busy.delete(item.handle);
      rd_cpl <= item.answer;
      rd_cpl_valid <= 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ready <= 1'b0;
      rd_cpl_valid <= 1'b0;
      reads.delete();
      handle_busy.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        take_read(rd);
      end
      rd_ready <= chance(rd_ready_pct);

      // Complete one due read, in any order
      if (rd_cpl_valid && !rd_cpl_ready) begin
        rd_cpl_valid <= 1'b1;
      end else begin
        rd_cpl_valid <= 1'b0;
        complete_read();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parity unit: quarter lending and XORs into a bench quarter
  // ---------------------------------------------------------------------------

  typedef struct {
    recon_xor_done_t done;
    logic [HandleW-1:0] dest;
    longint unsigned value;
    longint unsigned due;
  } done_t;

  int unsigned lend_slot = 0;
  bit lent[4];
  bit chain_open[4];
  bit done_pending[4];
  longint unsigned quarter_value[4];
  done_t dones[$];
  int unsigned lent_now = 0;
  int unsigned lent_max = 0;
  int unsigned lends = 0;
  int unsigned xors = 0;
  int unsigned xor_busy = 0;
  int unsigned want_left = 0;

  function automatic int lowest_free_quarter();
    for (int q = 0; q < 4; q++) begin
      if (!lent[q]) return q;
    end
    return -1;
  endfunction

  function automatic void take_xor(recon_xor_t request);
    int unsigned q = request.qtr.quarter;
    longint unsigned value = buffer_read(request.handle);
    bit scratch = request.last && (request.handle == request.dest_handle);
    xors++;
    if (request.qtr.slot != SlotW'(lend_slot) || !lent[q]) begin
      fail($sformatf("XOR into quarter %0d of slot %0d, which is not lent", q, request.qtr.slot));
      return;
    end
    if (done_pending[q]) fail("XOR into a quarter whose write-out is pending");
    if (!request.first && !chain_open[q]) fail("XOR without first into a fresh quarter");
    if (request.handle >= ParityBase && request.handle < ParityBase + NumSlots * 4) begin
      int unsigned slot = (request.handle - ParityBase) / 4;
      if (slot_kind[slot] != SlotHeld) fail("XOR of the parity handle of a slot that is not held");
    end else if (request.handle >= ReconBase && request.handle < ReconBase + ReconHandles) begin
      if (!scratch && value == Poison)
        fail($sformatf("XOR of handle %h before its read completed", request.handle));
      if (!scratch && handle_busy.exists(request.handle)) fail("XOR of a handle being read");
    end else begin
      fail($sformatf("XOR of handle %h outside the parity and reconstruction ranges", request.handle
           ));
    end
    quarter_value[q] = request.first ? value : (quarter_value[q] ^ value);
    chain_open[q] = 1'b1;
    if (request.last) begin
      done_t item;
      chain_open[q] = 1'b0;
      done_pending[q] = 1'b1;
      item.done.qtr = request.qtr;
      item.done.error = chance(rx_err_pct);
      item.dest = request.dest_handle;
      item.value = quarter_value[q];
      item.due = cyc + between(done_lat_min, done_lat_max);
      if (scratch && !(request.handle >= ReconBase && request.handle < ReconBase + ReconHandles)) begin
        fail("scratch XOR outside the reconstruction handles");
      end
      if (item.done.error && !scratch) rx_error_dest[request.dest_handle] = 1'b1;
      dones.push_back(item);
    end
  endfunction

  function automatic void offer_quarter();
    int q;
    q = lowest_free_quarter();
    qtr_req_ready <= (q >= 0) && (want_left == 0) && chance(qtr_ready_pct);
    qtr.slot <= SlotW'(lend_slot);
    qtr.quarter <= QuarterW'((q >= 0) ? q : 0);
  endfunction

  function automatic void write_out();
    done_t item;
    item = dones.pop_front();
    if (!item.done.error) buffer[item.dest] = item.value;
    done_pending[item.done.qtr.quarter] = 1'b0;
    rx_done <= item.done;
    rx_done_valid <= 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      qtr_req_ready <= 1'b0;
      rx_ready <= 1'b0;
      rx_done_valid <= 1'b0;
      dones.delete();
      for (int q = 0; q < 4; q++) begin
        lent[q] = 1'b0;
        chain_open[q] = 1'b0;
        done_pending[q] = 1'b0;
      end
      lent_now = 0;
      xor_busy = 0;
    end else begin
      // Lend
      if (qtr_req_valid && qtr_req_ready) begin
        if (lent[qtr.quarter]) fail("quarter lent twice");
        lent[qtr.quarter] = 1'b1;
        chain_open[qtr.quarter] = 1'b0;
        lent_now++;
        lends++;
        if (lent_now > lent_max) lent_max = lent_now;
      end

      // Return
      if (qtr_ret_valid) begin
        if (qtr_ret.slot != SlotW'(lend_slot) || !lent[qtr_ret.quarter]) begin
          fail("return of a quarter that is not lent");
        end else begin
          if (done_pending[qtr_ret.quarter]) fail("quarter returned before its write-out");
          if (chain_open[qtr_ret.quarter]) fail("quarter returned with an unfinished XOR chain");
          lent[qtr_ret.quarter] = 1'b0;
          lent_now--;
        end
      end

      // A stream waiting for a slot stops the lending for a while
      if (want_left != 0) begin
        want_left--;
      end else if (stream_want && chance(1)) begin
        want_left = between(50, 500);
      end
      if (lent_now == 0 && chance(20)) begin
        lend_slot = $urandom_range(NumSlots - 1);
      end
      offer_quarter();

      // XOR, busy for a while after each
      if (rx_valid && rx_ready) begin
        take_xor(rx);
        xor_busy = between(xor_busy_min, xor_busy_max);
      end
      if (xor_busy != 0) begin
        xor_busy--;
        rx_ready <= 1'b0;
      end else begin
        rx_ready <= chance(rx_ready_pct);
      end

      // Write out and answer
      if (rx_done_valid && !rx_done_ready) begin
        rx_done_valid <= 1'b1;
      end else begin
        rx_done_valid <= 1'b0;
        if (dones.size() != 0 && dones[0].due <= cyc) begin
          write_out();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM: superblock records
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [AxiUidW-1:0] id;
    int unsigned sb;
    longint unsigned due;
  } burst_t;

  burst_t bursts[$];
  int unsigned beat = 0;
  bit burst_error = 1'b0;
  int unsigned records_read = 0;

  function automatic void take_burst(axi_req_t request);
    burst_t item;
    longint unsigned offset;
    offset = request.addr - RecordBase;
    if (request.len != AxiLenW'(RecordBeats - 1)) fail("record read of the wrong length");
    if (request.addr < RecordBase || offset[6:0] != 0 || (offset >> 7) >= NumSb) begin
      fail($sformatf("record read at %h", request.addr));
    end
    item.id  = request.id;
    item.sb  = offset >> 7;
    item.due = cyc + between(dram_lat_min, dram_lat_max);
    bursts.push_back(item);
    records_read++;
  endfunction

  function automatic void send_beat();
    logic [RecordBeats-1:0][AxiDataW-1:0] beats;
    bit error;
    beats = make_record(bursts[0].sb);
    error = (r_err_beat >= 0) ? (beat == r_err_beat) : ($urandom_range(999) < r_err_per1k);
    dram_r.id <= bursts[0].id;
    dram_r.data <= beats[beat];
    dram_r.resp <= error ? (chance(50) ? AxiRespSlvErr : AxiRespDecErr) : AxiRespOkay;
    dram_r.last <= (beat == RecordBeats - 1);
    dram_r_valid <= 1'b1;
    burst_error = burst_error || error;
    if (beat == RecordBeats - 1) begin
      if (burst_error) axi_injected++;
      burst_error = 1'b0;
      beat = 0;
      void'(bursts.pop_front());
    end else begin
      beat++;
    end
  endfunction

  // Record write fence: with +rec_fence the busy input toggles at random, and no record read
  // may start in a cycle after one in which it was high
  bit rec_fence_on;
  logic fence_busy_q = 1'b0;
  logic fence_valid_q = 1'b0;
  logic fence_taken_q = 1'b0;
  int unsigned fence_holds = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_write_busy <= 1'b0;
      fence_busy_q <= 1'b0;
      fence_valid_q <= 1'b0;
      fence_taken_q <= 1'b0;
    end else begin
      if (fence_busy_q && dram_ar_valid && (!fence_valid_q || fence_taken_q)) begin
        fail($sformatf("record read %h started while a record write was unanswered", dram_ar.addr));
      end
      if (rec_write_busy && (dram_ar_valid === 1'b0)) begin
        fence_holds++;
      end
      fence_busy_q <= rec_write_busy;
      fence_valid_q <= dram_ar_valid;
      fence_taken_q <= dram_ar_valid && dram_ar_ready;
      if (rec_fence_on && chance(3)) begin
        rec_write_busy <= !rec_write_busy;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_ar_ready <= 1'b0;
      dram_r_valid  <= 1'b0;
      bursts.delete();
      beat = 0;
      burst_error = 1'b0;
    end else begin
      if (dram_ar_valid && dram_ar_ready) begin
        take_burst(dram_ar);
      end
      dram_ar_ready <= chance(ar_ready_pct);

      // Beats of one burst in order, bursts in order
      if (dram_r_valid && !dram_r_ready) begin
        dram_r_valid <= 1'b1;
      end else begin
        dram_r_valid <= 1'b0;
        if (bursts.size() != 0 && bursts[0].due <= cyc && !chance(r_gap_pct)) begin
          send_beat();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completions and error log
  // ---------------------------------------------------------------------------

  int unsigned lost_flags = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
      err_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        check_completion(cpl);
      end
      cpl_ready <= chance(cpl_ready_pct);

      if (err_valid && err_ready) begin
        if (err.src != ERR_SRC_RECON) fail("error entry with a foreign source");
        if (err.info[30]) lost_flags++;
        if (err.code == ERR_UNCORR) begin
          uncorr_logged[err.info[29:0]] = uncorr_logged.exists(err.info[29:0]) ?
              uncorr_logged[err.info[29:0]] + 1 : 1;
        end else if (err.code == ERR_AXI) begin
          axi_logged++;
        end else begin
          fail($sformatf("error entry with code %0d", err.code));
        end
      end
      err_ready <= chance(err_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Error log under backpressure
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [AxiUidW-1:0] id;
    logic [1:0] resp;
  } failed_burst_t;

  failed_burst_t failed_bursts[$];
  err_entry_t log_taken[$];
  bit burst_failed = 1'b0;
  logic [1:0] burst_fail_resp = '0;

  // Note each record burst with an error beat, and the response of its first
  // failing beat, as its last beat is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      burst_failed = 1'b0;
    end else if (dram_r_valid && dram_r_ready) begin
      if (!burst_failed && dram_r.resp != AxiRespOkay) begin
        burst_fail_resp = dram_r.resp;
      end
      burst_failed = burst_failed || (dram_r.resp != AxiRespOkay);
      if (dram_r.last) begin
        if (burst_failed) failed_bursts.push_back('{id: dram_r.id, resp: burst_fail_resp});
        burst_failed = 1'b0;
      end
    end
  end

  // Keep every entry the log hands over
  always @(posedge clk) begin
    if (rst_n && err_valid && err_ready) log_taken.push_back(err);
  end

  task automatic wait_failed(int unsigned count);
    longint unsigned start = cyc;
    while (failed_bursts.size() < count && cyc - start < 50000) @(posedge clk);
    if (failed_bursts.size() < count) begin
      fail($sformatf("%0d failed record bursts, waited for %0d", failed_bursts.size(), count));
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic void check_axi_entry(err_entry_t entry, bit flag, string what);
    if (entry.code != ERR_AXI) begin
      fail($sformatf("%s: entry with code %0d, expected an AXI error", what, entry.code));
    end else if (entry.info[30] != flag) begin
      fail($sformatf("%s: lost flag %0d, expected %0d", what, entry.info[30], flag));
    end
  endfunction

  // Fail every record beat of one reconstruction while the log is held, taken
  // once and then drained every cycle, and check each entry against the rule
  // that a failed burst finding the entry full is dropped and flagged in the next
  task automatic phase_error_log();
    int unsigned taken;
    $display("phase: error log held, taken and drained while record reads fail");
    bad_pct = 0;
    slot_pct = 0;
    rx_err_pct = 0;
    hole_req_pct = 0;
    max_outstanding = 1;
    err_ready_pct = 0;
    r_err_per1k = 1000;
    failed_bursts.delete();
    log_taken.delete();
    generate_left = 1;

    // Check that the first failed burst after reset fills the empty entry
    wait_failed(3);
    if (!err_valid) begin
      fail("no entry for a failed burst that found the log empty");
    end else begin
      check_axi_entry(err, 1'b0, "first entry after reset");
      if (err.info[7:4] != 4'(failed_bursts[0].id) || err.info[1:0] != failed_bursts[0].resp) begin
        fail($sformatf("first entry holds ID %0d response %0d, the burst had ID %0d response %0d",
                       err.info[7:4], err.info[1:0], failed_bursts[0].id, failed_bursts[0].resp));
      end
    end

    // Take it, hold the log again and check that the next entry is flagged
    err_ready_pct = 100;
    while (log_taken.size() == 0) @(posedge clk);
    err_ready_pct = 0;
    repeat (2) @(posedge clk);
    taken = log_taken.size();
    wait_failed(failed_bursts.size() + 2);
    if (log_taken.size() > taken) begin
      check_axi_entry(log_taken[taken], 1'b1, "entry after the drops");
    end else if (!err_valid) begin
      fail("no entry for a failed burst after the log was taken");
    end else begin
      check_axi_entry(err, 1'b1, "entry after the drops");
    end

    // Drain the log every cycle. The entry after the held one carries the flag
    // of the bursts dropped behind it, and no later burst is dropped.
    if (!err_valid) fail("no entry held before the log drains");
    taken = log_taken.size() + 1;
    err_ready_pct = 100;
    wait_failed(failed_bursts.size() + 6);
    if (log_taken.size() < taken + 5) begin
      fail($sformatf("%0d entries for 6 failed bursts while the log drained",
                     log_taken.size() - taken));
    end else begin
      check_axi_entry(log_taken[taken], 1'b1, "first entry after the held one");
      for (int unsigned entry = taken + 1; entry < log_taken.size(); entry++) begin
        check_axi_entry(log_taken[entry], 1'b0, "entry while the log drains");
      end
    end

    // Let the record read pass and the reconstruction finish
    r_err_per1k = 0;
    run_requests(0, 100000);
    end_phase();
    $display("  %0d failed record bursts, %0d entries taken", failed_bursts.size(),
             log_taken.size());
    phase_error_beat();
    set_random_knobs();
  endtask

  // Fail one middle beat of each record burst, with an ok last beat, and check
  // that every entry carries the failing beat's ID and response
  task automatic phase_error_beat();
    int unsigned first;
    $display("phase: one failing beat in the middle of each record burst");
    failed_bursts.delete();
    log_taken.delete();
    err_ready_pct = 100;
    r_err_beat = 3;
    generate_left = 1;
    wait_failed(4);
    r_err_beat = -1;
    run_requests(0, 100000);
    end_phase();
    first = 0;
    while (first < log_taken.size() && log_taken[first].code != ERR_AXI) first++;
    if (log_taken.size() < first + 4) begin
      fail($sformatf("%0d entries for %0d bursts failed in the middle", log_taken.size(),
                     failed_bursts.size()));
    end else begin
      for (int unsigned index = 0; index < 4; index++) begin
        err_entry_t entry;
        entry = log_taken[first+index];
        check_axi_entry(entry, 1'b0, "entry of a burst failed in the middle");
        if (entry.info[7:4] != 4'(failed_bursts[index].id) ||
            entry.info[1:0] != failed_bursts[index].resp) begin
          fail($sformatf("entry %0d holds ID %0d response %0d, the failing beat had ID %0d response %0d",
                         index, entry.info[7:4], entry.info[1:0], failed_bursts[index].id,
                         failed_bursts[index].resp));
        end
      end
    end
    $display("  %0d bursts failed in the middle, %0d entries taken", failed_bursts.size(),
             log_taken.size());
  endtask

  // ---------------------------------------------------------------------------
  // Reset checks
  // ---------------------------------------------------------------------------

  int unsigned reset_edges = 0;

  // A flop of a random start takes its reset value at the first edge of the reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if ((cyc != 0 || reset_edges > 1) && (req_ready || cpl_valid || rd_valid || rd_cpl_ready || qtr_req_valid || qtr_ret_valid ||
          rx_valid || rx_done_ready || dram_ar_valid || dram_r_ready || err_valid ||
          stripe_pad != '0 || evt_recon)) begin
        fail("a valid or ready output is high in reset");
      end
    end else begin
      reset_edges = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic apply_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Drop the bench's side of the work a reset has thrown away
  task automatic forget_requests();
    requests.delete();
    waited.delete();
    outstanding   = 0;
    generate_left = 0;
  endtask

  task automatic run_requests(int unsigned count, int unsigned limit);
    longint unsigned start = cyc;
    generate_left = count;
    last_progress = cyc;
    while (generate_left != 0 || outstanding != 0 || !idle) begin
      @(posedge clk);
      if (cyc - last_progress > limit) begin
        fail($sformatf("no completion for %0d cycles, %0d outstanding", limit, outstanding));
        foreach (requests[id]) begin
          $display("  waiting: request %0d die %0d sb %0d page %0d", id,
                   requests[id].request.addr.die, requests[id].sb, requests[id].page);
        end
        generate_left = 0;
        break;
      end
    end
    $display("  %0d requests done in %0d cycles, %0d completed so far", count, cyc - start,
             completed);
  endtask

  task automatic end_phase();
    clear_slots <= 1'b1;
    @(posedge clk);
    clear_slots <= 1'b0;
    @(posedge clk);
  endtask

  task automatic set_random_knobs();
    rd_ready_pct = 70;
    rd_lat_min = 10;
    rd_lat_max = 300;
    ar_ready_pct = 60;
    r_gap_pct = 20;
    qtr_ready_pct = 60;
    rx_ready_pct = 60;
    xor_busy_min = 0;
    xor_busy_max = 30;
    cpl_ready_pct = 60;
    err_ready_pct = 50;
    stream_want = 1'b1;
    decoys_on = 1'b1;
  endtask

  task automatic phase_basic();
    $display("phase: plain reconstructions, no faults");
    bad_pct = 0;
    slot_pct = 0;
    rx_err_pct = 0;
    r_err_per1k = 0;
    hole_req_pct = 0;
    run_requests(60, 100000);
    end_phase();
  endtask

  task automatic phase_faults();
    $display("phase: bad members, holes, held and open slots, buffer and record errors");
    bad_pct = 15;
    slot_pct = 25;
    rx_err_pct = 5;
    r_err_per1k = 15;
    hole_req_pct = 10;
    run_requests(300, 100000);
    end_phase();
  endtask

  task automatic phase_failed_die();
    int unsigned dead = $urandom_range(NumDies - 1);
    $display("phase: die %0d failed", dead);
    die_failed <= '0;
    die_failed[dead] <= 1'b1;
    @(posedge clk);
    bad_pct = 5;
    slot_pct = 15;
    rx_err_pct = 2;
    r_err_per1k = 5;
    hole_req_pct = 5;
    run_requests(150, 100000);
    die_failed <= '0;
    end_phase();
  endtask

  task automatic phase_reset();
    int unsigned wait_cycles = between(200, 2000);
    $display("phase: reset after %0d cycles of traffic", wait_cycles);
    bad_pct = 10;
    slot_pct = 20;
    rx_err_pct = 3;
    r_err_per1k = 10;
    generate_left = 1000;
    repeat (wait_cycles) @(posedge clk);
    if (outstanding == 0) fail("nothing in flight at the reset");
    $display("  reset with %0d requests in flight", outstanding);
    generate_left = 0;
    rst_n <= 1'b0;
    @(posedge clk);
    forget_requests();
    uncorr_expected.delete();
    uncorr_logged.delete();
    rx_error_dest.delete();
    repeat (between(2, 8)) @(posedge clk);
    // Offer a request in the first cycle after reset
    generate_left = 1;
    rst_n <= 1'b1;
    @(posedge clk);
    run_requests(80, 100000);
    end_phase();
  endtask

  // Time to reconstruct with fixed latencies, alone and four at once
  task automatic measure();
    real alone;
    real together;
    longint unsigned start;
    rd_ready_pct = 100;
    rd_lat_min = 500;
    rd_lat_max = 500;
    ar_ready_pct = 100;
    r_gap_pct = 0;
    dram_lat_min = 100;
    dram_lat_max = 100;
    qtr_ready_pct = 100;
    rx_ready_pct = 100;
    xor_busy_min = 255;
    xor_busy_max = 255;
    done_lat_min = 64;
    done_lat_max = 64;
    cpl_ready_pct = 100;
    err_ready_pct = 100;
    stream_want = 1'b0;
    decoys_on = 1'b0;
    bad_pct = 0;
    slot_pct = 0;
    rx_err_pct = 0;
    r_err_per1k = 0;
    hole_req_pct = 0;
    for (int unsigned sb = 0; sb < NumSb; sb++) begin
      rec_member[sb] = '1;
      rec_list[sb].delete();
      rec_count[sb] = 0;
    end
    gave_up.delete();
    $display("phase: measure, NAND read 500 cycles, DRAM 100, 256 cycles a XOR, write-out 64");
    max_outstanding = 1;
    latency_sum = 0;
    latency_count = 0;
    run_requests(20, 100000);
    alone = real'(latency_sum) / real'(latency_count);
    max_outstanding = 16;
    start = cyc;
    latency_count = 0;
    run_requests(80, 200000);
    together = real'(cyc - start) / real'(latency_count);
    $display("MEASURE recon_latency_cycles=%0.1f", alone);
    $display("MEASURE recon_cycles_per_reconstruction=%0.1f", together);
    $display("  group width %0d, so %0d XORs a reconstruction", GroupWidth, GroupWidth - 1);
    if (lent_max != 4) fail("four reconstructions never ran at once");
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    rec_fence_on = $test$plusargs("rec_fence");
    $display("reconstruction test: mode %s, %0d dies, groups of %0d", mode, NumDies, GroupWidth);
    salt = {$urandom, $urandom};
    cfg = '0;
    cfg.record_base = RecordBase;
    cfg.recon_handle_base = ReconBase;
    cfg.parity_handle_base = ParityBase;
    cfg.pad_handle = 20'h00200;
    build_records();
    set_random_knobs();
    apply_reset(5);
    @(posedge clk);

    if (mode == "measure") begin
      measure();
    end else if (mode == "errlog") begin
      phase_error_log();
    end else if (mode == "reset") begin
      phase_basic();
      phase_reset();
      phase_faults();
      phase_reset();
    end else begin
      phase_basic();
      phase_faults();
      phase_failed_die();
      phase_faults();
    end

    // Every uncorrectable result is logged once with its address
    foreach (uncorr_expected[info]) begin
      if (!uncorr_logged.exists(info) || uncorr_logged[info] != uncorr_expected[info]) begin
        fail($sformatf(
             "uncorrectable result at %h logged %0d times, expected %0d",
             info,
             uncorr_logged.exists(
                 info
             ) ? uncorr_logged[info] : 0,
             uncorr_expected[info]
             ));
      end
    end
    foreach (uncorr_logged[info]) begin
      if (!uncorr_expected.exists(info)) fail($sformatf("uncorrectable logged at %h", info));
    end
    if (axi_logged > axi_injected) fail("more AXI errors logged than injected");
    if (axi_injected != 0 && axi_logged == 0) fail("no AXI error logged");

    $display("requests %0d completed, %0d ok (%0d from a held slot, %0d after an open stripe)",
             completed, n_ok, n_ok_held, n_ok_waited);
    $display("uncorrectable: %0d unprotected, %0d single member, %0d hole, %0d failed member,",
             n_unprotected, n_single, n_hole, n_failed_member);
    $display("  %0d bad member, %0d buffer error, %0d of a stripe given up", n_bad_member,
             n_rx_error, n_gave_up);
    $display("reads %0d, XORs %0d, lends %0d, at most %0d lent, records %0d", reads_issued, xors,
             lends, lent_max, records_read);
    $display("open stripes released %0d, held %0d, given up %0d, held slots freed %0d",
             opens_released, opens_held, opens_unprot, held_freed);
    $display("AXI errors %0d injected, %0d logged, %0d entries flagged a lost one", axi_injected,
             axi_logged, lost_flags);
    if (mode == "random") begin
      if (n_ok == 0 || n_ok_held == 0 || n_ok_waited == 0) fail("an ok case was not reached");
      if (n_gave_up == 0) fail("no request of a stripe given up was answered");
      if (n_unprotected == 0 || n_single == 0 || n_hole == 0 || n_failed_member == 0 ||
          n_bad_member == 0 || n_rx_error == 0) begin
        fail("a second-erasure case was not reached");
      end
      if (lent_max != 4) fail("four reconstructions never ran at once");
      if (axi_injected == 0) fail("no record read error was injected");
    end
    if (completed == 0) fail("nothing completed");
    if (rec_fence_on) begin
      $display("record reads held by the write fence in %0d cycles", fence_holds);
      if (fence_holds == 0) fail("the record write fence never held a read");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(64'd40_000_000);
    fail("time limit reached");
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
