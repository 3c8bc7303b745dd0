// Host driver and completion monitor

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module mdn_tb_host
  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_ref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic      cmd_valid_o,
    input  logic      cmd_ready_i,
    output host_cmd_t cmd_o,

    input  logic      cpl_valid_i,
    output logic      cpl_ready_o,
    input  host_cpl_t cpl_i,

    output logic          rel_valid_o,
    input  logic          rel_ready_i,
    output host_release_t rel_o
);

  mdn_ref_model    model;

  // Handles the host may use
  int unsigned     handle_base;
  int unsigned     handle_count;
  bit              handle_used         [];
  int unsigned     handle_cursor;

  // Commands holding a tag, and rejections that share a busy tag
  mdn_ref_cmd      active              [int unsigned];
  mdn_ref_cmd      rejections          [int unsigned]    [$];
  mdn_ref_cmd      write_of_handle     [int unsigned];
  mdn_ref_cmd      forwarded_reads     [longint unsigned][$];
  int unsigned     releases            [$ ];

  // GC handles of loc 2 completions, released once due, and the data each
  // held when its read completed
  typedef struct {
    int unsigned     handle;
    logic [63:0]     seed;
    longint unsigned due;
  } release_t;

  release_t        release_waits       [$ ];
  logic [63:0]     held_seed           [int unsigned];
  int unsigned     release_delay;
  int unsigned     gc_forwards;

  // Settings
  int unsigned     cpl_ready_pct = 100;
  int unsigned     cmd_gap_pct = 0;
  bit              quiet = 1'b0;
  bit              aborting;
  bit              cmd_fired;
  longint unsigned cmd_fire_cycle;

  // Statistics
  longint unsigned seed_counter;
  longint unsigned poison_counter;
  int unsigned     sent;
  int unsigned     completed;
  int unsigned     unit_completions;
  int unsigned     later_answers;
  int unsigned     mismatches;
  int unsigned     loc_count           [8 ];
  longint unsigned last_accept_cycle;
  longint unsigned accept_cycles       [$ ];
  bit              record_accepts;

  function automatic void attach(mdn_ref_model reference, int unsigned base, int unsigned count);
    model = reference;
    handle_base = base;
    handle_count = count;
    handle_used = new[count];
    handle_cursor = 0;
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(99) < percent;
  endfunction

  function automatic void fail(string text);
    mismatches++;
    report_error({"host: ", text});
  endfunction

  // Seeds of host data never look like pad, erased or poisoned units
  function automatic logic [63:0] next_seed();
    logic [63:0] value;
    value = 64'(++seed_counter) * 64'h9E37_79B9_7F4A_7C15;
    value ^= value >> 31;
    value = value * 64'hBF58_476D_1CE4_E5B9;
    value ^= value >> 29;
    value[63:60] = 4'h1 + 4'(value[2:0] % 7);
    return value;
  endfunction

  function automatic logic [63:0] poison_seed();
    return {4'hB, 28'h0, 32'(++poison_counter)};
  endfunction

  function automatic int unsigned tags_free();
    return NumTags - active.num();
  endfunction

  function automatic int unsigned outstanding();
    return active.num();
  endfunction

  // First fit of consecutive handles from a rotating cursor
  function automatic bit take_handles(int unsigned count, output int unsigned first);
    first = 0;
    if (count == 0) begin
      return 1'b1;
    end
    if (count > handle_count) begin
      return 1'b0;
    end
    for (int unsigned tries = 0; tries < handle_count; tries++) begin
      int unsigned start;
      bit fits;
      start = (handle_cursor + tries) % handle_count;
      if (start + count > handle_count) begin
        continue;
      end
      fits = 1'b1;
      for (int unsigned index = 0; index < count; index++) begin
        if (handle_used[start+index]) begin
          fits = 1'b0;
          break;
        end
      end
      if (fits) begin
        for (int unsigned index = 0; index < count; index++) begin
          handle_used[start+index] = 1'b1;
        end
        handle_cursor = (start + count) % handle_count;
        first = handle_base + start;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void give_handles(int unsigned first, int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      if (first + index >= handle_base && first + index < handle_base + handle_count) begin
        handle_used[first+index-handle_base] = 1'b0;
      end
    end
  endfunction

  function automatic int pick_tag();
    int unsigned candidates[$];
    for (int unsigned tag = 0; tag < NumTags; tag++) begin
      if (!active.exists(tag)) begin
        candidates.push_back(tag);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Withdraw a command that reset has overtaken
  task automatic abort();
    aborting = 1'b1;
    cmd_valid_o = 1'b0;
  endtask

  function automatic void resume();
    aborting = 1'b0;
  endfunction

  // Present one command and wait for its handshake
  task automatic present(input host_cmd_t cmd, output longint unsigned accept_cycle,
                         output bit accepted);
    accepted = 1'b0;
    while (cmd_gap_pct != 0 && chance(
        cmd_gap_pct
    )) begin
      step();
    end
    if (aborting) begin
      return;
    end
    cmd_valid_o = 1'b1;
    cmd_o = cmd;
    do begin
      step();
      if (aborting) begin
        cmd_valid_o = 1'b0;
        return;
      end
    end while (!cmd_fired);
    accept_cycle = cmd_fire_cycle;
    accepted = 1'b1;
    cmd_valid_o = 1'b0;
  endtask

  // Move to just after the next clock edge, where every clocked update of
  // that edge has landed in either simulator
  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  // Transfers on the command port, sampled at the edge
  always @(posedge clk_i) begin
    cmd_fired <= cmd_valid_o && cmd_ready_i && rst_ni;
    cmd_fire_cycle <= cycle;
  end

  // Send a command with the data, tag and handles it needs. A forced tag or
  // handle leaves allocation to the test, for commands that must be refused.
  task automatic perform_issue(input host_op_e op, input int unsigned lba, input int unsigned count,
                               output mdn_ref_cmd entry, input int forced_tag,
                               input int forced_handle);
    host_cmd_t cmd;
    int tag;
    int unsigned first;
    int unsigned unit_count;
    logic [63:0] seeds[];
    longint unsigned accept_cycle;
    bit accepted;

    // Tag and handles
    tag = forced_tag;
    while (tag < 0) begin
      tag = pick_tag();
      if (tag < 0) begin
        step();
      end
    end
    unit_count = (op == HOST_READ || op == HOST_WRITE) ? count : 0;
    if (forced_handle >= 0) begin
      first = forced_handle;
      unit_count = 0;
    end else begin
      while (!take_handles(unit_count, first)) begin step();
          end
    end

    // Data of a write, poison in the handles of a read
    if (op == HOST_WRITE && forced_handle < 0) begin
      seeds = new[count];
      for (int unsigned unit = 0; unit < count; unit++) begin
        seeds[unit] = next_seed();
        buffer.set_seed(first + unit, seeds[unit]);
      end
    end else if (op == HOST_READ) begin
      for (int unsigned unit = 0; unit < unit_count; unit++) begin
        buffer.set_seed(first + unit, poison_seed());
      end
    end

    cmd.op = op;
    cmd.tag = TagW'(tag);
    cmd.lba = lba;
    cmd.count = CountW'(count);
    cmd.handle = HandleW'(first);
    present(cmd, accept_cycle, accepted);
    entry = null;
    if (!accepted) begin
      give_handles(first, unit_count);
      return;
    end

    // Take the command into the model in acceptance order
    entry = model.accept(cmd, seeds, accept_cycle);
    sent++;
    last_accept_cycle = accept_cycle;
    if (record_accepts) begin
      accept_cycles.push_back(accept_cycle);
    end
    if (!quiet) begin
      $display("host: cycle %0d sent %s%s", accept_cycle, entry.describe(),
               entry.rejected ? " (expect a rejection)" : "");
    end
    if (entry.statuses[HST_TAG_BUSY]) begin
      rejections[tag].push_back(entry);
      give_handles(first, unit_count);
    end else begin
      active[tag] = entry;
      if (op == HOST_WRITE && !entry.rejected) begin
        for (int unsigned unit = 0; unit < count; unit++) begin
          write_of_handle[first+unit] = entry;
        end
      end
    end
  endtask

  // Requests to send a command, served by one process so that the sending is
  // written out once
  typedef struct {
    int unsigned id;
    host_op_e    op;
    int unsigned lba;
    int unsigned count;
    int          forced_tag;
    int          forced_handle;
  } request_t;

  request_t    requests       [$];
  int unsigned request_serial;
  mdn_ref_cmd  answers        [int unsigned];
  bit          answered       [int unsigned];
  event        request_posted;
  event        request_done;

  task automatic issue(input host_op_e op, input int unsigned lba, input int unsigned count,
                       output mdn_ref_cmd entry, input int forced_tag = -1,
                       input int forced_handle = -1);
    int unsigned id;
    id = ++request_serial;
    requests.push_back('{id: id, op: op, lba: lba, count: count, forced_tag: forced_tag,
                       forced_handle: forced_handle});
    ->request_posted;
    while (!answered.exists(
        id
    )) begin
      @(request_done);
    end
    entry = answers[id];
    answers.delete(id);
    answered.delete(id);
  endtask

  initial begin : server
    cmd_valid_o = 1'b0;
    cmd_o = '0;
    forever begin
      request_t   request;
      mdn_ref_cmd entry;
      while (requests.size() == 0) begin
        @(request_posted);
      end
      request = requests.pop_front();
      perform_issue(request.op, request.lba, request.count, entry, request.forced_tag,
                    request.forced_handle);
      answers[request.id]  = entry;
      answered[request.id] = 1'b1;
      ->request_done;
    end
  end

  task automatic write(input int unsigned lba, input int unsigned count);
    mdn_ref_cmd entry;
    issue(HOST_WRITE, lba, count, entry);
  endtask

  task automatic read(input int unsigned lba, input int unsigned count);
    mdn_ref_cmd entry;
    issue(HOST_READ, lba, count, entry);
  endtask

  task automatic trim(input int unsigned lba, input int unsigned count);
    mdn_ref_cmd entry;
    issue(HOST_TRIM, lba, count, entry);
  endtask

  task automatic flush();
    mdn_ref_cmd entry;
    issue(HOST_FLUSH, 0, 0, entry);
  endtask

  // Wait until every command has completed
  task automatic drain(input longint unsigned limit, output bit ok);
    longint unsigned start;
    start = cycle;
    while (busy() && cycle - start <= limit) begin
      step();
    end
    ok = !busy();
    if (!ok) begin
      report_stuck();
    end
  endtask

  function automatic bit busy();
    return active.num() != 0 || pending_rejections() != 0;
  endfunction

  function automatic void report_stuck();
    foreach (active[tag]) begin
      fail($sformatf(
           "%s never completed (%0d of %0d units)",
           active[tag].describe(),
           active[tag].units_done,
           active[tag].unit_expects.size()
           ));
    end
  endfunction

  function automatic int unsigned pending_rejections();
    int unsigned total;
    total = 0;
    foreach (rejections[tag]) begin
      total += rejections[tag].size();
    end
    return total;
  endfunction

  function automatic bit later_write_answers(mdn_ref_cmd entry, int unsigned lba, host_cpl_t cpl);
    mdn_tb_unit_data seen;
    mdn_ref_cmd writer;
    int unsigned offset;
    case (cpl.loc)
      LOC_OWN: begin
        seen = buffer.get_unit(entry.cmd.handle + cpl.unit);
        return seen.is_pattern && model.seed_lba.exists(
            seen.seed
        ) && model.seed_lba[seen.seed] == lba && model.seed_serial[seen.seed] > entry.serial;
      end
      LOC_WRITE: begin
        if (!write_of_handle.exists(cpl.handle)) begin
          return 1'b0;
        end
        writer = write_of_handle[cpl.handle];
        offset = lba - writer.cmd.lba;
        if (writer.serial < entry.serial || lba < writer.cmd.lba || offset >= writer.cmd.count ||
            cpl.handle != writer.cmd.handle + offset ||
            !buffer.holds_seed(
                cpl.handle, writer.seeds[offset]
            )) begin
          return 1'b0;
        end
        forwarded_reads[writer.serial].push_back(entry);
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Check a unit completion against the model
  function automatic void unit_completion(host_cpl_t cpl);
    mdn_ref_cmd entry;
    mdn_ref_cmd::unit_expect_t expected;
    int unsigned lba;
    unit_completions++;
    if (!active.exists(cpl.tag)) begin
      fail($sformatf("unit completion for tag %0d, which is not in flight", cpl.tag));
      return;
    end
    entry = active[cpl.tag];
    if (entry.rejected || entry.cmd.op != HOST_READ) begin
      fail($sformatf("unit completion for %s, which is not an accepted read", entry.describe()));
      return;
    end
    if (cpl.unit >= entry.cmd.count) begin
      fail($sformatf("unit %0d completed for %s", cpl.unit, entry.describe()));
      return;
    end
    if (entry.unit_done[cpl.unit]) begin
      fail($sformatf("unit %0d of %s completed twice", cpl.unit, entry.describe()));
      return;
    end
    entry.unit_done[cpl.unit] = 1'b1;
    entry.units_done++;
    expected = entry.unit_expects[cpl.unit];
    lba = entry.cmd.lba + cpl.unit;
    loc_count[cpl.loc]++;
    entry.unit_loc[cpl.unit] = cpl.loc;
    // A write of the LBA accepted after the read, while the read is in flight,
    // may answer it as well
    if (later_write_answers(entry, lba, cpl)) begin
      later_answers++;
      return;
    end
    if (entry.choice_seeds.exists(cpl.unit)) begin
      reset_choice(entry, lba, cpl);
      return;
    end
    case (cpl.loc)
      LOC_OWN: begin
        if (expected.kind != mdn_ref_cmd::EXPECT_DATA) begin
          fail($sformatf("lba %0d of %s: loc own handle, expected unmapped", lba, entry.describe()
               ));
        end else if (!buffer.holds_seed(entry.cmd.handle + cpl.unit, expected.seed)) begin
          mdn_tb_unit_data seen;
          seen = buffer.get_unit(entry.cmd.handle + cpl.unit);
          fail($sformatf(
               "lba %0d of %s: own handle %05h holds %s, expected pattern %016h",
               lba,
               entry.describe(),
               entry.cmd.handle + cpl.unit,
               seen.describe(),
               expected.seed
               ));
        end
      end
      LOC_WRITE: begin
        if (expected.kind != mdn_ref_cmd::EXPECT_DATA) begin
          fail($sformatf(
               "lba %0d of %s: forwarded to handle %05h, expected unmapped",
               lba,
               entry.describe(),
               cpl.handle
               ));
        end else begin
          if (cpl.handle != expected.write_handle) begin
            fail($sformatf(
                 "lba %0d of %s: forwarded to handle %05h, expected %05h",
                 lba,
                 entry.describe(),
                 cpl.handle,
                 expected.write_handle
                 ));
          end
          if (!write_of_handle.exists(
                  cpl.handle
              ) || write_of_handle[cpl.handle].serial != expected.write_serial) begin
            fail($sformatf(
                 "lba %0d of %s: forwarded to handle %05h of a write not in flight",
                 lba,
                 entry.describe(),
                 cpl.handle
                 ));
          end else begin
            forwarded_reads[expected.write_serial].push_back(entry);
          end
          if (!buffer.holds_seed(cpl.handle, expected.seed)) begin
            mdn_tb_unit_data seen;
            seen = buffer.get_unit(cpl.handle);
            fail($sformatf(
                 "lba %0d of %s: forwarded handle %05h holds %s, expected %016h",
                 lba,
                 entry.describe(),
                 cpl.handle,
                 seen.describe(),
                 expected.seed
                 ));
          end
        end
      end
      LOC_GC: begin
        gc_forwards++;
        if (!in_range(cpl.handle, cfg.gc_handle_base, cfg.gc_handle_count)) begin
          fail($sformatf(
               "lba %0d of %s: loc GC handle %05h outside the GC handles",
               lba,
               entry.describe(),
               cpl.handle
               ));
        end
        if (expected.kind != mdn_ref_cmd::EXPECT_DATA) begin
          fail($sformatf(
               "lba %0d of %s: forwarded to GC handle %05h, expected unmapped",
               lba,
               entry.describe(),
               cpl.handle
               ));
        end else if (!buffer.holds_seed(cpl.handle, expected.seed)) begin
          mdn_tb_unit_data seen;
          seen = buffer.get_unit(cpl.handle);
          fail($sformatf(
               "lba %0d of %s: GC handle %05h holds %s, expected pattern %016h",
               lba,
               entry.describe(),
               cpl.handle,
               seen.describe(),
               expected.seed
               ));
        end
        hold_gc_handle(cpl.handle, expected.seed);
      end
      LOC_UNMAPPED: begin
        if (expected.kind != mdn_ref_cmd::EXPECT_UNMAPPED) begin
          fail($sformatf(
               "lba %0d of %s: unmapped, expected pattern %016h",
               lba,
               entry.describe(),
               expected.seed
               ));
        end
      end
      LOC_UNCORR: begin
        entry.any_uncorr = 1'b1;
        if (!expected.uncorr_allowed) begin
          fail($sformatf(
               "lba %0d of %s: uncorrectable, expected %s",
               lba,
               entry.describe(),
               expected.kind == mdn_ref_cmd::EXPECT_DATA ? $sformatf(
                   "pattern %016h", expected.seed
               ) : "unmapped"
               ));
        end
      end
      default: begin
        fail($sformatf("lba %0d of %s: unknown loc %0d", lba, entry.describe(), cpl.loc));
      end
    endcase
  endfunction

  // A unit whose LBA may hold one of several values after a reset without
  // quiesce; the value found settles the LBA in the model
  function automatic void reset_choice(mdn_ref_cmd entry, int unsigned lba, host_cpl_t cpl);
    mdn_tb_unit_data seen;
    int unsigned handle;
    logic [63:0] seeds[$];
    string allowed;
    seeds = entry.choice_seeds[cpl.unit];
    allowed = entry.choice_unmapped[cpl.unit] ? "unmapped" : "";
    foreach (seeds[index]) begin
      allowed = {allowed, allowed == "" ? "" : ", ", $sformatf("%016h", seeds[index])};
    end

    // Unmapped, or data in a handle
    case (cpl.loc)
      LOC_UNMAPPED: begin
        if (!entry.choice_unmapped[cpl.unit]) begin
          fail($sformatf("lba %0d of %s after a reset: unmapped, expected one of %s", lba,
                         entry.describe(), allowed));
        end else begin
          model.settle(lba, 1'b1, '0);
        end
        return;
      end
      LOC_OWN: handle = entry.cmd.handle + cpl.unit;
      LOC_GC: begin
        handle = cpl.handle;
        gc_forwards++;
      end
      default: begin
        fail($sformatf("lba %0d of %s after a reset: loc %0d handle %05h, expected one of %s", lba,
                       entry.describe(), cpl.loc, cpl.handle, allowed));
        return;
      end
    endcase

    // The handle must hold one of the allowed seeds
    foreach (seeds[index]) begin
      if (buffer.holds_seed(handle, seeds[index])) begin
        model.settle(lba, 1'b0, seeds[index]);
        if (cpl.loc == LOC_GC) begin
          hold_gc_handle(handle, seeds[index]);
        end
        return;
      end
    end
    seen = buffer.get_unit(handle);
    fail($sformatf("lba %0d of %s after a reset: handle %05h (loc %0d) holds %s, expected one of %s",
                   lba, entry.describe(), handle, cpl.loc, seen.describe(), allowed));
    if (cpl.loc == LOC_GC) begin
      hold_gc_handle(handle, seen.seed);
    end
  endfunction

  // Keep a GC handle until its release is due; a second forward to the same
  // handle must find the same data
  function automatic void hold_gc_handle(int unsigned handle, logic [63:0] seed);
    if (!held_handles.exists(handle)) begin
      held_handles[handle] = 0;
    end
    held_handles[handle]++;
    held_seed[handle] = seed;
    release_waits.push_back('{handle: handle, seed: seed, due: cycle + release_delay});
  endfunction

  // At the release the handle must still hold what the read was given
  function automatic void release_sent(int unsigned handle);
    if (!held_handles.exists(handle) || held_handles[handle] == 0) begin
      return;
    end
    if (!buffer.holds_seed(handle, held_seed[handle])) begin
      mdn_tb_unit_data seen;
      seen = buffer.get_unit(handle);
      fail($sformatf(
           "GC handle %05h holds %s at its release, the read was given pattern %016h",
           handle,
           seen.describe(),
           held_seed[handle]
           ));
    end
    held_handles[handle]--;
  endfunction

  // Check a command completion against the model
  function automatic void command_completion(host_cpl_t cpl);
    mdn_ref_cmd entry;
    if (rejections.exists(
            cpl.tag
        ) && rejections[cpl.tag].size() != 0 && cpl.status == HST_TAG_BUSY) begin
      entry = rejections[cpl.tag].pop_front();
    end else if (active.exists(cpl.tag)) begin
      entry = active[cpl.tag];
      active.delete(cpl.tag);
    end else begin
      fail(
          $sformatf(
          "command completion for tag %0d, which is not in flight (status %0d)", cpl.tag, cpl.status
          ));
      return;
    end
    completed++;
    entry.completed = 1'b1;
    entry.complete_cycle = cycle;
    if (!quiet) begin
      $display("host: cycle %0d completed %s status %0d", cycle, entry.describe(), cpl.status);
    end
    if (!entry.statuses[cpl.status]) begin
      fail($sformatf(
           "%s completed with status %0d, expected one of %08b",
           entry.describe(),
           cpl.status,
           entry.statuses
           ));
    end
    model.complete(entry);
    if (entry.rejected) begin
      return;
    end
    case (entry.cmd.op)
      HOST_READ: begin
        if (entry.units_done != entry.cmd.count) begin
          fail($sformatf("%s completed after %0d of its units", entry.describe(), entry.units_done
               ));
        end
        if ((cpl.status == HST_UNCORRECTABLE) != entry.any_uncorr) begin
          fail($sformatf(
               "%s completed with status %0d but %s unit was uncorrectable",
               entry.describe(),
               cpl.status,
               entry.any_uncorr ? "a" : "no"
               ));
        end
        give_handles(entry.cmd.handle, entry.cmd.count);
      end
      HOST_WRITE: begin
        write_completion(entry);
      end
      HOST_FLUSH: begin
        foreach (model.writes[index]) begin
          if (model.writes[index].serial < entry.serial && !model.writes[index].completed) begin
            fail($sformatf(
                 "%s completed before %s", entry.describe(), model.writes[index].describe()));
          end
        end
        while (model.writes.size() != 0 && model.writes[0].completed) begin
          void'(model.writes.pop_front());
        end
      end
      default: begin
      end
    endcase
  endfunction

  // A write is complete only with every unit on NAND and no forwarded read left
  function automatic void write_completion(mdn_ref_cmd entry);
    nand_location_check(entry);
    if (forwarded_reads.exists(entry.serial)) begin
      for (int index = 0; index < forwarded_reads[entry.serial].size(); index++) begin
        mdn_ref_cmd reader;
        reader = forwarded_reads[entry.serial][index];
        if (!reader.completed) begin
          fail($sformatf(
               "%s completed while %s, forwarded to its handle, is outstanding",
               entry.describe(),
               reader.describe()
               ));
        end
      end
      forwarded_reads.delete(entry.serial);
    end
    for (int unsigned unit = 0; unit < entry.cmd.count; unit++) begin
      if (write_of_handle.exists(
              entry.cmd.handle + unit
          ) && write_of_handle[entry.cmd.handle+unit] == entry) begin
        write_of_handle.delete(entry.cmd.handle + unit);
      end
    end
    give_handles(entry.cmd.handle, entry.cmd.count);
  endfunction

  function automatic void nand_location_check(mdn_ref_cmd entry);
    for (int unsigned unit = 0; unit < entry.cmd.count; unit++) begin
      mdn_tb_nand::location_t where;
      if (flash.find_seed(entry.seeds[unit], where) == 0) begin
        fail($sformatf(
             "%s completed but unit %0d (pattern %016h) is on no programmed page",
             entry.describe(),
             unit,
             entry.seeds[unit]
             ));
      end
    end
  endfunction

  // Completion port
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active.delete();
      rejections.delete();
      write_of_handle.delete();
      forwarded_reads.delete();
      releases.delete();
      release_waits.delete();
      held_handles.delete();
      foreach (handle_used[index]) begin
        handle_used[index] = 1'b0;
      end
      cpl_ready_o <= 1'b0;
    end else begin
      if (cpl_valid_i && cpl_ready_o) begin
        if ($isunknown(cpl_i)) begin
          fail($sformatf("completion with unknown bits %p", cpl_i));
        end else if (cpl_i.kind == CPL_UNIT) begin
          unit_completion(cpl_i);
        end else begin
          command_completion(cpl_i);
        end
      end
      cpl_ready_o <= chance(cpl_ready_pct);
    end
  end

  // Release port, for GC handles
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o <= 1'b0;
      rel_o <= '0;
    end else begin
      if (rel_valid_o && rel_ready_i) begin
        release_sent(releases.pop_front());
      end
      while (release_waits.size() != 0 && release_waits[0].due <= cycle) begin
        releases.push_back(release_waits.pop_front().handle);
      end
      if (releases.size() != 0 && !(rel_valid_o && !rel_ready_i)) begin
        rel_valid_o  <= 1'b1;
        rel_o.handle <= HandleW'(releases[0]);
      end else if (!(rel_valid_o && !rel_ready_i)) begin
        rel_valid_o <= 1'b0;
      end
    end
  end

endmodule
