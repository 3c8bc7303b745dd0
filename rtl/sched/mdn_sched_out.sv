// Scheduler output queues

`include "mdn_assert.svh"

module mdn_sched_out
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Room for the operations in flight
    input  out_use_t                   b_use_i,
    input  logic     [   ChanIdxW-1:0] b_chan_i,
    input  out_use_t                   c_use_i,
    input  logic     [   ChanIdxW-1:0] c_chan_i,
    output out_use_t                   space_o,
    output logic                       rep_room_prog_o,
    output logic                       rep_room_erase_o,
    output logic     [NumChannels-1:0] chan_space_o,

    // Operation and the descriptor words read for it
    input logic       c_valid_i,
    input out_info_t  c_info_i,
    input rd_desc_t   c_rd_desc_i,
    input handles_t   c_rd_handle_i,
    input prog_desc_t c_pg_desc_i,

    // Reads freed here or held until their queues have room, and the queues that held reads
    // still owe
    input  logic                      hold_valid_i,
    input  logic                      hold_host_cpl_i,
    input  logic                      hold_addr_cpl_i,
    output logic                      rd_late_free_o,
    output logic                      hold_push_o,
    output logic [SectorsPerPage-1:0] hold_push_mask_o,
    output logic                      hold_push_failed_o,
    output logic                      hold_push_cpl_o,
    output logic                      hold_push_refresh_o,
    output logic                      hold_push_recon_o,

    // Ports
    output logic                         host_cpl_valid_o,
    input  logic                         host_cpl_ready_i,
    output rd_cpl_t                      host_cpl_o,
    output logic                         addr_cpl_valid_o,
    input  logic                         addr_cpl_ready_i,
    output rd_cpl_t                      addr_cpl_o,
    output logic                         recon_valid_o,
    input  logic                         recon_ready_i,
    output recon_req_t                   recon_o,
    output logic                         prog_cpl_valid_o,
    input  logic                         prog_cpl_ready_i,
    output prog_cpl_t                    prog_cpl_o,
    output logic                         erase_cpl_valid_o,
    input  logic                         erase_cpl_ready_i,
    output erase_cpl_t                   erase_cpl_o,
    output logic                         refresh_valid_o,
    input  logic                         refresh_ready_i,
    output sb_flag_t                     refresh_o,
    output logic       [NumChannels-1:0] chan_cmd_valid_o,
    input  logic       [NumChannels-1:0] chan_cmd_ready_i,
    output chan_cmd_t  [NumChannels-1:0] chan_cmd_o,
    output logic                         gc_fwd_valid_o,
    output logic       [    HandleW-1:0] gc_fwd_handle_o,
    output logic                         die_fail_evt_o,
    output logic       [       DieW-1:0] die_fail_evt_die_o,
    output logic                         evt_read_o,
    output logic                         evt_program_o,
    output logic                         evt_erase_o,
    output logic                         err_valid_o,
    input  logic                         err_ready_i,
    output err_entry_t                   err_o,
    output logic                         idle_o
);

  localparam int unsigned CplDepth = 4;
  localparam int unsigned SideDepth = 2;
  localparam int unsigned ChanDepth = 2;
  localparam int unsigned ErrDepth = 4;
  localparam int unsigned CplCountW = $clog2(CplDepth + 1);
  localparam int unsigned SideCountW = $clog2(SideDepth + 1);
  localparam int unsigned ChanCountW = $clog2(ChanDepth + 1);
  localparam int unsigned ErrCountW = $clog2(ErrDepth + 1);
  localparam int unsigned DropCountW = 16;

  logic                                         host_push;
  rd_cpl_t                                      host_data;
  logic                                         host_push_ready;
  logic       [  CplCountW-1:0]                 host_count;
  logic                                         addr_push;
  rd_cpl_t                                      addr_data;
  logic                                         addr_push_ready;
  logic       [  CplCountW-1:0]                 addr_count;
  logic                                         prog_push;
  prog_cpl_t                                    prog_data;
  logic                                         prog_push_ready;
  logic       [  CplCountW-1:0]                 prog_count;
  logic                                         erase_push;
  erase_cpl_t                                   erase_data;
  logic                                         erase_push_ready;
  logic       [ SideCountW-1:0]                 erase_count;
  logic                                         refresh_push;
  sb_flag_t                                     refresh_data;
  logic                                         refresh_push_ready;
  logic       [ SideCountW-1:0]                 refresh_count;
  logic                                         recon_push;
  recon_rec_t                                   recon_data;
  logic                                         recon_push_ready;
  logic       [ SideCountW-1:0]                 recon_count;
  logic                                         recon_head_valid;
  recon_rec_t                                   recon_head;
  logic                                         recon_pop;
  logic                                         chan_push;
  chan_cmd_t                                    chan_data;
  logic       [NumChannels-1:0]                 chan_push_ready;
  logic       [NumChannels-1:0][ChanCountW-1:0] chan_count;
  logic                                         err_push;
  err_entry_t                                   err_data;
  logic                                         err_push_ready;
  logic       [  ErrCountW-1:0]                 err_count;
  logic                                         err_primary;
  err_entry_t                                   err_primary_data;
  logic                                         err_hold_q;
  err_entry_t                                   err_hold_data_q;
  logic       [ DropCountW-1:0]                 err_drop_count_q;

  // ---------------------------------------------------------------------------
  // Room check
  // ---------------------------------------------------------------------------

  function automatic logic room(int unsigned count, logic in_b, logic in_c, int unsigned depth);
    return (count + (in_b ? 1 : 0) + (in_c ? 1 : 0)) < depth;
  endfunction

  always_comb begin
    space_o = '0;
    space_o.host = room(32'(host_count), b_use_i.host, c_use_i.host, CplDepth);
    space_o.addr = room(32'(addr_count), b_use_i.addr, c_use_i.addr, CplDepth);
    space_o.prog = room(32'(prog_count), b_use_i.prog, c_use_i.prog, CplDepth);
    space_o.erase = room(32'(erase_count), b_use_i.erase, c_use_i.erase, SideDepth);
    space_o.refresh = room(32'(refresh_count), b_use_i.refresh, c_use_i.refresh, SideDepth);
    space_o.recon = room(32'(recon_count), b_use_i.recon, c_use_i.recon, SideDepth);
    space_o.chan = 1'b1;
    // Room for a report in the state stage, behind the operation in the output stage only
    rep_room_prog_o = room(32'(prog_count), 1'b0, c_use_i.prog, CplDepth);
    rep_room_erase_o = room(32'(erase_count), 1'b0, c_use_i.erase, SideDepth);
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      chan_space_o[ch] = room(
        32'(chan_count[ch]),
        b_use_i.chan && (32'(b_chan_i) == ch),
        c_use_i.chan && (32'(c_chan_i) == ch),
        ChanDepth
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Build the outputs of one operation
  // ---------------------------------------------------------------------------

  logic       [SectorsPerPage-1:0] rd_mask;
  logic       [SectorsPerPage-1:0] bad_mask;
  logic                            status_ok;
  page_addr_t                      rd_page;
  logic                            rd_end;
  logic                            rd_host;
  logic                            cpl_need;
  logic                            refresh_need;
  logic                            cpl_direct;
  logic                            cpl_owed;
  logic                            recon_need;
  logic                            recon_direct;
  logic                            held_host;

  assign rd_mask = c_rd_desc_i.sector_mask;
  assign status_ok = (c_info_i.status == CST_OK) || (c_info_i.status == CST_CORR_HIGH);
  assign rd_page = '{die: c_info_i.die, block: c_rd_desc_i.block, page: c_rd_desc_i.page};

  // A read's completion (with its refresh flag) and then its reconstruction requests go at
  // once only when their queues have room and no held read owes the same queue, so that no
  // held read waits forever. What cannot go is kept in the read's pool entry, and the
  // completion or drain never waits for a queue.
  assign rd_end = c_valid_i && (c_info_i.kind == OUT_RD_DONE || c_info_i.kind == OUT_RD_DRAIN);
  assign rd_host = (c_rd_desc_i.src == RSRC_HOST);
  assign cpl_need = rd_end && (!rd_host || (bad_mask == '0));
  assign refresh_need = cpl_need && (bad_mask == '0) && (c_info_i.status == CST_CORR_HIGH);
  assign cpl_direct = cpl_need
      && (rd_host ? (host_push_ready && !hold_host_cpl_i) : (addr_push_ready && !hold_addr_cpl_i))
      && (!refresh_need || refresh_push_ready);
  assign cpl_owed = cpl_need && !cpl_direct;
  assign recon_need = rd_end && (bad_mask != '0) && (c_rd_desc_i.src != RSRC_RECON);
  assign recon_direct = recon_need && !cpl_owed && !hold_valid_i && recon_push_ready;

  assign hold_push_o = cpl_owed || (recon_need && !recon_direct);
  assign hold_push_mask_o = bad_mask;
  assign hold_push_failed_o = (c_info_i.kind == OUT_RD_DRAIN);
  assign hold_push_cpl_o = cpl_owed;
  assign hold_push_refresh_o = refresh_need && cpl_owed;
  assign hold_push_recon_o = recon_need && !recon_direct;
  assign rd_late_free_o = rd_end && c_info_i.rd_late_free && !hold_push_o;

  // A held completion of the host class, by its pool index
  assign held_host = 32'(c_info_i.rd_idx) < ReadPoolHostDepth;

  always_comb begin
    unique case (c_info_i.status)
      CST_OK, CST_CORR_HIGH: bad_mask = '0;
      CST_UNCORR: bad_mask = c_info_i.uncorr_mask & rd_mask;
      default: bad_mask = rd_mask;
    endcase
    if (c_info_i.kind == OUT_RD_DRAIN) begin
      bad_mask = rd_mask;
    end
  end

  always_comb begin
    host_push = 1'b0;
    host_data = '0;
    addr_push = 1'b0;
    addr_data = '0;
    prog_push = 1'b0;
    prog_data = '0;
    erase_push = 1'b0;
    erase_data = '0;
    refresh_push = 1'b0;
    refresh_data = '0;
    recon_push = 1'b0;
    recon_data = '0;
    chan_push = 1'b0;
    chan_data = '0;
    err_primary = 1'b0;
    err_primary_data = '0;
    gc_fwd_valid_o = 1'b0;
    gc_fwd_handle_o = '0;
    evt_read_o = 1'b0;
    evt_program_o = 1'b0;
    evt_erase_o = 1'b0;

    // Common fields
    host_data.src = c_rd_desc_i.src;
    host_data.ctx = c_rd_desc_i.ctx;
    host_data.status = RD_OK;
    addr_data.src = c_rd_desc_i.src;
    addr_data.ctx = c_rd_desc_i.ctx;
    addr_data.status = (bad_mask != '0) ? RD_UNCORR : RD_OK;
    addr_data.uncorr_mask = bad_mask;
    recon_data.src = c_rd_desc_i.src;
    recon_data.ctx = c_rd_desc_i.ctx;
    recon_data.die = c_rd_desc_i.die;
    recon_data.block = c_rd_desc_i.block;
    recon_data.page = c_rd_desc_i.page;
    recon_data.mask = bad_mask;
    recon_data.handle = c_rd_handle_i;
    recon_data.die_failed = (c_info_i.kind == OUT_RD_DRAIN);
    chan_data.way = c_info_i.way;
    prog_data.desc = c_pg_desc_i;
    erase_data.die = c_pg_desc_i.addr.die;
    erase_data.block = c_pg_desc_i.addr.block;

    if (c_valid_i) begin
      unique case (c_info_i.kind)
        OUT_CHAN_RD: begin
          chan_push = 1'b1;
          evt_read_o = 1'b1;
          chan_data.op = CH_READ;
          chan_data.block = c_rd_desc_i.block;
          chan_data.page = c_rd_desc_i.page;
          chan_data.sector_mask = rd_mask;
          chan_data.handle = c_rd_handle_i;
        end

        OUT_CHAN_PG: begin
          chan_push = 1'b1;
          evt_program_o = 1'b1;
          chan_data.op = CH_PROGRAM;
          chan_data.block = c_pg_desc_i.addr.block;
          chan_data.page = c_pg_desc_i.addr.page;
          chan_data.sector_mask = '1;
          chan_data.handle = c_pg_desc_i.handle;
        end

        OUT_CHAN_ER: begin
          chan_push = 1'b1;
          evt_erase_o = 1'b1;
          chan_data.op = CH_ERASE;
          chan_data.block = c_pg_desc_i.addr.block;
        end

        OUT_FORWARD: begin
          host_push = 1'b1;
          host_data.src = RSRC_HOST;
          host_data.ctx = c_info_i.fwd_ctx;
          host_data.status = RD_FORWARD;
          host_data.fwd_handle = c_pg_desc_i.handle[c_info_i.fwd_sector];
          host_data.fwd_gc = (c_pg_desc_i.stream == STREAM_GC);
          gc_fwd_valid_o = (c_pg_desc_i.stream == STREAM_GC);
          gc_fwd_handle_o = c_pg_desc_i.handle[c_info_i.fwd_sector];
        end

        OUT_RD_DONE, OUT_RD_DRAIN: begin
          // Failed sectors go to reconstruction, except the reconstruction's own reads
          recon_push = recon_direct;
          host_push = cpl_direct && rd_host;
          addr_push = cpl_direct && !rd_host;
          refresh_push = cpl_direct && refresh_need;
          refresh_data = '{sb: c_rd_desc_i.block, flag: SF_REFRESH};
          err_primary = (bad_mask != '0) && (c_info_i.kind == OUT_RD_DONE);
          err_primary_data = '{src: ERR_SRC_SCHED, code: ERR_UNCORR, info: 32'(rd_page)};
        end

        OUT_HELD_CPL: begin
          // The completion a held read owes, with the failed sectors it kept
          host_push = held_host;
          addr_push = !held_host;
          addr_data.status = (c_info_i.uncorr_mask != '0) ? RD_UNCORR : RD_OK;
          addr_data.uncorr_mask = c_info_i.uncorr_mask;
          refresh_push = (c_info_i.status == CST_CORR_HIGH);
          refresh_data = '{sb: c_rd_desc_i.block, flag: SF_REFRESH};
        end

        OUT_RECON: begin
          recon_push = 1'b1;
          recon_data.mask = c_info_i.uncorr_mask;
          recon_data.die_failed = c_info_i.recon_failed;
        end

        OUT_PG_DONE: begin
          // A completion logs its errors, and its report leaves now or later from the pool
          prog_push = !c_info_i.report_owed;
          prog_data.status = status_ok ? PS_OK : PS_FAIL;
          err_primary = (!status_ok || c_info_i.rewrite_full) && !c_info_i.report_late;
          err_primary_data = '{
              src: ERR_SRC_SCHED,
              code: c_info_i.rewrite_full ? ErrRewriteFull : ERR_PROG_FAIL,
              info: 32'(c_pg_desc_i.addr)
          };
        end

        OUT_PG_DRAIN: begin
          prog_push = !c_info_i.report_owed;
          prog_data.status = PS_DIE_FAIL;
          err_primary = c_info_i.rewrite_full && !c_info_i.report_late;
          err_primary_data = '{
              src: ERR_SRC_SCHED,
              code: ErrRewriteFull,
              info: 32'(c_pg_desc_i.addr)
          };
        end

        OUT_ER_DONE, OUT_ER_DRAIN: begin
          erase_push = !c_info_i.report_owed;
          erase_data.ok = (c_info_i.kind == OUT_ER_DONE) && status_ok;
          err_primary = (c_info_i.kind == OUT_ER_DONE) && !status_ok && !c_info_i.report_late;
          err_primary_data = '{
              src: ERR_SRC_SCHED,
              code: ERR_ERASE_FAIL,
              info: 32'({c_pg_desc_i.addr.die, c_pg_desc_i.addr.block})
          };
        end

        OUT_SPURIOUS: begin
          err_primary = 1'b1;
          err_primary_data = '{
              src: ERR_SRC_SCHED,
              code: ErrSpuriousCpl,
              info: 32'({c_info_i.chan, c_info_i.way})
          };
        end

        default: begin
        end
      endcase
    end
  end

  assign die_fail_evt_o = c_valid_i && c_info_i.die_fail_evt;
  assign die_fail_evt_die_o = c_info_i.die;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  mdn_fifo #(
      .Width($bits(rd_cpl_t)),
      .Depth(CplDepth)
  ) u_host_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(host_push),
      .push_ready_o(host_push_ready),
      .push_data_i (host_data),
      .pop_valid_o (host_cpl_valid_o),
      .pop_ready_i (host_cpl_ready_i),
      .pop_data_o  (host_cpl_o),
      .count_o     (host_count)
  );

  mdn_fifo #(
      .Width($bits(rd_cpl_t)),
      .Depth(CplDepth)
  ) u_addr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(addr_push),
      .push_ready_o(addr_push_ready),
      .push_data_i (addr_data),
      .pop_valid_o (addr_cpl_valid_o),
      .pop_ready_i (addr_cpl_ready_i),
      .pop_data_o  (addr_cpl_o),
      .count_o     (addr_count)
  );

  mdn_fifo #(
      .Width($bits(prog_cpl_t)),
      .Depth(CplDepth)
  ) u_prog_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(prog_push),
      .push_ready_o(prog_push_ready),
      .push_data_i (prog_data),
      .pop_valid_o (prog_cpl_valid_o),
      .pop_ready_i (prog_cpl_ready_i),
      .pop_data_o  (prog_cpl_o),
      .count_o     (prog_count)
  );

  mdn_fifo #(
      .Width($bits(erase_cpl_t)),
      .Depth(SideDepth)
  ) u_erase_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(erase_push),
      .push_ready_o(erase_push_ready),
      .push_data_i (erase_data),
      .pop_valid_o (erase_cpl_valid_o),
      .pop_ready_i (erase_cpl_ready_i),
      .pop_data_o  (erase_cpl_o),
      .count_o     (erase_count)
  );

  mdn_fifo #(
      .Width($bits(sb_flag_t)),
      .Depth(SideDepth)
  ) u_refresh_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(refresh_push),
      .push_ready_o(refresh_push_ready),
      .push_data_i (refresh_data),
      .pop_valid_o (refresh_valid_o),
      .pop_ready_i (refresh_ready_i),
      .pop_data_o  (refresh_o),
      .count_o     (refresh_count)
  );

  mdn_fifo #(
      .Width($bits(recon_rec_t)),
      .Depth(SideDepth)
  ) u_recon_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(recon_push),
      .push_ready_o(recon_push_ready),
      .push_data_i (recon_data),
      .pop_valid_o (recon_head_valid),
      .pop_ready_i (recon_pop),
      .pop_data_o  (recon_head),
      .count_o     (recon_count)
  );

  for (genvar ch = 0; ch < NumChannels; ch++) begin : gen_chan
    logic push_here;

    assign push_here = chan_push && (32'(c_info_i.chan) == ch);

    mdn_fifo #(
        .Width($bits(chan_cmd_t)),
        .Depth(ChanDepth)
    ) u_chan_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_here),
        .push_ready_o(chan_push_ready[ch]),
        .push_data_i (chan_data),
        .pop_valid_o (chan_cmd_valid_o[ch]),
        .pop_ready_i (chan_cmd_ready_i[ch]),
        .pop_data_o  (chan_cmd_o[ch]),
        .count_o     (chan_count[ch])
    );

    `MDN_ASSERT(mdn_sched_out_chan_room, push_here |-> chan_push_ready[ch])
  end

  // ---------------------------------------------------------------------------
  // Reconstruction requests, one per failed sector
  // ---------------------------------------------------------------------------

  logic [SectorsPerPage-1:0] recon_sent_q;
  logic [SectorsPerPage-1:0] recon_left;
  logic [SectorsPerPage-1:0] recon_bit;
  logic [       SectorW-1:0] recon_sector;

  assign recon_left = recon_head.mask & ~recon_sent_q;

  always_comb begin
    recon_bit = '0;
    recon_sector = '0;
    for (int sec = SectorsPerPage - 1; sec >= 0; sec--) begin
      if (recon_left[sec]) begin
        recon_bit = SectorsPerPage'(1) << sec;
        recon_sector = SectorW'(sec);
      end
    end
  end

  assign recon_valid_o = recon_head_valid && (recon_left != '0);
  assign recon_o = '{
          src: recon_head.src,
          ctx: recon_head.ctx,
          addr: '{
              die: recon_head.die,
              block: recon_head.block,
              page: recon_head.page,
              sector: recon_sector
          },
          handle: recon_head.handle[recon_sector],
          die_failed: recon_head.die_failed
      };
  assign recon_pop = recon_head_valid
      && ((recon_left == '0) || (recon_ready_i && recon_left == recon_bit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recon_sent_q <= '0;
    end else if (recon_pop) begin
      recon_sent_q <= '0;
    end else if (recon_valid_o && recon_ready_i) begin
      recon_sent_q <= recon_sent_q | recon_bit;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log, with a holding register for the second entry of an operation
  // ---------------------------------------------------------------------------

  logic       die_fail_log;
  err_entry_t die_fail_entry;
  logic       err_lost;

  assign die_fail_log = c_valid_i && c_info_i.die_fail_evt;
  assign die_fail_entry = '{src: ERR_SRC_SCHED, code: ERR_DIE_FAILED, info: 32'(c_info_i.die)};
  assign err_push = err_primary || err_hold_q;
  assign err_data = err_primary ? err_primary_data : err_hold_data_q;

  // Count entries lost to a full log or to an overwritten holding register
  assign err_lost = (err_push && !err_push_ready) || (die_fail_log && err_primary && err_hold_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q <= 1'b0;
      err_hold_data_q <= '0;
      err_drop_count_q <= '0;
    end else begin
      if (err_lost && err_drop_count_q != '1) begin
        err_drop_count_q <= err_drop_count_q + 1'b1;
      end
      if (die_fail_log) begin
        err_hold_q <= 1'b1;
        err_hold_data_q <= die_fail_entry;
      end else if (!err_primary) begin
        err_hold_q <= 1'b0;
      end
    end
  end

  mdn_fifo #(
      .Width($bits(err_entry_t)),
      .Depth(ErrDepth)
  ) u_err_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(err_push && err_push_ready),
      .push_ready_o(err_push_ready),
      .push_data_i (err_data),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (err_count)
  );

  logic unused_out;
  assign unused_out = ^{c_rd_desc_i.spare, err_count};

  assign idle_o = !host_cpl_valid_o && !addr_cpl_valid_o && !prog_cpl_valid_o
      && !erase_cpl_valid_o && !refresh_valid_o && !recon_head_valid && (chan_cmd_valid_o == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT(mdn_sched_out_host_room, host_push |-> host_push_ready)
  `MDN_ASSERT(mdn_sched_out_addr_room, addr_push |-> addr_push_ready)
  `MDN_ASSERT(mdn_sched_out_prog_room, prog_push |-> prog_push_ready)
  `MDN_ASSERT(mdn_sched_out_erase_room, erase_push |-> erase_push_ready)
  `MDN_ASSERT(mdn_sched_out_refresh_room, refresh_push |-> refresh_push_ready)
  `MDN_ASSERT(mdn_sched_out_recon_room, recon_push |-> recon_push_ready)
  `MDN_ASSERT(mdn_sched_out_recon_mask, recon_push |-> recon_data.mask != '0)
  `MDN_ASSERT(mdn_sched_out_hold_mask, hold_push_recon_o |-> hold_push_mask_o != '0)
  `MDN_ASSERT(mdn_sched_out_hold_kept, hold_push_o |-> c_info_i.rd_late_free)
  `MDN_ASSERT(mdn_sched_out_hold_what, hold_push_o |-> hold_push_cpl_o || hold_push_recon_o)
  `MDN_ASSERT(mdn_sched_out_hold_order, recon_push && rd_end |-> !cpl_owed)
  `MDN_ASSERT(mdn_sched_out_host_once, !(hold_push_cpl_o && hold_push_recon_o && rd_host))
  `MDN_ASSERT(mdn_sched_out_report_one_way,
              c_valid_i |-> !(c_info_i.report_owed && c_info_i.report_late))
  `MDN_ASSERT(mdn_sched_out_report_kind, c_valid_i && (c_info_i.report_owed || c_info_i.report_late)
              |-> c_info_i.kind inside {OUT_PG_DONE, OUT_PG_DRAIN, OUT_ER_DONE, OUT_ER_DRAIN})
  `MDN_COVER(mdn_sched_out_cover_cpl_owed, cpl_owed)
  `MDN_COVER(mdn_sched_out_cover_cpl_and_recon_owed, cpl_owed && recon_need)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_recon, recon_valid_o, recon_ready_i, recon_o)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_host, host_cpl_valid_o, host_cpl_ready_i, host_cpl_o)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_addr, addr_cpl_valid_o, addr_cpl_ready_i, addr_cpl_o)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_prog, prog_cpl_valid_o, prog_cpl_ready_i, prog_cpl_o)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_erase, erase_cpl_valid_o, erase_cpl_ready_i, erase_cpl_o)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_refresh, refresh_valid_o, refresh_ready_i, refresh_o)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_out_err, err_valid_o, err_ready_i, err_o)
  `MDN_COVER(mdn_sched_out_cover_err_drop, err_push && !err_push_ready)

endmodule
