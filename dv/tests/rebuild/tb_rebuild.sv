// Rebuild unit testbench

module tb;
  import mdn_pkg::*;

  localparam int unsigned Spread = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned limit;
  int errors;
  int bp;
  int job_delay;
  int rounds;
  bit mode_reset;
  bit mode_excluded;
  bit mode_sticky;
  bit test_done;

  initial begin
    rst_n = 1'b1;
    clk   = 1'b0;
    #1 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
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
  logic [NumDies-1:0] failed_mask;
  logic close_valid;
  logic close_ready;
  logic [DieW-1:0] close_die;
  logic scan_valid;
  sb_scan_beat_t scan;
  logic job_valid;
  logic job_ready;
  reloc_job_t job;
  logic done_valid;
  logic done_ready;
  reloc_done_t done;
  logic ckpt_wr_valid;
  logic [BlockW:0] ckpt_wr;
  logic [BlockW:0] ckpt;
  logic [BlockW:0] progress;
  rebuild_status_t status;
  logic idle;
  logic evt_done;
  logic evt_second;
  logic [1:0] open_valid;
  logic [1:0][BlockW-1:0] open_sb;
  logic [1:0] open_failed;

  mdn_rebuild dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .die_failed_mask_i(failed_mask),
      .close_req_valid_o(close_valid),
      .close_req_ready_i(close_ready),
      .close_req_die_o  (close_die),
      .open_valid_i     (open_valid),
      .open_sb_i        (open_sb),
      .open_failed_i    (open_failed),
      .scan_valid_i     (scan_valid),
      .scan_i           (scan),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .job_done_valid_i (done_valid),
      .job_done_ready_o (done_ready),
      .job_done_i       (done),
      .ckpt_wr_valid_i  (ckpt_wr_valid),
      .ckpt_wr_i        (ckpt_wr),
      .ckpt_o           (ckpt),
      .progress_o       (progress),
      .status_o         (status),
      .idle_o           (idle),
      .evt_done_o       (evt_done),
      .evt_second_o     (evt_second)
  );

  // Cycles one walk over the table may take. The walk takes a word of the table from the scan,
  // which passes over SbWords words with gaps, and a word can wait a few passes for its jobs and
  // for the quiesces of wait_done, so a walk grows with the square of the table size.
  function automatic longint unsigned walk_budget();
    longint unsigned scan_pass;
    scan_pass = longint'(SbWords) * 100 / 85 + 1;
    return 4 * longint'(SbWords) * scan_pass + 4 * longint'(NumBlocks) * (job_delay + 50) +
        20_000;
  endfunction

  // Stop a run that hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > limit) begin
      $error("watchdog after %0d cycles: progress %0d checkpoint %0d busy %0d", cycle, progress,
             ckpt, status.busy);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Superblock table and its scan
  // ---------------------------------------------------------------------------

  sb_state_e st[NumBlocks];
  int word;
  int changes;
  int closes_at_walk;
  int dies_raised[$];
  int dies_started;
  int model_ckpt;

  function automatic sb_state_e random_state();
    int pick;
    pick = $urandom % 100;
    if (pick < 50) return SB_CLOSED;
    if (pick < 65) return SB_FREE;
    if (pick < 72) return SB_OPEN;
    if (pick < 84) return SB_RELOCATING;
    if (pick < 92) return SB_ERASING;
    return SB_RETIRED;
  endfunction

  // Next state of a superblock as the other units would move it
  function automatic sb_state_e next_state(input sb_state_e now);
    unique case (now)
      SB_FREE: return SB_OPEN;
      SB_OPEN: return SB_CLOSED;
      SB_CLOSED: return SB_RELOCATING;
      SB_RELOCATING: return SB_ERASING;
      SB_ERASING: return SB_FREE;
      default: return SB_RETIRED;
    endcase
  endfunction

  // A superblock the walk may still reach in a word it has not taken yet
  function automatic bit far_ahead(input int sb);
    // A die can start at any time, and its walk takes beats sent before the start
    if (!status.busy && !evt_done) return dies_started == dies_raised.size();
    return (sb / SbPerWord) >= (int'(progress) / SbPerWord) + Spread;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      word = 0;
    end else begin
      // Move superblocks ahead of the walk, and close the one it waits at
      if (chance(10)) begin
        int sb;
        sb = $urandom % NumBlocks;
        if (far_ahead(sb) && !owned.exists(sb)) begin
          st[sb] = next_state(st[sb]);
          if (st[sb] == SB_OPEN) sb_excl[sb] = '0;
          changes++;
        end
      end
      if (status.busy && int'(progress) < NumBlocks && st[progress] == SB_OPEN &&
          !owned.exists(int'(progress)) && chance(3)) begin
        st[progress] = SB_CLOSED;
        closes_at_walk++;
      end

      // Stream one word a cycle, with gaps
      scan_valid <= 1'b0;
      if (chance(85)) begin
        scan_valid <= 1'b1;
        scan.word  <= ($clog2(SbWords))'(word);
        for (int slot = 0; slot < SbPerWord; slot++) begin
          sb_entry_t entry;
          int sb;
          sb = word * SbPerWord + slot;
          entry = sb_entry_t'({$urandom, $urandom});
          entry.state = (sb < NumBlocks) ? st[sb] : SB_RETIRED;

          // Only a table load marks a superblock left open, and this table is never loaded
          entry.left_open = 1'b0;
          scan.entry[slot] <= entry;
        end
        word = (word == SbWords - 1) ? 0 : word + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator streams
  // ---------------------------------------------------------------------------

  typedef enum int {
    ST_IDLE,
    ST_OPENING,
    ST_PLACING
  } stream_state_e;

  stream_state_e str_state[2];
  int str_sb[2];
  longint unsigned str_claim[2];
  bit str_sticky[2];
  longint unsigned str_sample_due[2];
  longint unsigned str_place_due[2];
  longint unsigned str_full_due[2];
  bit owned[int];
  bit stale_seen[int];
  logic [NumDies-1:0] sb_excl[int];
  longint unsigned last_fail;
  logic [NumDies-1:0] excl_ahead;

  // A placing superblock whose members hold no failed die
  function automatic bit holds_none(input int stream);
    return (~sb_excl[str_sb[stream]] & failed_mask) == '0;
  endfunction

  function automatic void leave(input int stream);
    owned.delete(str_sb[stream]);
    str_state[stream] = ST_IDLE;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid  <= '0;
      open_sb     <= '0;
      open_failed <= '0;
    end else begin
      for (int stream = 0; stream < 2; stream++) begin
        unique case (str_state[stream])
          ST_IDLE: begin
            // Open a free superblock ahead of the walk
            if (chance(5)) begin
              int sb;
              sb = $urandom % NumBlocks;
              if (st[sb] == SB_FREE && far_ahead(sb) && !owned.exists(sb)) begin
                st[sb] = SB_OPEN;
                owned[sb] = 1'b1;
                sb_excl[sb] = '0;
                str_sb[stream] = sb;
                str_claim[stream] = cycle;
                str_sticky[stream] = chance(50);
                str_full_due[stream] = cycle + 100 + $urandom % 3000;
                str_sample_due[stream] = cycle + 1 + $urandom % 20;
                str_place_due[stream] = str_sample_due[stream] + 1 + $urandom % 20;
                str_state[stream] = ST_OPENING;
              end
            end
          end
          ST_OPENING: begin
            // Take the member mask when the record arrives
            if (cycle == str_sample_due[stream]) begin
              sb_excl[str_sb[stream]] = failed_mask | excl_ahead;
            end
            if (cycle >= str_place_due[stream]) str_state[stream] = ST_PLACING;
          end
          default: begin
            // Fill up now and then, but keep some superblocks without a failed die open for
            // good, and with +sticky also some that hold one, as an idle host would
            if (!holds_none(stream)) stale_seen[str_sb[stream]] = 1'b1;
            if (!(str_sticky[stream] && (holds_none(stream) || mode_sticky)) &&
                cycle >= str_full_due[stream]) begin
              leave(stream);
            end
          end
        endcase
        open_valid[stream] <= (str_state[stream] == ST_PLACING);
        open_sb[stream] <= BlockW'(str_sb[stream]);
        // The member mask leaves out the dies that had failed when the record was read
        open_failed[stream] <= (str_state[stream] != ST_PLACING) ||
            ((~sb_excl[str_sb[stream]] & failed_mask) != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator close requests and the GC relocation engine
  // ---------------------------------------------------------------------------

  typedef struct {
    int sb;
    longint unsigned due;
  } gc_job_t;

  gc_job_t gc_q[$];
  int in_flight[$];
  int accepted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_ready <= 1'b0;
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      done <= '0;
      gc_q.delete();
    end else begin
      close_ready <= chance(100 - bp);
      job_ready   <= chance(100 - bp);

      // Take jobs and end them in order after a random time
      if (job_valid && job_ready) begin
        gc_q.push_back('{sb: int'(job.sb), due: cycle + 2 + $urandom % job_delay});
        accepted++;
      end
      if (done_valid && done_ready) done_valid <= 1'b0;
      if ((!done_valid || done_ready) && gc_q.size() > 0 && gc_q[0].due <= cycle && chance(
              80
          )) begin
        gc_job_t item;
        item = gc_q.pop_front();
        done_valid <= 1'b1;
        done <= '{kind: JOB_REBUILD, sb: BlockW'(item.sb), lost: chance(10)};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference walk and checks
  // ---------------------------------------------------------------------------

  int dies_done;
  int cur_die;
  int walk_start;
  int last_job;
  bit closed_seen;
  bit done_sb[int];
  int jobs_total;
  int jobs_die;
  int second_expected;
  int second_seen;
  int lost_jobs;
  int passed_fresh;
  int idle_mid_rebuild;
  int waited_held;
  int recloses;
  bit held_at_close[int];
  logic job_valid_q;
  logic job_taken_q;
  logic quiesce_q;
  logic [BlockW:0] ckpt_prev;
  bit ckpt_prev_ok;

  // An open superblock whose member mask was taken after the die failed cannot hold it
  function automatic bit cannot_hold(input int sb);
    return (st[sb] == SB_OPEN) && sb_excl.exists(sb) && sb_excl[sb][cur_die];
  endfunction

  // Superblocks that the walk must give a job to, or wait at
  function automatic bit needs_job(input int sb);
    return (st[sb] == SB_CLOSED) || ((st[sb] == SB_OPEN) && !cannot_hold(sb));
  endfunction

  function automatic void check_skipped(input int first, input int last, input string what);
    for (int sb = first; sb <= last && sb < NumBlocks; sb++) begin
      if (cannot_hold(sb) && owned.exists(sb)) passed_fresh++;
      if (needs_job(sb)) begin
        fail($sformatf("%s: superblock %0d in state %0d was passed without a job", what, sb, st[sb]
             ));
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q  <= 1'b0;
      job_taken_q  <= 1'b0;
      quiesce_q    <= 1'b0;
      ckpt_prev_ok <= 1'b0;
    end else begin
      job_valid_q <= job_valid;
      job_taken_q <= job_valid && job_ready;
      quiesce_q   <= cfg.quiesce;

      // Close request at the start of each die, in the order the dies failed. Each closes the
      // placing superblocks that hold any failed die.
      if (close_valid && close_ready && closed_seen && status.busy && int'(close_die) == cur_die)
      begin
        // A later request for the same die comes from a wait at a placing superblock that
        // holds a failed die
        if (!stale_seen.exists(int'(progress))) begin
          fail($sformatf("close request again for die %0d at superblock %0d, not placed with a failed die",
                         close_die, progress));
        end
        for (int stream = 0; stream < 2; stream++) begin
          if (str_state[stream] == ST_PLACING && !holds_none(stream)) leave(stream);
        end
        recloses++;
      end else if (close_valid && close_ready) begin
        if (dies_started >= dies_raised.size()) fail("close request with no failed die");
        else if (int'(close_die) != dies_raised[dies_started]) begin
          fail($sformatf(
               "close request for die %0d, expected %0d", close_die, dies_raised[dies_started]));
        end
        cur_die = close_die;
        held_at_close.delete();
        for (int stream = 0; stream < 2; stream++) begin
          if (str_state[stream] == ST_PLACING && !holds_none(stream)) begin
            if (!sb_excl[str_sb[stream]][cur_die]) held_at_close[str_sb[stream]] = 1'b1;
            leave(stream);
          end
        end
        walk_start = model_ckpt;
        last_job = walk_start - 1;
        closed_seen = 1'b1;
        jobs_die = 0;
        dies_started++;
        if (int'(ckpt) != model_ckpt) begin
          fail($sformatf("walk starts with checkpoint %0d, expected %0d", ckpt, model_ckpt));
        end
        $display("[%0d] die %0d starts at superblock %0d", cycle, close_die, walk_start);
      end

      // Each new job is the next superblock that needs one
      if (job_valid && (!job_valid_q || job_taken_q)) begin
        int sb;
        sb = job.sb;
        jobs_total++;
        jobs_die++;
        if (!closed_seen) fail("job before the close request of its die");
        if (quiesce_q) fail("job issued while quiescing");
        if (job.kind != JOB_REBUILD || !job.die_filter_en || int'(job.die_filter) != cur_die ||
            job.row_first != '0 || job.row_last != PageW'(PagesPerBlock - 1)) begin
          fail($sformatf(
               "job fields: kind %0d filter %0d/%0d rows %0d to %0d",
               job.kind,
               job.die_filter_en,
               job.die_filter,
               job.row_first,
               job.row_last
               ));
        end
        if (sb <= last_job) fail($sformatf("job for %0d after %0d", sb, last_job));
        if (sb < walk_start) fail($sformatf("job for %0d below the start %0d", sb, walk_start));
        if (st[sb] != SB_CLOSED) fail($sformatf("job for %0d in state %0d", sb, st[sb]));
        if (held_at_close.exists(sb)) begin
          waited_held++;
          held_at_close.delete(sb);
        end
        check_skipped(last_job + 1, sb - 1, "walk");
        last_job = sb;
        in_flight.push_back(sb);
        if (in_flight.size() > RebuildJobs) fail("more than two jobs in flight");
      end

      // Note a wait at a superblock that holds the die and was placing at the close
      if (status.busy && int'(progress) < NumBlocks && held_at_close.exists(int'(progress)) &&
          st[progress] == SB_OPEN) begin
        waited_held++;
        held_at_close.delete(int'(progress));
      end

      // Check idle against the jobs in flight or offered and the close request
      if (idle != (in_flight.size() == 0 && !job_valid && !close_valid)) begin
        fail($sformatf("idle %0d with %0d jobs in flight, job offered %0d, close pending %0d",
                       idle, in_flight.size(), job_valid, close_valid));
      end

      // Job ends retire the oldest job
      if (done_valid && done_ready) begin
        if (in_flight.size() == 0) fail("job end taken with no job in flight");
        else begin
          done_sb[in_flight.pop_front()] = 1'b1;
          if (done.lost) lost_jobs++;
        end
      end

      // The checkpoint never passes a job that has not ended, and only rises
      if (status.busy) begin
        foreach (in_flight[i]) begin
          if (int'(ckpt) > in_flight[i]) begin
            fail($sformatf("checkpoint %0d passes the unfinished job of %0d", ckpt, in_flight[i]));
          end
        end
        if (int'(ckpt) < walk_start && closed_seen) begin
          fail($sformatf("checkpoint %0d below the start %0d", ckpt, walk_start));
        end
        if (ckpt > progress)
          fail($sformatf("checkpoint %0d ahead of the walk %0d", ckpt, progress));
        if (ckpt_prev_ok && ckpt < ckpt_prev) fail("checkpoint went down during a rebuild");
        ckpt_prev <= ckpt;
        ckpt_prev_ok <= 1'b1;
      end else begin
        ckpt_prev_ok <= 1'b0;
      end

      // A die is done once its walk passed the last superblock and every job ended
      if (evt_done) begin
        dies_done++;
        if (in_flight.size() != 0) fail("die done with jobs in flight");
        check_skipped(last_job + 1, NumBlocks - 1, "end of walk");
        if (int'(status.done_count) != dies_done % 256) begin
          fail($sformatf("done count %0d, expected %0d", status.done_count, dies_done));
        end
        $display("[%0d] die %0d done, %0d jobs", cycle, cur_die, jobs_die);
        model_ckpt  = 0;
        closed_seen = 1'b0;
      end
      if (evt_second) second_seen++;
    end
  end

  // Report the walk now and then
  always @(posedge clk) begin
    if (cycle % 250_000 == 0 && cycle != 0) begin
      $display("[%0d] walk at %0d, checkpoint %0d, %0d dies done, %0d jobs", cycle, progress,
               ckpt, dies_done, jobs_total);
    end
  end

  // Ready outputs stay low in reset and in the first cycle after it
  logic rst_q;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n && (close_valid || job_valid || done_ready)) fail("an output is active in reset");
    if (rst_n && !rst_q && done_ready) fail("job end ready in the first cycle after reset");
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic raise_die(input int die);
    @(negedge clk);
    if (status.busy || status.queued != 0) second_expected++;
    failed_mask[die] = 1'b1;
    last_fail = cycle;
    dies_raised.push_back(die);
    $display("[%0d] die %0d fails", cycle, die);
  endtask

  task automatic write_ckpt(input int value);
    @(negedge clk);
    ckpt_wr_valid = 1'b1;
    ckpt_wr = (BlockW + 1)'(value);
    @(negedge clk);
    ckpt_wr_valid = 1'b0;
    model_ckpt = value;
  endtask

  function automatic int other_die(input int avoid_a, input int avoid_b);
    int die;
    do die = $urandom % NumDies; while (die == avoid_a || die == avoid_b || failed_mask[die]);
    return die;
  endfunction

  task automatic wait_done(input int count);
    while (dies_done < count) begin
      @(posedge clk);
      // Quiesce now and then; no job may start meanwhile
      if (chance(1) && !cfg.quiesce) begin
        @(negedge clk);
        cfg.quiesce = 1'b1;
        repeat (20 + $urandom % 200) @(posedge clk);

        // Wait for idle, which must rise with the die still under way
        for (int wait_cycles = 0; !idle; wait_cycles++) begin
          if (wait_cycles > 4 * job_delay + 2000) begin
            fail("idle did not rise under quiesce");
            break;
          end
          @(posedge clk);
        end
        if (idle && status.busy) idle_mid_rebuild++;
        @(negedge clk);
        cfg.quiesce = 1'b0;
      end
    end
  endtask

  task automatic random_run();
    int first;
    int second;
    int third;
    first  = $urandom % NumDies;
    second = other_die(first, first);
    third  = other_die(first, second);

    // Let the streams open superblocks, then start the first die from a written checkpoint
    repeat (100 + $urandom % 200) @(posedge clk);
    write_ckpt($urandom % NumBlocks);
    raise_die(first);
    wait (status.busy);
    repeat ($urandom % 50) @(posedge clk);
    raise_die(second);
    repeat (10 + $urandom % 30) @(posedge clk);
    raise_die(third);
    wait_done(3);
    if (second_seen != second_expected) begin
      fail($sformatf("%0d second-failure events, expected %0d", second_seen, second_expected));
    end
  endtask

  // Exclude the die from new superblocks well before it fails
  task automatic excluded_run();
    int die;
    die = $urandom % NumDies;
    @(negedge clk);
    excl_ahead[die] = 1'b1;
    $display("[%0d] die %0d left out of new superblocks", cycle, die);
    repeat (300 + $urandom % 600) @(posedge clk);
    raise_die(die);
    wait_done(1);
  endtask

  task automatic reset_run();
    int die;
    int saved;
    int target;
    die = $urandom % NumDies;
    raise_die(die);
    wait (status.busy);

    // Reset once some jobs have ended, keeping the checkpoint read just before
    target = 1 + $urandom % (NumBlocks / 4);
    while (done_sb.size() < target && dies_done == 0) @(posedge clk);
    repeat ($urandom % 40) @(posedge clk);
    @(negedge clk);
    saved = ckpt;
    $display("[%0d] reset at checkpoint %0d, walk at %0d", cycle, saved, progress);
    for (int sb = walk_start; sb < saved; sb++) begin
      if (st[sb] == SB_CLOSED && !done_sb.exists(sb)) begin
        fail($sformatf("checkpoint %0d is past %0d, whose job never ended", saved, sb));
      end
    end
    rst_n = 1'b0;
    failed_mask = '0;
    cfg.enable = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_flight.delete();
    dies_raised.delete();
    dies_started = 0;
    dies_done = 0;
    closed_seen = 1'b0;
    model_ckpt = 0;

    // Declare the die again and restore the checkpoint before enabling
    repeat (5) @(posedge clk);
    raise_die(die);
    write_ckpt(saved);
    repeat (5) @(posedge clk);
    if (status.busy) fail("rebuild started before enable");
    if (int'(ckpt) != saved)
      fail($sformatf("checkpoint reads %0d after the write of %0d", ckpt, saved));
    @(negedge clk);
    cfg.enable = 1'b1;
    wait_done(1);
  endtask

  // Start a round from a clean reset and a fresh table
  task automatic new_round();
    @(negedge clk);
    rst_n = 1'b0;
    failed_mask = '0;
    excl_ahead = '0;
    cfg.enable = 1'b1;
    cfg.quiesce = 1'b0;
    repeat (2) @(posedge clk);
    for (int sb = 0; sb < NumBlocks; sb++) st[sb] = random_state();
    str_state[0] = ST_IDLE;
    str_state[1] = ST_IDLE;
    owned.delete();
    stale_seen.delete();
    sb_excl.delete();
    in_flight.delete();
    dies_raised.delete();
    done_sb.delete();
    dies_started = 0;
    dies_done = 0;
    second_expected = 0;
    second_seen = 0;
    closed_seen = 1'b0;
    model_ckpt = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    changes = 0;
    closes_at_walk = 0;
    dies_started = 0;
    dies_done = 0;
    jobs_total = 0;
    accepted = 0;
    second_expected = 0;
    second_seen = 0;
    lost_jobs = 0;
    passed_fresh = 0;
    idle_mid_rebuild = 0;
    waited_held = 0;
    recloses = 0;
    last_fail = 0;
    str_state[0] = ST_IDLE;
    str_state[1] = ST_IDLE;
    closed_seen = 1'b0;
    model_ckpt = 0;
    test_done = 1'b0;
    if (!$value$plusargs("bp=%d", bp)) bp = 30;
    if (!$value$plusargs("job_delay=%d", job_delay)) job_delay = 200;
    mode_reset = $test$plusargs("reset");
    mode_excluded = $test$plusargs("excluded");
    mode_sticky = $test$plusargs("sticky");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = (NumBlocks > 64) ? 1 : 30;

    // Give the watchdog every walk of the run: three dies a round at random, one with its
    // restart after a reset, one when excluded
    if (!$value$plusargs("limit=%d", limit)) begin
      limit = longint'(rounds) * (mode_reset ? 2 : (mode_excluded ? 1 : 3)) * walk_budget();
    end
    for (int sb = 0; sb < NumBlocks; sb++) st[sb] = random_state();
    cfg = '0;
    cfg.enable = 1'b1;
    failed_mask = '0;
    excl_ahead = '0;
    ckpt_wr_valid = 1'b0;
    ckpt_wr = '0;
    $display("rebuild test: %0d superblocks in %0d words, %0d dies, %s, watchdog at %0d cycles",
             NumBlocks, SbWords, NumDies, mode_reset ? "reset" : (mode_excluded ? "excluded" :
             (mode_sticky ? "random, idle streams" : "random")), limit);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int round = 0; round < rounds; round++) begin
      if (round > 0) new_round();
      $display("[%0d] round %0d", cycle, round);
      if (mode_reset) reset_run();
      else if (mode_excluded) excluded_run();
      else random_run();
      repeat (20) @(posedge clk);
      if (!idle || status.busy) fail("unit not idle at the end");
      if (int'(ckpt) != 0) fail($sformatf("checkpoint %0d after the last die, expected 0", ckpt));
    end
    $display("%0d jobs, %0d table changes, %0d closes at the walk, %0d second failures",
             jobs_total, changes, closes_at_walk, second_seen);
    $display("%0d open superblocks passed that cannot hold the die, %0d held at the close waited for",
             passed_fresh, waited_held);
    $display("%0d quiesces reached idle in mid-rebuild", idle_mid_rebuild);
    $display("%0d close requests again at a placing superblock with a failed die", recloses);
    if (mode_sticky && recloses == 0) begin
      fail("no close request at a placing superblock with a failed die");
    end
    if (!mode_reset && rounds >= 10 && idle_mid_rebuild == 0) begin
      fail("no quiesce reached idle in mid-rebuild");
    end
    // Small tables exercise the waits, large ones the passes
    if (!mode_reset && !mode_excluded && rounds >= 10 && waited_held == 0) begin
      fail("no wait at a superblock that held the die at the close");
    end
    if (!mode_reset && (NumBlocks > 64 || mode_excluded) && passed_fresh == 0) begin
      fail("no open superblock that cannot hold the die was passed");
    end
    test_done = 1'b1;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  final begin
    if (!test_done) $display("TEST FAILED");
  end

endmodule
