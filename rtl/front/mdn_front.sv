// Host command front end

`include "mdn_assert.svh"

module mdn_front
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Host writes wait for credits or a superblock while GC has no victim that gains space
    input logic no_space_i,

    // Host command port
    input  logic      host_cmd_valid_i,
    output logic      host_cmd_ready_o,
    input  host_cmd_t host_cmd_i,

    // Host completion port
    output logic      host_cpl_valid_o,
    input  logic      host_cpl_ready_i,
    output host_cpl_t host_cpl_o,

    // Lookups and trims to the map cache
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,

    // Write units and flush markers to the allocator
    output logic     wr_unit_valid_o,
    input  logic     wr_unit_ready_i,
    output wr_unit_t wr_unit_o,
    output logic     pad_req_o,

    // Window entries whose map update the map cache has accepted
    input logic               win_retire_valid_i,
    input logic [WinIdxW-1:0] win_retire_idx_i,

    // Write units on NAND and finished flushes
    input  logic     wr_done_valid_i,
    output logic     wr_done_ready_o,
    input  wr_done_t wr_done_i,

    // Host reads to the scheduler
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_cpl_valid_i,
    output logic    rd_cpl_ready_o,
    input  rd_cpl_t rd_cpl_i,

    // Host reads finished by reconstruction
    input  logic    recon_cpl_valid_i,
    output logic    recon_cpl_ready_o,
    input  rd_cpl_t recon_cpl_i,

    // Read sequence stamps for the erase and handle fences
    output logic [StampW-1:0] stamp_next_o,
    output logic [StampW-1:0] stamp_oldest_o,
    output logic [StampW-1:0] stamp_lookup_o,

    // Status and error log
    output logic       idle_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);


  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  logic cmd_valid;
  logic cmd_pop;
  host_cmd_t cmd_head;
  logic [SlotCountW-1:0] slot_free_count;
  logic slot_alloc;
  logic [CountW-1:0] slot_count;
  logic table_busy;
  logic table_hold;
  logic table_we;
  logic [TagW-1:0] table_tag;
  logic [TagWordW-1:0] table_wdata;
  logic intake_log;
  logic err_cpl_ready;
  err_cpl_t err_cpl;
  err_code_e intake_code;
  logic [31:0] intake_info;
  logic tag_free;
  logic [TagW-1:0] tag_free_tag;
  logic stamp_free;
  logic [StampIdxW-1:0] stamp_free_idx;
  logic [StampW-1:0] fence_stamp;
  logic read_accept;
  logic read_path_push;
  logic write_overlap;
  logic intake_empty;
  logic write_cmd_push;
  logic write_cmd_ready;
  host_cmd_t write_cmd;
  logic [LbaW-1:0] write_cmd_end;
  logic [WrCmdCountW-1:0] write_cmd_count;
  logic [WrCmdCountW-1:0] queued_writes;

  mdn_front_intake u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (cfg_i.enable && !cfg_i.quiesce),
      .capacity_i       (cfg_i.capacity),
      .no_space_i       (no_space_i),
      .host_cmd_valid_i (host_cmd_valid_i),
      .host_cmd_ready_o (host_cmd_ready_o),
      .host_cmd_i       (host_cmd_i),
      .cmd_valid_o      (cmd_valid),
      .cmd_pop_i        (cmd_pop),
      .cmd_o            (cmd_head),
      .write_cmd_push_o (write_cmd_push),
      .write_cmd_ready_i(write_cmd_ready),
      .write_cmd_o      (write_cmd),
      .write_cmd_end_o  (write_cmd_end),
      .write_cmd_count_i(write_cmd_count),
      .queued_writes_i  (queued_writes),
      .write_overlap_i  (write_overlap),
      .slot_free_count_i(slot_free_count),
      .slot_alloc_o     (slot_alloc),
      .slot_count_o     (slot_count),
      .table_busy_i     (table_busy),
      .table_hold_o     (table_hold),
      .table_we_o       (table_we),
      .table_tag_o      (table_tag),
      .table_wdata_o    (table_wdata),
      .err_push_o       (intake_log),
      .err_ready_i      (err_cpl_ready),
      .err_cpl_o        (err_cpl),
      .err_code_o       (intake_code),
      .err_info_o       (intake_info),
      .tag_free_i       (tag_free),
      .tag_free_tag_i   (tag_free_tag),
      .stamp_free_i     (stamp_free),
      .stamp_free_idx_i (stamp_free_idx),
      .stamp_next_o     (stamp_next_o),
      .stamp_oldest_o   (stamp_oldest_o),
      .fence_stamp_o    (fence_stamp),
      .read_accept_o    (read_accept),
      .read_path_o      (read_path_push),
      .empty_o          (intake_empty)
  );

  // ---------------------------------------------------------------------------
  // Read and trim splitter, write queue
  // ---------------------------------------------------------------------------

  logic split_active;
  logic split_fire;
  logic read_fire;
  logic read_ready;
  logic read_search;
  logic split_needs_win;
  logic read_done;
  logic split_last;
  logic split_load;
  split_unit_t split_unit;
  split_unit_t read_unit;
  logic win_free_valid;
  logic [WinIdxW-1:0] win_free_idx;
  logic s_valid_q;
  split_unit_t s_q;
  logic s_load;
  logic s_move;

  logic write_queue_unit_valid;
  split_unit_t write_queue_unit;
  logic write_queue_needs_win;
  logic write_queue_needs_wr;
  logic write_queue_ready;
  logic write_queue_fire;
  logic write_queue_hit;
  logic write_queue_hit_trim;
  logic [HandleW-1:0] write_queue_hit_base;
  logic write_queue_empty;
  logic wr_credit;
  logic write_turn_q;
  logic pick_write;

  assign read_done = read_fire && split_last;
  assign split_load = cmd_valid && (!split_active || read_done);
  assign cmd_pop = split_load;

  // Step through the units of the head read or trim
  mdn_front_splitter u_read_splitter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (split_load),
      .load_kind_i  (unit_kind_e'(cmd_head.op[1:0])),
      .load_tag_i   (cmd_head.tag),
      .load_lba_i   (cmd_head.lba),
      .load_handle_i(cmd_head.handle),
      .load_count_i (cmd_head.count),
      .active_o     (split_active),
      .last_o       (split_last),
      .unit_o       (read_unit),
      .fire_i       (read_fire)
  );

  mdn_front_write_queue u_write_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (write_cmd_push),
      .push_ready_o (write_cmd_ready),
      .push_cmd_i   (write_cmd),
      .push_end_i   (write_cmd_end),
      .count_o      (write_cmd_count),
      .write_count_o(queued_writes),
      .overlap_o    (write_overlap),
      .read_push_i  (read_path_push),
      .read_done_i  (read_done),
      .unit_valid_o (write_queue_unit_valid),
      .unit_o       (write_queue_unit),
      .unit_fire_i  (write_queue_fire),
      .search_load_i(split_fire),
      .search_read_i(read_search),
      .search_lba_i (read_unit.lba),
      .pick_load_i  (s_move),
      .hit_o        (write_queue_hit),
      .hit_trim_o   (write_queue_hit_trim),
      .hit_base_o   (write_queue_hit_base),
      .empty_o      (write_queue_empty)
  );

  // A write unit or flush marker leaves the queue only when the allocator queue has room for it
  // and for those in stages S and C, so that stage C never waits on the allocator.
  assign write_queue_needs_win = (write_queue_unit.kind == UK_WRITE) || (write_queue_unit.kind == UK_TRIM);
  assign write_queue_needs_wr = (write_queue_unit.kind == UK_WRITE) || (write_queue_unit.kind == UK_FLUSH);
  assign write_queue_ready = write_queue_unit_valid && (!write_queue_needs_win || win_free_valid) &&
      (!write_queue_needs_wr || wr_credit);

  // A trim unit takes a window entry, as a write unit does
  assign read_ready = split_active && ((read_unit.kind != UK_TRIM) || win_free_valid);

  // Alternate between the read splitter and the write queue when both have a unit
  assign pick_write = write_queue_ready && (!read_ready || write_turn_q);
  assign split_fire = s_load && (read_ready || write_queue_ready);
  assign write_queue_fire = split_fire && pick_write;
  assign read_fire = split_fire && !pick_write;
  assign read_search = read_fire && (read_unit.kind == UK_READ);
  assign split_needs_win = (split_unit.kind == UK_WRITE) || (split_unit.kind == UK_TRIM);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
    end else if (split_fire) begin
      write_turn_q <= !pick_write;
    end
  end

  always_comb begin
    split_unit = pick_write ? write_queue_unit : read_unit;
    split_unit.win = win_free_idx;
  end

  // ---------------------------------------------------------------------------
  // Window search: compare at the split, pick stage S, route stage C
  // ---------------------------------------------------------------------------

  logic c_valid_q;
  split_unit_t c_q;
  logic c_fire;
  logic c_is_wt;
  logic win_hit;
  logic win_hit_trim;
  logic [HandleW-1:0] win_hit_handle;
  logic win_blocked;
  logic win_wait;
  logic park_valid;
  logic [WinIdxW-1:0] park_idx;
  logic [LbaW-1:0] park_lba;
  logic [TagW-1:0] park_tag;
  logic park_take;
  logic win_empty;
  logic trim_accept;
  logic [WinIdxW-1:0] trim_accept_idx;
  logic [WinIdxW-1:0] wait_idx;
  logic wr_queue_valid;

  assign s_load = !s_valid_q || s_move;
  assign s_move = s_valid_q && (!c_valid_q || c_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_q <= '0;
      c_valid_q <= 1'b0;
      c_q <= '0;
    end else begin
      if (split_fire) begin
        s_valid_q <= 1'b1;
        s_q <= split_unit;
      end else if (s_move) begin
        s_valid_q <= 1'b0;
      end
      if (s_move) begin
        c_valid_q <= 1'b1;
        c_q <= s_q;
      end else if (c_fire) begin
        c_valid_q <= 1'b0;
      end
    end
  end

  assign c_is_wt = (c_q.kind == UK_WRITE) || (c_q.kind == UK_TRIM);

  mdn_front_window u_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .free_valid_o      (win_free_valid),
      .free_idx_o        (win_free_idx),
      .alloc_i           (split_fire && split_needs_win),
      .alloc_trim_i      (split_unit.kind == UK_TRIM),
      .alloc_lba_i       (split_unit.lba),
      .alloc_handle_i    (split_unit.handle),
      .alloc_tag_i       (split_unit.tag),
      .search_load_i     (split_fire),
      .search_lba_i      (split_unit.lba),
      .pick_load_i       (s_move),
      .hit_o             (win_hit),
      .hit_trim_o        (win_hit_trim),
      .hit_handle_o      (win_hit_handle),
      .commit_i          (c_fire && c_is_wt),
      .commit_trim_i     (c_q.kind == UK_TRIM),
      .commit_idx_i      (c_q.win),
      .commit_blocked_o  (win_blocked),
      .retire_write_i    (win_retire_valid_i),
      .retire_write_idx_i(win_retire_idx_i),
      .retire_trim_i     (trim_accept),
      .retire_trim_idx_i (trim_accept_idx),
      .wait_idx_i        (wait_idx),
      .wait_o            (win_wait),
      .park_valid_o      (park_valid),
      .park_idx_o        (park_idx),
      .park_lba_o        (park_lba),
      .park_tag_o        (park_tag),
      .park_take_i       (park_take),
      .pad_req_o         (pad_req_o),
      .empty_o           (win_empty)
  );

  // ---------------------------------------------------------------------------
  // Routing of searched units
  // ---------------------------------------------------------------------------

  logic lookup_free;
  logic lookup_alloc;
  logic [TagW-1:0] trim_tag;
  logic trim_cpl_ready;
  logic map_queue_valid;
  logic hit_queue_valid;
  logic hit_queue_pop;
  rd_event_t hit_queue_head;

  mdn_front_route u_route (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .s_valid_i             (s_valid_q),
      .s_kind_i              (s_q.kind),
      .c_valid_i             (c_valid_q),
      .c_i                   (c_q),
      .c_fire_o              (c_fire),
      .win_hit_i             (win_hit),
      .win_hit_trim_i        (win_hit_trim),
      .win_hit_handle_i      (win_hit_handle),
      .win_blocked_i         (win_blocked),
      .write_queue_hit_i     (write_queue_hit),
      .write_queue_hit_trim_i(write_queue_hit_trim),
      .write_queue_hit_base_i(write_queue_hit_base),
      .park_valid_i          (park_valid),
      .park_idx_i            (park_idx),
      .park_lba_i            (park_lba),
      .park_tag_i            (park_tag),
      .park_take_o           (park_take),
      .read_accept_i         (read_accept),
      .stamp_next_i          (stamp_next_o),
      .stamp_lookup_o        (stamp_lookup_o),
      .hit_queue_valid_o     (hit_queue_valid),
      .hit_queue_pop_i       (hit_queue_pop),
      .hit_queue_head_o      (hit_queue_head),
      .lookup_free_i         (lookup_free),
      .lookup_alloc_o        (lookup_alloc),
      .map_req_valid_o       (map_req_valid_o),
      .map_req_ready_i       (map_req_ready_i),
      .map_req_o             (map_req_o),
      .trim_cpl_ready_i      (trim_cpl_ready),
      .trim_accept_o         (trim_accept),
      .trim_accept_idx_o     (trim_accept_idx),
      .trim_tag_o            (trim_tag),
      .map_queue_valid_o     (map_queue_valid),
      .wr_unit_valid_o       (wr_unit_valid_o),
      .wr_unit_ready_i       (wr_unit_ready_i),
      .wr_unit_o             (wr_unit_o),
      .win_wait_i            (win_wait),
      .wait_idx_o            (wait_idx),
      .wr_queue_valid_o      (wr_queue_valid),
      .wr_credit_o           (wr_credit)
  );

  // ---------------------------------------------------------------------------
  // Map cache requests and answers
  // ---------------------------------------------------------------------------

  logic trim_cpl_push;
  logic lookup_cpl_valid;
  logic lookup_cpl_ready;
  rd_event_t lookup_cpl;
  logic lookup_log;
  logic [30:0] lookup_info;
  logic lookups_empty;

  // Every lookup holds an entry until its answer is used, so answers are always taken
  assign map_rsp_ready_o = active_q;

  mdn_front_lookups u_lookups (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_valid_o  (lookup_free),
      .alloc_i       (lookup_alloc),
      .alloc_tag_i   (c_q.tag),
      .alloc_unit_i  (c_q.unit),
      .alloc_handle_i(c_q.handle),
      .rsp_valid_i   (map_rsp_valid_i && map_rsp_ready_o),
      .rsp_i         (map_rsp_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .cpl_valid_o   (lookup_cpl_valid),
      .cpl_ready_i   (lookup_cpl_ready),
      .cpl_o         (lookup_cpl),
      .log_busy_i    (intake_log),
      .log_o         (lookup_log),
      .log_info_o    (lookup_info),
      .empty_o       (lookups_empty)
  );

  // ---------------------------------------------------------------------------
  // Read unit completions and unit counters
  // ---------------------------------------------------------------------------

  logic rd_valid;
  logic rd_pop;
  rd_cpl_entry_t rd_head;
  logic tagpipe_empty;
  logic [NumSlotPorts-1:0] slot_done;
  logic [NumSlotPorts-1:0][TagW-1:0] slot_tag;
  logic [NumSlotPorts-1:0] slot_uncorr;
  logic [NumSlotPorts-1:0] slot_found;
  logic [NumSlotPorts-1:0] slot_last;
  logic [NumSlotPorts-1:0] slot_prev_uncorr;
  logic slots_empty;
  logic slot_unused_uncorr;
  logic wr_event_valid;
  logic wr_event_ready;
  wr_event_t wr_event;
  logic fence_push;
  logic fence_flush;
  logic [TagW-1:0] fence_tag;


  mdn_front_tagpipe u_tagpipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .table_hold_i     (table_hold),
      .table_we_i       (table_we),
      .table_tag_i      (table_tag),
      .table_wdata_i    (table_wdata),
      .table_busy_o     (table_busy),
      .hit_valid_i      (hit_queue_valid),
      .hit_ready_o      (hit_queue_pop),
      .hit_i            (hit_queue_head),
      .lookup_valid_i   (lookup_cpl_valid),
      .lookup_ready_o   (lookup_cpl_ready),
      .lookup_i         (lookup_cpl),
      .rd_cpl_valid_i   (rd_cpl_valid_i),
      .rd_cpl_ready_o   (rd_cpl_ready_o),
      .rd_cpl_i         (rd_cpl_i),
      .recon_cpl_valid_i(recon_cpl_valid_i),
      .recon_cpl_ready_o(recon_cpl_ready_o),
      .recon_cpl_i      (recon_cpl_i),
      .wr_valid_i       (wr_event_valid),
      .wr_ready_o       (wr_event_ready),
      .wr_i             (wr_event),
      .fence_push_o     (fence_push),
      .fence_flush_o    (fence_flush),
      .fence_tag_o      (fence_tag),
      .cpl_valid_o      (rd_valid),
      .cpl_pop_i        (rd_pop),
      .cpl_o            (rd_head),
      .slot_done_o      (slot_done[SlotPortRead]),
      .slot_tag_o       (slot_tag[SlotPortRead]),
      .slot_uncorr_o    (slot_uncorr[SlotPortRead]),
      .slot_found_i     (slot_found[SlotPortRead]),
      .slot_last_i      (slot_last[SlotPortRead]),
      .slot_uncorr_i    (slot_prev_uncorr[SlotPortRead]),
      .empty_o          (tagpipe_empty)
  );

  // Trim units count when the map cache takes their update
  assign slot_done[SlotPortTrim] = trim_accept;
  assign slot_tag[SlotPortTrim] = trim_tag;
  assign slot_uncorr[SlotPortTrim] = 1'b0;
  assign trim_cpl_push = trim_accept && (!slot_found[SlotPortTrim] || slot_last[SlotPortTrim]);
  assign slot_unused_uncorr = slot_prev_uncorr[SlotPortTrim];

  mdn_front_slots u_slots (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_count_o (slot_free_count),
      .alloc_i      (slot_alloc),
      .alloc_tag_i  (table_tag),
      .alloc_count_i(slot_count),
      .done_i       (slot_done),
      .done_tag_i   (slot_tag),
      .done_uncorr_i(slot_uncorr),
      .found_o      (slot_found),
      .last_o       (slot_last),
      .uncorr_o     (slot_prev_uncorr),
      .empty_o      (slots_empty)
  );

  // ---------------------------------------------------------------------------
  // Write completions
  // ---------------------------------------------------------------------------

  logic done_busy;

  mdn_front_done u_done (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .wr_done_valid_i(wr_done_valid_i),
      .wr_done_ready_o(wr_done_ready_o),
      .wr_done_i      (wr_done_i),
      .event_valid_o  (wr_event_valid),
      .event_ready_i  (wr_event_ready),
      .event_o        (wr_event),
      .busy_o         (done_busy)
  );

  // ---------------------------------------------------------------------------
  // Completion port
  // ---------------------------------------------------------------------------

  logic cpl_empty;

  mdn_front_cpl u_cpl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_valid_i      (rd_valid),
      .rd_pop_o        (rd_pop),
      .rd_i            (rd_head),
      .fence_push_i    (fence_push),
      .fence_flush_i   (fence_flush),
      .fence_tag_i     (fence_tag),
      .fence_stamp_i   (fence_stamp),
      .stamp_oldest_i  (stamp_oldest_o),
      .trim_push_i     (trim_cpl_push),
      .trim_ready_o    (trim_cpl_ready),
      .trim_tag_i      (trim_tag),
      .err_push_i      (intake_log),
      .err_ready_o     (err_cpl_ready),
      .err_i           (err_cpl),
      .host_cpl_valid_o(host_cpl_valid_o),
      .host_cpl_ready_i(host_cpl_ready_i),
      .host_cpl_o      (host_cpl_o),
      .tag_free_o      (tag_free),
      .tag_free_tag_o  (tag_free_tag),
      .stamp_free_o    (stamp_free),
      .stamp_free_idx_o(stamp_free_idx),
      .empty_o         (cpl_empty)
  );

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  logic err_valid_q;
  err_entry_t err_q;
  logic err_dropped_q;
  logic log_new;
  logic log_take;
  err_entry_t log_entry;

  // Intake and lookups never log in the same cycle
  always_comb begin
    log_entry = '0;
    log_entry.src = ERR_SRC_FRONT;
    if (intake_log) begin
      log_entry.code = intake_code;
      log_entry.info = {err_dropped_q, intake_info[30:0]};
    end else begin
      log_entry.code = ERR_AXI;
      log_entry.info = {err_dropped_q, lookup_info};
    end
  end

  assign log_new  = intake_log || lookup_log;
  assign log_take = !err_valid_q || err_ready_i;

  // Hold one entry, and flag the next one after a drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_dropped_q <= 1'b0;
    end else begin
      if (log_new && log_take) begin
        err_valid_q <= 1'b1;
        err_q <= log_entry;
        err_dropped_q <= 1'b0;
      end else begin
        if (err_ready_i) begin
          err_valid_q <= 1'b0;
        end
        if (log_new) begin
          err_dropped_q <= 1'b1;
        end
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------

  logic idle_q;
  logic idle_d;

  assign idle_d = intake_empty && !split_active && write_queue_empty && !s_valid_q && !c_valid_q && win_empty &&
      !map_queue_valid && lookups_empty && !wr_queue_valid && !hit_queue_valid && tagpipe_empty && cpl_empty &&
      !done_busy && slots_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign idle_o = idle_q;

  // Configuration fields that other units use
  logic cfg_unused;
  assign cfg_unused = ^{cfg_i.l2p_base, cfg_i.record_base, cfg_i.staging_base,
                        cfg_i.table_base, cfg_i.buffer_base, cfg_i.parity_handle_base,
                        cfg_i.pad_handle, cfg_i.summary_handle_base, cfg_i.gc_handle_base,
                        cfg_i.gc_handle_count, cfg_i.recon_handle_base, cfg_i.pad_idle,
                        cfg_i.read_burst, cfg_i.fail_threshold, cfg_i.gc_threshold,
                        cfg_i.wl_threshold, cfg_i.gc_start, cfg_i.wl_ratio, intake_info[31], slot_unused_uncorr,
                        cmd_head.op[2]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_HANDSHAKE(mdn_front_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT_KNOWN(mdn_front_map_rsp_valid_known, map_rsp_valid_i)
  `MDN_ASSERT_KNOWN(mdn_front_wr_done_valid_known, wr_done_valid_i)
  `MDN_ASSERT_KNOWN(mdn_front_retire_known, win_retire_valid_i)
  `MDN_ASSERT(mdn_front_log_one, !(intake_log && lookup_log))
  `MDN_ASSERT(mdn_front_read_ahead_write, read_fire |-> !write_queue_fire)
  `MDN_ASSERT(mdn_front_read_queue_op,
              cmd_valid |-> (cmd_head.op == HOST_READ) || (cmd_head.op == HOST_TRIM))
  `MDN_COVER(mdn_front_window_stall,
             write_queue_unit_valid && write_queue_needs_win && !win_free_valid)
  `MDN_COVER(mdn_front_read_past_write, read_fire && write_queue_unit_valid && !write_queue_ready)
  `MDN_COVER(mdn_front_log_drop, log_new && !log_take)

endmodule
