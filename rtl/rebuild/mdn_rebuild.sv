// Die rebuild

`include "mdn_assert.svh"

module mdn_rebuild
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Failed dies
    input logic [NumDies-1:0] die_failed_mask_i,

    // Early close of the superblocks holding a die
    output logic            close_req_valid_o,
    input  logic            close_req_ready_i,
    output logic [DieW-1:0] close_req_die_o,

    // Placing superblocks of the allocator and whether they hold a failed die
    input logic [1:0]             open_valid_i,
    input logic [1:0][BlockW-1:0] open_sb_i,
    input logic [1:0]             open_failed_i,

    // Table scan
    input logic          scan_valid_i,
    input sb_scan_beat_t scan_i,

    // Relocation jobs
    output logic        job_valid_o,
    input  logic        job_ready_i,
    output reloc_job_t  job_o,
    input  logic        job_done_valid_i,
    output logic        job_done_ready_o,
    input  reloc_done_t job_done_i,

    // Checkpoint, progress and status
    input  logic                       ckpt_wr_valid_i,
    input  logic            [BlockW:0] ckpt_wr_i,
    output logic            [BlockW:0] ckpt_o,
    output logic            [BlockW:0] progress_o,
    output rebuild_status_t            status_o,
    output logic                       idle_o,
    output logic                       evt_done_o,
    output logic                       evt_second_o
);

  localparam int unsigned WordIdxW = $clog2(SbWords);
  localparam int unsigned SlotIdxW = $clog2(SbPerWord);
  localparam int unsigned PosW = BlockW + 1;
  localparam int unsigned FlightW = $clog2(RebuildJobs + 1);
  localparam int unsigned FlightIdxW = (RebuildJobs > 1) ? $clog2(RebuildJobs) : 1;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(SbWords - 1);
  localparam logic [PosW-1:0] WordStep = PosW'(SbPerWord);
  localparam logic [PosW-1:0] WalkEnd = PosW'(NumBlocks);
  localparam logic [PageW-1:0] LastRow = PageW'(PagesPerBlock - 1);
  localparam int unsigned NumStreams = 2;

  typedef enum logic [1:0] {
    RB_IDLE,
    RB_CLOSE,
    RB_WALK,
    RB_DRAIN
  } rebuild_state_e;

  // Control
  logic active_q;
  rebuild_state_e state_q;
  logic [DieW-1:0] die_q;
  logic [7:0] done_count_q;
  logic close_valid_q;
  logic evt_done_q;

  // Registered scan beat
  sb_entry_t scan_entry[SbPerWord];
  logic scan_valid_q;
  logic [WordIdxW-1:0] scan_word_q;
  logic [SbPerWord-1:0] scan_closed_q;
  logic [SbPerWord-1:0] scan_open_q;

  // Walk position
  logic [WordIdxW-1:0] walk_word_q;
  logic [PosW-1:0] walk_base_q;
  logic [PosW-1:0] walk_skip_q;
  logic [PosW-1:0] walk_pos_q;
  logic hold_valid_q;
  logic [SbPerWord-1:0] hold_closed_q;
  logic [SbPerWord-1:0] hold_open_q;

  // Jobs in flight, oldest first
  logic job_valid_q;
  reloc_job_t job_q;
  logic [BlockW-1:0] flight_sb_q[RebuildJobs];
  logic [FlightIdxW-1:0] flight_head_q;
  logic [FlightIdxW-1:0] flight_tail_q;
  logic [FlightW-1:0] flight_count_q;
  logic [PosW-1:0] ckpt_q;

  // Queue
  logic queue_valid;
  logic queue_ready;
  logic [DieW-1:0] queue_die;
  logic [RebuildQueueW-1:0] queue_count;
  logic queue_second;

  // Placing superblocks with and without a failed die
  logic [NumStreams-1:0] fresh_valid_q;
  logic [NumStreams-1:0] stale_valid_q;
  logic [BlockW-1:0] fresh_sb_q[NumStreams];
  logic [PosW-1:0] fresh_offset[NumStreams];
  logic [SbPerWord-1:0] beat_fresh;
  logic [SbPerWord-1:0] beat_stale;
  logic reclose_valid_q;
  logic [PosW-1:0] reclose_sb_q;

  logic start;
  logic [PosW-1:0] start_pos;
  logic walking;
  logic [SbPerWord-1:0] eligible;
  logic [SbPerWord-1:0] beat_closed;
  logic [SbPerWord-1:0] beat_open;
  logic beat_hit;
  logic beat_capture;
  logic [SbPerWord-1:0] hold_any;
  logic pick_any;
  logic [SlotIdxW-1:0] pick_slot;
  logic pick_open;
  logic pick_stale;
  logic job_room;
  logic issue;
  logic wait_open;
  logic wait_close;
  logic word_done;
  logic walk_last;
  logic skip_whole;
  logic [PosW-1:0] pick_sb;
  logic [PosW-1:0] pick_next;
  logic done_take;
  logic finish;
  logic unused_in;

  // Gate inputs until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Die queue and start
  // ---------------------------------------------------------------------------

  mdn_rebuild_queue u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .die_failed_mask_i(die_failed_mask_i),
      .busy_i           (state_q != RB_IDLE),
      .die_valid_o      (queue_valid),
      .die_ready_i      (queue_ready),
      .die_o            (queue_die),
      .count_o          (queue_count),
      .evt_second_o     (queue_second)
  );

  // Start the next die once the block is enabled and not quiescing
  assign start = active_q && (state_q == RB_IDLE) && queue_valid && cfg_i.enable && !cfg_i.quiesce;
  assign queue_ready = start;

  // A checkpoint written in the start cycle is the one the walk uses
  assign start_pos = ckpt_wr_valid_i ? ckpt_wr_i : ckpt_q;

  // ---------------------------------------------------------------------------
  // Scan beats
  // ---------------------------------------------------------------------------

  for (genvar slot = 0; slot < SbPerWord; slot++) begin : gen_entry
    assign scan_entry[slot] = sb_entry_t'(scan_i.entry[slot]);
  end

  // Register each beat with its closed and open entries. A superblock left open by a reset has
  // no stream to close it, so the walk does not wait for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_valid_q  <= 1'b0;
      scan_word_q   <= '0;
      scan_closed_q <= '0;
      scan_open_q   <= '0;
    end else begin
      scan_valid_q <= active_q && scan_valid_i;
      if (scan_valid_i) begin
        scan_word_q <= scan_i.word;
        for (int slot = 0; slot < SbPerWord; slot++) begin
          scan_closed_q[slot] <= (scan_entry[slot].state == SB_CLOSED);
          scan_open_q[slot]   <= (scan_entry[slot].state == SB_OPEN) && !scan_entry[slot].left_open;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placing superblocks without a failed die
  // ---------------------------------------------------------------------------

  // Take the allocator's flag with the superblock in the same cycle. A member mask without any
  // failed die cannot hold the die being rebuilt, whatever state the superblock has moved to since.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_valid_q <= '0;
      stale_valid_q <= '0;
      for (int stream = 0; stream < NumStreams; stream++) begin
        fresh_sb_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < NumStreams; stream++) begin
        fresh_valid_q[stream] <= open_valid_i[stream] && !open_failed_i[stream];
        stale_valid_q[stream] <= open_valid_i[stream] && open_failed_i[stream];
        fresh_sb_q[stream] <= open_sb_i[stream];
      end
    end
  end

  // Mark the slots of the walk word that hold a placing superblock, with or without a failed die
  always_comb begin
    beat_fresh = '0;
    beat_stale = '0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      fresh_offset[stream] = PosW'(fresh_sb_q[stream]) - walk_base_q;
      for (int slot = 0; slot < SbPerWord; slot++) begin
        if (fresh_valid_q[stream] && (fresh_offset[stream] == PosW'(slot))) begin
          beat_fresh[slot] = 1'b1;
        end
        if (stale_valid_q[stream] && (fresh_offset[stream] == PosW'(slot))) begin
          beat_stale[slot] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  assign walking = (state_q == RB_WALK);

  // Select the slots of the walk word at or past the walk position
  always_comb begin
    for (int slot = 0; slot < SbPerWord; slot++) begin
      eligible[slot] = (walk_skip_q <= PosW'(slot));
    end
  end

  assign beat_closed = scan_closed_q & eligible;
  assign beat_open = scan_open_q & eligible;
  assign beat_hit = walking && !hold_valid_q && scan_valid_q && (scan_word_q == walk_word_q);
  assign beat_capture = beat_hit && ((beat_closed | beat_open) != '0);

  // Find the first superblock of the held word that needs a job or a wait
  assign hold_any = hold_closed_q | hold_open_q;
  assign pick_any = (hold_any != '0);

  always_comb begin
    pick_slot  = '0;
    pick_open  = 1'b0;
    pick_stale = 1'b0;
    for (int slot = SbPerWord - 1; slot >= 0; slot--) begin
      if (hold_any[slot]) begin
        pick_slot  = SlotIdxW'(slot);
        pick_open  = hold_open_q[slot];
        pick_stale = beat_stale[slot];
      end
    end
  end
  assign pick_sb = walk_base_q + PosW'(pick_slot);
  assign pick_next = walk_base_q + PosW'(pick_slot) + 1'b1;

  // Issue while the output stage is free and fewer than two jobs are in flight
  assign job_room = (!job_valid_q || job_ready_i) && (flight_count_q < FlightW'(RebuildJobs)) &&
      !cfg_i.quiesce;
  assign issue = walking && hold_valid_q && pick_any && !pick_open && job_room;
  assign wait_open = walking && hold_valid_q && pick_any && pick_open;

  // Ask the streams again to close a placing superblock the walk waits at, once. It holds a
  // failed die, either one still queued here or this die when the stream was opening it as the
  // die failed, and nothing else closes it while the host is idle.
  assign wait_close = wait_open && pick_stale && !(reclose_valid_q && (reclose_sb_q == pick_sb));
  assign word_done = (beat_hit && !beat_capture) || (walking && hold_valid_q && !pick_any);
  assign walk_last = (walk_word_q == LastWord);
  assign skip_whole = (walk_skip_q >= WordStep);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RB_IDLE;
      die_q <= '0;
      close_valid_q <= 1'b0;
      walk_word_q <= '0;
      walk_base_q <= '0;
      walk_skip_q <= '0;
      walk_pos_q <= '0;
      hold_valid_q <= 1'b0;
      hold_closed_q <= '0;
      hold_open_q <= '0;
      reclose_valid_q <= 1'b0;
      reclose_sb_q <= '0;
    end else begin
      unique case (state_q)
        RB_IDLE: begin
          if (start) begin
            state_q <= RB_CLOSE;
            die_q <= queue_die;
            close_valid_q <= 1'b1;
            walk_word_q <= '0;
            walk_base_q <= '0;
            walk_skip_q <= start_pos;
            walk_pos_q <= start_pos;
            hold_valid_q <= 1'b0;
            reclose_valid_q <= 1'b0;
          end
        end

        RB_CLOSE: begin
          if (close_req_ready_i) begin
            close_valid_q <= 1'b0;
            state_q <= RB_WALK;
          end
        end

        RB_WALK: begin
          if (close_req_ready_i) begin
            close_valid_q <= 1'b0;
          end
          if (wait_close) begin
            close_valid_q <= 1'b1;
            reclose_valid_q <= 1'b1;
            reclose_sb_q <= pick_sb;
          end

          // Take the word when it holds work for the walk
          // Pass an open superblock that cannot hold the die
          if (beat_capture) begin
            hold_valid_q  <= 1'b1;
            hold_closed_q <= beat_closed;
            hold_open_q   <= beat_open & ~beat_fresh;
          end

          // Issue a job for a closed superblock
          if (issue) begin
            hold_closed_q[pick_slot] <= 1'b0;
            walk_skip_q <= PosW'(pick_slot) + 1'b1;
            walk_pos_q <= pick_next;
          end

          // Wait for the next pass at an open superblock
          if (wait_open) begin
            hold_valid_q <= 1'b0;
            walk_skip_q  <= PosW'(pick_slot);
            walk_pos_q   <= pick_sb;
          end

          // Move to the next word, or end the walk after the last one
          if (word_done) begin
            hold_valid_q <= 1'b0;
            if (walk_last) begin
              state_q <= RB_DRAIN;
              walk_pos_q <= WalkEnd;
            end else begin
              walk_word_q <= walk_word_q + 1'b1;
              walk_base_q <= walk_base_q + WordStep;
              if (skip_whole) begin
                walk_skip_q <= walk_skip_q - WordStep;
              end else begin
                walk_skip_q <= '0;
                walk_pos_q  <= walk_base_q + WordStep;
              end
            end
          end
        end

        RB_DRAIN: begin
          if (finish) begin
            state_q <= RB_IDLE;
          end
        end

        default: state_q <= RB_IDLE;
      endcase
    end
  end

  assign close_req_valid_o = close_valid_q;
  assign close_req_die_o = die_q;

  // ---------------------------------------------------------------------------
  // Jobs and checkpoint
  // ---------------------------------------------------------------------------

  assign job_done_ready_o = active_q;
  assign done_take = job_done_valid_i && job_done_ready_o && (flight_count_q != '0);
  assign finish = (state_q == RB_DRAIN) && (flight_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      flight_head_q <= '0;
      flight_tail_q <= '0;
      flight_count_q <= '0;
      for (int index = 0; index < RebuildJobs; index++) begin
        flight_sb_q[index] <= '0;
      end
    end else begin
      if (job_valid_q && job_ready_i) begin
        job_valid_q <= 1'b0;
      end
      if (issue) begin
        job_valid_q <= 1'b1;
        job_q <= '{
            kind: JOB_REBUILD,
            sb: BlockW'(pick_sb),
            row_first: '0,
            row_last: LastRow,
            die_filter_en: 1'b1,
            die_filter: die_q
        };
        flight_sb_q[flight_tail_q] <= BlockW'(pick_sb);
        flight_tail_q <= (flight_tail_q == FlightIdxW'(RebuildJobs - 1)) ? '0 :
            flight_tail_q + 1'b1;
      end
      if (done_take) begin
        flight_head_q <= (flight_head_q == FlightIdxW'(RebuildJobs - 1)) ? '0 :
            flight_head_q + 1'b1;
      end
      flight_count_q <= flight_count_q + FlightW'(issue) - FlightW'(done_take);
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;

  // Keep the first superblock whose job has not finished
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_q <= '0;
    end else if (state_q == RB_IDLE) begin
      if (ckpt_wr_valid_i) begin
        ckpt_q <= ckpt_wr_i;
      end
    end else if (finish) begin
      ckpt_q <= '0;
    end else if (flight_count_q != '0) begin
      ckpt_q <= PosW'(flight_sb_q[flight_head_q]);
    end else begin
      ckpt_q <= walk_pos_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
      evt_done_q   <= 1'b0;
    end else begin
      evt_done_q <= finish;
      if (finish) begin
        done_count_q <= done_count_q + 1'b1;
      end
    end
  end

  assign ckpt_o = ckpt_q;
  assign progress_o = walk_pos_q;
  assign status_o = '{
          busy: (state_q != RB_IDLE),
          die: die_q,
          queued: queue_count,
          done_count: done_count_q
      };
  assign idle_o = (flight_count_q == '0) && !close_valid_q;
  assign evt_done_o = evt_done_q;
  assign evt_second_o = queue_second;

  assign unused_in = ^{job_done_i.lost, cfg_i};

  `MDN_ASSERT_HANDSHAKE(mdn_rebuild_close, close_req_valid_o, close_req_ready_i, close_req_die_o)
  `MDN_ASSERT_HANDSHAKE(mdn_rebuild_job, job_valid_o, job_ready_i, job_o)
  `MDN_ASSERT(
      mdn_rebuild_done_expected,
      job_done_valid_i |-> (flight_count_q != '0) && (flight_count_q > FlightW'(job_valid_q)))
  `MDN_ASSERT(
      mdn_rebuild_done_order,
      job_done_valid_i |-> (job_done_i.kind == JOB_REBUILD) && (job_done_i.sb == flight_sb_q[flight_head_q]))
  `MDN_ASSERT(mdn_rebuild_flight_limit, flight_count_q <= FlightW'(RebuildJobs))
  `MDN_ASSERT(mdn_rebuild_walk_pos, walking |-> walk_pos_q == walk_base_q + walk_skip_q)
  `MDN_ASSERT(
      mdn_rebuild_ckpt_below_flight,
      (state_q != RB_IDLE) && (flight_count_q != '0) |-> ckpt_q <= PosW'(flight_sb_q[flight_head_q]))
  `MDN_ASSERT(mdn_rebuild_ckpt_rises, (state_q != RB_IDLE) && $past(state_q != RB_IDLE) && $past
                                      (!finish) |-> ckpt_q >= $past(ckpt_q))
  `MDN_ASSERT(mdn_rebuild_one_action, $onehot0({issue, wait_open, word_done}))
  `MDN_ASSERT(mdn_rebuild_ready_in_reset, !rst_ni ##1 !rst_ni |-> !job_done_ready_o, clk_i, 1'b1)
  `MDN_ASSERT_KNOWN(mdn_rebuild_out_known, {close_req_valid_o, job_valid_o, job_done_ready_o,
                                            evt_done_o, evt_second_o})
  `MDN_COVER(mdn_rebuild_cover_two_jobs, flight_count_q == FlightW'(RebuildJobs))
  `MDN_COVER(mdn_rebuild_cover_wait_open, wait_open)
  `MDN_COVER(mdn_rebuild_cover_pass_fresh, beat_capture && ((beat_open & beat_fresh) != '0))

endmodule
