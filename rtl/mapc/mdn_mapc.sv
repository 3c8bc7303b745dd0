// L2P map cache

`include "mdn_assert.svh"

module mdn_mapc
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
#(
    parameter int unsigned Mshrs = NumMshrs
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Requests in acceptance order
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  map_req_t req_i,

    // Write-back entries for copies during a clean pass, with the arbiter
    output map_copy_t copy_o,
    input  map_ask_t  ask_i,

    // Responses, one per request
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output map_rsp_t rsp_o,

    // Valid-count changes of applied updates
    output logic       vc_valid_o,
    input  logic       vc_ready_i,
    output vc_change_t vc_o,

    // Clean command, and clean passes that erases wait for
    input  logic clean_i,
    output logic clean_busy_o,
    input  logic clean_pass_req_i,
    output logic clean_pass_start_o,
    output logic clean_pass_end_o,

    // DRAM port
    output logic     ar_valid_o,
    input  logic     ar_ready_i,
    output axi_req_t ar_o,
    input  logic     r_valid_i,
    output logic     r_ready_o,
    input  axi_r_t   r_i,
    output logic     aw_valid_o,
    input  logic     aw_ready_i,
    output axi_req_t aw_o,
    output logic     w_valid_o,
    input  logic     w_ready_i,
    output axi_w_t   w_o,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    input  axi_b_t   b_i,

    // Lookups of pages whose program has not reported ok
    output logic       pend_req_valid_o,
    input  logic       pend_req_ready_i,
    output page_addr_t pend_req_o,
    input  logic       pend_rsp_valid_i,
    input  logic       pend_rsp_pending_i,
    input  logic       pend_rsp_program_i,

    // Events and error log
    output logic       evt_lookup_o,
    output logic       evt_miss_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);

  localparam int unsigned TagWordW = $bits(tag_word_t);
  localparam int unsigned ArW = $bits(axi_req_t);
  localparam logic [SetIdxW-1:0] LastSet = SetIdxW'(NumSets - 1);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  logic init_q;
  logic [SetIdxW-1:0] init_set_q;

  // Stage registers
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s5_valid_q;
  op_t s1_q;
  op_t s2_q;
  op_t s3_q;
  op_t s4_q;
  op_t s5_q;
  replay_rec_t s1_rec_q;
  replay_rec_t s2_rec_q;
  replay_rec_t s3_rec_q;
  replay_rec_t s4_rec_q;
  replay_rec_t s5_rec_q;
  tag_word_t s2_tags_q;
  logic [Mshrs-1:0] s2_mshr_match_q;
  logic [NumWb-1:0] s2_wb_match_q;
  logic [AxiAddrW-1:0] s2_addr_q;
  act_e s3_act_q;
  act_e s4_act_q;
  act_e s5_act_q;
  logic [WayIdxW-1:0] s3_way_q;
  logic [WayIdxW-1:0] s4_way_q;
  logic [WayIdxW-1:0] s5_way_q;
  logic s3_tag_we_q;
  tag_word_t s3_tag_wdata_q;
  logic s3_data_re_q;
  logic s3_data_wr_q;
  logic s3_push_q;
  logic s4_push_q;
  logic [LineAddrW-1:0] s3_victim_q;
  logic [LineAddrW-1:0] s4_victim_q;
  logic [LineW-1:0] s5_line_q;
  logic s6_data_we_q;
  logic [DataAddrW-1:0] s6_data_addr_q;
  logic [LineW-1:0] s6_data_wdata_q;

  // Issue
  op_t issue_op;
  logic issue_valid;
  logic issue_req;
  logic issue_fill;
  logic issue_replay;
  logic [MshrIdxW-1:0] issue_mshr;
  logic issue_pop;
  logic [4:0] stage_valid;
  op_t [4:0] stage_ops;

  // Submodule views
  logic [Mshrs-1:0] mshr_match;
  logic mshr_alloc_valid;
  logic [LineAddrW-1:0] mshr_alloc_line;
  logic mshr_alloc_from_wb;
  logic [WbIdxW-1:0] mshr_alloc_wb_idx;
  logic [MshrIdxW-1:0] mshr_alloc_idx;
  logic [MshrIdxW-1:0] mshr_free_idx;
  logic mshr_avail;
  logic mshr_free_valid;
  logic [MshrIdxW:0] mshr_free_count;
  logic mshr_install_valid;
  logic wbfill_valid;
  logic [MshrIdxW-1:0] wbfill_mshr;
  logic [SetIdxW-1:0] wbfill_set;
  replay_key_t wbfill_key;
  logic [WbIdxW-1:0] wbfill_wb_idx;
  logic replay_valid;
  logic [MshrIdxW-1:0] replay_mshr;
  logic [SetIdxW-1:0] replay_set;
  replay_key_t replay_key;
  logic [LineAddrW-1:0] mshr_line[Mshrs];
  logic [WayIdxW-1:0] mshr_way[Mshrs];
  mshr_state_e mshr_state[Mshrs];

  logic rq_alloc_valid;
  logic [ReplayIdxW-1:0] rq_alloc_idx;
  logic [ReplayIdxW:0] rq_free_count;
  logic rq_append_valid;
  logic rq_start_valid;
  logic [MshrIdxW-1:0] rq_start_mshr;
  logic [ReplayIdxW-1:0] rq_start_idx;
  replay_rec_t rq_pop_rec;
  logic [ReplayCountW-1:0] rq_count[Mshrs];
  replay_key_t rq_head_key[Mshrs];

  logic [NumWb-1:0] wb_match;
  logic [NumWb-1:0] wb_hold;
  logic wb_push;
  logic [LineW-1:0] wb_rd_data;
  logic [WbCountW-1:0] wb_free_count;
  logic [NumWb-1:0] wb_done;
  logic wb_snap;
  logic wb_owed;
  logic wb_pin_set;
  logic [WbIdxW-1:0] wb_pin_idx;
  logic [NumWb-1:0] park_match;
  logic park_from_wb;
  logic [WbIdxW-1:0] park_wb_idx;
  logic wb_error;
  logic [LineAddrW-1:0] wb_error_line;
  logic wb_blocked;
  logic [NumWb-1:0] wb_waits;
  logic [WbCountW-1:0] wb_blocked_count;
  logic wb_late_busy;
  logic [NumWays-1:0] fill_guard;
  logic [NumWays-1:0] wbfill_guard;

  // Clean pass: visited flags and copies
  logic pass_walking;
  logic [NumWays-1:0] s2_visited;
  logic [NumWays-1:0] fill_visited;
  logic [NumWays-1:0] wbfill_visited;
  logic s2_copy;
  logic s2_visit;
  logic s2_late;
  logic replay_prior;
  logic copy_room;
  logic issue_redirect;
  logic s2_apply;
  logic s2_change_unvisited;
  logic s3_change_unvisited_q;
  logic s4_change_unvisited_q;
  logic s3_pushed_visited_q;
  logic s4_pushed_visited_q;

  // Ways that a fill can take without a write-back, one word per set beside the tags
  logic [NumWays-1:0] spare_q[NumSets];
  tag_word_t spare_word;

  logic fill_valid;
  fill_t fill_head;
  logic fill_pop;

  // Tag and data arrays
  logic tag_req;
  logic tag_we;
  logic [SetIdxW-1:0] tag_addr;
  tag_word_t tag_wdata;
  logic [TagWordW-1:0] tag_rdata;
  logic data_req;
  logic [DataAddrW-1:0] data_addr;
  logic [LineW-1:0] data_rdata;

  // Tag stage decisions
  logic s2_hit;
  logic [WayIdxW-1:0] s2_hit_way;
  logic [NumWays-1:0] s2_dirty_vec;
  logic [MshrIdxW-1:0] s2_mshr_idx;
  logic s2_wb_hit;
  logic [WbIdxW-1:0] s2_wb_idx;
  logic [WayIdxW-1:0] s2_victim;
  logic s2_more_dirty;
  act_e s2_act;
  logic [WayIdxW-1:0] s2_way;
  logic s2_merge;
  logic s2_need_mshr;
  logic s2_alloc;
  logic s2_park;
  op_t s3_d;

  // Parked miss
  logic park_valid_q;
  park_t park_q;
  logic park_alloc;

  // Output queues
  logic ar_push;
  axi_req_t ar_push_data;
  logic ar_push_ready;
  logic [ArW-1:0] ar_pop_data;
  logic [$clog2(ArDepth + 1)-1:0] ar_count;
  logic [$clog2(RspDepth + 1)-1:0] rsp_count;
  logic [$clog2(VcDepth + 1)-1:0] vc_count;

  // Data stage
  logic s5_applied;
  logic [LineW-1:0] s5_new_line;

  // Clean walk and errors
  logic clean_walk;
  logic [SetIdxW-1:0] clean_set;
  logic [WayIdxW-1:0] clean_way;
  logic clean_urgent;

  logic rd_error;
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.enable, cfg_i.quiesce, cfg_i.capacity, cfg_i.record_base,
                        cfg_i.staging_base, cfg_i.table_base, cfg_i.buffer_base,
                        cfg_i.parity_handle_base, cfg_i.pad_handle, cfg_i.summary_handle_base,
                        cfg_i.gc_handle_base, cfg_i.gc_handle_count, cfg_i.recon_handle_base,
                        cfg_i.pad_idle, cfg_i.read_burst, cfg_i.fail_threshold,
                        cfg_i.gc_threshold, cfg_i.wl_threshold, cfg_i.gc_start, cfg_i.wl_ratio};

  // The last stage needs only the request fields of its token
  logic unused_token;

  assign unused_token = ^{s5_q.kind, s5_q.mshr, s5_q.last, s5_q.error, s5_q.fill_wb, s5_q.wb_idx,
                          s5_q.wb_reuse, s5_q.wb_resv, s5_q.keep_dirty, s5_q.bounce, s5_q.peek,
                          s5_q.in_pass, s5_q.gen, s5_q.late, s5_q.allowed};

  // ---------------------------------------------------------------------------
  // Tag initialization after reset
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LastSet) begin
        init_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------

  // Pick one operation per cycle
  assign stage_valid = {s5_valid_q, s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};
  assign stage_ops   = {s5_q, s4_q, s3_q, s2_q, s1_q};

  mdn_mapc_issue #(
      .Mshrs(Mshrs)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_i           (init_q),
      .req_valid_i      (req_valid_i),
      .req_op_i         (req_i.op),
      .req_lba_i        (req_i.lba),
      .stage_valid_i    (stage_valid),
      .stage_i          (stage_ops),
      .s3_writer_i      (s3_tag_we_q || s3_data_wr_q),
      .park_valid_i     (park_valid_q),
      .park_line_i      (park_q.line),
      .fill_valid_i     (fill_valid),
      .fill_mshr_i      (fill_head.mshr),
      .fill_set_i       (fill_head.set),
      .fill_key_i       (fill_head.key),
      .fill_error_i     (fill_head.error),
      .wbfill_valid_i   (wbfill_valid),
      .wbfill_mshr_i    (wbfill_mshr),
      .wbfill_set_i     (wbfill_set),
      .wbfill_key_i     (wbfill_key),
      .wbfill_wb_idx_i  (wbfill_wb_idx),
      .replay_valid_i   (replay_valid),
      .replay_mshr_i    (replay_mshr),
      .replay_set_i     (replay_set),
      .replay_key_i     (replay_key),
      .clean_walk_i     (clean_walk),
      .clean_set_i      (clean_set),
      .clean_urgent_i   (clean_urgent),
      .wb_blocked_i     (wb_blocked),
      .wb_waits_i       (wb_waits),
      .fill_spare_i     (spare_q[fill_head.set]),
      .wbfill_spare_i   (spare_q[wbfill_set]),
      .walking_i        (pass_walking),
      .fill_visited_i   (fill_visited),
      .wbfill_visited_i (wbfill_visited),
      .fill_guard_i     (fill_guard),
      .wbfill_guard_i   (wbfill_guard),
      .late_busy_i      (wb_late_busy),
      .blocked_count_i  (wb_blocked_count),
      .replay_prior_i   (replay_prior),
      .req_resv_i       (ask_i.resv),
      .req_in_pass_i    (ask_i.in_pass),
      .req_gen_i        (ask_i.gen),
      .ask_take_i       (ask_i.take),
      .ask_waiting_i    (ask_i.waiting),
      .copy_offer_o     (copy_o.offer),
      .copy_room_o      (copy_room),
      .mshr_line_i      (mshr_line),
      .mshr_way_i       (mshr_way),
      .mshr_state_i     (mshr_state),
      .mshr_free_count_i(mshr_free_count),
      .rq_count_i       (rq_count),
      .rq_free_count_i  (rq_free_count),
      .wb_free_count_i  (wb_free_count),
      .wb_done_i        (wb_done),
      .rsp_count_i      (rsp_count),
      .vc_count_i       (vc_count),
      .ar_count_i       (ar_count),
      .issue_valid_o    (issue_valid),
      .issue_fill_o     (issue_fill),
      .issue_replay_o   (issue_replay),
      .issue_req_o      (issue_req),
      .issue_redirect_o (issue_redirect),
      .issue_mshr_o     (issue_mshr),
      .issue_op_o       (issue_op)
  );

  assign issue_pop   = issue_fill || issue_replay;
  assign req_ready_o = issue_req;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s3_act_q <= ACT_NONE;
      s4_act_q <= ACT_NONE;
      s5_act_q <= ACT_NONE;
      s3_tag_we_q <= 1'b0;
      s3_data_re_q <= 1'b0;
      s3_data_wr_q <= 1'b0;
      s3_push_q <= 1'b0;
      s4_push_q <= 1'b0;
      s6_data_we_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s1_q <= issue_op;
      s2_q <= s1_q;
      s3_q <= s3_d;
      s4_q <= s3_q;
      s5_q <= s4_q;
      s3_act_q <= s2_valid_q ? s2_act : ACT_NONE;
      s4_act_q <= s3_valid_q ? s3_act_q : ACT_NONE;
      s5_act_q <= s4_valid_q ? s4_act_q : ACT_NONE;
      s3_tag_we_q <= s2_valid_q && (s2_act == ACT_INSTALL || s2_act == ACT_CLEAN
                  || (s2_act == ACT_HIT && s2_q.op != MAP_LOOKUP && !s2_tags_q[s2_way].dirty));
      s3_data_re_q <= s2_valid_q && (s2_act == ACT_HIT || s2_act == ACT_CLEAN
                   || (s2_act == ACT_INSTALL && s2_dirty_vec[s2_way]));
      s3_data_wr_q <= s2_valid_q && (s2_act == ACT_INSTALL
                   || (s2_act == ACT_HIT && s2_q.op != MAP_LOOKUP));
      s3_push_q <= s2_valid_q && (s2_act == ACT_CLEAN || (s2_act == ACT_HIT && s2_copy)
                || (s2_act == ACT_INSTALL && s2_dirty_vec[s2_way]));
      s4_push_q <= s3_valid_q && s3_push_q;
      s6_data_we_q <= s5_valid_q && ((s5_act_q == ACT_HIT && s5_applied)
                   || s5_act_q == ACT_INSTALL);
    end
  end

  // Payload registers
  always_ff @(posedge clk_i) begin
    if (issue_req) begin
      s1_rec_q.src <= req_i.src;
      s1_rec_q.ctx <= req_i.ctx;
      s1_rec_q.new_entry <= req_i.new_entry;
      s1_rec_q.expect_entry <= req_i.expect_entry;
    end
    s2_rec_q <= (s1_q.kind == OPK_REQ) ? s1_rec_q : rq_pop_rec;
    s2_tags_q <= tag_word_t'(tag_rdata);
    s2_mshr_match_q <= mshr_match;
    s2_wb_match_q <= wb_match;
    s2_addr_q <= cfg_i.l2p_base + AxiAddrW'({s1_q.line, L2pLineShift'(0)});
    s3_rec_q <= s2_rec_q;
    s4_rec_q <= s3_rec_q;
    s5_rec_q <= s4_rec_q;
    s3_way_q <= s2_way;
    s4_way_q <= s3_way_q;
    s5_way_q <= s4_way_q;
    s3_tag_wdata_q <= s2_tags_q;
    if (s2_act == ACT_INSTALL) begin
      s3_tag_wdata_q[s2_way] <= '{
          valid: 1'b1,
          dirty: s2_q.op != MAP_LOOKUP,
          tag: tag_of(s2_q.line)
      };
    end else if (s2_act == ACT_CLEAN) begin
      s3_tag_wdata_q[s2_way].dirty <= 1'b0;
    end else begin
      s3_tag_wdata_q[s2_way].dirty <= 1'b1;
    end
    s3_victim_q <= {s2_tags_q[s2_way].tag, set_of(s2_q.line)};
    s4_victim_q <= s3_victim_q;
    s5_line_q <= (s4_act_q == ACT_INSTALL || s4_act_q == ACT_PEEK)
               ? (s4_q.fill_wb ? wb_rd_data : fill_head.data) : data_rdata;
    s6_data_addr_q <= {set_of(s5_q.line), s5_way_q};
    s6_data_wdata_q <= s5_new_line;
  end

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------

  mdn_mapc_tag #(
      .Mshrs(Mshrs)
  ) u_tag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (s2_valid_q),
      .kind_i      (s2_q.kind),
      .error_i     (s2_q.error),
      .keep_dirty_i(s2_q.keep_dirty),
      .peek_i      (s2_q.peek),
      .op_i        (s2_q.op),
      .in_pass_i   (s2_q.in_pass),
      .allowed_i   (s2_q.allowed),
      .line_i      (s2_q.line),
      .tags_i      (s2_tags_q),
      .mshr_match_i(s2_mshr_match_q),
      .wb_match_i  (s2_wb_match_q),
      .clean_way_i (clean_way),
      .walking_i   (pass_walking),
      .visited_i   (s2_visited),
      .mshr_state_i(mshr_state),
      .mshr_line_i (mshr_line),
      .mshr_way_i  (mshr_way),
      .act_o       (s2_act),
      .way_o       (s2_way),
      .hit_o       (s2_hit),
      .hit_way_o   (s2_hit_way),
      .dirty_vec_o (s2_dirty_vec),
      .victim_o    (s2_victim),
      .more_dirty_o(s2_more_dirty),
      .copy_o      (s2_copy),
      .visit_o     (s2_visit),
      .late_o      (s2_late),
      .merge_o     (s2_merge),
      .mshr_idx_o  (s2_mshr_idx),
      .need_mshr_o (s2_need_mshr),
      .wb_hit_o    (s2_wb_hit),
      .wb_idx_o    (s2_wb_idx)
  );

  // A new miss takes a free MSHR unless the parked one goes first. An entry that this
  // cycle's fill or replay releases is free from the next cycle, which keeps the issue
  // choice out of the allocation.
  assign mshr_avail = mshr_free_valid;
  assign mshr_alloc_idx = mshr_free_idx;
  assign park_alloc = park_valid_q && mshr_avail && !rd_error;
  assign s2_alloc = s2_need_mshr && !park_valid_q && mshr_avail;
  assign s2_park = s2_need_mshr && !s2_alloc;

  // Token for the data stages
  always_comb begin
    s3_d = s2_q;
    if (s2_merge || s2_need_mshr) begin
      s3_d.rsp = 1'b0;
      s3_d.vc  = 1'b0;
    end
    if (s2_act == ACT_INSTALL && !s2_dirty_vec[s2_victim]) begin
      s3_d.wb_resv = 1'b0;
    end
    if (s2_q.kind == OPK_CLEAN && s2_act == ACT_NONE) begin
      s3_d.wb_resv = 1'b0;
    end
    // A request or replay keeps its entry only for a copy
    if ((s2_q.kind == OPK_REQ || s2_q.kind == OPK_REPLAY) && !(s2_act == ACT_HIT && s2_copy)) begin
      s3_d.wb_resv = 1'b0;
    end
    // From here on a fill's flag tells whether its victim is pushed after its visit
    if (s2_q.kind == OPK_FILL) begin
      s3_d.late = s2_late;
    end
  end

  // Park a miss that found no MSHR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
      park_q <= '0;
    end else begin
      if (park_alloc) begin
        park_valid_q <= 1'b0;
      end
      if (s2_park) begin
        park_valid_q <= 1'b1;
        park_q.line  <= s2_q.line;
        park_q.slot  <= rq_alloc_idx;
        park_q.addr  <= s2_addr_q;
      end
    end
  end

  // MSHR, replay list and read request of a new miss
  assign mshr_alloc_valid = park_alloc || s2_alloc;
  assign mshr_alloc_line = park_alloc ? park_q.line : s2_q.line;
  assign mshr_alloc_from_wb = park_alloc ? park_from_wb : s2_wb_hit;
  assign mshr_alloc_wb_idx = park_alloc ? park_wb_idx : s2_wb_idx;

  // A parked miss pins no entry, so that no entry waits for an MSHR. It takes the line from an
  // entry that has not been written yet, which cannot free in that cycle, and from DRAM
  // otherwise, because a written entry's line is in DRAM.
  always_comb begin
    park_from_wb = 1'b0;
    park_wb_idx  = '0;
    for (int entry = 0; entry < NumWb; entry++) begin
      if (park_match[entry]) begin
        park_from_wb = 1'b1;
        park_wb_idx  = WbIdxW'(entry);
      end
    end
  end
  assign mshr_install_valid = (s2_act == ACT_INSTALL) && !s2_q.last;

  assign rq_alloc_valid = s2_merge || s2_need_mshr;
  assign rq_append_valid = s2_merge;
  assign rq_start_valid = mshr_alloc_valid;
  assign rq_start_mshr = mshr_alloc_idx;
  assign rq_start_idx = park_alloc ? park_q.slot : rq_alloc_idx;

  // Send a failed line read again. The parked miss waits a cycle for the queue.
  assign ar_push = (mshr_alloc_valid && !mshr_alloc_from_wb) || rd_error;
  assign ar_push_data.id = AxiUidW'(rd_error ? s2_q.mshr : mshr_alloc_idx);
  assign ar_push_data.addr = park_alloc ? park_q.addr : s2_addr_q;
  assign ar_push_data.len = AxiLenW'(1);

  assign wb_pin_set = (s2_alloc && s2_wb_hit) || (park_alloc && park_from_wb);
  assign wb_pin_idx = park_alloc ? park_wb_idx : s2_wb_idx;

  // Keep write-back entries that the tag stage still relies on
  assign wb_hold = ((s1_valid_q && s1_q.kind == OPK_REQ) ? wb_match : '0)
                 | ((s2_valid_q && s2_q.kind == OPK_REQ) ? s2_wb_match_q : '0);

  // ---------------------------------------------------------------------------
  // Data stages
  // ---------------------------------------------------------------------------

  assign fill_pop = s4_valid_q && s4_q.kind == OPK_FILL && !s4_q.fill_wb;
  assign wb_push = s4_push_q;

  mdn_mapc_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s5_valid_i    (s5_valid_q),
      .s5_act_i      (s5_act_q),
      .s5_op_i       (s5_q.op),
      .s5_entry_idx_i(s5_q.entry_idx),
      .s5_rsp_i      (s5_q.rsp),
      .s5_rec_i      (s5_rec_q),
      .s5_line_i     (s5_line_q),
      .s5_applied_o  (s5_applied),
      .s5_new_line_o (s5_new_line),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp_o),
      .rsp_count_o   (rsp_count),
      .vc_valid_o    (vc_valid_o),
      .vc_ready_i    (vc_ready_i),
      .vc_o          (vc_o),
      .vc_count_o    (vc_count)
  );

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------

  // Tag port: initialization, the write three stages ahead, or the issue read
  assign tag_req = init_q || (s3_valid_q && s3_tag_we_q) || issue_valid;
  assign tag_we = init_q || (s3_valid_q && s3_tag_we_q);
  assign tag_addr = init_q ? init_set_q : (tag_we ? set_of(s3_q.line) : set_of(issue_op.line));
  assign tag_wdata = init_q ? '0 : s3_tag_wdata_q;

  // Follow every tag write in the spare-way flags
  assign spare_word = tag_word_t'(tag_wdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < NumSets; set++) begin
        spare_q[set] <= '1;
      end
    end else if (tag_we) begin
      for (int way = 0; way < NumWays; way++) begin
        spare_q[tag_addr][way] <= !(spare_word[way].valid && spare_word[way].dirty);
      end
    end
  end

  mdn_ram_sp #(
      .Words(NumSets),
      .Width(TagWordW)
  ) u_tags (
      .clk_i  (clk_i),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wdata_i(tag_wdata),
      .rdata_o(tag_rdata)
  );

  // Data port: the write of the last stage, or the read of the third
  assign data_req  = s6_data_we_q || (s3_valid_q && s3_data_re_q);
  assign data_addr = s6_data_we_q ? s6_data_addr_q : {set_of(s3_q.line), s3_way_q};

  mdn_ram_sp #(
      .Words(CacheLines),
      .Width(LineW)
  ) u_data (
      .clk_i  (clk_i),
      .req_i  (data_req),
      .we_i   (s6_data_we_q),
      .addr_i (data_addr),
      .wdata_i(s6_data_wdata_q),
      .rdata_o(data_rdata)
  );

  // ---------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------

  mdn_mapc_mshr #(
      .Mshrs(Mshrs)
  ) u_mshr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmp_line_i     (s1_q.line),
      .cmp_match_o    (mshr_match),
      .alloc_valid_i  (mshr_alloc_valid),
      .alloc_idx_i    (mshr_alloc_idx),
      .alloc_line_i   (mshr_alloc_line),
      .alloc_from_wb_i(mshr_alloc_from_wb),
      .alloc_wb_idx_i (mshr_alloc_wb_idx),
      .free_valid_o   (mshr_free_valid),
      .free_idx_o     (mshr_free_idx),
      .free_count_o   (mshr_free_count),
      .fill_valid_i   (issue_fill),
      .fill_mshr_i    (issue_mshr),
      .fill_last_i    (issue_op.last),
      .fill_peek_i    (issue_op.peek),
      .install_valid_i(mshr_install_valid),
      .install_mshr_i (s2_q.mshr),
      .install_way_i  (s2_victim),
      .replay_valid_i (issue_replay),
      .replay_mshr_i  (issue_mshr),
      .replay_last_i  (issue_op.last),
      .replay_modify_i(issue_op.op != MAP_LOOKUP),
      .redirect_i     (issue_redirect),
      .redirect_mshr_i(issue_mshr),
      .pass_start_i   (clean_pass_start_o),
      .walking_i      (pass_walking),
      .copy_room_i    (copy_room),
      .wb_waits_i     (wb_waits),
      .wbfill_valid_o (wbfill_valid),
      .head_key_i     (rq_head_key),
      .wbfill_mshr_o  (wbfill_mshr),
      .wbfill_set_o   (wbfill_set),
      .wbfill_key_o   (wbfill_key),
      .wbfill_wb_idx_o(wbfill_wb_idx),
      .replay_valid_o (replay_valid),
      .replay_mshr_o  (replay_mshr),
      .replay_set_o   (replay_set),
      .replay_key_o   (replay_key),
      .replay_prior_o (replay_prior),
      .line_o         (mshr_line),
      .way_o          (mshr_way),
      .state_o        (mshr_state)
  );

  mdn_mapc_replay #(
      .Mshrs(Mshrs)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (rq_alloc_valid),
      .alloc_key_i   ('{op: s2_q.op, entry_idx: s2_q.entry_idx, gen: s2_q.gen}),
      .alloc_rec_i   (s2_rec_q),
      .alloc_idx_o   (rq_alloc_idx),
      .free_count_o  (rq_free_count),
      .append_valid_i(rq_append_valid),
      .append_mshr_i (s2_mshr_idx),
      .append_idx_i  (rq_alloc_idx),
      .start_valid_i (rq_start_valid),
      .start_mshr_i  (rq_start_mshr),
      .start_idx_i   (rq_start_idx),
      .pop_valid_i   (issue_pop),
      .pop_mshr_i    (issue_mshr),
      .pop_rec_o     (rq_pop_rec),
      .count_o       (rq_count),
      .head_key_o    (rq_head_key)
  );

  mdn_mapc_wb u_wb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .l2p_base_i        (cfg_i.l2p_base),
      .cmp_line_i        (s1_q.line),
      .cmp_match_o       (wb_match),
      .hold_i            (wb_hold),
      .park_line_i       (park_q.line),
      .park_match_o      (park_match),
      .push_valid_i      (wb_push),
      .push_line_i       (s4_victim_q),
      .push_data_i       (data_rdata),
      .push_reuse_i      (s4_q.wb_reuse),
      .push_reuse_idx_i  (s4_q.wb_idx),
      .push_late_i       (s4_q.kind == OPK_FILL && s4_q.late),
      .push_resident_i   (s4_q.kind != OPK_FILL),
      .push_way_i        (s4_way_q),
      .install_valid_i   (s2_act == ACT_INSTALL),
      .install_set_i     (set_of(s2_q.line)),
      .install_way_i     (s2_way),
      .install_wb_i      (s2_q.fill_wb),
      .install_wb_idx_i  (s2_q.wb_idx),
      .pass_start_i      (clean_pass_start_o),
      .walking_i         (pass_walking),
      .fill_set_i        (fill_head.set),
      .fill_guard_o      (fill_guard),
      .wbfill_set_i      (wbfill_set),
      .wbfill_guard_o    (wbfill_guard),
      .late_busy_o       (wb_late_busy),
      .blocked_count_o   (wb_blocked_count),
      .pin_set_i         (wb_pin_set),
      .pin_set_idx_i     (wb_pin_idx),
      .pin_clr_i         (s4_valid_q && s4_q.kind == OPK_FILL && s4_q.fill_wb &&
                          (!s4_q.peek || s4_q.last)),
      .pin_clr_idx_i     (s4_q.wb_idx),
      .rd_idx_i          (s4_q.wb_idx),
      .rd_data_o         (wb_rd_data),
      .free_count_o      (wb_free_count),
      .done_o            (wb_done),
      .snap_i            (wb_snap),
      .owed_o            (wb_owed),
      .aw_valid_o        (aw_valid_o),
      .aw_ready_i        (aw_ready_i),
      .aw_o              (aw_o),
      .w_valid_o         (w_valid_o),
      .w_ready_i         (w_ready_i),
      .w_o               (w_o),
      .b_valid_i         (b_valid_i),
      .b_ready_o         (b_ready_o),
      .b_i               (b_i),
      .wr_error_o        (wb_error),
      .wr_error_line_o   (wb_error_line),
      .pend_req_valid_o  (pend_req_valid_o),
      .pend_req_ready_i  (pend_req_ready_i),
      .pend_req_o        (pend_req_o),
      .pend_rsp_valid_i  (pend_rsp_valid_i),
      .pend_rsp_pending_i(pend_rsp_pending_i),
      .pend_rsp_program_i(pend_rsp_program_i),
      .waits_o           (wb_waits),
      .blocked_o         (wb_blocked)
  );

  mdn_mapc_fill u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .r_valid_i   (r_valid_i),
      .r_ready_o   (r_ready_o),
      .r_i         (r_i),
      .id_set_i    (set_of(mshr_line[MshrIdxW'(r_i.id)])),
      .id_key_i    (rq_head_key[MshrIdxW'(r_i.id)]),
      .head_valid_o(fill_valid),
      .head_o      (fill_head),
      .pop_i       (fill_pop)
  );

  mdn_fifo #(
      .Width(ArW),
      .Depth(ArDepth)
  ) u_ar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_data),
      .pop_valid_o (ar_valid_o),
      .pop_ready_i (ar_ready_i),
      .pop_data_o  (ar_pop_data),
      .count_o     (ar_count)
  );

  assign ar_o = axi_req_t'(ar_pop_data);

  // ---------------------------------------------------------------------------
  // Visited flags of a clean pass
  // ---------------------------------------------------------------------------

  mdn_mapc_copy u_copy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pass_start_i    (clean_pass_start_o),
      .pass_walking_i  (pass_walking),
      .spare_i         (spare_q),
      .s2_set_i        (set_of(s2_q.line)),
      .s2_visited_o    (s2_visited),
      .visit_valid_i   (s2_valid_q && s2_visit),
      .visit_way_i     (s2_way),
      .fill_set_i      (fill_head.set),
      .fill_visited_o  (fill_visited),
      .wbfill_set_i    (wbfill_set),
      .wbfill_visited_o(wbfill_visited),
      .copy_sets_o     (copy_o.sets)
  );

  assign copy_o.walking = pass_walking;

  // ---------------------------------------------------------------------------
  // Clean walk, error log and events
  // ---------------------------------------------------------------------------

  assign rd_error = (s2_act == ACT_RETRY);

  // A modifying request reaches its line in the tag stage, as a hit, a replay or the first
  // request of a fill
  assign s2_apply = s2_valid_q && (s2_act == ACT_HIT || s2_act == ACT_INSTALL) &&
      (s2_q.op != MAP_LOOKUP);

  mdn_mapc_status u_status (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clean_i        (clean_i),
      .clean_busy_o   (clean_busy_o),
      .pass_req_i     (clean_pass_req_i),
      .pass_start_o   (clean_pass_start_o),
      .pass_end_o     (clean_pass_end_o),
      .clean_walk_o   (clean_walk),
      .pass_walking_o (pass_walking),
      .clean_set_o    (clean_set),
      .clean_way_o    (clean_way),
      .clean_urgent_o (clean_urgent),
      .grant_i        (ask_i.grant),
      .apply_i        (s2_apply),
      .apply_gen_i    (s2_q.gen),
      .gen_o          (copy_o.gen),
      .s1_valid_i     (s1_valid_q),
      .s1_kind_i      (s1_q.kind),
      .s2_valid_i     (s2_valid_q),
      .s2_kind_i      (s2_q.kind),
      .s2_line_i      (s2_q.line),
      .s2_way_i       (s2_way),
      .s2_more_dirty_i(s2_more_dirty),
      .s2_miss_i      (s2_merge || s2_need_mshr),
      .s3_valid_i     (s3_valid_q),
      .s3_kind_i      (s3_q.kind),
      .s4_valid_i     (s4_valid_q),
      .s4_kind_i      (s4_q.kind),
      .wb_snap_o      (wb_snap),
      .wb_owed_i      (wb_owed),
      .rd_error_i     (rd_error && !s2_q.bounce),
      .wb_error_i     (wb_error),
      .wb_error_line_i(wb_error_line),
      .evt_lookup_o   (evt_lookup_o),
      .evt_miss_o     (evt_miss_o),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_o          (err_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_INIT(mdn_mapc_lines_check, CacheLines >= MinCacheLines && CacheLines <= MaxCacheLines)
  `MDN_ASSERT_INIT(mdn_mapc_replay_fit, $bits(replay_rec_t) <= 92)
  `MDN_ASSERT_INIT(mdn_mapc_mshr_count, Mshrs >= 2 && Mshrs <= NumMshrs)

  `MDN_ASSERT_HANDSHAKE(mdn_mapc_ar, ar_valid_o, ar_ready_i, ar_o)
  `MDN_ASSERT(mdn_mapc_no_ready_in_init, init_q |-> !req_ready_o)
  `MDN_ASSERT(mdn_mapc_tag_port, !(s3_valid_q && s3_tag_we_q && issue_valid))
  `MDN_ASSERT(mdn_mapc_data_port, !(s6_data_we_q && s3_valid_q && s3_data_re_q))
  `MDN_ASSERT(mdn_mapc_ar_room, ar_push |-> ar_push_ready)
  `MDN_ASSERT(mdn_mapc_park_room, s2_park |-> !park_valid_q || park_alloc)
  `MDN_ASSERT(mdn_mapc_replay_room, rq_alloc_valid |-> rq_free_count != '0)
  `MDN_ASSERT(mdn_mapc_replay_hits, s2_act == ACT_HIT && s2_q.kind == OPK_REPLAY |-> s2_hit)
  `MDN_ASSERT(mdn_mapc_replay_way,
              s2_act == ACT_HIT && s2_q.kind == OPK_REPLAY |-> s2_hit_way == mshr_way[s2_q.mshr])
  `MDN_ASSERT_KNOWN(mdn_mapc_valid_known, {req_ready_o, rsp_valid_o, vc_valid_o, ar_valid_o,
                                           aw_valid_o, w_valid_o, err_valid_o, clean_busy_o,
                                           clean_pass_start_o, clean_pass_end_o})
  `MDN_ASSERT(
      mdn_mapc_wbfill_key,
      issue_valid && issue_op.kind == OPK_FILL && issue_op.fill_wb |-> wbfill_key == rq_head_key[wbfill_mshr])
  `MDN_ASSERT(mdn_mapc_replay_key,
              issue_replay |-> replay_key == rq_head_key[replay_mshr] && replay_set == set_of(
              mshr_line[replay_mshr]))
  `MDN_ASSERT(mdn_mapc_spare_tags,
              s2_valid_q && s2_q.keep_dirty && s2_act == ACT_INSTALL |-> !s2_dirty_vec[s2_victim])
  `MDN_COVER(mdn_mapc_cover_park, s2_park)
  `MDN_COVER(mdn_mapc_cover_merge, s2_merge)
  `MDN_COVER(mdn_mapc_cover_wb_serve, s2_need_mshr && s2_wb_hit)
  `MDN_ASSERT(mdn_mapc_peek_quiet, s2_valid_q && s2_act == ACT_PEEK |-> s2_q.op == MAP_LOOKUP &&
                                   !s2_hit && !s2_need_mshr && !s2_merge)
  `MDN_COVER(mdn_mapc_cover_dirty_victim, s2_act == ACT_INSTALL && s2_dirty_vec[s2_victim])

  // A copy has the entry that its request or replay took at issue
  `MDN_ASSERT(mdn_mapc_copy_has_entry, s2_valid_q && s2_act == ACT_HIT && s2_copy |-> s2_q.wb_resv)

  // Follow each change of a dirty way that the walk has not visited, and each push of a walk
  // step or copy, to the stage that moves the line into the write-back buffer
  assign s2_change_unvisited = s2_valid_q && s2_act == ACT_HIT && s2_q.op != MAP_LOOKUP &&
      pass_walking && s2_q.in_pass && s2_dirty_vec[s2_way] && !s2_visited[s2_way];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_change_unvisited_q <= 1'b0;
      s4_change_unvisited_q <= 1'b0;
      s3_pushed_visited_q   <= 1'b0;
      s4_pushed_visited_q   <= 1'b0;
    end else begin
      s3_change_unvisited_q <= s2_change_unvisited;
      s4_change_unvisited_q <= s3_valid_q && s3_change_unvisited_q;
      s3_pushed_visited_q   <= s2_valid_q && s2_q.kind != OPK_FILL && s2_visited[s2_way];
      s4_pushed_visited_q   <= s3_valid_q && s3_pushed_visited_q;
    end
  end

  `MDN_ASSERT(mdn_mapc_change_copied, s4_valid_q && s4_change_unvisited_q |-> wb_push)
  `MDN_ASSERT(mdn_mapc_push_unvisited, wb_push && s4_q.kind != OPK_FILL |-> !s4_pushed_visited_q)
  `MDN_COVER(mdn_mapc_cover_copy_push, wb_push && s4_q.kind == OPK_REQ)
  `MDN_COVER(mdn_mapc_cover_replay_copy_push, wb_push && s4_q.kind == OPK_REPLAY)

endmodule
