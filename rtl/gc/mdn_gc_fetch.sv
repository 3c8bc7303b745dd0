// Record and summary fetch

`include "mdn_assert.svh"

module mdn_gc_fetch
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Jobs and job slots of the relocation engine
    input  logic                       job_valid_i,
    output logic                       job_ready_o,
    input  gc_job_t                    job_i,
    input  logic                       job_room_i,
    input  logic         [JobIdxW-1:0] job_slot_i,
    output logic                       job_open_valid_o,
    output gc_job_open_t               job_open_o,

    // Host credits of a victim, and the data units of a destination superblock
    input  logic                   space_known_i,
    input  logic [ValidCountW-1:0] capacity_i,
    output logic                   credit_valid_o,
    output logic [ValidCountW-1:0] credit_o,

    // Summary page reads and their reconstruction
    output logic    rd_valid_o,
    input  logic    rd_ready_i,
    output rd_req_t rd_o,
    input  logic    rd_cpl_valid_i,
    output logic    rd_cpl_ready_o,
    input  rd_cpl_t rd_cpl_i,
    input  logic    recon_cpl_valid_i,
    output logic    recon_cpl_ready_o,
    input  rd_cpl_t recon_cpl_i,

    // Handle pool
    input  logic                  pop_valid_i,
    output logic                  pop_ready_o,
    input  logic [HandleIdxW-1:0] pop_i,
    output logic                  free_valid_o,
    input  logic                  free_ready_i,
    output logic [HandleIdxW-1:0] free_o,

    // Data pages to the lookups
    output logic     page_valid_o,
    input  logic     page_ready_i,
    output gc_page_t page_o,

    // Relocation engine drained, and map-cache clean passes before an L2P walk
    input  logic engine_drained_i,
    output logic drain_wait_o,
    output logic clean_pass_req_o,
    input  logic clean_pass_start_i,
    input  logic clean_pass_end_i,

    // DRAM record reads, held while the metadata unit has a record write in flight, and L2P
    // walk reads
    input  logic     rec_write_busy_i,
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output axi_req_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  axi_r_t   dram_r_i,

    // Buffer summary reads
    output logic     buf_ar_valid_o,
    input  logic     buf_ar_ready_i,
    output axi_req_t buf_ar_o,
    input  logic     buf_r_valid_i,
    output logic     buf_r_ready_o,
    input  axi_r_t   buf_r_i,

    output logic    err_valid_o,
    output gc_err_t err_o,
    input  logic    err_room_i,
    output logic    idle_o
);

  localparam int unsigned BeatBits = AxiDataW;
  localparam int unsigned RotLsb = SbRecordBytes * 8 - 2 * MaxDies - GroupPosW;
  localparam int unsigned SumRowLsb = RotLsb - PageW;
  localparam int unsigned DataPagesLsb = SumRowLsb - PageSeqW;
  localparam int unsigned FieldBeat = RotLsb / BeatBits;
  localparam int unsigned RetiredLsb = SbRecordBytes * 8 - 2 * MaxDies;
  localparam int unsigned MemberLsb = SbRecordBytes * 8 - MaxDies;
  localparam int unsigned BurstIdxW = $clog2(BurstBeats);
  localparam int unsigned LastGroupSize = NumDies - (NumGroups - 1) * GroupWidth;
  localparam int unsigned FullRowData = (NumGroups - 1) * (GroupWidth - 1) +
      ((LastGroupSize >= 2) ? LastGroupSize - 1 : 0);
  localparam logic [ValidCountW-1:0] FullUnits =
      ValidCountW'(FullRowData * SectorsPerPage * (PagesPerBlock - 1));

  typedef enum logic [3:0] {
    FJ_IDLE,
    FJ_RECORD,
    FJ_OPEN,
    FJ_SETUP,
    FJ_STREAM,
    FJ_DRAIN,
    FJ_CLEAN,
    FJ_MAP,
    FJ_END
  } fetch_state_e;

  typedef enum logic [2:0] {
    SS_FREE,
    SS_READING,
    SS_RECON,
    SS_READY,
    SS_RETURN
  } sum_state_e;

  typedef enum logic [1:0] {
    BS_FREE,
    BS_WAIT,
    BS_FULL
  } burst_state_e;

  // Job and record
  fetch_state_e state_q;
  gc_job_t job_q;
  logic [JobIdxW-1:0] slot_q;
  logic ar_sent_q;
  logic rec_ar_valid_q;
  logic [2:0] rec_beat_q;
  logic rec_err_q;
  logic [NumDies-1:0] member_q;
  logic [NumDies-1:0] retired_q;
  logic [GroupPosW-1:0] rotation_q;
  logic [PageW-1:0] sum_row_q;
  logic [PageSeqW-1:0] data_pages_q;
  logic [PageSeqW-1:0] sum_pages_q;
  logic credit_valid_q;
  logic [ValidCountW-1:0] credit_q;
  logic walk_started_q;
  logic filter_miss_q;
  logic [ValidCountW-1:0] open_units;
  logic [ValidCountW:0] open_credit;

  // Summary beats lost, and the L2P walk that stands in for them
  logic sum_lost_q;
  logic sum_lost_beat;
  logic clean_ask_q;
  logic clean_wait_q;
  logic map_start;
  logic map_busy;
  logic map_ar_valid;
  axi_req_t map_ar;
  logic map_err_last;
  logic map_page_valid;
  logic map_page_ready;
  gc_page_t map_page;
  logic dram_r_take;

  // Summary slots
  sum_state_e sum_state_q[NumSumSlots];
  logic [SectorsPerPage-1:0][HandleIdxW-1:0] sum_handle_q[NumSumSlots];
  logic [SectorsPerPage-1:0] sum_pend_q[NumSumSlots];
  logic [SectorsPerPage-1:0] sum_bad_q[NumSumSlots];
  logic [1:0] sum_count_q[NumSumSlots];
  logic [SumPageW-1:0] sum_issue_page_q;
  logic [1:0] pop_count_q;
  logic rd_valid_q;
  rd_req_t rd_q;

  // Bursts
  burst_state_e burst_state_q[BurstSlots];
  logic [PageSeqW-1:0] burst_beat_q[BurstSlots];
  logic [BurstIdxW-1:0] burst_fill_q[BurstSlots];
  logic burst_err_q[BurstSlots];
  logic burst_retry_q[BurstSlots];
  logic [PageSeqW-1:0] issue_beat_q;
  logic issue_next_q;
  logic stage_valid_q;
  logic stage_slot_q;
  logic [$clog2(BeatsPerHandle)-1:0] stage_beat_q;
  logic [HandleW-1:0] stage_handle_q;
  logic ar_valid_q;
  axi_req_t ar_q;
  logic [LbaW-1:0] lba_q[SectorsPerPage][BurstSlots*BurstBeats];

  // Consumer
  logic cons_slot_q;
  logic [BurstIdxW-1:0] cons_idx_q;
  logic [PageSeqW-1:0] cons_done_q;
  logic page_valid_q;
  gc_page_t page_q;

  // Walkers
  logic sum_walk_setup_ready;
  logic sum_walk_done;
  logic sum_walk_no_data;
  logic sum_walk_cmd_ready;
  logic sum_pos_valid;
  logic sum_pos_ready;
  gc_pos_t sum_pos;
  logic data_walk_setup_ready;
  logic data_walk_done;
  logic data_walk_no_data;
  logic data_walk_cmd_ready;
  logic data_pos_valid;
  logic data_pos_ready;
  gc_pos_t data_pos;
  logic walk_setup;
  logic walk_cmd;
  logic filter_member;

  logic rec_beat_take;
  logic rec_beat_error;
  logic rec_err_last;
  logic issue_slot;
  logic issue_pick;
  logic issue_retry_slot;
  logic issue_retry;
  logic [PageSeqW-1:0] issue_beat;
  logic [SumPageW-1:0] issue_page;
  logic issue_sum_slot;
  logic burst_take;
  logic r_take;
  logic r_slot;
  logic r_error;
  logic r_err_last;
  logic cons_ready;
  logic [PageSeqW-1:0] cons_beat;
  logic cons_in_range;
  logic cons_take;
  logic cons_sum_slot;
  logic [1:0] cons_sector;
  logic cons_page_end;
  logic cons_burst_end;
  logic [SectorsPerPage-1:0][LbaW-1:0] cons_lba;
  logic cons_keep;
  logic out_free;
  logic sum_slot_for_pos;
  logic sum_pop;
  logic cpl_take;
  logic recon_take;
  logic free_sel;
  logic free_any;
  logic axi_err_dram;
  logic axi_err_buf;
  logic unused_in;

  // ---------------------------------------------------------------------------
  // Job and record
  // ---------------------------------------------------------------------------

  assign job_ready_o = (state_q == FJ_IDLE);
  assign dram_ar_valid_o = rec_ar_valid_q || map_ar_valid;
  assign dram_ar_o = map_ar_valid ? map_ar : '{
          id: RecordId,
          addr: cfg_i.record_base + AxiAddrW'({job_q.job.sb, 7'd0}),
          len: AxiLenW'(RecordBeats - 1)
      };

  // Hold the last beat of a failed record or walk burst until the error log has room
  assign rec_beat_error = dram_r_i.resp[1];
  assign rec_err_last = (dram_r_valid_i && (dram_r_i.id == RecordId) && dram_r_i.last &&
                         (rec_err_q || rec_beat_error)) || map_err_last;
  assign dram_r_ready_o = !rec_err_last || err_room_i;
  assign dram_r_take = dram_r_valid_i && dram_r_ready_o;
  assign rec_beat_take = dram_r_take && (dram_r_i.id == RecordId) && (state_q == FJ_RECORD) &&
      ar_sent_q;
  assign axi_err_dram = dram_r_take && rec_err_last;

  // Look up the filtered die in the member mask
  always_comb begin
    filter_member = 1'b0;
    for (int die = 0; die < NumDies; die++) begin
      if (job_q.job.die_filter == DieW'(die)) begin
        filter_member = member_q[die];
      end
    end
  end

  assign walk_setup = (state_q == FJ_OPEN) && job_room_i;
  assign walk_cmd = (state_q == FJ_SETUP) && !walk_started_q && sum_walk_done && data_walk_done &&
      !data_walk_no_data && (data_pages_q != '0) && !filter_miss_q && !job_q.left_open;

  // A superblock left open frees a whole superblock less its valid units. Its record shows no
  // data pages, because no close wrote it, so its credits are counted from the size of the
  // destination, or from a superblock of every die before the first open.
  assign open_units = space_known_i ? capacity_i : FullUnits;
  assign open_credit = {1'b0, open_units} - {1'b0, job_q.valid_count};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FJ_IDLE;
      job_q <= '0;
      slot_q <= '0;
      ar_sent_q <= 1'b0;
      rec_ar_valid_q <= 1'b0;
      rec_beat_q <= '0;
      rec_err_q <= 1'b0;
      member_q <= '0;
      retired_q <= '0;
      rotation_q <= '0;
      sum_row_q <= '0;
      data_pages_q <= '0;
      sum_pages_q <= '0;
      credit_valid_q <= 1'b0;
      credit_q <= '0;
      walk_started_q <= 1'b0;
      filter_miss_q <= 1'b0;
    end else begin
      credit_valid_q <= 1'b0;
      unique case (state_q)
        FJ_IDLE: begin
          if (job_valid_i) begin
            state_q <= FJ_RECORD;
            job_q <= job_i;
            ar_sent_q <= 1'b0;
            rec_beat_q <= '0;
            rec_err_q <= 1'b0;
          end
        end

        FJ_RECORD: begin
          // Send the read only while no record write waits for its response. The DRAM does not
          // order a read behind a write of another ID, and a superblock claimed just after its
          // close would otherwise read the record as written at open.
          if (!ar_sent_q && !rec_ar_valid_q && !rec_write_busy_i) begin
            rec_ar_valid_q <= 1'b1;
          end
          if (rec_ar_valid_q && dram_ar_ready_i) begin
            rec_ar_valid_q <= 1'b0;
            ar_sent_q <= 1'b1;
          end
          if (rec_beat_take) begin
            rec_beat_q <= rec_beat_q + 1'b1;
            rec_err_q  <= rec_err_q || rec_beat_error;
            if (rec_beat_q == 3'(FieldBeat)) begin
              rotation_q <= dram_r_i.data[RotLsb%BeatBits+:GroupPosW];
              sum_row_q <= dram_r_i.data[SumRowLsb%BeatBits+:PageW];
              data_pages_q <= dram_r_i.data[DataPagesLsb%BeatBits+:PageSeqW];
            end
            for (int unsigned die = 0; die < NumDies; die++) begin
              if (rec_beat_q == 3'((RetiredLsb + die) / BeatBits)) begin
                retired_q[die] <= dram_r_i.data[(RetiredLsb+die)%BeatBits];
              end
              if (rec_beat_q == 3'((MemberLsb + die) / BeatBits)) begin
                member_q[die] <= dram_r_i.data[(MemberLsb+die)%BeatBits];
              end
            end
            if (dram_r_i.last) begin
              // Read the whole record again after an error response
              if (rec_err_q || rec_beat_error) begin
                ar_sent_q  <= 1'b0;
                rec_beat_q <= '0;
                rec_err_q  <= 1'b0;
              end else begin
                state_q <= FJ_OPEN;
              end
            end
          end
        end

        FJ_OPEN: begin
          sum_pages_q <= (data_pages_q + PageSeqW'(BeatsPerSummary - 1)) >> $clog2(BeatsPerSummary);
          // A job whose filtered die is not a member reads no summary page
          // A rebuild job whose claim was refused reads nothing either
          filter_miss_q <= job_q.refused || (job_q.job.die_filter_en && !filter_member);
          if (job_room_i) begin
            state_q <= FJ_SETUP;
            slot_q <= job_slot_i;
            walk_started_q <= 1'b0;
            credit_valid_q <= (job_q.job.kind == JOB_VICTIM);
            if (job_q.left_open) begin
              credit_q <= open_credit[ValidCountW] ? '0 : open_credit[ValidCountW-1:0];
            end else begin
              credit_q <= ValidCountW'({data_pages_q, 2'b00}) - job_q.valid_count;
            end
          end
        end

        // A superblock left open has no summary row to read, so its LBAs come from the L2P walk
        FJ_SETUP: begin
          if (walk_cmd) begin
            walk_started_q <= 1'b1;
            state_q <= FJ_STREAM;
          end else if (sum_walk_done && data_walk_done && job_q.left_open && !filter_miss_q) begin
            state_q <= FJ_DRAIN;
          end else if (sum_walk_done && data_walk_done &&
                       (data_walk_no_data || (data_pages_q == '0) || filter_miss_q)) begin
            state_q <= FJ_END;
          end
        end

        FJ_STREAM: begin
          if (cons_take && (cons_done_q + 1'b1 == data_pages_q)) begin
            state_q <= (sum_lost_q || sum_lost_beat) ? FJ_DRAIN : FJ_END;
          end
        end

        // Let the units already handed over commit, so that no lookup of the walk meets a
        // conditional update still on its way
        FJ_DRAIN: begin
          if (engine_drained_i && !page_valid_q) begin
            state_q <= FJ_CLEAN;
          end
        end

        // Write back the map cache, so that DRAM holds every entry that names the superblock
        FJ_CLEAN: begin
          if (!clean_ask_q && !clean_wait_q) begin
            state_q <= FJ_MAP;
          end
        end

        FJ_MAP: begin
          if (!map_start && !map_busy) begin
            state_q <= FJ_END;
          end
        end

        FJ_END: begin
          if (out_free) begin
            state_q <= FJ_IDLE;
          end
        end

        default: state_q <= FJ_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // L2P walk for lost summary beats
  // ---------------------------------------------------------------------------

  // A summary beat that can neither be read nor rebuilt leaves its data page unnamed. The
  // superblock's LBAs are then found by walking the L2P table after a clean pass.
  assign sum_lost_beat = cons_take && sum_bad_q[cons_sum_slot][cons_sector];
  assign map_start = (state_q == FJ_CLEAN) && !clean_ask_q && !clean_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_lost_q   <= 1'b0;
      clean_ask_q  <= 1'b0;
      clean_wait_q <= 1'b0;
    end else begin
      if (state_q == FJ_OPEN) begin
        sum_lost_q <= 1'b0;
      end else if (sum_lost_beat) begin
        sum_lost_q <= 1'b1;
      end

      // Only a pass that starts after the ask counts
      if ((state_q == FJ_DRAIN) && engine_drained_i && !page_valid_q) begin
        clean_ask_q <= 1'b1;
      end
      if (clean_ask_q && clean_pass_start_i) begin
        clean_ask_q  <= 1'b0;
        clean_wait_q <= 1'b1;
      end
      if (clean_wait_q && clean_pass_end_i) begin
        clean_wait_q <= 1'b0;
      end
    end
  end

  assign clean_pass_req_o = clean_ask_q;
  assign drain_wait_o = (state_q == FJ_DRAIN);

  mdn_gc_l2p_walk u_l2p_walk (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .start_i     (map_start),
      .job_i       (job_q.job),
      .slot_i      (slot_q),
      .busy_o      (map_busy),
      .ar_valid_o  (map_ar_valid),
      .ar_ready_i  (dram_ar_ready_i),
      .ar_o        (map_ar),
      .r_valid_i   (dram_r_valid_i),
      .r_take_i    (dram_r_take),
      .r_i         (dram_r_i),
      .r_err_last_o(map_err_last),
      .page_valid_o(map_page_valid),
      .page_ready_i(map_page_ready),
      .page_o      (map_page)
  );

  assign map_page_ready = (state_q == FJ_MAP) && out_free;

  assign job_open_valid_o = walk_setup;
  assign job_open_o = '{
          kind: job_q.job.kind,
          sb: job_q.job.sb,
          erase_mask: member_q & ~retired_q
      };
  assign credit_valid_o = credit_valid_q;
  assign credit_o = credit_q;

  mdn_gc_walk u_sum_walk (
      .clk_i,
      .rst_ni,
      .setup_valid_i(walk_setup),
      .setup_ready_o(sum_walk_setup_ready),
      .member_i     (member_q),
      .rotation_i   (rotation_q),
      .setup_done_o (sum_walk_done),
      .no_data_o    (sum_walk_no_data),
      .cmd_valid_i  (walk_cmd),
      .cmd_ready_o  (sum_walk_cmd_ready),
      .cmd_row_i    (sum_row_q),
      .cmd_count_i  (sum_pages_q),
      .pos_valid_o  (sum_pos_valid),
      .pos_ready_i  (sum_pos_ready),
      .pos_o        (sum_pos)
  );

  mdn_gc_walk u_data_walk (
      .clk_i,
      .rst_ni,
      .setup_valid_i(walk_setup),
      .setup_ready_o(data_walk_setup_ready),
      .member_i     (member_q),
      .rotation_i   (rotation_q),
      .setup_done_o (data_walk_done),
      .no_data_o    (data_walk_no_data),
      .cmd_valid_i  (walk_cmd),
      .cmd_ready_o  (data_walk_cmd_ready),
      .cmd_row_i    ('0),
      .cmd_count_i  (data_pages_q),
      .pos_valid_o  (data_pos_valid),
      .pos_ready_i  (data_pos_ready),
      .pos_o        (data_pos)
  );

  // ---------------------------------------------------------------------------
  // Summary page reads
  // ---------------------------------------------------------------------------

  // Summary page j uses slot j mod 2
  assign sum_slot_for_pos = sum_issue_page_q[0];
  assign pop_ready_o = sum_pos_valid && (sum_state_q[sum_slot_for_pos] == SS_FREE) && !rd_valid_q;
  assign sum_pop = pop_valid_i && pop_ready_o;
  assign sum_pos_ready = sum_pop && (pop_count_q == 2'd3);

  assign rd_valid_o = rd_valid_q;
  assign rd_o = rd_q;
  assign cpl_take = rd_cpl_valid_i && rd_cpl_ready_o;
  assign recon_take = recon_cpl_valid_i && recon_cpl_ready_o;
  assign rd_cpl_ready_o = 1'b1;
  assign recon_cpl_ready_o = !cpl_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_issue_page_q <= '0;
      pop_count_q <= '0;
      rd_valid_q <= 1'b0;
      rd_q <= '0;
      for (int unsigned slot = 0; slot < NumSumSlots; slot++) begin
        sum_state_q[slot]  <= SS_FREE;
        sum_handle_q[slot] <= '0;
        sum_pend_q[slot]   <= '0;
        sum_bad_q[slot]    <= '0;
        sum_count_q[slot]  <= '0;
      end
    end else begin
      if (state_q == FJ_OPEN) begin
        sum_issue_page_q <= '0;
      end

      // Take four handles, then send the read
      if (sum_pop) begin
        pop_count_q <= pop_count_q + 1'b1;
        sum_handle_q[sum_slot_for_pos][pop_count_q] <= pop_i;
        rd_q.handle[pop_count_q] <= cfg_i.gc_handle_base + HandleW'(pop_i);
        if (pop_count_q == 2'd3) begin
          rd_valid_q <= 1'b1;
          rd_q.src <= RSRC_GC;
          rd_q.ctx <= RdCtxW'({1'b1, {(RdCtxW - 2) {1'b0}}, sum_slot_for_pos});
          rd_q.addr <= '{die: DieW'(sum_pos.die), block: job_q.job.sb, page: sum_pos.row};
          rd_q.sector_mask <= '1;
          sum_state_q[sum_slot_for_pos] <= SS_READING;
          sum_bad_q[sum_slot_for_pos] <= '0;
          sum_issue_page_q <= sum_issue_page_q + 1'b1;
        end
      end
      if (rd_valid_q && rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end

      // Completions and reconstruction results
      if (cpl_take) begin
        if (rd_cpl_i.status == RD_UNCORR && (rd_cpl_i.uncorr_mask != '0)) begin
          sum_state_q[rd_cpl_i.ctx[0]] <= SS_RECON;
          sum_pend_q[rd_cpl_i.ctx[0]]  <= rd_cpl_i.uncorr_mask;
        end else begin
          sum_state_q[rd_cpl_i.ctx[0]] <= SS_READY;
        end
      end
      if (recon_take) begin
        sum_pend_q[recon_cpl_i.ctx[0]] <= sum_pend_q[recon_cpl_i.ctx[0]] & ~recon_cpl_i.uncorr_mask;
        if (recon_cpl_i.status != RD_OK) begin
          sum_bad_q[recon_cpl_i.ctx[0]] <= sum_bad_q[recon_cpl_i.ctx[0]] | recon_cpl_i.uncorr_mask;
        end
        if ((sum_pend_q[recon_cpl_i.ctx[0]] & ~recon_cpl_i.uncorr_mask) == '0) begin
          sum_state_q[recon_cpl_i.ctx[0]] <= SS_READY;
        end
      end

      // Return the handles of a streamed page, one a cycle
      if (cons_take && cons_page_end) begin
        sum_state_q[cons_sum_slot] <= SS_RETURN;
        sum_count_q[cons_sum_slot] <= '0;
      end
      if (free_any && free_ready_i) begin
        sum_count_q[free_sel] <= sum_count_q[free_sel] + 1'b1;
        if (sum_count_q[free_sel] == 2'd3) begin
          sum_state_q[free_sel] <= SS_FREE;
        end
      end
    end
  end

  assign free_any = (sum_state_q[0] == SS_RETURN) || (sum_state_q[1] == SS_RETURN);
  assign free_sel = (sum_state_q[0] == SS_RETURN) ? 1'b0 : 1'b1;
  assign free_valid_o = free_any;
  assign free_o = sum_handle_q[free_sel][sum_count_q[free_sel]];

  // ---------------------------------------------------------------------------
  // Buffer bursts
  // ---------------------------------------------------------------------------

  // A burst that failed goes again before any new one
  assign issue_retry = burst_retry_q[0] || burst_retry_q[1];
  assign issue_retry_slot = burst_retry_q[0] ? 1'b0 : 1'b1;
  assign issue_slot = issue_retry ? issue_retry_slot : issue_next_q;
  assign issue_beat = issue_retry ? burst_beat_q[issue_retry_slot] : issue_beat_q;
  assign issue_page = SumPageW'(issue_beat >> $clog2(BeatsPerSummary));
  assign issue_sum_slot = issue_page[0];
  assign issue_pick = !stage_valid_q && !ar_valid_q && (issue_retry ||
      ((state_q == FJ_STREAM) && (issue_beat_q < data_pages_q) &&
       (burst_state_q[issue_next_q] == BS_FREE) && (sum_state_q[issue_sum_slot] == SS_READY) &&
       (sum_issue_page_q > issue_page)));

  assign burst_take = ar_valid_q && buf_ar_ready_i;
  assign buf_ar_valid_o = ar_valid_q;
  assign buf_ar_o = ar_q;

  // Hold the last beat of a failed summary burst the same way, also while a failed record burst
  // takes the room in this cycle
  assign r_slot = buf_r_i.id[0];
  assign r_error = buf_r_i.resp[1];
  assign r_err_last = buf_r_valid_i && buf_r_i.last && (burst_err_q[r_slot] || r_error);
  assign buf_r_ready_o = !r_err_last || (err_room_i && !rec_err_last);
  assign r_take = buf_r_valid_i && buf_r_ready_o;
  assign axi_err_buf = r_take && r_err_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_beat_q <= '0;
      issue_next_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_slot_q <= 1'b0;
      stage_beat_q <= '0;
      stage_handle_q <= '0;
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      for (int unsigned slot = 0; slot < BurstSlots; slot++) begin
        burst_state_q[slot] <= BS_FREE;
        burst_beat_q[slot]  <= '0;
        burst_fill_q[slot]  <= '0;
        burst_err_q[slot]   <= 1'b0;
        burst_retry_q[slot] <= 1'b0;
      end
    end else begin
      if (state_q == FJ_OPEN) begin
        issue_beat_q <= '0;
        issue_next_q <= 1'b0;
      end

      // Pick the burst and add the handle base
      if (issue_pick) begin
        stage_valid_q <= 1'b1;
        stage_slot_q <= issue_slot;
        stage_beat_q <= issue_beat[$clog2(BeatsPerHandle)-1:0];
        stage_handle_q <= cfg_i.gc_handle_base +
            HandleW'(sum_handle_q[issue_sum_slot][issue_beat[BeatIdxW-1:$clog2(
            BeatsPerHandle
        )]]);
        burst_state_q[issue_slot] <= BS_WAIT;
        burst_beat_q[issue_slot] <= issue_beat;
        burst_fill_q[issue_slot] <= '0;
        burst_err_q[issue_slot] <= 1'b0;
        burst_retry_q[issue_slot] <= 1'b0;
        if (!issue_retry) begin
          issue_beat_q <= issue_beat_q + PageSeqW'(BurstBeats);
          issue_next_q <= !issue_next_q;
        end
      end

      // Form the buffer address
      if (stage_valid_q) begin
        stage_valid_q <= 1'b0;
        ar_valid_q <= 1'b1;
        ar_q <= '{
            id: AxiUidW'(stage_slot_q),
            addr: cfg_i.buffer_base + AxiAddrW'({stage_handle_q, stage_beat_q, 4'd0}),
            len: AxiLenW'(BurstBeats - 1)
        };
      end
      if (burst_take) begin
        ar_valid_q <= 1'b0;
      end

      // Collect beats; a burst with an error goes again
      if (r_take) begin
        burst_fill_q[r_slot] <= burst_fill_q[r_slot] + 1'b1;
        burst_err_q[r_slot]  <= burst_err_q[r_slot] || r_error;
        if (buf_r_i.last) begin
          if (burst_err_q[r_slot] || r_error) begin
            burst_retry_q[r_slot] <= 1'b1;
          end else begin
            burst_state_q[r_slot] <= BS_FULL;
          end
        end
      end
      if (cons_take && cons_burst_end) begin
        burst_state_q[cons_slot_q] <= BS_FREE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        lba_q[sector][{r_slot, burst_fill_q[r_slot]}] <= buf_r_i.data[sector*LbaW+:LbaW];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Consumer: pair beats with data positions
  // ---------------------------------------------------------------------------

  assign cons_beat = burst_beat_q[cons_slot_q] + PageSeqW'(cons_idx_q);
  assign cons_in_range = (cons_beat < data_pages_q);
  assign cons_ready = (state_q == FJ_STREAM) && (burst_state_q[cons_slot_q] == BS_FULL);
  assign cons_sum_slot = cons_beat[$clog2(BeatsPerSummary)];
  assign cons_sector = cons_beat[BeatIdxW-1:$clog2(BeatsPerHandle)];
  assign cons_page_end = (cons_beat[BeatIdxW-1:0] == '1) || (cons_beat + 1'b1 == data_pages_q);
  assign cons_burst_end = (cons_idx_q == '1) || (cons_beat + 1'b1 == data_pages_q);
  assign out_free = !page_valid_q || page_ready_i;
  assign cons_take = cons_ready && cons_in_range && data_pos_valid && out_free;
  assign data_pos_ready = cons_take;

  always_comb begin
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      cons_lba[sector] = sum_bad_q[cons_sum_slot][cons_sector] ? L2pUnmapped :
          lba_q[sector][{cons_slot_q, cons_idx_q}];
    end
  end

  assign cons_keep = (cons_lba != {SectorsPerPage{L2pUnmapped}}) &&
      (data_pos.row >= job_q.job.row_first) && (data_pos.row <= job_q.job.row_last) &&
      (!job_q.job.die_filter_en || (DieW'(data_pos.die) == job_q.job.die_filter));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_slot_q <= 1'b0;
      cons_idx_q <= '0;
      cons_done_q <= '0;
      page_valid_q <= 1'b0;
      page_q <= '0;
    end else begin
      if (state_q == FJ_OPEN) begin
        cons_slot_q <= 1'b0;
        cons_idx_q  <= '0;
        cons_done_q <= '0;
      end
      if (page_valid_q && page_ready_i) begin
        page_valid_q <= 1'b0;
      end
      if (cons_take) begin
        cons_done_q <= cons_done_q + 1'b1;
        if (cons_burst_end) begin
          cons_idx_q  <= '0;
          cons_slot_q <= !cons_slot_q;
        end else begin
          cons_idx_q <= cons_idx_q + 1'b1;
        end
        if (cons_keep) begin
          page_valid_q <= 1'b1;
          page_q <= '{
              marker: 1'b0,
              job: slot_q,
              die: data_pos.die,
              row: data_pos.row,
              lba: cons_lba
          };
        end
      end
      if (map_page_valid && map_page_ready) begin
        page_valid_q <= 1'b1;
        page_q <= map_page;
      end
      if ((state_q == FJ_END) && out_free) begin
        page_valid_q <= 1'b1;
        page_q <= '{marker: 1'b1, job: slot_q, die: '0, row: '0, lba: '0};
      end
    end
  end

  assign page_valid_o = page_valid_q;
  assign page_o = page_q;

  // ---------------------------------------------------------------------------
  // Errors and status
  // ---------------------------------------------------------------------------

  assign err_valid_o = axi_err_dram || axi_err_buf;
  assign err_o = '{
          code: ERR_AXI,
          info:
          axi_err_dram
          ?
          gc_axi_info(1'b0, dram_r_i.id, dram_r_i.resp)
          :
          gc_axi_info
          (
              1'b1, buf_r_i.id, buf_r_i.resp
          )
      };

  assign unused_in = ^{cfg_i, rd_cpl_i, recon_cpl_i, sum_walk_no_data, sum_pos.last, data_pos.last,
                       walk_started_q};

  assign idle_o = (state_q == FJ_IDLE) && !page_valid_q && (sum_state_q[0] == SS_FREE) &&
      (sum_state_q[1] == SS_FREE) && (burst_state_q[0] == BS_FREE) &&
      (burst_state_q[1] == BS_FREE) && !rd_valid_q;

  `MDN_ASSERT_INIT(mdn_gc_fetch_fields_in_beat,
                   (RotLsb / BeatBits == FieldBeat) && (DataPagesLsb / BeatBits == FieldBeat))
  `MDN_ASSERT_HANDSHAKE(mdn_gc_fetch_dram_ar, dram_ar_valid_o, dram_ar_ready_i, dram_ar_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_fetch_buf_ar, buf_ar_valid_o, buf_ar_ready_i, buf_ar_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_fetch_rd, rd_valid_o, rd_ready_i, rd_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_fetch_page, page_valid_o, page_ready_i, page_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_fetch_free, free_valid_o, free_ready_i, free_o)
  `MDN_ASSERT(mdn_gc_fetch_r_expected, buf_r_valid_i |-> burst_state_q[r_slot] == BS_WAIT)
  `MDN_ASSERT(mdn_gc_fetch_dram_r_expected,
              dram_r_valid_i && (dram_r_i.id == RecordId) |-> (state_q == FJ_RECORD) && ar_sent_q)
  `MDN_ASSERT(mdn_gc_fetch_rec_after_write,
              !rec_ar_valid_q && rec_write_busy_i |=> !rec_ar_valid_q)
  `MDN_ASSERT(mdn_gc_fetch_left_open_no_summary,
              (rd_valid_o || (state_q == FJ_STREAM)) |-> !job_q.left_open)
  `MDN_ASSERT(mdn_gc_fetch_rec_in_state, rec_ar_valid_q |-> (state_q == FJ_RECORD) && !ar_sent_q)
  `MDN_ASSERT(mdn_gc_fetch_map_in_state, map_ar_valid |-> (state_q == FJ_MAP) && !rec_ar_valid_q)
  `MDN_ASSERT(mdn_gc_fetch_map_page_in_state, map_page_valid |-> state_q == FJ_MAP)
  `MDN_ASSERT(mdn_gc_fetch_clean_ask_held, clean_ask_q && !clean_pass_start_i |=> clean_ask_q)
  `MDN_ASSERT(mdn_gc_fetch_cpl_expected,
              rd_cpl_valid_i |-> sum_state_q[rd_cpl_i.ctx[0]] == SS_READING)
  `MDN_ASSERT(mdn_gc_fetch_recon_expected,
              recon_cpl_valid_i |-> sum_state_q[recon_cpl_i.ctx[0]] == SS_RECON)
  `MDN_ASSERT(mdn_gc_fetch_walk_setup_ready,
              walk_setup |-> sum_walk_setup_ready && data_walk_setup_ready)
  `MDN_ASSERT(mdn_gc_fetch_walk_cmd_ready, walk_cmd |-> sum_walk_cmd_ready && data_walk_cmd_ready)

endmodule
