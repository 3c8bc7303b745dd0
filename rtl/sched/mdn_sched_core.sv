// Scheduler die state pipeline

`include "mdn_assert.svh"

module mdn_sched_core
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [    BurstW-1:0] read_burst_i,
    input logic [FailCountW-1:0] fail_threshold_i,

    // Requests, taken from the head of their input queues
    input  logic       hrd_valid_i,
    input  rd_req_t    hrd_i,
    output logic       hrd_pop_o,
    input  logic       ard_valid_i,
    input  rd_req_t    ard_i,
    output logic       ard_pop_o,
    input  logic       rrd_valid_i,
    input  rd_req_t    rrd_i,
    output logic       rrd_pop_o,
    input  logic       prog_valid_i,
    input  prog_desc_t prog_i,
    output logic       prog_pop_o,
    input  logic       par_valid_i,
    input  prog_desc_t par_i,
    output logic       par_pop_o,
    input  logic       erase_valid_i,
    input  erase_req_t erase_i,
    output logic       erase_pop_o,
    input  logic       clear_valid_i,
    input  page_addr_t clear_i,
    output logic       clear_pop_o,

    // Channel completions
    input  logic      [NumChannels-1:0] chan_cpl_valid_i,
    output logic      [NumChannels-1:0] chan_cpl_ready_o,
    input  chan_cpl_t [NumChannels-1:0] chan_cpl_i,

    // Room in the output queues, for the issue stage and for the state stage
    output out_use_t                   b_use_o,
    output logic     [   ChanIdxW-1:0] b_chan_o,
    output out_use_t                   c_use_o,
    output logic     [   ChanIdxW-1:0] c_chan_o,
    input  out_use_t                   space_i,
    input  logic                       rep_room_prog_i,
    input  logic                       rep_room_erase_i,
    input  logic     [NumChannels-1:0] chan_space_i,

    // Operation for the output stage with the descriptor words read for it
    output logic       c_valid_o,
    output out_info_t  c_info_o,
    output rd_desc_t   c_rd_desc_o,
    output handles_t   c_rd_handle_o,
    output prog_desc_t c_pg_desc_o,

    // Reads the output stage frees or holds until their queues have room
    input  logic                      rd_late_free_i,
    input  logic                      hold_push_i,
    input  logic [SectorsPerPage-1:0] hold_push_mask_i,
    input  logic                      hold_push_failed_i,
    input  logic                      hold_push_cpl_i,
    input  logic                      hold_push_refresh_i,
    input  logic                      hold_push_recon_i,
    output logic                      hold_valid_o,
    output logic                      hold_host_cpl_o,
    output logic                      hold_addr_cpl_o,

    // Die failure control and status
    input  logic               die_declare_valid_i,
    input  logic [   DieW-1:0] die_declare_i,
    input  logic               die_clear_valid_i,
    input  logic [   DieW-1:0] die_clear_i,
    output logic [NumDies-1:0] die_failed_mask_o,
    output logic [NumDies-1:0] die_excl_mask_o,
    input  logic [   DieW-1:0] die_sel_i,
    output logic [        7:0] die_fail_count_o,
    output logic               idle_o,
    output logic [NumDies-1:0] rec_full_o,
    output logic [ProgPoolIdxW:0] pg_np_count_o,

    // Pending-program lookups on the record read port, in cycles the issue stage leaves free
    output logic                           pend_port_free_o,
    input  logic                           pend_rd_i,
    input  logic       [      DieIdxW-1:0] pend_rd_die_i,
    input  logic       [      DieIdxW-1:0] pend_cmp_die_i,
    output rec_addr_t                      pend_rec_o,
    output logic       [RecordsPerDie-1:0] pend_rec_valid_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic       [       NumDies-1:0]                    busy_q;
  logic       [       NumDies-1:0]                    failed_q;
  logic       [       NumDies-1:0]                    excl_q;
  logic       [       NumDies-1:0]                    rd_nonempty_q;
  logic       [       NumDies-1:0]                    pg_nonempty_q;
  logic       [       NumDies-1:0][RecordsPerDie-1:0] rec_valid_q;
  logic       [       NumDies-1:0]                    state_init_q;
  logic       [       NumDies-1:0][       BurstW-1:0] burst_q;
  par_wait_t  [       NumDies-1:0]                    par_q;
  logic       [       NumDies-1:0]                    prog_work;

  // Pool state
  logic                                               host_free_valid;
  logic       [  ReadPoolIdxW-1:0]                    host_free_idx;
  logic                                               addr_free_valid;
  logic       [  ReadPoolIdxW-1:0]                    addr_free_idx;
  logic       [    ReadPoolIdxW:0]                    rd_count;
  logic       [    AddrCountW-1:0]                    addr_other_count;
  logic                                               pg_free_valid;
  logic       [  ProgPoolIdxW-1:0]                    pg_free_idx;
  logic       [    ProgPoolIdxW:0]                    pg_np_count;
  logic       [    ProgPoolIdxW:0]                    pg_er_count;
  logic       [ ProgPoolDepth-1:0]                    pg_used;
  logic       [ ProgPoolDepth-1:0]                    pg_parity;
  logic       [ ProgPoolDepth-1:0]                    pg_erase;
  logic       [ ProgPoolDepth-1:0]                    pg_data;
  logic       [ ProgPoolDepth-1:0]                    pg_live;
  logic       [ ProgPoolDepth-1:0]                    pg_await;
  logic       [  ReadPoolIdxW-1:0]                    link_rdata;
  logic       [  ProgPoolIdxW-1:0]                    pg_next;
  logic                                               rw_hit;
  logic       [  ProgPoolIdxW-1:0]                    rw_pool;
  logic                                               rw_ref;
  logic                                               rw_room;
  logic                                               rw_clear_hit;
  logic       [  ProgPoolIdxW-1:0]                    rw_clear_idx;
  logic                                               rw_ref_other;
  logic                                               park_pick_valid;
  logic       [  ReadPoolIdxW-1:0]                    park_pick_rd;
  logic       [       DieIdxW-1:0]                    park_pick_die;
  logic       [        ParkIdxW:0]                    park_free_count;
  logic                                               park_pop;
  logic                                               hold_valid;
  logic       [  ReadPoolIdxW-1:0]                    hold_rd;
  logic       [SectorsPerPage-1:0]                    hold_mask;
  logic                                               hold_failed;
  logic                                               hold_pop;
  logic                                               hold_host_valid;
  logic       [  ReadPoolIdxW-1:0]                    hold_host_rd;
  logic                                               hold_host_refresh;
  logic                                               hold_host_pop;
  logic                                               hold_addr_valid;
  logic       [  ReadPoolIdxW-1:0]                    hold_addr_rd;
  logic                                               hold_addr_refresh;
  logic       [SectorsPerPage-1:0]                    hold_addr_mask;
  logic                                               hold_addr_recon;
  logic                                               hold_addr_pop;
  logic                                               hold_recon_any;
  logic                                               hold_host_cpl_any;
  logic                                               hold_addr_cpl_any;
  logic                                               rep_prog_valid;
  logic       [  ProgPoolIdxW-1:0]                    rep_prog_idx;
  logic                                               rep_prog_pop;
  logic                                               rep_erase_valid;
  logic       [  ProgPoolIdxW-1:0]                    rep_erase_idx;
  logic                                               rep_erase_pop;
  logic                                               rep_prog_any;
  logic                                               rep_erase_any;
  logic       [ ProgPoolDepth-1:0]                    rep_owed;
  logic       [ ProgPoolDepth-1:0]                    rep_fail;
  logic       [ ProgPoolDepth-1:0]                    rep_drain;
  logic                                               rep_set;
  logic                                               rep_set_fail;
  logic                                               rep_set_drain;

  logic                                               active_q;
  logic                                               b_valid_q;
  op_t                                                b_q;
  logic                                               c_valid_q;
  out_info_t                                          c_info_q;
  logic                                               c_rewrite_q;
  logic       [  ProgPoolIdxW-1:0]                    c_rewrite_idx_q;
  prog_desc_t                                         c_rewrite_desc_q;

  logic                                               wr_valid_q;
  logic       [       DieIdxW-1:0]                    wr_die_q;
  die_state_t                                         wr_state_q;
  rec_addr_t                                          wr_rec_q;
  logic       [               7:0]                    fail_count_q;
  logic       [          DieW-1:0]                    die_sel_q;
  logic                                               sample_b_q;
  logic                                               sample_valid;

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------

  op_t                                                a_op;
  logic                                               a_valid;
  logic                                               take_cpl;
  logic                                               take_dispatch;

  // Count waiting parity programs as program work
  always_comb begin
    for (int unsigned die = 0; die < NumDies; die++) begin
      prog_work[die] = pg_nonempty_q[die] || (|par_q[die].waiting);
    end
  end

  // Read the failure count of a newly selected die
  assign sample_valid = (die_sel_i != die_sel_q) && (32'(die_sel_i) < NumDies);

  mdn_sched_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_q),
      .hrd_valid_i       (hrd_valid_i),
      .hrd_i             (hrd_i),
      .hrd_pop_o         (hrd_pop_o),
      .ard_valid_i       (ard_valid_i),
      .ard_i             (ard_i),
      .ard_pop_o         (ard_pop_o),
      .rrd_valid_i       (rrd_valid_i),
      .rrd_i             (rrd_i),
      .rrd_pop_o         (rrd_pop_o),
      .prog_valid_i      (prog_valid_i),
      .prog_i            (prog_i),
      .prog_pop_o        (prog_pop_o),
      .par_valid_i       (par_valid_i),
      .par_i             (par_i),
      .par_pop_o         (par_pop_o),
      .erase_valid_i     (erase_valid_i),
      .erase_i           (erase_i),
      .erase_pop_o       (erase_pop_o),
      .clear_valid_i     (clear_valid_i),
      .clear_i           (clear_i),
      .clear_pop_o       (clear_pop_o),
      .chan_cpl_valid_i  (chan_cpl_valid_i),
      .chan_cpl_ready_o  (chan_cpl_ready_o),
      .chan_cpl_i        (chan_cpl_i),
      .busy_i            (busy_q),
      .failed_i          (failed_q),
      .rd_nonempty_i     (rd_nonempty_q),
      .pg_nonempty_i     (prog_work),
      .rec_valid_i       (rec_valid_q),
      .b_valid_i         (b_valid_q),
      .b_op_i            (b_q.op),
      .b_die_i           (b_q.die),
      .host_free_valid_i (host_free_valid),
      .host_free_idx_i   (host_free_idx),
      .addr_free_valid_i (addr_free_valid),
      .addr_free_idx_i   (addr_free_idx),
      .addr_other_count_i(addr_other_count),
      .pg_free_valid_i   (pg_free_valid),
      .pg_free_idx_i     (pg_free_idx),
      .pg_np_count_i     (pg_np_count),
      .pg_er_count_i     (pg_er_count),
      .park_pick_valid_i (park_pick_valid),
      .park_pick_rd_i    (park_pick_rd),
      .park_pick_die_i   (park_pick_die),
      .park_free_count_i (park_free_count),
      .hold_valid_i      (hold_valid),
      .hold_rd_i         (hold_rd),
      .hold_mask_i       (hold_mask),
      .hold_failed_i     (hold_failed),
      .hold_host_valid_i (hold_host_valid),
      .hold_host_rd_i    (hold_host_rd),
      .hold_host_refresh_i(hold_host_refresh),
      .hold_addr_valid_i (hold_addr_valid),
      .hold_addr_rd_i    (hold_addr_rd),
      .hold_addr_refresh_i(hold_addr_refresh),
      .hold_addr_mask_i  (hold_addr_mask),
      .hold_addr_recon_i (hold_addr_recon),
      .rep_prog_valid_i  (rep_prog_valid),
      .rep_prog_idx_i    (rep_prog_idx),
      .rep_erase_valid_i (rep_erase_valid),
      .rep_erase_idx_i   (rep_erase_idx),
      .space_i           (space_i),
      .chan_space_i      (chan_space_i),
      .sample_valid_i    (sample_valid),
      .sample_die_i      (DieIdxW'(die_sel_i)),
      .a_valid_o         (a_valid),
      .a_op_o            (a_op),
      .take_cpl_o        (take_cpl),
      .take_dispatch_o   (take_dispatch),
      .park_pop_o        (park_pop),
      .hold_pop_o        (hold_pop),
      .hold_host_pop_o   (hold_host_pop),
      .hold_addr_pop_o   (hold_addr_pop),
      .rep_prog_pop_o    (rep_prog_pop),
      .rep_erase_pop_o   (rep_erase_pop)
  );

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  logic                           state_rd_en;
  logic                           clr_rd_ne;
  logic        [     DieSpan-1:0] rd_nonempty_span;
  logic        [ReadPoolIdxW-1:0] st_rd_head;
  logic                           rd_next_we;
  logic        [ReadPoolIdxW-1:0] rd_next_addr;
  out_info_t                      c_info_d;
  die_state_t                     state_rdata;
  logic                           state_we;
  die_state_t                     state_wdata;
  rec_addr_t                      rec_rdata;
  rec_addr_t                      rec_wdata;
  logic                           state_wr_en;
  logic        [     DieIdxW-1:0] state_wr_die;
  die_state_t                     state_wr_data;
  rec_addr_t                      rec_wr_data;
  logic                           dispatch_b;
  logic                           read_pop;
  logic                           pop_q;
  logic                           pop_read_q;
  logic                           pop_next_q;
  logic        [     DieIdxW-1:0] pop_die_q;
  die_state_t                     pop_state_q;
  rec_addr_t                      pop_rec_q;
  logic                           link_rd_en;
  logic        [ReadPoolIdxW-1:0] link_rd_idx;
  logic                           link_wr_en;
  logic        [ReadPoolIdxW-1:0] link_wr_idx;
  logic        [ReadPoolIdxW-1:0] link_wr_data;
  logic                           host_we;
  logic                           host_re;
  host_entry_t                    host_wdata;
  host_entry_t                    host_rdata;
  logic                           addr_we;
  logic                           addr_re;
  addr_entry_t                    addr_wdata;
  addr_entry_t                    addr_rdata;
  logic                           rd_desc_re;
  logic        [ReadPoolIdxW-1:0] rd_desc_raddr;
  rd_desc_t                       rd_desc_rdata;
  handles_t                       rd_handle_rdata;
  logic                           pg_req;
  logic                           pg_we;
  logic        [ProgPoolIdxW-1:0] pg_addr;
  logic        [     PgWordW-1:0] pg_wdata;
  logic        [     PgWordW-1:0] pg_rdata;
  logic                           pg_write;
  logic                           pg_read;

  assign state_rd_en = a_valid;

  // A dispatch writes its die state a cycle late, once the link of a popped read has been
  // read. Only another dispatch follows a dispatch, and it writes late too, so the late
  // write always has the port, and the two never share a die, which stays busy.
  assign dispatch_b = b_valid_q && (b_q.op == OP_DISPATCH);
  assign read_pop = dispatch_b && (c_info_d.kind == OUT_CHAN_RD || c_info_d.kind == OUT_RD_DRAIN);
  assign state_wr_en = (state_we && !dispatch_b) || pop_q;
  assign state_wr_die = pop_q ? pop_die_q : b_q.die;
  assign rec_wr_data = pop_q ? pop_rec_q : rec_wdata;
  always_comb begin
    state_wr_data = state_wdata;
    if (pop_q) begin
      state_wr_data = pop_state_q;
    end
    if (pop_q && pop_next_q) begin
      state_wr_data.rd_head = link_rdata;
    end
  end

  mdn_ram_2p #(
      .Words(DieWords),
      .Width(DieStateW)
  ) u_state_ram (
      .clk_i    (clk_i),
      .wr_en_i  (state_wr_en),
      .wr_addr_i($clog2(DieWords)'(state_wr_die)),
      .wr_data_i(state_wr_data),
      .wr_mask_i('1),
      .rd_en_i  (state_rd_en),
      .rd_addr_i($clog2(DieWords)'(a_op.die)),
      .rd_data_o(state_rdata)
  );

  // Lend the record read port to a pending-program lookup when no operation issues
  assign pend_port_free_o = !a_valid;

  mdn_ram_2p #(
      .Words(DieWords),
      .Width($bits(rec_addr_t))
  ) u_rec_ram (
      .clk_i    (clk_i),
      .wr_en_i  (state_wr_en),
      .wr_addr_i($clog2(DieWords)'(state_wr_die)),
      .wr_data_i(rec_wr_data),
      .wr_mask_i('1),
      .rd_en_i  (state_rd_en || pend_rd_i),
      .rd_addr_i($clog2(DieWords)'(state_rd_en ? a_op.die : pend_rd_die_i)),
      .rd_data_o(rec_rdata)
  );


  // Read the head's link at a dispatch, or the die kept in the link of a held read. A
  // pushed read is linked behind the tail, and a popped head keeps its die.
  assign link_rd_en = (dispatch_b && rd_nonempty_span[b_q.die]) || (b_valid_q && b_q.op == OP_RECON);
  assign link_rd_idx = (b_q.op == OP_RECON) ? b_q.rd_idx : st_rd_head;
  assign link_wr_en = rd_next_we || (pop_q && pop_read_q);
  assign link_wr_idx = pop_q ? pop_state_q.out_idx : rd_next_addr;
  assign link_wr_data = pop_q ? ReadPoolIdxW'(pop_die_q) : b_q.rd_idx;

  // Write read entries in the state stage, which reads them only for other operations
  assign host_we = b_valid_q && (b_q.op == OP_HOST_RD);
  assign addr_we = b_valid_q && (b_q.op == OP_ADDR_RD);
  assign host_re = rd_desc_re && (32'(rd_desc_raddr) < ReadPoolHostDepth);
  assign addr_re = rd_desc_re && (32'(rd_desc_raddr) >= ReadPoolHostDepth);

  always_comb begin
    host_wdata = '{
        ctx: b_q.rd.ctx,
        handle: b_q.rd.handle[first_sector(b_q.rd.sector_mask)],
        block: b_q.rd.addr.block,
        page: b_q.rd.addr.page,
        sector: first_sector(b_q.rd.sector_mask)
    };
    addr_wdata = '{
        src: b_q.rd.src,
        ctx: b_q.rd.ctx,
        block: b_q.rd.addr.block,
        page: b_q.rd.addr.page,
        sector_mask: b_q.rd.sector_mask,
        handle: b_q.rd.handle
    };
  end

  mdn_ram_sp #(
      .Words(ReadPoolHostDepth),
      .Width($bits(host_entry_t))
  ) u_host_ram (
      .clk_i  (clk_i),
      .req_i  (host_we || host_re),
      .we_i   (host_we),
      .addr_i (host_we ? HostIdxW'(b_q.rd_idx) : HostIdxW'(rd_desc_raddr)),
      .wdata_i(host_wdata),
      .rdata_o(host_rdata)
  );

  mdn_ram_2p #(
      .Words(ReadPoolAddrDepth),
      .Width($bits(addr_entry_t))
  ) u_addr_ram (
      .clk_i    (clk_i),
      .wr_en_i  (addr_we),
      .wr_addr_i(AddrIdxW'(32'(b_q.rd_idx) - ReadPoolHostDepth)),
      .wr_data_i(addr_wdata),
      .wr_mask_i('1),
      .rd_en_i  (addr_re),
      .rd_addr_i(AddrIdxW'(32'(rd_desc_raddr) - ReadPoolHostDepth)),
      .rd_data_o(addr_rdata)
  );

  // Rebuild the descriptor of the entry read last cycle. A host entry reads one sector,
  // and its die is the die of the operation, or the die kept in its link once it is held.
  always_comb begin
    rd_desc_rdata   = '0;
    rd_handle_rdata = '0;
    if (32'(c_info_q.rd_idx) < ReadPoolHostDepth) begin
      rd_desc_rdata.src = RSRC_HOST;
      rd_desc_rdata.ctx = host_rdata.ctx;
      rd_desc_rdata.block = host_rdata.block;
      rd_desc_rdata.page = host_rdata.page;
      rd_desc_rdata.sector_mask = SectorsPerPage'(1) << host_rdata.sector;
      rd_handle_rdata[host_rdata.sector] = host_rdata.handle;
    end else begin
      rd_desc_rdata.src = addr_rdata.src;
      rd_desc_rdata.ctx = addr_rdata.ctx;
      rd_desc_rdata.block = addr_rdata.block;
      rd_desc_rdata.page = addr_rdata.page;
      rd_desc_rdata.sector_mask = addr_rdata.sector_mask;
      rd_handle_rdata = addr_rdata.handle;
    end
    rd_desc_rdata.die = (c_info_q.kind == OUT_RECON) ? DieW'(link_rdata) : c_info_q.die;
  end

  // The pool takes one access a cycle, so the register file's two ports share
  // one address
  assign pg_write = pg_req && pg_we;
  assign pg_read  = pg_req && !pg_we;

  mdn_ram_2p #(
      .Words(ProgPoolDepth),
      .Width(PgWordW)
  ) u_pg_ram (
      .clk_i    (clk_i),
      .wr_en_i  (pg_write),
      .wr_addr_i(pg_addr),
      .wr_data_i(pg_wdata),
      .wr_mask_i('1),
      .rd_en_i  (pg_read),
      .rd_addr_i(pg_addr),
      .rd_data_o(pg_rdata)
  );

  // ---------------------------------------------------------------------------
  // State stage
  // ---------------------------------------------------------------------------

  logic       [ ProgPoolIdxW-1:0]                    st_pg_head;
  logic       [   FailCountW-1:0]                    st_fail_count;
  logic       [ ProgPoolIdxW-1:0]                    park_wait_idx;
  logic       [ ProgPoolIdxW-1:0]                    b_pg_idx;
  logic                                              burst_we;
  logic       [       BurstW-1:0]                    burst_wdata;
  logic       [      DieSpan-1:0][       BurstW-1:0] burst_span;
  logic                                              burst_wr_q;
  logic       [      DieIdxW-1:0]                    burst_wr_die_q;
  logic       [       BurstW-1:0]                    burst_wr_data_q;
  logic       [       BurstW-1:0]                    b_burst;
  logic                                              par_we;
  par_wait_t                                         par_wdata;
  par_wait_t  [      DieSpan-1:0]                    par_span;
  logic                                              set_rd_ne;
  logic                                              set_pg_ne;
  logic                                              clr_pg_ne;
  logic                                              clr_busy_b;
  logic                                              set_failed_b;
  logic                                              set_excl_b;
  logic       [RecordsPerDie-1:0]                    rec_set;
  logic       [RecordsPerDie-1:0]                    rec_clr;
  logic                                              pg_next_we;
  logic       [ ProgPoolIdxW-1:0]                    pg_next_addr;
  logic       [ ProgPoolIdxW-1:0]                    pg_next_data;
  logic                                              rd_free_b;
  logic       [ ReadPoolIdxW-1:0]                    rd_free_b_idx;
  logic                                              pg_free_b;
  logic       [ ProgPoolIdxW-1:0]                    pg_free_b_idx;
  logic                                              pg_live_set;
  logic                                              pg_live_clr;
  logic                                              pg_await_set;
  logic                                              rw_push;
  page_addr_t                                        rw_push_addr;
  logic                                              park_push;
  logic                                              park_wake;
  logic       [ ProgPoolIdxW-1:0]                    park_wake_idx;
  logic                                              c_valid_d;
  logic       [      DieSpan-1:0]                    state_init_span;
  logic       [      DieSpan-1:0]                    failed_span;
  logic       [      DieSpan-1:0]                    pg_nonempty_span;
  logic       [      DieSpan-1:0][RecordsPerDie-1:0] rec_valid_span;

  // Pad the per-die flags to a power of two, so that no index passes their end
  assign state_init_span = DieSpan'(state_init_q);
  assign failed_span = DieSpan'(failed_q);
  assign rd_nonempty_span = DieSpan'(rd_nonempty_q);
  assign pg_nonempty_span = DieSpan'(pg_nonempty_q);
  assign rec_valid_span = (DieSpan * RecordsPerDie)'(rec_valid_q);

  // Take the word written in the cycle of the lookup's read, as the state stage does
  assign pend_rec_o = (wr_valid_q && wr_die_q == pend_cmp_die_i) ? wr_rec_q : rec_rdata;
  assign pend_rec_valid_o = rec_valid_span[pend_cmp_die_i];
  assign burst_span = (DieSpan * BurstW)'(burst_q);
  assign par_span = (DieSpan * $bits(par_wait_t))'(par_q);

  // Take a burst count written last cycle from its holding register
  assign b_burst = (burst_wr_q && burst_wr_die_q == b_q.die) ? burst_wr_data_q
      : burst_span[b_q.die];

  mdn_sched_state u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_burst_i    (read_burst_i),
      .fail_threshold_i(fail_threshold_i),
      .b_valid_i       (b_valid_q),
      .b_i             (b_q),
      .b_state_init_i  (state_init_span[b_q.die]),
      .b_rec_valid_i   (rec_valid_span[b_q.die]),
      .b_rd_ne_i       (rd_nonempty_span[b_q.die]),
      .b_pg_ne_i       (pg_nonempty_span[b_q.die]),
      .b_failed_i      (failed_span[b_q.die]),
      .b_burst_i       (b_burst),
      .b_par_i         (par_span[b_q.die]),
      .state_rdata_i   (state_rdata),
      .rec_rdata_i     (rec_rdata),
      .wr_hit_i        (wr_valid_q && wr_die_q == b_q.die),
      .wr_state_i      (wr_state_q),
      .wr_rec_i        (wr_rec_q),
      .pg_parity_i     (pg_parity),
      .pg_erase_i      (pg_erase),
      .pg_data_i       (pg_data),
      .pg_live_i       (pg_live),
      .pg_await_i      (pg_await),
      .rd_next_i       ('0),
      .pg_next_i       (pg_next),
      .rw_hit_i        (rw_hit),
      .rw_pool_i       (rw_pool),
      .rw_ref_i        (rw_ref),
      .rw_room_i       (rw_room),
      .rw_clear_hit_i  (rw_clear_hit),
      .rw_clear_idx_i  (rw_clear_idx),
      .rw_ref_other_i  (rw_ref_other),
      .rep_owed_i      (rep_owed),
      .rep_fail_i      (rep_fail),
      .rep_drain_i     (rep_drain),
      .rep_direct_prog_i(rep_room_prog_i && !rep_prog_any),
      .rep_direct_erase_i(rep_room_erase_i && !rep_erase_any),
      .c_rewrite_i     (c_rewrite_q),
      .c_rewrite_idx_i (c_rewrite_idx_q),
      .c_rewrite_desc_i(c_rewrite_desc_q),
      .pg_desc_i       (c_pg_desc_o),
      .rd_head_o       (st_rd_head),
      .pg_head_o       (st_pg_head),
      .fail_count_o    (st_fail_count),
      .state_we_o      (state_we),
      .burst_we_o      (burst_we),
      .burst_wdata_o   (burst_wdata),
      .par_we_o        (par_we),
      .par_wdata_o     (par_wdata),
      .state_wdata_o   (state_wdata),
      .rec_wdata_o     (rec_wdata),
      .park_wait_idx_o (park_wait_idx),
      .b_pg_idx_o      (b_pg_idx),
      .set_rd_ne_o     (set_rd_ne),
      .clr_rd_ne_o     (clr_rd_ne),
      .set_pg_ne_o     (set_pg_ne),
      .clr_pg_ne_o     (clr_pg_ne),
      .clr_busy_o      (clr_busy_b),
      .set_failed_o    (set_failed_b),
      .set_excl_o      (set_excl_b),
      .rec_set_o       (rec_set),
      .rec_clr_o       (rec_clr),
      .rd_next_we_o    (rd_next_we),
      .rd_next_addr_o  (rd_next_addr),
      .pg_next_we_o    (pg_next_we),
      .pg_next_addr_o  (pg_next_addr),
      .pg_next_data_o  (pg_next_data),
      .rd_free_o       (rd_free_b),
      .rd_free_idx_o   (rd_free_b_idx),
      .pg_free_o       (pg_free_b),
      .pg_free_idx_o   (pg_free_b_idx),
      .pg_live_set_o   (pg_live_set),
      .pg_live_clr_o   (pg_live_clr),
      .pg_await_set_o  (pg_await_set),
      .rep_set_o       (rep_set),
      .rep_set_fail_o  (rep_set_fail),
      .rep_set_drain_o (rep_set_drain),
      .rw_push_o       (rw_push),
      .rw_push_addr_o  (rw_push_addr),
      .park_push_o     (park_push),
      .park_wake_o     (park_wake),
      .park_wake_idx_o (park_wake_idx),
      .rd_desc_re_o    (rd_desc_re),
      .rd_desc_raddr_o (rd_desc_raddr),
      .pg_req_o        (pg_req),
      .pg_we_o         (pg_we),
      .pg_addr_o       (pg_addr),
      .pg_wdata_o      (pg_wdata),
      .c_valid_o       (c_valid_d),
      .c_info_o        (c_info_d)
  );


  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [NumDies-1:0] busy_set_a;
  logic [NumDies-1:0] busy_clr_a;
  logic [NumDies-1:0] declare_mask;
  logic [NumDies-1:0] clear_mask;
  logic               pg_alloc;
  logic               pg_kind_we;

  always_comb begin
    busy_set_a   = '0;
    busy_clr_a   = '0;
    declare_mask = '0;
    clear_mask   = '0;
    if (take_dispatch) begin
      busy_set_a[a_op.die] = 1'b1;
    end
    if (take_cpl && a_op.op == OP_COMPLETE) begin
      busy_clr_a[a_op.die] = 1'b1;
    end
    if (die_declare_valid_i && 32'(die_declare_i) < NumDies) begin
      declare_mask[DieIdxW'(die_declare_i)] = 1'b1;
    end
    if (die_clear_valid_i && 32'(die_clear_i) < NumDies) begin
      clear_mask[DieIdxW'(die_clear_i)] = 1'b1;
    end
  end

  assign pg_kind_we = b_valid_q && (b_q.op == OP_PROGRAM || b_q.op == OP_PARITY
                                    || b_q.op == OP_ERASE || b_q.op == OP_REWRITE);
  assign pg_alloc = par_pop_o || erase_pop_o || (prog_pop_o && !prog_i.rewrite);

  // Die flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      busy_q <= '0;
      failed_q <= '0;
      excl_q <= '0;
      rd_nonempty_q <= '0;
      pg_nonempty_q <= '0;
      rec_valid_q <= '0;
      state_init_q <= '0;
      burst_q <= '0;
      par_q <= '0;
      burst_wr_q <= 1'b0;
      burst_wr_die_q <= '0;
      burst_wr_data_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (state_we) begin
        state_init_q[b_q.die] <= 1'b1;
      end
      busy_q <= (busy_q | busy_set_a) & ~busy_clr_a;
      if (clr_busy_b) begin
        busy_q[b_q.die] <= 1'b0;
      end
      failed_q <= failed_q | declare_mask;
      if (set_failed_b) begin
        failed_q[b_q.die] <= 1'b1;
      end
      // Keep a die excluded until firmware lifts it, and let a failure win over a
      // clear in the same cycle, because the failure is the newer event
      excl_q <= excl_q & ~clear_mask & ~declare_mask;
      if (set_excl_b) begin
        excl_q[b_q.die] <= 1'b1;
      end
      if (set_rd_ne) begin
        rd_nonempty_q[b_q.die] <= 1'b1;
      end else if (clr_rd_ne) begin
        rd_nonempty_q[b_q.die] <= 1'b0;
      end
      if (set_pg_ne) begin
        pg_nonempty_q[b_q.die] <= 1'b1;
      end else if (clr_pg_ne) begin
        pg_nonempty_q[b_q.die] <= 1'b0;
      end
      rec_valid_q[b_q.die] <= (rec_valid_span[b_q.die] | rec_set) & ~rec_clr;
      if (par_we) begin
        par_q[b_q.die] <= par_wdata;
      end
      // Write a burst count a cycle late from a holding register, so that the
      // state stage does not run on into the decode of 128 counters
      burst_wr_q <= burst_we;
      burst_wr_die_q <= b_q.die;
      burst_wr_data_q <= burst_wdata;
      if (burst_wr_q) begin
        burst_q[burst_wr_die_q] <= burst_wr_data_q;
      end
    end
  end

  // Pools, queue links, rewrite queue and parked reads
  mdn_sched_pools u_pools (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_alloc_host_i   (hrd_pop_o),
      .rd_alloc_addr_i   (ard_pop_o),
      .rd_alloc_recon_i  (rrd_pop_o),
      .rd_free_i         (rd_free_b),
      .rd_free_idx_i     (rd_free_b_idx),
      .rd_late_free_i    (rd_late_free_i),
      .rd_late_free_idx_i(c_info_q.rd_idx),
      .host_free_valid_o (host_free_valid),
      .host_free_idx_o   (host_free_idx),
      .addr_free_valid_o (addr_free_valid),
      .addr_free_idx_o   (addr_free_idx),
      .rd_count_o        (rd_count),
      .addr_other_count_o(addr_other_count),
      .pg_alloc_i        (pg_alloc),
      .pg_alloc_parity_i (par_pop_o),
      .pg_alloc_erase_i  (erase_pop_o),
      .pg_free_i         (pg_free_b),
      .pg_free_idx_i     (pg_free_b_idx),
      .pg_kind_we_i      (pg_kind_we),
      .pg_kind_idx_i     (b_q.pg_idx),
      .pg_kind_data_i    ((b_q.op != OP_ERASE) && (b_q.prog.kind == PK_DATA)),
      .pg_live_set_i     (pg_live_set),
      .pg_live_set_idx_i (b_q.pg_idx),
      .pg_live_clr_i     (pg_live_clr),
      .pg_live_clr_idx_i (b_pg_idx),
      .pg_await_set_i    (pg_await_set),
      .pg_await_set_idx_i(b_pg_idx),
      .pg_await_clr_i    (b_valid_q && b_q.op == OP_REWRITE),
      .pg_await_clr_idx_i(b_q.pg_idx),
      .pg_free_valid_o   (pg_free_valid),
      .pg_free_idx_o     (pg_free_idx),
      .pg_np_count_o     (pg_np_count),
      .pg_er_count_o     (pg_er_count),
      .pg_used_o         (pg_used),
      .pg_parity_o       (pg_parity),
      .pg_erase_o        (pg_erase),
      .pg_data_o         (pg_data),
      .pg_live_o         (pg_live),
      .pg_await_o        (pg_await),
      .rep_set_i         (rep_set),
      .rep_set_idx_i     (b_pg_idx),
      .rep_set_fail_i    (rep_set_fail),
      .rep_set_drain_i   (rep_set_drain),
      .rep_prog_pop_i    (rep_prog_pop),
      .rep_erase_pop_i   (rep_erase_pop),
      .rep_prog_valid_o  (rep_prog_valid),
      .rep_prog_idx_o    (rep_prog_idx),
      .rep_erase_valid_o (rep_erase_valid),
      .rep_erase_idx_o   (rep_erase_idx),
      .rep_prog_any_o    (rep_prog_any),
      .rep_erase_any_o   (rep_erase_any),
      .rep_owed_o        (rep_owed),
      .rep_fail_o        (rep_fail),
      .rep_drain_o       (rep_drain),
      .link_rd_en_i      (link_rd_en),
      .link_rd_idx_i     (link_rd_idx),
      .link_rd_data_o    (link_rdata),
      .link_wr_en_i      (link_wr_en),
      .link_wr_idx_i     (link_wr_idx),
      .link_wr_data_i    (link_wr_data),
      .pg_next_we_i      (pg_next_we),
      .pg_next_addr_i    (pg_next_addr),
      .pg_next_data_i    (pg_next_data),
      .pg_next_query_i   (st_pg_head),
      .pg_next_o         (pg_next),
      .rw_push_i         (rw_push),
      .rw_push_addr_i    (rw_push_addr),
      .rw_push_idx_i     (b_pg_idx),
      .rw_clear_i        (b_valid_q && b_q.op == OP_FAIL_CLEAR),
      .rw_clear_addr_i   (b_q.prog.addr),
      .rw_match_addr_i   (b_q.rd.addr),
      .rw_ref_idx_i      (b_pg_idx),
      .rw_hit_o          (rw_hit),
      .rw_pool_o         (rw_pool),
      .rw_ref_o          (rw_ref),
      .rw_room_o         (rw_room),
      .rw_clear_hit_o    (rw_clear_hit),
      .rw_clear_idx_o    (rw_clear_idx),
      .rw_ref_other_o    (rw_ref_other),
      .park_push_i       (park_push),
      .park_push_rd_i    (b_q.rd_idx),
      .park_push_die_i   (b_q.die),
      .park_push_wait_i  (park_wait_idx),
      .park_pop_i        (park_pop),
      .park_wake_i       (park_wake),
      .park_wake_idx_i   (park_wake_idx),
      .park_pick_valid_o (park_pick_valid),
      .park_pick_rd_o    (park_pick_rd),
      .park_pick_die_o   (park_pick_die),
      .park_free_count_o (park_free_count),
      .hold_push_i       (hold_push_i),
      .hold_push_rd_i    (c_info_q.rd_idx),
      .hold_push_mask_i  (hold_push_mask_i),
      .hold_push_failed_i(hold_push_failed_i),
      .hold_push_cpl_i   (hold_push_cpl_i),
      .hold_push_refresh_i(hold_push_refresh_i),
      .hold_push_recon_i (hold_push_recon_i),
      .hold_pop_i        (hold_pop),
      .hold_valid_o      (hold_valid),
      .hold_rd_o         (hold_rd),
      .hold_mask_o       (hold_mask),
      .hold_failed_o     (hold_failed),
      .hold_host_pop_i   (hold_host_pop),
      .hold_host_valid_o (hold_host_valid),
      .hold_host_rd_o    (hold_host_rd),
      .hold_host_refresh_o(hold_host_refresh),
      .hold_addr_pop_i   (hold_addr_pop),
      .hold_addr_valid_o (hold_addr_valid),
      .hold_addr_rd_o    (hold_addr_rd),
      .hold_addr_refresh_o(hold_addr_refresh),
      .hold_addr_mask_o  (hold_addr_mask),
      .hold_addr_recon_o (hold_addr_recon),
      .hold_recon_any_o  (hold_recon_any),
      .hold_host_cpl_any_o(hold_host_cpl_any),
      .hold_addr_cpl_any_o(hold_addr_cpl_any)
  );

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
      c_valid_q <= 1'b0;
      c_info_q <= '0;
      c_rewrite_q <= 1'b0;
      c_rewrite_idx_q <= '0;
      c_rewrite_desc_q <= '0;
      wr_valid_q <= 1'b0;
      wr_die_q <= '0;
      wr_state_q <= '0;
      wr_rec_q <= '0;
      pop_q <= 1'b0;
      pop_read_q <= 1'b0;
      pop_next_q <= 1'b0;
      pop_die_q <= '0;
      pop_state_q <= '0;
      pop_rec_q <= '0;
      fail_count_q <= '0;
      die_sel_q <= '0;
      sample_b_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid;
      b_q <= a_op;
      c_valid_q <= c_valid_d && (c_info_d.kind != OUT_REWRITE);
      c_info_q <= c_info_d;
      c_rewrite_q <= b_valid_q && (b_q.op == OP_REWRITE);
      c_rewrite_idx_q <= b_q.pg_idx;
      c_rewrite_desc_q <= b_q.prog;
      wr_valid_q <= state_wr_en;
      wr_die_q <= state_wr_die;
      wr_state_q <= state_wr_data;
      wr_rec_q <= rec_wr_data;
      pop_q <= dispatch_b && state_we;
      pop_read_q <= read_pop;
      pop_next_q <= read_pop && !clr_rd_ne;
      pop_die_q <= b_q.die;
      pop_state_q <= state_wdata;
      pop_rec_q <= rec_wdata;
      if (b_valid_q && 32'(b_q.die) == 32'(die_sel_i)) begin
        fail_count_q <= state_we ? state_wdata.fail_count : st_fail_count;
      end
      die_sel_q  <= die_sel_i;
      sample_b_q <= sample_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign b_use_o  = b_valid_q ? b_q.use_out : '0;
  assign b_chan_o = b_q.chan;
  assign c_chan_o = c_info_q.chan;

  // Queues the output stage may still push this cycle
  always_comb begin
    c_use_o = '0;
    if (c_valid_q) begin
      c_use_o.host = (c_info_q.kind == OUT_FORWARD) || (c_info_q.kind == OUT_RD_DONE)
          || (c_info_q.kind == OUT_HELD_CPL);
      c_use_o.addr = (c_info_q.kind == OUT_RD_DONE) || (c_info_q.kind == OUT_RD_DRAIN)
          || (c_info_q.kind == OUT_HELD_CPL);
      c_use_o.recon = (c_info_q.kind == OUT_RD_DONE) || (c_info_q.kind == OUT_RD_DRAIN)
          || (c_info_q.kind == OUT_RECON);
      c_use_o.prog = (c_info_q.kind == OUT_PG_DONE) || (c_info_q.kind == OUT_PG_DRAIN);
      c_use_o.erase = (c_info_q.kind == OUT_ER_DONE) || (c_info_q.kind == OUT_ER_DRAIN);
      c_use_o.refresh = (c_info_q.kind == OUT_RD_DONE) || (c_info_q.kind == OUT_HELD_CPL);
      c_use_o.chan = (c_info_q.kind == OUT_CHAN_RD) || (c_info_q.kind == OUT_CHAN_PG)
          || (c_info_q.kind == OUT_CHAN_ER);
    end
  end

  assign hold_valid_o = hold_recon_any;
  assign hold_host_cpl_o = hold_host_cpl_any;
  assign hold_addr_cpl_o = hold_addr_cpl_any;
  assign pg_np_count_o = pg_np_count;
  assign c_valid_o = c_valid_q;
  // A held host read is reconstructed in its own sector
  always_comb begin
    c_info_o = c_info_q;
    if (c_info_q.kind == OUT_RECON && 32'(c_info_q.rd_idx) < ReadPoolHostDepth) begin
      c_info_o.uncorr_mask = rd_desc_rdata.sector_mask;
    end
  end
  assign c_rd_desc_o = rd_desc_rdata;
  assign c_rd_handle_o = rd_handle_rdata;
  assign c_pg_desc_o = prog_desc_t'(pg_rdata);

  assign die_failed_mask_o = failed_q;
  assign die_excl_mask_o = failed_q | excl_q;
  // Show the count read for a new selection in its state stage, a cycle before
  // the register has it
  assign die_fail_count_o = sample_b_q ? st_fail_count : fail_count_q;
  assign idle_o = (rd_count == '0) && (pg_live == '0) && (rep_owed == '0) && (busy_q == '0) && !c_valid_q
      && !c_rewrite_q && (!b_valid_q || b_q.op == OP_SAMPLE);
  always_comb begin
    for (int unsigned die = 0; die < NumDies; die++) begin
      rec_full_o[die] = &rec_valid_q[die];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_INIT(mdn_sched_core_state_fits, $bits(die_state_t) == DieStateW)
  `MDN_ASSERT_INIT(mdn_sched_core_desc_fits, $bits(rd_desc_t) == 64)
  `MDN_ASSERT_INIT(mdn_sched_core_links_fit, LinkLanes * LinkWords >= ReadPoolDepth)

  `MDN_ASSERT(mdn_sched_core_pop_port, pop_q |-> !(state_we && !dispatch_b) && !rd_next_we)
  `MDN_ASSERT(mdn_sched_core_pop_next,
              pop_q |-> !b_valid_q || b_q.op == OP_DISPATCH || b_q.op == OP_SAMPLE)
  `MDN_ASSERT(mdn_sched_core_pop_die, pop_q && dispatch_b |-> b_q.die != pop_die_q)
  `MDN_ASSERT(mdn_sched_core_dispatch_writes, dispatch_b |-> state_we)
  `MDN_ASSERT(mdn_sched_core_host_port, !(host_we && host_re))
  `MDN_ASSERT(mdn_sched_core_host_class, host_we |-> 32'(b_q.rd_idx) < ReadPoolHostDepth)
  `MDN_ASSERT(mdn_sched_core_addr_class, addr_we |-> 32'(b_q.rd_idx) >= ReadPoolHostDepth)
  `MDN_ASSERT_INIT(mdn_sched_core_pg_fits, $bits(prog_desc_t) == PgWordW)

  `MDN_ASSERT(
      mdn_sched_core_rewrite_held,
      b_valid_q && b_q.op == OP_REWRITE |-> pg_used[b_q.pg_idx] && !pg_live[b_q.pg_idx] && pg_await[b_q.pg_idx])
  `MDN_ASSERT(mdn_sched_core_sample_next,
              sample_valid |=> sample_b_q && b_valid_q && b_q.op == OP_SAMPLE)
  `MDN_ASSERT_KNOWN(mdn_sched_core_a_valid_known, a_valid)
  `MDN_COVER(mdn_sched_core_cover_forward, c_valid_q && c_info_q.kind == OUT_FORWARD)
  `MDN_COVER(mdn_sched_core_cover_park, park_push)
  `MDN_ASSERT(mdn_sched_core_rewrite_reported,
              b_valid_q && b_q.op == OP_REWRITE |-> !rep_owed[b_q.pg_idx])
  `MDN_ASSERT(mdn_sched_core_report_drained,
              b_valid_q && b_q.op == OP_REPORT |-> !pg_live[b_q.pg_idx] && pg_used[b_q.pg_idx])
  `MDN_COVER(mdn_sched_core_cover_report_owed, rep_set)
  `MDN_COVER(mdn_sched_core_cover_report_late, b_valid_q && b_q.op == OP_REPORT)
  `MDN_COVER(mdn_sched_core_cover_held_cpl, b_valid_q && b_q.op == OP_HELD_CPL)
  `MDN_ASSERT(mdn_sched_core_pend_port, pend_rd_i |-> !a_valid)
  `MDN_ASSERT(mdn_sched_core_pend_die, pend_rd_i |-> 32'(pend_rd_die_i) < NumDies)
  `MDN_COVER(mdn_sched_core_cover_bypass, b_valid_q && wr_valid_q && wr_die_q == b_q.die)

endmodule
