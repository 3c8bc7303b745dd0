// GC victims, credits and write amplification

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_ref_gc;

  typedef struct {
    int unsigned lo;
    int unsigned hi;
  } bounds_t;

  // What the model knows of one superblock in its current use
  typedef struct {
    int unsigned                 erase_count;
    bit                          retired;
    bit                          held;
    longint unsigned             used_cycle;
    longint unsigned             erased_cycle;
    int                          summary_row;
    longint unsigned             summary_issue_cycle;
    int unsigned                 members;
    int unsigned                 summary_done;
    longint unsigned             closed_cycle;
    longint unsigned             flag_cycle;
    bit                          flag_maybe;
    bit                          relocating;
    int                          pick;
    logic            [MaxDies-1:0] erase_dies;
    logic            [MaxDies-1:0] erased_dies;
    logic            [MaxDies-1:0] failed_dies;
  } sb_t;

  // One victim, from its record read by the GC unit to its erase
  typedef struct {
    int unsigned     sb;
    longint unsigned cycle;
    longint unsigned window_start;
    bounds_t         valid;
    bit              flagged;
    bit              normal_ok;
    bit              wear_ok;
    int unsigned     data_pages;
    int unsigned     relocated;
    int unsigned     settled_lbas[$];
    longint unsigned erase_done_cycle;
    string           reason;
  } pick_t;

  mdn_ref_model    model;
  sb_t             sbs                 [];
  pick_t           picks               [$];
  int unsigned     errors;

  // Cycles a scan result can be older than the record read it leads to
  longint unsigned window;

  // A superblock counts as closed this long after its summary row reported,
  // for the record write and the claim
  longint unsigned close_margin = 400;

  // Possible counts of normal victims since the last wear-leveling victim
  int unsigned     wear_counts         [$];

  // Set by a test while host writes are known to wait for credits
  bit              credit_wait;

  // Host writes waiting for credits as reads of STATUS show them. A run of
  // reads that each found the wait held covers every cycle from its start.
  bit              credit_run;
  longint unsigned credit_run_start;
  int unsigned     wear_picks_in_wait;
  int unsigned     picks_in_wait;

  // Gain limits in effect: the highest valid count of a victim whose
  // relocation frees space, sized from the members of each superblock at its
  // first program, since the stream opened it shortly before
  typedef struct {
    longint unsigned cycle;
    int unsigned     limit;
  } limit_t;
  limit_t          limits              [$];

  // Channel commands seen so far, and those not yet reported
  int unsigned     event_cursor;
  mdn_tb_chan_event outstanding        [$];
  bit              gc_pages            [longint unsigned];
  longint unsigned last_erase_done;

  // Write amplification counts
  longint unsigned host_data_programs;
  longint unsigned host_units_programmed;
  longint unsigned gc_data_programs;
  longint unsigned relocated_units;
  longint unsigned stale_relocations;
  bounds_t         credits_granted;

  function new(mdn_ref_model model);
    this.model = model;
    sbs = new[NumBlocks];
    foreach (sbs[sb]) begin
      sbs[sb] = '{summary_row: -1, pick: -1, default: '0};
    end
    window = 4 * 3 * SbWords + 300;
    wear_counts.delete();
    wear_counts.push_back(0);
  endfunction

  function void error(string text);
    errors++;
    report_error({"gc model: ", text});
  endfunction

  // Erase counts and retired superblocks of a loaded table image
  function void set_erase_count(int unsigned sb, int unsigned count);
    sbs[sb].erase_count = count;
  endfunction

  function void set_retired(int unsigned sb);
    sbs[sb].retired = 1'b1;
  endfunction

  // A superblock closed held keeps a failed page whose units could not be
  // mapped again, so it is never a victim
  function void set_held(int unsigned sb);
    sbs[sb].held = 1'b1;
  endfunction

  function sb_record_t read_record(int unsigned sb);
    logic [1023:0] bits;
    dram.read_bits(cfg.record_base + 40'(sb * SbRecordBytes), SbRecordBytes / 16, bits);
    return sb_record_t'(bits);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel commands
  // ---------------------------------------------------------------------------

  // Take every command issued and every report since the last call
  function void observe(longint unsigned now);
    while (event_cursor < chan_events.size()) begin
      issued(chan_events[event_cursor]);
      event_cursor++;
    end
    for (int index = 0; index < outstanding.size(); index++) begin
      if (outstanding[index].done) begin
        reported(outstanding[index]);
        outstanding.delete(index);
        index--;
      end
    end
  endfunction

  function void issued(mdn_tb_chan_event event_entry);
    int unsigned sb;
    sb = event_entry.cmd.block;
    outstanding.push_back(event_entry);
    case (event_entry.cmd.op)
      CH_PROGRAM: begin
        if (sbs[sb].used_cycle == 0) begin
          sbs[sb].used_cycle = event_entry.issue_cycle;
          note_open(sb, event_entry.issue_cycle);
        end
        if (event_entry.kind == mdn_tb_chan_event::KIND_DATA) begin
          host_data_programs++;
        end
        if (event_entry.kind == mdn_tb_chan_event::KIND_GC_DATA) begin
          gc_data_programs++;
          gc_pages[mdn_tb_nand::key(event_entry.die, sb, event_entry.cmd.page)] = 1'b1;
        end
        if (event_entry.kind == mdn_tb_chan_event::KIND_SUMMARY && sbs[sb].summary_row < 0) begin
          mdn_ref_layout layout;
          sb_record_t record;
          record = read_record(sb);
          layout = new();
          layout.build(record.member, record.rotation);
          sbs[sb].summary_row = event_entry.cmd.page;
          sbs[sb].summary_issue_cycle = event_entry.issue_cycle;
          sbs[sb].members = 0;
          for (int unsigned die = 0; die < NumDies; die++) begin
            if (layout.is_member(die)) begin
              sbs[sb].members++;
            end
          end
        end
      end
      CH_ERASE: begin
        erase_issued(event_entry);
      end
      default: begin
      end
    endcase
  endfunction

  function void reported(mdn_tb_chan_event event_entry);
    int unsigned sb;
    sb = event_entry.cmd.block;
    case (event_entry.cmd.op)
      CH_PROGRAM: begin
        if (event_entry.status == CST_PROG_FAIL && event_entry.kind inside {
            mdn_tb_chan_event::KIND_DATA, mdn_tb_chan_event::KIND_GC_DATA,
            mdn_tb_chan_event::KIND_PARITY} && sbs[sb].flag_cycle == 0) begin
          sbs[sb].flag_cycle = event_entry.done_cycle;
        end
        if (sbs[sb].summary_row >= 0 && event_entry.cmd.page == sbs[sb].summary_row) begin
          sbs[sb].summary_done++;
          if (sbs[sb].summary_done == sbs[sb].members) begin
            sbs[sb].closed_cycle = event_entry.done_cycle;
          end
        end
        if (event_entry.kind == mdn_tb_chan_event::KIND_GC_DATA && event_entry.status == CST_OK) begin
          gc_program_reported(event_entry);
        end

        // Count host units programmed, leaving out pad units
        if (event_entry.kind == mdn_tb_chan_event::KIND_DATA && event_entry.status == CST_OK) begin
          for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
            if (event_entry.cmd.handle[sector] != cfg.pad_handle) begin
              host_units_programmed++;
            end
          end
        end
      end
      CH_READ: begin
        if (event_entry.status == CST_CORR_HIGH && sbs[sb].flag_cycle == 0) begin
          sbs[sb].flag_cycle = event_entry.done_cycle;
        end
      end
      default: begin
        erase_reported(event_entry);
      end
    endcase
  endfunction

  // Each relocated unit counts against the victim that holds another copy
  function void gc_program_reported(mdn_tb_chan_event event_entry);
    mdn_tb_nand_page page;
    page = flash.get_page(event_entry.die, event_entry.cmd.block, event_entry.cmd.page);
    if (page == null) begin
      return;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_unit_data unit;
      int unsigned lba;
      int victim;
      unit = page.sector[sector];
      if (event_entry.cmd.handle[sector] == cfg.pad_handle || unit == null || !unit.is_pattern ||
          !model.seed_lba.exists(unit.seed)) begin
        continue;
      end
      relocated_units++;
      lba = model.seed_lba[unit.seed];
      victim = -1;
      for (int index = 0; index < flash.seed_where[unit.seed].size(); index++) begin
        int unsigned block;
        block = flash.seed_where[unit.seed][index].block;
        if (block != event_entry.cmd.block && sbs[block].relocating) begin
          victim = block;
        end
      end
      if (victim < 0) begin
        error($sformatf(
              "relocated lba %0d (pattern %016h) to die %0d block %0d page %0d, but no victim holds it",
              lba, unit.seed, event_entry.die, event_entry.cmd.block, event_entry.cmd.page));
        continue;
      end
      picks[sbs[victim].pick].relocated++;
      if (!model.seed_live(lba, unit.seed, picks[sbs[victim].pick].window_start,
                           event_entry.done_cycle)) begin
        stale_relocations++;
        error($sformatf(
              "relocated lba %0d from victim %0d with pattern %016h, which was replaced before the pick",
              lba, victim, unit.seed));
      end
    end
  endfunction

  // An erase must belong to a picked victim, hit each member die once and
  // leave every LBA's current data somewhere else
  function void erase_issued(mdn_tb_chan_event event_entry);
    int unsigned sb;
    longint unsigned keys[$];
    sb = event_entry.cmd.block;
    if (!sbs[sb].relocating) begin
      error($sformatf("erase of superblock %0d, which was never picked: %s", sb,
                      event_entry.describe()));
      return;
    end
    if (!sbs[sb].erase_dies[event_entry.die] || sbs[sb].erased_dies[event_entry.die]) begin
      error($sformatf("erase of die %0d in superblock %0d, members to erase %h, erased %h",
                      event_entry.die, sb, sbs[sb].erase_dies[NumDies-1:0],
                      sbs[sb].erased_dies[NumDies-1:0]));
    end
    flash.pages_in_block(sb, keys);
    foreach (keys[index]) begin
      mdn_tb_nand_page page;
      if (mdn_tb_nand::die_of_key(keys[index]) != event_entry.die) begin
        continue;
      end
      page = flash.pages[keys[index]];
      gc_pages.delete(keys[index]);
      if (page.failed) begin
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        mdn_tb_unit_data unit;
        int unsigned lba;
        bit elsewhere;
        unit = page.sector[sector];
        if (unit == null || !unit.is_pattern || !model.seed_lba.exists(unit.seed)) begin
          continue;
        end
        lba = model.seed_lba[unit.seed];
        if (!model.lbas.exists(lba) || model.lbas[lba].trimmed ||
            model.lbas[lba].seed != unit.seed || model.unreadable.exists(lba)) begin
          continue;
        end
        elsewhere = 1'b0;
        for (int copy = 0; copy < flash.seed_where[unit.seed].size(); copy++) begin
          if (flash.seed_where[unit.seed][copy].block != sb) begin
            elsewhere = 1'b1;
          end
        end
        if (!elsewhere) begin
          error($sformatf(
                "erase of die %0d block %0d destroys the only copy of lba %0d (pattern %016h, page %0d sector %0d)",
                event_entry.die, sb, lba, unit.seed, mdn_tb_nand::page_of_key(keys[index]),
                sector));
        end
      end
    end
  endfunction

  // When every member erase has reported, the superblock is free again and
  // its erase count rises, also when a die failed its erase
  function void erase_reported(mdn_tb_chan_event event_entry);
    int unsigned sb;
    sb = event_entry.cmd.block;
    if (!sbs[sb].relocating) begin
      return;
    end
    sbs[sb].erased_dies[event_entry.die] = 1'b1;
    if (event_entry.status == CST_ERASE_FAIL) begin
      sbs[sb].failed_dies[event_entry.die] = 1'b1;
    end
    if (sbs[sb].erased_dies != sbs[sb].erase_dies) begin
      return;
    end
    finish_victim(sb, event_entry.done_cycle);
  endfunction

  function void finish_victim(int unsigned sb, longint unsigned now);
    pick_t pick;
    int unsigned dropped;
    pick = picks[sbs[sb].pick];

    // Units of LBAs rewritten or trimmed after the pick may be dropped
    dropped = 0;
    foreach (pick.settled_lbas[index]) begin
      int unsigned lba;
      lba = pick.settled_lbas[index];
      if (model.history[lba][$].cycle >= pick.window_start) begin
        dropped++;
      end
    end
    if (pick.relocated > pick.valid.hi || pick.relocated + dropped < pick.valid.lo) begin
      error($sformatf(
            "victim %0d relocated %0d units; it held %0d to %0d valid units in the pick window, %0d of them rewritten since",
            sb, pick.relocated, pick.valid.lo, pick.valid.hi, dropped));
    end
    picks[sbs[sb].pick].erase_done_cycle = now;
    $display("gc model: cycle %0d victim %0d erased, %0d units relocated (valid %0d to %0d)", now,
             sb, pick.relocated, pick.valid.lo, pick.valid.hi);
    sbs[sb].erase_count++;
    sbs[sb].relocating = 1'b0;
    sbs[sb].used_cycle = 0;
    sbs[sb].erased_cycle = now;
    sbs[sb].summary_row = -1;
    sbs[sb].summary_done = 0;
    sbs[sb].closed_cycle = 0;
    sbs[sb].flag_cycle = 0;
    sbs[sb].flag_maybe = 1'b0;
    sbs[sb].erase_dies = '0;
    sbs[sb].erased_dies = '0;
    last_erase_done = now;
  endfunction

  // ---------------------------------------------------------------------------
  // Space a victim gains
  // ---------------------------------------------------------------------------

  // A destination superblock holds 4 units of each data die in every row but
  // the summary row. The pad that ends a relocation can waste up to one
  // stripe less one unit, so a victim gains space only if its valid units and
  // one stripe of the widest group fit.
  function int unsigned gain_limit_of(logic [MaxDies-1:0] member);
    mdn_ref_layout layout;
    int unsigned widest;
    int unsigned capacity;
    layout = new();
    layout.build(member, 0);
    widest = 0;
    for (int unsigned group = 0; group < layout.num_groups(); group++) begin
      int unsigned members;
      members = 0;
      for (int unsigned die = group * GroupWidth; die < (group + 1) * GroupWidth && die < NumDies;
           die++) begin
        if (member[die]) begin
          members++;
        end
      end
      if (members >= 2 && members - 1 > widest) begin
        widest = members - 1;
      end
    end
    capacity = layout.data_per_row * (PagesPerBlock - 1) * SectorsPerPage;
    return capacity > widest * SectorsPerPage ? capacity - widest * SectorsPerPage : 0;
  endfunction

  function void note_open(int unsigned sb, longint unsigned now);
    sb_record_t record;
    record = read_record(sb);

    // The record write of the open can still wait for its DRAM response at
    // the first program, and a fresh record has no member yet
    if (record.member == '0) begin
      record.member = MaxDies'({NumDies{1'b1}}) & ~record.retired;
    end
    limits.push_back('{cycle: now, limit: gain_limit_of(record.member)});
  endfunction

  // Gain limits that may have been in effect at some time from first on. The
  // design takes a limit at the open, which comes before the first program, so
  // a limit noted within a window after first may already have counted before.
  function bit limit_bounds(longint unsigned first, output bounds_t bounds);
    bounds = '{lo: '1, hi: 0};
    for (int index = limits.size() - 1; index >= 0; index--) begin
      if (limits[index].limit < bounds.lo) begin
        bounds.lo = limits[index].limit;
      end
      if (limits[index].limit > bounds.hi) begin
        bounds.hi = limits[index].limit;
      end
      if (limits[index].cycle + window < first) begin
        break;
      end
    end
    return limits.size() != 0;
  endfunction

  // Whether GC must now say that it wants space no victim can give: 1 when
  // the free count is surely at or below GC_START and every closed superblock
  // surely gains nothing, 0 when one surely gains, none is closed or the free
  // count is surely above GC_START, and -1 when the model cannot tell.
  // Flagged superblocks and wear leveling are left to the caller.
  function int expect_no_space(longint unsigned now);
    longint unsigned first;
    bounds_t limit;
    int free_count;
    bit unsure;
    int unsigned closed;
    observe(now);
    first = now > window ? now - window : 0;
    free_count = free_low(first);
    if (free_count > int'(cfg.gc_start)) begin
      return 0;
    end
    if (free_count + 2 > int'(cfg.gc_start) || !limit_bounds(first, limit)) begin
      return -1;
    end
    unsure = 1'b0;
    closed = 0;
    foreach (sbs[sb]) begin
      bounds_t valid;
      int unsigned unused[$];
      if (sbs[sb].retired || sbs[sb].held || sbs[sb].relocating || sbs[sb].closed_cycle == 0) begin
        continue;
      end
      closed++;
      if (!closed_throughout(sb, first)) begin
        unsure = 1'b1;
        continue;
      end
      valid = valid_bounds(sb, first, now, unused);
      if (valid.hi <= limit.lo) begin
        return 0;
      end
      if (valid.lo <= limit.hi) begin
        unsure = 1'b1;
      end
    end
    if (closed == 0) begin
      return 0;
    end
    return unsure ? -1 : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Victim order
  // ---------------------------------------------------------------------------

  // Closed for the whole window and not taken yet
  function bit closed_throughout(int unsigned sb, longint unsigned first);
    return !sbs[sb].retired && !sbs[sb].held && !sbs[sb].relocating && sbs[sb].closed_cycle != 0 &&
        sbs[sb].closed_cycle + close_margin < first;
  endfunction

  // Valid units of a superblock at some time between first and last
  function bounds_t valid_bounds(int unsigned sb, longint unsigned first, longint unsigned last,
                                 ref int unsigned settled[$]);
    bounds_t result;
    bit live[int unsigned];
    bit sure[int unsigned];
    longint unsigned keys[$];
    bit recent_erase;
    recent_erase = last_erase_done + window >= first;
    flash.pages_in_block(sb, keys);
    settled.delete();
    foreach (keys[index]) begin
      mdn_tb_nand_page page;
      page = flash.pages[keys[index]];
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        mdn_tb_unit_data unit;
        int unsigned lba;
        bit only_here;
        unit = page.sector[sector];
        if (unit == null || !unit.is_pattern || !model.seed_lba.exists(unit.seed)) begin
          continue;
        end
        lba = model.seed_lba[unit.seed];
        if (model.seed_live(lba, unit.seed, first, last)) begin
          live[lba] = 1'b1;
        end

        // A relocated copy may have been mapped during the window, so it counts
        // as sure only when no victim was erased near it
        if (page.failed || (gc_pages.exists(keys[index]) && recent_erase) ||
            page.program_cycle >= first || !model.seed_settled(lba, unit.seed, first, last)) begin
          continue;
        end
        only_here = 1'b1;
        for (int copy = 0; copy < flash.seed_where[unit.seed].size(); copy++) begin
          if (flash.seed_where[unit.seed][copy].block != sb) begin
            only_here = 1'b0;
          end
        end
        if (only_here && !sure.exists(lba)) begin
          sure[lba] = 1'b1;
          settled.push_back(lba);
        end
      end
    end
    result.lo = sure.num();
    result.hi = live.num();
    return result;
  endfunction

  // Superblocks in the free state at every time of the window, less the two
  // a stream may have claimed before its first program
  function int free_low(longint unsigned first);
    int count;
    count = 0;
    foreach (sbs[sb]) begin
      if (!sbs[sb].retired && sbs[sb].used_cycle == 0 && !sbs[sb].relocating &&
          (sbs[sb].erased_cycle == 0 || sbs[sb].erased_cycle + close_margin < first)) begin
        count++;
      end
    end
    return count - 2;
  endfunction

  function int unsigned erase_spread();
    int unsigned lowest;
    int unsigned highest;
    lowest  = '1;
    highest = 0;
    foreach (sbs[sb]) begin
      if (sbs[sb].retired) begin
        continue;
      end
      if (sbs[sb].erase_count < lowest) begin
        lowest = sbs[sb].erase_count;
      end
      if (sbs[sb].erase_count > highest) begin
        highest = sbs[sb].erase_count;
      end
    end
    return highest - lowest;
  endfunction

  // Whether the free superblocks surely take a flagged superblock's valid
  // units. GC passes over a flagged superblock that needs more superblocks
  // than are free while no victim is relocated, and orders the next pass
  // without flags. A superblock of one data die is the narrowest that the
  // next opens can give, so its need is counted with that one. A need of one
  // superblock always fits.
  function bit flag_fits(bounds_t valid, int free_count);
    int unsigned narrowest;
    int need;
    narrowest = (PagesPerBlock - 1) * SectorsPerPage;
    need = valid.hi <= narrowest ? 1 : valid.hi <= 2 * narrowest ? 2 : 3;
    return need == 1 || need <= free_count;
  endfunction

  // One superblock surely before another in the normal order
  function bit surely_before(int unsigned better, bounds_t better_valid, bit better_flag,
                             bit better_flag_maybe, int unsigned worse, bounds_t worse_valid,
                             bit worse_flag, bit worse_flag_maybe);
    if (better_flag && !worse_flag_maybe) begin
      return 1'b1;
    end
    if (!((better_flag && worse_flag) || (!better_flag_maybe && !worse_flag_maybe))) begin
      return 1'b0;
    end
    if (better_valid.hi < worse_valid.lo) begin
      return 1'b1;
    end
    if (better_valid.lo != better_valid.hi || worse_valid.lo != worse_valid.hi ||
        better_valid.hi != worse_valid.lo) begin
      return 1'b0;
    end
    return sbs[better].erase_count < sbs[worse].erase_count ||
        (sbs[better].erase_count == sbs[worse].erase_count && better < worse);
  endfunction

  // A victim's record was read: check it against the order within the window
  function void note_pick(int unsigned sb, longint unsigned now);
    pick_t pick;
    sb_record_t record;
    longint unsigned first;
    bit victim_flag;
    bit victim_flag_maybe;
    int unsigned new_counts[$];
    int free_count;
    bounds_t limit;
    string better;
    observe(now);
    first = now > window ? now - window : 0;
    pick.sb = sb;
    pick.cycle = now;
    pick.window_start = first;
    pick.relocated = 0;
    if (sbs[sb].relocating) begin
      error($sformatf("superblock %0d picked at cycle %0d while it is still a victim", sb, now));
      return;
    end
    if (sbs[sb].held) begin
      error($sformatf("superblock %0d picked at cycle %0d while it is held", sb, now));
    end
    if (sbs[sb].retired || sbs[sb].summary_row < 0) begin
      error($sformatf("superblock %0d picked at cycle %0d before its summary row was programmed",
                      sb, now));
    end
    record = read_record(sb);
    pick.data_pages = record.data_pages;
    pick.valid = valid_bounds(sb, first, now, pick.settled_lbas);
    victim_flag = sbs[sb].flag_cycle != 0 && sbs[sb].flag_cycle < first;
    victim_flag_maybe = sbs[sb].flag_cycle != 0 || sbs[sb].flag_maybe;
    pick.flagged = victim_flag_maybe;

    // Normal order: no closed superblock surely ahead of the victim
    free_count = free_low(first);
    pick.normal_ok = 1'b1;
    pick.wear_ok = erase_spread() > cfg.wl_threshold;
    better = "";
    foreach (sbs[other]) begin
      bounds_t other_valid;
      int unsigned unused[$];
      bit other_flag;
      bit other_flag_maybe;
      if (other == sb || !closed_throughout(other, first)) begin
        continue;
      end
      if (sbs[other].erase_count < sbs[sb].erase_count ||
          (sbs[other].erase_count == sbs[sb].erase_count && other < sb)) begin
        pick.wear_ok = 1'b0;
      end
      if (!pick.normal_ok) begin
        continue;
      end
      other_valid = valid_bounds(other, first, now, unused);
      other_flag = sbs[other].flag_cycle != 0 && sbs[other].flag_cycle < first &&
          flag_fits(other_valid, free_count);
      other_flag_maybe = sbs[other].flag_cycle != 0 || sbs[other].flag_maybe;
      if (surely_before(other, other_valid, other_flag, other_flag_maybe, sb, pick.valid,
                        victim_flag, victim_flag_maybe)) begin
        pick.normal_ok = 1'b0;
        better = $sformatf(
            "superblock %0d (valid %0d to %0d, erase count %0d%s) comes first",
            other, other_valid.lo, other_valid.hi, sbs[other].erase_count,
            other_flag ? ", flagged" : "");
      end
    end

    // Without a flag a normal victim must gain space
    if (!victim_flag_maybe && limit_bounds(first, limit) && pick.valid.lo > limit.hi) begin
      pick.normal_ok = 1'b0;
      better = $sformatf("%0d valid units gain no space (limit %0d)", pick.valid.lo, limit.hi);
    end

    // Without a flag a victim needs the free count at GC_START or below
    if (!victim_flag_maybe && free_count > int'(cfg.gc_start)) begin
      pick.normal_ok = 1'b0;
      pick.wear_ok = 1'b0;
      better = $sformatf("%0d superblocks were free, GC_START is %0d", free_count, cfg.gc_start);
    end
    if (credit_wait || (credit_run && credit_run_start <= first)) begin
      picks_in_wait++;
    end
    if ((credit_wait || (credit_run && credit_run_start <= first)) && !pick.normal_ok) begin
      wear_picks_in_wait++;
      pick.wear_ok = 1'b0;
      better = {better, ", and host writes wait for credits"};
    end

    // Normal victims since the last wear-leveling one, as far as known
    foreach (wear_counts[index]) begin
      int unsigned count;
      count = wear_counts[index];
      if (pick.normal_ok) begin
        add_count(new_counts, count + 1 > cfg.wl_ratio ? cfg.wl_ratio : count + 1);
      end
      if (pick.wear_ok && count >= cfg.wl_ratio) begin
        add_count(new_counts, 0);
      end
    end
    $display(
        "gc model: cycle %0d victim %0d, valid %0d to %0d, erase count %0d%s, %s, spread %0d, %0d data pages",
        now, sb, pick.valid.lo, pick.valid.hi, sbs[sb].erase_count,
        victim_flag_maybe ? ", flagged" : "", pick.normal_ok ? (pick.wear_ok ?
        "normal or wear leveling" : "normal") : (pick.wear_ok ? "wear leveling" : "out of order"),
        erase_spread(), pick.data_pages);
    if (new_counts.size() == 0) begin
      error($sformatf("victim %0d at cycle %0d fits neither order: %s", sb, now, better));
      new_counts.push_back(0);
    end
    wear_counts = new_counts;

    // Credits granted once the record is read
    credits_granted.lo += 4 * pick.data_pages > pick.valid.hi ? 4 * pick.data_pages - pick.valid.hi : 0;
    credits_granted.hi += 4 * pick.data_pages > pick.valid.lo ? 4 * pick.data_pages - pick.valid.lo : 0;

    sbs[sb].relocating = 1'b1;
    sbs[sb].pick = picks.size();
    sbs[sb].erase_dies = record.member & ~record.retired;
    sbs[sb].erased_dies = '0;
    sbs[sb].failed_dies = '0;
    pick.reason = better;
    picks.push_back(pick);
  endfunction

  // One read of STATUS, whose held bit covers the cycles since the read before
  function void note_status(longint unsigned interval_start, bit credit_held);
    if (!credit_held) begin
      credit_run = 1'b0;
    end else if (!credit_run) begin
      credit_run = 1'b1;
      credit_run_start = interval_start;
    end
  endfunction

  function void add_count(ref int unsigned counts[$], input int unsigned count);
    foreach (counts[index]) begin
      if (counts[index] == count) begin
        return;
      end
    end
    counts.push_back(count);
  endfunction

  // ---------------------------------------------------------------------------
  // Write amplification
  // ---------------------------------------------------------------------------

  // Units the victims erased so far were expected to relocate
  function bounds_t expected_relocations();
    bounds_t total;
    total = '{lo: 0, hi: 0};
    foreach (picks[index]) begin
      int unsigned dropped;
      if (picks[index].erase_done_cycle == 0) begin
        continue;
      end
      dropped = 0;
      for (int position = 0; position < picks[index].settled_lbas.size(); position++) begin
        if (model.history[picks[index].settled_lbas[position]][$].cycle >=
            picks[index].window_start) begin
          dropped++;
        end
      end
      total.hi += picks[index].valid.hi;
      total.lo += picks[index].valid.lo > dropped ? picks[index].valid.lo - dropped : 0;
    end
    return total;
  endfunction

  function int unsigned victims_erased();
    int unsigned count;
    count = 0;
    foreach (picks[index]) begin
      if (picks[index].erase_done_cycle != 0) begin
        count++;
      end
    end
    return count;
  endfunction

endclass
