// Transaction-level model of the host commands

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_ref_model;

  typedef struct {
    bit              trimmed;
    logic [63:0]     seed;
    int unsigned     handle;
    longint unsigned serial;
  } lba_state_t;

  longint unsigned capacity;

  // Newest write or trim of each LBA in acceptance order; absent is unmapped
  lba_state_t      lbas[int unsigned];

  // Every write and trim of each LBA in acceptance order, with its cycle
  typedef struct {
    bit              trimmed;
    logic [63:0]     seed;
    longint unsigned serial;
    longint unsigned cycle;
  } lba_event_t;

  lba_event_t      history[int unsigned][$];

  // Accepted writes and trims by serial, for their completion cycles
  mdn_ref_cmd      by_serial[longint unsigned];

  // LBAs that a test has made unreadable (lost data, failed die, read fault)
  bit              unreadable[int unsigned];

  // LBAs that must read uncorrectable (lost data)
  bit              lost[int unsigned];

  // LBA and acceptance serial of every write unit, by seed
  int unsigned     seed_lba[logic                      [63:0]];
  longint unsigned seed_serial[logic                   [63:0]];

  // Values an LBA may read after a reset without quiesce, until a read
  // settles it: seeds, and unmapped
  logic            [63:0] reset_seeds[int unsigned][$];
  bit              reset_unmapped[int unsigned];

  // LBAs below this count hold premapped data unless written or trimmed since
  longint unsigned premapped;

  // Commands holding their tag
  mdn_ref_cmd      in_flight[int unsigned];

  // Accepted write commands in acceptance order, for flush and commit checks
  mdn_ref_cmd      writes                         [$];

  // Every accepted command in acceptance order, rejected ones included
  mdn_ref_cmd      commands                       [$];

  // Acceptance cycle of every command, and the flushes in acceptance order
  longint unsigned serial_cycle[longint unsigned];
  longint unsigned flush_serials                  [$];

  // Writes and flushes may complete as refused for want of space while the test sets this
  bit              no_space_allowed;

  longint unsigned accepted;
  longint unsigned host_units_written;
  longint unsigned host_units_read;
  longint unsigned rejected;

  function new(longint unsigned capacity);
    this.capacity = capacity;
  endfunction

  function void reset();
    lbas.delete();
    history.delete();
    by_serial.delete();
    unreadable.delete();
    lost.delete();
    in_flight.delete();
    writes.delete();
    commands.delete();
    reset_seeds.delete();
    reset_unmapped.delete();
  endfunction

  // Status codes the port may answer with; where several rejections apply the
  // specification gives no priority, so any of them is taken
  function logic [7:0] check_command(mdn_pkg::host_cmd_t cmd);
    logic [ 7:0] statuses;
    logic [32:0] end_lba;
    statuses = '0;
    if (cmd.op > mdn_pkg::HOST_FLUSH) begin
      statuses[mdn_pkg::HST_BAD_OP] = 1'b1;
    end
    if (in_flight.exists(cmd.tag)) begin
      statuses[mdn_pkg::HST_TAG_BUSY] = 1'b1;
    end
    if (cmd.op inside {mdn_pkg::HOST_READ, mdn_pkg::HOST_WRITE, mdn_pkg::HOST_TRIM}) begin
      end_lba = 33'(cmd.lba) + 33'(cmd.count);
      if (cmd.count == 0) begin
        statuses[mdn_pkg::HST_ZERO_COUNT] = 1'b1;
      end
      if (end_lba > 33'(capacity)) begin
        statuses[mdn_pkg::HST_RANGE] = 1'b1;
      end
    end
    return statuses;
  endfunction

  function void unit_expect(int unsigned lba, output mdn_ref_cmd::unit_expect_t expected);
    expected.uncorr_allowed = unreadable.exists(lba);
    expected.seed = '0;
    expected.write_handle = 0;
    expected.write_serial = 0;
    if (!lbas.exists(lba) && lba < premapped) begin
      expected.kind = mdn_ref_cmd::EXPECT_DATA;
      expected.seed = premapped_seed(lba);
    end else if (!lbas.exists(lba) || lbas[lba].trimmed) begin
      expected.kind = mdn_ref_cmd::EXPECT_UNMAPPED;
    end else begin
      expected.kind = mdn_ref_cmd::EXPECT_DATA;
      expected.seed = lbas[lba].seed;
      expected.write_handle = lbas[lba].handle;
      expected.write_serial = lbas[lba].serial;
    end
    if (lost.exists(lba)) begin
      expected.kind = mdn_ref_cmd::EXPECT_UNCORR;
      expected.uncorr_allowed = 1'b1;
    end
  endfunction

  // Take a command in acceptance order and apply its effect
  function mdn_ref_cmd accept(mdn_pkg::host_cmd_t cmd, logic [63:0] seeds[],
                              longint unsigned cycle);
    mdn_ref_cmd entry;
    entry = new();
    entry.cmd = cmd;
    entry.serial = ++accepted;
    entry.accept_cycle = cycle;
    entry.seeds = seeds;
    entry.statuses = check_command(cmd);
    serial_cycle[entry.serial] = cycle;
    commands.push_back(entry);
    entry.rejected = entry.statuses != '0;
    if (entry.rejected) begin
      rejected++;
      return entry;
    end
    entry.statuses[mdn_pkg::HST_OK] = 1'b1;
    if (no_space_allowed && cmd.op inside {mdn_pkg::HOST_WRITE, mdn_pkg::HOST_FLUSH}) begin
      entry.statuses[NoSpaceStatus] = 1'b1;
    end
    in_flight[cmd.tag] = entry;
    case (cmd.op)
      mdn_pkg::HOST_READ: begin
        entry.unit_expects = new[cmd.count];
        entry.unit_done = new[cmd.count];
        for (int unsigned unit = 0; unit < cmd.count; unit++) begin
          unit_expect(cmd.lba + unit, entry.unit_expects[unit]);
          if (reset_seeds.exists(cmd.lba + unit)) begin
            entry.choice_seeds[unit] = reset_seeds[cmd.lba+unit];
            entry.choice_unmapped[unit] = reset_unmapped[cmd.lba+unit];
          end
          if (entry.unit_expects[unit].uncorr_allowed) begin
            entry.statuses[mdn_pkg::HST_UNCORRECTABLE] = 1'b1;
          end
        end
        host_units_read += cmd.count;
      end
      mdn_pkg::HOST_WRITE: begin
        if (seeds.size() != cmd.count) begin
          $error("ref: write %s carries %0d seeds", entry.describe(), seeds.size());
        end
        for (int unsigned unit = 0; unit < cmd.count; unit++) begin
          lbas[cmd.lba+unit] = '{
              trimmed: 1'b0,
              seed: seeds[unit],
              handle: cmd.handle + unit,
              serial: entry.serial
          };
          seed_lba[seeds[unit]] = cmd.lba + unit;
          seed_serial[seeds[unit]] = entry.serial;
          history[cmd.lba+unit].push_back('{
              trimmed: 1'b0,
              seed: seeds[unit],
              serial: entry.serial,
              cycle: cycle
          });
          unreadable.delete(cmd.lba + unit);
          lost.delete(cmd.lba + unit);
          reset_seeds.delete(cmd.lba + unit);
          reset_unmapped.delete(cmd.lba + unit);
        end
        by_serial[entry.serial] = entry;
        host_units_written += cmd.count;
        writes.push_back(entry);
      end
      mdn_pkg::HOST_FLUSH: begin
        flush_serials.push_back(entry.serial);
      end
      mdn_pkg::HOST_TRIM: begin
        for (int unsigned unit = 0; unit < cmd.count; unit++) begin
          lbas[cmd.lba+unit] = '{trimmed: 1'b1, seed: '0, handle: 0, serial: entry.serial};
          history[cmd.lba+unit].push_back('{
              trimmed: 1'b1,
              seed: '0,
              serial: entry.serial,
              cycle: cycle
          });
          unreadable.delete(cmd.lba + unit);
          lost.delete(cmd.lba + unit);
          reset_seeds.delete(cmd.lba + unit);
          reset_unmapped.delete(cmd.lba + unit);
        end
        by_serial[entry.serial] = entry;
      end
      default: begin
      end
    endcase
    return entry;
  endfunction

  function void complete(mdn_ref_cmd entry);
    if (in_flight.exists(entry.cmd.tag) && in_flight[entry.cmd.tag] == entry) begin
      in_flight.delete(entry.cmd.tag);
    end
  endfunction

  // Undo a write that completed as refused for want of space. Its LBAs go back to what the
  // write before it in acceptance order left, so no command may touch them in between.
  function void withdraw(mdn_ref_cmd entry);
    for (int index = 0; index < writes.size(); index++) begin
      if (writes[index] == entry) begin
        writes.delete(index);
        break;
      end
    end
    by_serial.delete(entry.serial);
    host_units_written -= entry.cmd.count;
    for (int unsigned unit = 0; unit < entry.cmd.count; unit++) begin
      int unsigned lba;
      lba = entry.cmd.lba + unit;
      seed_lba.delete(entry.seeds[unit]);
      seed_serial.delete(entry.seeds[unit]);
      for (int index = history[lba].size() - 1; index >= 0; index--) begin
        if (history[lba][index].serial == entry.serial) begin
          history[lba].delete(index);
          break;
        end
      end
      if (lbas.exists(lba) && lbas[lba].serial != entry.serial) begin
        $error("ref: %s withdrawn after a later command of lba %0d", entry.describe(), lba);
      end
      if (history[lba].size() == 0) begin
        lbas.delete(lba);
      end else begin
        lba_event_t last;
        mdn_ref_cmd writer;
        last = history[lba][$];
        lbas[lba] = '{trimmed: last.trimmed, seed: last.seed, handle: 0, serial: last.serial};
        if (!last.trimmed && by_serial.exists(last.serial)) begin
          writer = by_serial[last.serial];
          lbas[lba].handle = writer.cmd.handle + (lba - writer.cmd.lba);
        end
      end
    end
  endfunction

  // Expected content of an LBA now: 0 unmapped, 1 data (seed), 2 unreadable
  function int unsigned expect_lba(int unsigned lba, output logic [63:0] seed);
    seed = '0;
    if (unreadable.exists(lba) || lost.exists(lba)) begin
      return 2;
    end
    if (!lbas.exists(lba) && lba < premapped) begin
      seed = premapped_seed(lba);
      return 1;
    end
    if (!lbas.exists(lba) || lbas[lba].trimmed) begin
      return 0;
    end
    seed = lbas[lba].seed;
    return 1;
  endfunction

  // Data of a premapped LBA, as the drive's earlier writer left it
  function logic [63:0] premapped_seed(longint unsigned lba);
    mdn_pkg::l2p_entry_t where;
    logic [63:0] value;
    where = mdn_tb_mem::premapped_entry(lba);
    return mdn_tb_nand::premapped_seed(where.die, where.block, where.page, where.sector);
  endfunction

  // Values the L2P table may hold for an LBA once a map-cache clean written at clean_cycle has
  // ended: the newest write or trim that completed before the clean was written, or any write or
  // trim accepted after that one. Returns the number of values, the seeds and unmapped.
  function int unsigned clean_values(int unsigned lba, longint unsigned clean_cycle,
                                     ref logic [63:0] seeds[$], output bit unmapped);
    int base;
    seeds.delete();
    unmapped = lba >= premapped;
    if (!history.exists(lba)) begin
      if (!unmapped) begin
        seeds.push_back(premapped_seed(lba));
      end
      return 1;
    end
    base = -1;
    for (int index = 0; index < history[lba].size(); index++) begin
      if (done_cycle(history[lba][index].serial) < clean_cycle) begin
        base = index;
      end
    end
    unmapped = base < 0 && lba >= premapped;
    if (base < 0 && lba < premapped) begin
      seeds.push_back(premapped_seed(lba));
    end
    for (int index = base < 0 ? 0 : base; index < history[lba].size(); index++) begin
      if (history[lba][index].trimmed) begin
        unmapped = 1'b1;
      end else begin
        seeds.push_back(history[lba][index].seed);
      end
    end
    return seeds.size() + (unmapped ? 1 : 0);
  endfunction

  // A reset without quiesce after a map-cache clean started at clean_cycle.
  // An LBA may read the newest write or trim that completed before the clean
  // began, or any write or trim accepted after that one, because those were
  // in flight at the clean or at the reset. Commands in flight are dropped.
  function void reset_without_quiesce(longint unsigned clean_cycle);
    in_flight.delete();
    writes.delete();
    foreach (history[lba]) begin
      logic [63:0] seeds[$];
      bit unmapped;
      if (clean_values(lba, clean_cycle, seeds, unmapped) > 1) begin
        reset_seeds[lba] = seeds;
        reset_unmapped[lba] = unmapped;
      end
    end
  endfunction

  // A read after the reset found one of the allowed values, which the LBA
  // holds from now on
  function void settle(int unsigned lba, bit trimmed, logic [63:0] seed);
    if (!reset_seeds.exists(lba)) begin
      return;
    end
    lbas[lba] = '{trimmed: trimmed, seed: seed, handle: 0, serial: 0};
    reset_seeds.delete(lba);
    reset_unmapped.delete(lba);
  endfunction

  function void mark_unreadable(int unsigned lba);
    unreadable[lba] = 1'b1;
  endfunction

  // Cycle at which a write or trim completed, or the largest value while it
  // is in flight
  function longint unsigned done_cycle(longint unsigned serial);
    if (!by_serial.exists(serial) || !by_serial[serial].completed) begin
      return '1;
    end
    return by_serial[serial].complete_cycle;
  endfunction

  // The seed is the LBA's data from before first to after last: its write
  // completed before first and nothing replaced it until last
  function bit seed_settled(int unsigned lba, logic [63:0] seed, longint unsigned first,
                            longint unsigned last);
    if (!history.exists(lba)) begin
      return 1'b0;
    end
    for (int index = history[lba].size() - 1; index >= 0; index--) begin
      if (history[lba][index].cycle > last) begin
        continue;
      end
      return !history[lba][index].trimmed && history[lba][index].seed == seed &&
          done_cycle(history[lba][index].serial) < first;
    end
    return 1'b0;
  endfunction

  // The seed may have been the LBA's mapped data at some time between first
  // and last: it was written by then and not replaced by a command that
  // completed before first
  function bit seed_live(int unsigned lba, logic [63:0] seed, longint unsigned first,
                         longint unsigned last);
    bit found;
    if (!history.exists(lba)) begin
      return 1'b0;
    end
    found = 1'b0;
    for (int index = 0; index < history[lba].size(); index++) begin
      if (history[lba][index].cycle > last) begin
        break;
      end
      if (found && done_cycle(history[lba][index].serial) < first) begin
        found = 1'b0;
      end
      if (!history[lba][index].trimmed && history[lba][index].seed == seed) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

endclass
