// Erase fence proof harness

module mdn_fv_gc_erase
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
  import mdn_front_pkg::StampSpanLimit;
#(
    // Offer victims also in the cycle in which a pass's first beat enters the erase stage
    parameter bit FirstBeatVictim = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic                              victim_load_i,
    input logic          [       SbIdxW-1:0] victim_sb_i,
    input logic          [      NumDies-1:0] victim_mask_i,
    input logic                              scan_load_i,
    input sb_scan_beat_t                     scan_i,
    input logic                              erase_ready_i,
    input logic                              cpl_load_i,
    input logic          [       SbIdxW-1:0] cpl_sb_i,
    input logic          [      DieIdxW-1:0] cpl_die_i,
    input logic                              cpl_ok_i,
    input logic                              erased_ready_i,
    input logic                              err_room_i,
    input logic                              stamp_take_i,
    input logic                              stamp_retire_i,
    input logic                              watch_read_i,
    input logic                              watch_done_i,
    input logic                              data_drop_i,
    input logic                              data_fill_i,
    input logic                              pass_start_i,
    input logic                              pass_end_i
);

  localparam logic [$clog2(SbWords)-1:0] LastWord = ($clog2(SbWords))'(SbWords - 1);
  localparam int unsigned OutW = DieIdxW + 2;
  localparam int unsigned ErasedDepth = 4;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked superblock once
  logic [SbIdxW-1:0] watch_sb_q;

  always_ff @(posedge clk_i) begin
    watch_sb_q <= watch_sb_q;
  end

  logic [BlockW-1:0] watch_block;
  assign watch_block = BlockW'(watch_sb_q);

  // ---------------------------------------------------------------------------
  // Metadata model: victims in the stage, valid data of the tracked superblock
  // ---------------------------------------------------------------------------

  logic view_valid;
  logic view_first;
  logic view_last;
  logic [BlockW-1:0] view_base;
  logic [SbPerWord-1:0][ValidCountW-1:0] view_count;
  logic [NumBlocks-1:0] staged_q;
  logic locked_q;
  logic has_data_q;

  logic victim_valid;
  logic victim_ready;
  gc_victim_t victim;
  logic victim_take;
  logic erase_valid;
  erase_req_t erase_req;
  logic erase_cpl_valid;
  logic erase_cpl_ready;
  erase_cpl_t erase_cpl;
  logic erased_valid;
  erase_cpl_t erased;
  logic erased_take;
  logic drop_valid;
  gc_err_t drop;

  logic [2:0] quiet_q;

  // Offer a victim only while it is not in the stage already, and the tracked superblock only
  // once it has gained no data for four cycles, which its commit takes far longer than
  assign victim_valid = victim_load_i && !staged_q[victim_sb_i] && !first_q &&
      !(victim_sb_i == watch_sb_q && quiet_q != 3'd4) &&
      (FirstBeatVictim || !(view_valid && view_first));
  assign victim.sb = BlockW'(victim_sb_i);
  assign victim.erase_mask = victim_mask_i;
  assign victim_take = victim_valid && victim_ready;
  assign erased_take = erased_valid && erased_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else begin
      for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
        if (victim_take && victim_sb_i == SbIdxW'(sb)) begin
          staged_q[sb] <= 1'b1;
        end
        if ((erased_take && erased.ok && erased.block == BlockW'(sb)) ||
            (drop_valid && drop.info == 32'(sb))) begin
          staged_q[sb] <= 1'b0;
        end
      end
    end
  end

  // Hold data in the tracked superblock only while it is not relocating or erasing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q   <= 1'b0;
      has_data_q <= 1'b0;
      quiet_q    <= '0;
    end else begin
      if (data_fill_i && !locked_q && !(victim_take && victim_sb_i == watch_sb_q)) begin
        quiet_q <= '0;
      end else if (quiet_q != 3'd4) begin
        quiet_q <= quiet_q + 1'b1;
      end
      if (victim_take && victim_sb_i == watch_sb_q) begin
        locked_q <= 1'b1;
      end
      if (erased_take && erased.ok && erased.block == watch_block) begin
        locked_q <= 1'b0;
      end
      if (data_drop_i) begin
        has_data_q <= 1'b0;
      end else if (data_fill_i && !locked_q && !(victim_take && victim_sb_i == watch_sb_q)) begin
        has_data_q <= 1'b1;
      end
    end
  end

  // Scan the table words in order, with gaps
  logic [$clog2(SbWords)-1:0] word_q;
  sb_scan_beat_t scan;
  logic scan_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (scan_valid) begin
      word_q <= (word_q == LastWord) ? '0 : word_q + 1'b1;
    end
  end

  assign scan_valid = scan_load_i && !first_q;

  always_comb begin
    scan = scan_i;
    scan.word = word_q;
  end

  // A table count never falls below the LBAs mapped into its superblock
  always_comb begin
    for (int unsigned entry = 0; entry < SbPerWord; entry++) begin
      sb_entry_t table_entry;
      table_entry = sb_entry_t'(scan_i.entry[entry]);
      if (has_data_q && (int'(word_q) * SbPerWord + entry == int'(watch_sb_q))) begin
        assume (table_entry.valid_count != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scheduler model: every erase completes once, with any status
  // ---------------------------------------------------------------------------

  logic [OutW-1:0] out_q[NumBlocks];
  logic cpl_valid_q;
  erase_cpl_t cpl_q;
  logic cpl_pick;

  assign cpl_pick = cpl_load_i && (out_q[cpl_sb_i] != '0) && (!cpl_valid_q || erase_cpl_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
      for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
        out_q[sb] <= '0;
      end
    end else begin
      if (cpl_valid_q && erase_cpl_ready) begin
        cpl_valid_q <= 1'b0;
      end
      if (cpl_pick) begin
        cpl_valid_q <= 1'b1;
        cpl_q <= '{die: DieW'(cpl_die_i), block: BlockW'(cpl_sb_i), ok: cpl_ok_i};
      end
      for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
        out_q[sb] <= out_q[sb] + OutW'(erase_valid && erase_ready_i &&
            erase_req.block == BlockW'(sb)) - OutW'(cpl_pick && cpl_sb_i == SbIdxW'(sb));
      end
    end
  end

  assign erase_cpl_valid = cpl_valid_q;
  assign erase_cpl = cpl_q;

  // ---------------------------------------------------------------------------
  // Front end stamps and one tracked read
  // ---------------------------------------------------------------------------

  logic [StampW-1:0] next_q;
  logic [StampW-1:0] oldest_q;
  logic [StampW-1:0] span;
  logic stamp_take;
  logic advance;
  logic watch_out_q;
  logic [StampW-1:0] watch_stamp_q;

  assign span = next_q - oldest_q;
  assign stamp_take = stamp_take_i && (span < StampW'(StampSpanLimit)) && !first_q;
  assign advance = stamp_retire_i && (oldest_q != next_q) &&
      !(watch_out_q && oldest_q == watch_stamp_q);

  // Track a read taken while the superblock holds data, since it can translate into it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      oldest_q <= '0;
      watch_out_q <= 1'b0;
      watch_stamp_q <= '0;
    end else begin
      if (stamp_take) begin
        next_q <= next_q + 1'b1;
      end
      if (advance) begin
        oldest_q <= oldest_q + 1'b1;
      end
      if (watch_out_q && watch_done_i) begin
        watch_out_q <= 1'b0;
      end else if (!watch_out_q && stamp_take && watch_read_i && has_data_q) begin
        watch_out_q <= 1'b1;
        watch_stamp_q <= next_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map-cache clean passes, asked for or not, and the lines that the tracked superblock's
  // last updates left dirty
  // ---------------------------------------------------------------------------

  logic pass_run_q;
  logic pass_start;
  logic pass_end;
  logic dirty_q;
  logic cleaning_q;
  logic clean_pass_req;

  assign pass_start = pass_start_i && !pass_run_q && !first_q;
  assign pass_end = pass_end_i && pass_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q <= 1'b0;
      dirty_q <= 1'b0;
      cleaning_q <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_run_q <= 1'b1;
        cleaning_q <= dirty_q;
      end
      if (pass_end) begin
        pass_run_q <= 1'b0;
        cleaning_q <= 1'b0;
        if (cleaning_q) begin
          dirty_q <= 1'b0;
        end
      end
      if (data_drop_i && has_data_q) begin
        dirty_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Units under proof: the scan view and the erase stage of the GC unit
  // ---------------------------------------------------------------------------

  logic pass_valid;
  gc_pass_t pass;
  logic [EraseIdxW:0] free_slots;
  logic evt_erase;
  logic erase_idle;

  mdn_gc_scan u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .scan_valid_i(scan_valid),
      .scan_i      (scan),
      .flags_first_i(1'b1),
      .view_valid_o(view_valid),
      .view_first_o(view_first),
      .view_last_o (view_last),
      .view_base_o (view_base),
      .view_count_o(view_count),
      .pass_valid_o(pass_valid),
      .pass_o      (pass)
  );

  mdn_gc_erase u_erase (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .victim_valid_i   (victim_valid),
      .victim_ready_o   (victim_ready),
      .victim_i         (victim),
      .view_valid_i     (view_valid),
      .view_first_i     (view_first),
      .view_last_i      (view_last),
      .view_base_i      (view_base),
      .view_count_i     (view_count),
      .stamp_next_i     (next_q),
      .stamp_oldest_i   (oldest_q),
      .clean_pass_req_o (clean_pass_req),
      .clean_pass_start_i(pass_start),
      .clean_pass_end_i (pass_end),
      .erase_valid_o    (erase_valid),
      .erase_ready_i    (erase_ready_i),
      .erase_o          (erase_req),
      .erase_cpl_valid_i(erase_cpl_valid),
      .erase_cpl_ready_o(erase_cpl_ready),
      .erase_cpl_i      (erase_cpl),
      .erased_valid_o   (erased_valid),
      .erased_ready_i   (erased_ready_i),
      .erased_o         (erased),
      .free_slots_o     (free_slots),
      .err_valid_o      (drop_valid),
      .err_o            (drop),
      .err_room_i       (err_room_i),
      .evt_erase_o      (evt_erase),
      .idle_o           (erase_idle)
  );

  // ---------------------------------------------------------------------------
  // Property: no erase while the superblock holds data, a read may still reach it, or the map
  // cache may still hold a dirty line whose update moved data out of it
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q && erase_valid && erase_req.block == watch_block) begin
      assert (!has_data_q);
      assert (!watch_out_q);
      assert (!dirty_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants, proved along with the property
  // ---------------------------------------------------------------------------

  localparam logic [2:0] StFree = 3'd0;
  localparam logic [2:0] StWaitPass = 3'd1;
  localparam logic [2:0] StPass = 3'd2;
  localparam logic [2:0] StFence = 3'd3;
  localparam logic [2:0] StClean = 3'd4;
  localparam logic [2:0] StErase = 3'd5;
  localparam logic [2:0] StDrain = 3'd6;

  logic [BlockW-1:0] e1_base_q;
  logic [NumEraseSlots-1:0] holds;
  logic [NumEraseSlots-1:0] holds_late;
  logic erase_pending;
  logic cpl_pending;
  logic [ErasedDepth-1:0] ok_queued;
  logic [BlockW-1:0] s0_base;

  // Keep the base of the beat that the erase stage has registered
  always_ff @(posedge clk_i) begin
    if (view_valid) begin
      e1_base_q <= view_base;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
      holds[slot] = (u_erase.state_q[slot] != StFree) && (u_erase.sb_q[slot] == watch_block);
      holds_late[slot] = holds[slot] &&
          ((u_erase.state_q[slot] == StErase) || (u_erase.state_q[slot] == StDrain));
    end
    erase_pending = u_erase.erase_valid_q && (u_erase.erase_q.block == watch_block);
    cpl_pending = cpl_valid_q && (cpl_q.block == watch_block);
    for (int unsigned entry = 0; entry < ErasedDepth; entry++) begin
      erase_cpl_t queued;
      logic [1:0] offset;
      queued = u_erase.u_erased.storage_q[entry];
      offset = 2'(entry) - u_erase.u_erased.rd_ptr_q;
      ok_queued[entry] = (3'(offset) < u_erase.u_erased.count_q) && queued.ok &&
          (queued.block == watch_block);
    end
    s0_base = BlockW'(u_scan.s0_word_q) * BlockW'(SbPerWord);
  end


  always_comb begin
    if (!first_q) begin
      // Stamps and the tracked read
      assert (span <= StampW'(StampSpanLimit));
      if (watch_out_q) begin
        assert ((watch_stamp_q - oldest_q) < span);
      end
      if (locked_q) begin
        assert (quiet_q == 3'd4);
      end

      // Table counts on their way to the erase stage
      if (has_data_q && quiet_q >= 3'd1 && u_scan.s0_valid_q &&
          watch_block >= s0_base && watch_block < s0_base + BlockW'(SbPerWord)) begin
        assert (u_scan.s0_entry_q[watch_block-s0_base].valid_count != '0);
      end
      if (has_data_q && quiet_q >= 3'd2 && u_scan.s1_valid_q &&
          watch_block >= u_scan.s1_base_q &&
          watch_block < u_scan.s1_base_q + BlockW'(SbPerWord)) begin
        assert (u_scan.s1_count_q[watch_block-u_scan.s1_base_q] != '0);
      end
      if (has_data_q && quiet_q >= 3'd3 && u_erase.e1_valid_q &&
          watch_block >= e1_base_q && watch_block < e1_base_q + BlockW'(SbPerWord)) begin
        assert (u_erase.e1_count_q[watch_block-e1_base_q] != '0);
      end
      if (u_erase.e1_first_q || u_erase.e1_last_q) begin
        assert (u_erase.e1_valid_q);
      end

      // Erase results
      assert (u_erase.u_erased.count_q <= 3'(ErasedDepth));
      assert (u_erase.u_erased.wr_ptr_q == u_erase.u_erased.rd_ptr_q + 2'(u_erase.u_erased.count_q));

      // Slots and results of the tracked superblock
      assert ($countones(holds) <= 1);
      assert ($countones(ok_queued) <= 1);
      if (ok_queued != '0) begin
        assert (staged_q[watch_sb_q]);
      end
      if (staged_q[watch_sb_q]) begin
        assert (locked_q);
      end
      if (u_erase.er_active_q) begin
        assert (u_erase.state_q[u_erase.er_slot_q] == StErase);
        assert (u_erase.issued_q[u_erase.er_slot_q] <= {1'b0, u_erase.er_die_q});
      end
      for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
        assert (u_erase.state_q[slot] <= StDrain);
        assert (u_erase.issued_q[slot] <= (DieIdxW + 1)'(NumDies));
        if (u_erase.state_q[slot] != StFree && u_erase.state_q[slot] < StErase) begin
          assert (u_erase.issued_q[slot] == '0);
        end
        if (u_erase.state_q[slot] == StErase &&
            !(u_erase.er_active_q && u_erase.er_slot_q == EraseIdxW'(slot))) begin
          assert (u_erase.issued_q[slot] == '0);
        end
        if (u_erase.e1_valid_q && ((u_erase.state_q[slot] == StPass) ||
            ((u_erase.state_q[slot] == StWaitPass) && u_erase.e1_first_q))) begin
          assert (u_erase.e1_diff_q[slot] == u_erase.sb_q[slot] - e1_base_q);
        end
        if (u_erase.state_q[slot] == StFence) begin
          assert ((u_erase.stamp_q[slot] - oldest_q) <= span);
        end
        if (holds[slot]) begin
          assert (locked_q);
          assert (staged_q[watch_sb_q]);
          assert (ok_queued == '0);
          if (u_erase.state_q[slot] == StPass && u_erase.seen_q[slot] && u_erase.zero_q[slot]) begin
            assert (!has_data_q);
          end
          if (u_erase.state_q[slot] >= StFence) begin
            assert (!has_data_q);
          end
          if (!holds_late[slot]) begin
            assert (u_erase.issued_q[slot] == '0);
            assert (u_erase.completed_q[slot] == '0);
          end
          if (u_erase.state_q[slot] == StClean) begin
            assert (!watch_out_q);
          end
          if (u_erase.state_q[slot] == StFence && watch_out_q) begin
            assert ((watch_stamp_q - oldest_q) < (u_erase.stamp_q[slot] - oldest_q));
          end
          if (holds_late[slot]) begin
            assert (!watch_out_q);
            assert (int'(u_erase.completed_q[slot]) + int'(out_q[watch_sb_q]) + int'(cpl_pending)
                + int'(erase_pending) == int'(u_erase.issued_q[slot]));
          end
        end
      end
      // Clean passes
      if (cleaning_q) begin
        assert (pass_run_q);
      end
      assert (u_erase.pass_run_q == pass_run_q);
      for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
        if (u_erase.pass_ask_q[slot] || u_erase.pass_wait_q[slot]) begin
          assert (u_erase.state_q[slot] == StFence || u_erase.state_q[slot] == StClean);
        end
        assert (!(u_erase.pass_ask_q[slot] && u_erase.pass_wait_q[slot]));
        if (u_erase.pass_wait_q[slot]) begin
          assert (pass_run_q);
        end
        if (holds[slot] && u_erase.pass_wait_q[slot] && dirty_q) begin
          assert (cleaning_q);
        end
        if (holds[slot] && u_erase.state_q[slot] >= StFence && !u_erase.pass_ask_q[slot] &&
            !u_erase.pass_wait_q[slot]) begin
          assert (!dirty_q);
        end
        if (u_erase.state_q[slot] >= StErase) begin
          assert (!u_erase.pass_ask_q[slot] && !u_erase.pass_wait_q[slot]);
        end
      end

      if (holds_late == '0) begin
        assert (out_q[watch_sb_q] == '0);
        assert (!cpl_pending);
        assert (!erase_pending);
      end
    end
  end

endmodule
