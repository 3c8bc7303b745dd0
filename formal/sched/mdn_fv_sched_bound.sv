// Completion bound proof harness

module mdn_fv_sched_bound
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    // Commands offered to the scheduler and not yet answered
    parameter int unsigned InFlightMax = 2,
    // Cycles a channel command waits for ready at most
    parameter int unsigned ChanReadyMax = 2,
    // Cycles from dispatch until a channel offers the completion at most
    parameter int unsigned NandLatencyMax = 4,
    // Cycles an output waits for ready at most
    parameter int unsigned PortReadyMax = 2,
    // Cycles from the offer of the tracked command to its answer at most
    parameter int unsigned Bound = 40,
    // Wait of the tracked command that the cover run must reach
    parameter int unsigned CoverAge = 20,
    localparam int unsigned NumPorts = 6,
    localparam int unsigned PortIdxW = 3,
    localparam int unsigned NumOutputs = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic [   NumPorts-1:0]                     load_i,
    input logic [   NumPorts-1:0][       DieIdxW-1:0] die_i,
    input logic [   NumPorts-1:0]                     block_i,
    input logic [   NumPorts-1:0][SectorsPerPage-1:0] mask_i,
    input logic [   NumPorts-1:0][               1:0] kind_i,
    input logic                                       watch_load_i,
    input logic [   PortIdxW-1:0]                     watch_port_i,
    input logic                                       declare_i,
    input logic [    DieIdxW-1:0]                     declare_die_i,
    input logic [NumChannels-1:0]                     chan_ready_i,
    input logic [NumChannels-1:0]                     cpl_load_i,
    input logic [NumChannels-1:0][       WayIdxW-1:0] cpl_way_i,
    input logic [NumChannels-1:0][               2:0] cpl_status_i,
    input logic [NumChannels-1:0][SectorsPerPage-1:0] cpl_mask_i,
    input logic [ NumOutputs-1:0]                     out_ready_i,
    input logic                                       err_ready_i
);

  localparam int unsigned CountW = 8;
  localparam int unsigned AgeW = 6;

  // Input ports in the order of the request registers
  localparam int unsigned PortHost = 0;
  localparam int unsigned PortAddr = 1;
  localparam int unsigned PortRecon = 2;
  localparam int unsigned PortProg = 3;
  localparam int unsigned PortParity = 4;
  localparam int unsigned PortErase = 5;

  // Outputs in the order of the ready choices
  localparam int unsigned OutHost = 0;
  localparam int unsigned OutAddr = 1;
  localparam int unsigned OutRecon = 2;
  localparam int unsigned OutProg = 3;
  localparam int unsigned OutErase = 4;
  localparam int unsigned OutRefresh = 5;

  // The marker bit of an erase lies above every block of the build
  localparam int unsigned EraseMarkBit = BlockW - 1;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Choose the read burst once
  logic [7:0] read_burst_q;

  always_ff @(posedge clk_i) begin
    read_burst_q <= read_burst_q;
  end

  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.read_burst = read_burst_q;
  end

  // ---------------------------------------------------------------------------
  // Scheduler under proof
  // ---------------------------------------------------------------------------

  logic host_rd_valid;
  logic host_rd_ready;
  rd_req_t host_rd;
  logic host_cpl_valid;
  rd_cpl_t host_cpl;
  logic addr_rd_valid;
  logic addr_rd_ready;
  rd_req_t addr_rd;
  logic addr_cpl_valid;
  rd_cpl_t addr_cpl;
  logic recon_rd_valid;
  logic recon_rd_ready;
  rd_req_t recon_rd;
  logic recon_valid;
  recon_req_t recon;
  logic prog_valid;
  logic prog_ready;
  prog_desc_t prog;
  logic par_valid;
  logic par_ready;
  prog_desc_t par;
  logic prog_cpl_valid;
  prog_cpl_t prog_cpl;
  logic erase_valid;
  logic erase_ready;
  erase_req_t erase;
  logic erase_cpl_valid;
  erase_cpl_t erase_cpl;
  logic refresh_valid;
  sb_flag_t refresh;
  logic [NumOutputs-1:0] out_ready;
  logic [NumChannels-1:0] chan_cmd_valid;
  logic [NumChannels-1:0] chan_cmd_ready;
  chan_cmd_t [NumChannels-1:0] chan_cmd;
  logic [NumChannels-1:0] chan_cpl_valid;
  logic [NumChannels-1:0] chan_cpl_ready;
  chan_cpl_t [NumChannels-1:0] chan_cpl;
  logic declare_valid;
  logic [DieW-1:0] declare_die;
  logic [NumDies-1:0] failed_mask;
  logic [NumDies-1:0] excl_mask;
  logic fail_evt;
  logic [DieW-1:0] fail_evt_die;
  logic [7:0] fail_count;
  logic gc_fwd_valid;
  logic [HandleW-1:0] gc_fwd_handle;
  logic fail_clear_ready;
  logic evt_read;
  logic evt_program;
  logic evt_erase;
  logic idle;
  logic err_valid;
  err_entry_t err;

  mdn_sched u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .host_rd_valid_i    (host_rd_valid),
      .host_rd_ready_o    (host_rd_ready),
      .host_rd_i          (host_rd),
      .host_cpl_valid_o   (host_cpl_valid),
      .host_cpl_ready_i   (out_ready[OutHost]),
      .host_cpl_o         (host_cpl),
      .addr_rd_valid_i    (addr_rd_valid),
      .addr_rd_ready_o    (addr_rd_ready),
      .addr_rd_i          (addr_rd),
      .addr_cpl_valid_o   (addr_cpl_valid),
      .addr_cpl_ready_i   (out_ready[OutAddr]),
      .addr_cpl_o         (addr_cpl),
      .recon_rd_valid_i   (recon_rd_valid),
      .recon_rd_ready_o   (recon_rd_ready),
      .recon_rd_i         (recon_rd),
      .recon_valid_o      (recon_valid),
      .recon_ready_i      (out_ready[OutRecon]),
      .recon_o            (recon),
      .prog_valid_i       (prog_valid),
      .prog_ready_o       (prog_ready),
      .prog_i             (prog),
      .par_prog_valid_i   (par_valid),
      .par_prog_ready_o   (par_ready),
      .par_prog_i         (par),
      .prog_cpl_valid_o   (prog_cpl_valid),
      .prog_cpl_ready_i   (out_ready[OutProg]),
      .prog_cpl_o         (prog_cpl),
      .fail_clear_valid_i (1'b0),
      .fail_clear_ready_o (fail_clear_ready),
      .fail_clear_i       ('0),
      .pend_req_valid_i   (1'b0),
      .pend_req_ready_o   (),
      .pend_req_i         ('0),
      .pend_rsp_valid_o   (),
      .pend_rsp_pending_o (),
      .pend_rsp_program_o (),
      .erase_valid_i      (erase_valid),
      .erase_ready_o      (erase_ready),
      .erase_i            (erase),
      .erase_cpl_valid_o  (erase_cpl_valid),
      .erase_cpl_ready_i  (out_ready[OutErase]),
      .erase_cpl_o        (erase_cpl),
      .gc_fwd_valid_o     (gc_fwd_valid),
      .gc_fwd_handle_o    (gc_fwd_handle),
      .refresh_valid_o    (refresh_valid),
      .refresh_ready_i    (out_ready[OutRefresh]),
      .refresh_o          (refresh),
      .chan_cmd_valid_o   (chan_cmd_valid),
      .chan_cmd_ready_i   (chan_cmd_ready),
      .chan_cmd_o         (chan_cmd),
      .chan_cpl_valid_i   (chan_cpl_valid),
      .chan_cpl_ready_o   (chan_cpl_ready),
      .chan_cpl_i         (chan_cpl),
      .die_declare_valid_i(declare_valid),
      .die_declare_i      (declare_die),
      .die_clear_valid_i  (1'b0),
      .die_clear_i        ('0),
      .die_failed_mask_o  (failed_mask),
      .die_excl_mask_o    (excl_mask),
      .die_fail_evt_o     (fail_evt),
      .die_fail_evt_die_o (fail_evt_die),
      .die_sel_i          ('0),
      .die_fail_count_o   (fail_count),
      .evt_read_o         (evt_read),
      .evt_program_o      (evt_program),
      .evt_erase_o        (evt_erase),
      .idle_o             (idle),
      .err_valid_o        (err_valid),
      .err_ready_i        (err_ready_i),
      .err_o              (err)
  );

  // ---------------------------------------------------------------------------
  // Requesters: one request per port, held until taken
  // ---------------------------------------------------------------------------

  logic [NumPorts-1:0] req_valid_q;
  logic [NumPorts-1:0][DieIdxW-1:0] req_die_q;
  logic [NumPorts-1:0] req_block_q;
  logic [NumPorts-1:0][SectorsPerPage-1:0] req_mask_q;
  logic [NumPorts-1:0][1:0] req_kind_q;
  logic [NumPorts-1:0] req_mark_q;
  logic [NumPorts-1:0] req_ready;
  logic [NumPorts-1:0] req_take;
  logic [NumPorts-1:0] load;
  logic [NumPorts-1:0] mark;
  logic [CountW-1:0] load_count;
  logic [CountW-1:0] done_count;
  logic [CountW-1:0] in_flight_q;

  assign req_ready = {
    erase_ready, par_ready, prog_ready, recon_rd_ready, addr_rd_ready, host_rd_ready
  };
  assign req_take = req_valid_q & req_ready;

  // Load a new request only into an empty requester, and only while the in-flight limit allows
  always_comb begin
    load = load_i & ~req_valid_q & {NumPorts{!first_q}};
    load_count = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      load_count = load_count + CountW'(load[port]);
    end
    assume (in_flight_q + load_count <= CountW'(InFlightMax));
  end

  // Mark the tracked command once, on the port the solver names
  logic watch_armed_q;
  logic watch_done_q;
  logic [CountW-1:0] watch_age_q;
  logic [PortIdxW-1:0] watch_port_q;
  logic [DieIdxW-1:0] watch_die_q;

  always_comb begin
    mark = '0;
    if (watch_load_i && !watch_armed_q && !watch_done_q && 32'(watch_port_i) < NumPorts) begin
      mark[watch_port_i] = load[watch_port_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      req_die_q   <= '0;
      req_block_q <= '0;
      req_mask_q  <= '0;
      req_kind_q  <= '0;
      req_mark_q  <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (load[port]) begin
          req_valid_q[port] <= 1'b1;
          req_die_q[port]   <= die_i[port];
          req_block_q[port] <= block_i[port];
          req_mask_q[port]  <= mask_i[port];
          req_kind_q[port]  <= kind_i[port];
          req_mark_q[port]  <= mark[port];
        end else if (req_take[port]) begin
          req_valid_q[port] <= 1'b0;
        end
      end
    end
  end

  // Keep the fields within the rules of each port
  always_comb begin
    assume (mask_i[PortAddr] != '0);
    assume (mask_i[PortRecon] != '0);
    assume (kind_i[PortProg] != 2'(PK_PARITY));
  end

  // Build the requests. Only the marker bits travel with a command; every other field that no
  // rule of the scheduler reads is zero.
  always_comb begin
    host_rd = '0;
    host_rd.src = RSRC_HOST;
    host_rd.ctx = RdCtxW'(req_mark_q[PortHost]);
    host_rd.addr.die = DieW'(req_die_q[PortHost]);
    host_rd.addr.block = BlockW'(req_block_q[PortHost]);
    host_rd.sector_mask = SectorsPerPage'(1) << req_mask_q[PortHost][1:0];
    host_rd_valid = req_valid_q[PortHost];

    addr_rd = '0;
    addr_rd.src = req_kind_q[PortAddr][0] ? RSRC_REBUILD : RSRC_GC;
    addr_rd.ctx = RdCtxW'(req_mark_q[PortAddr]);
    addr_rd.addr.die = DieW'(req_die_q[PortAddr]);
    addr_rd.addr.block = BlockW'(req_block_q[PortAddr]);
    addr_rd.sector_mask = req_mask_q[PortAddr];
    addr_rd_valid = req_valid_q[PortAddr];

    recon_rd = '0;
    recon_rd.src = RSRC_RECON;
    recon_rd.ctx = RdCtxW'(req_mark_q[PortRecon]);
    recon_rd.addr.die = DieW'(req_die_q[PortRecon]);
    recon_rd.addr.block = BlockW'(req_block_q[PortRecon]);
    recon_rd.sector_mask = req_mask_q[PortRecon];
    recon_rd_valid = req_valid_q[PortRecon];

    prog = '0;
    prog.kind = prog_kind_e'(req_kind_q[PortProg]);
    prog.addr.die = DieW'(req_die_q[PortProg]);
    prog.addr.block = BlockW'(req_block_q[PortProg]);
    prog.unit_mask = req_mask_q[PortProg];
    prog.page_seq = PageSeqW'(req_mark_q[PortProg]);
    prog_valid = req_valid_q[PortProg];

    par = '0;
    par.kind = PK_PARITY;
    par.addr.die = DieW'(req_die_q[PortParity]);
    par.addr.block = BlockW'(req_block_q[PortParity]);
    par.page_seq = PageSeqW'(req_mark_q[PortParity]);
    par_valid = req_valid_q[PortParity];

    erase = '0;
    erase.die = DieW'(req_die_q[PortErase]);
    erase.block = BlockW'(req_block_q[PortErase]);
    erase.block[EraseMarkBit] = req_mark_q[PortErase];
    erase_valid = req_valid_q[PortErase];
  end

  // ---------------------------------------------------------------------------
  // Answers: every command leaves on exactly one of these
  // ---------------------------------------------------------------------------

  logic host_done;
  logic addr_done;
  logic recon_done;
  logic prog_done;
  logic erase_done;
  logic watch_answer;

  assign host_done = host_cpl_valid && out_ready[OutHost];
  assign addr_done = addr_cpl_valid && out_ready[OutAddr];
  assign recon_done = recon_valid && out_ready[OutRecon] && (recon.src == RSRC_HOST);
  assign prog_done = prog_cpl_valid && out_ready[OutProg];
  assign erase_done = erase_cpl_valid && out_ready[OutErase];
  assign done_count = CountW'(host_done) + CountW'(addr_done) + CountW'(recon_done)
      + CountW'(prog_done) + CountW'(erase_done);

  assign watch_answer = (host_done && host_cpl.ctx[0]) || (addr_done && addr_cpl.ctx[0])
      || (recon_done && recon.ctx[0]) || (prog_done && prog_cpl.desc.page_seq[0])
      || (erase_done && erase_cpl.block[EraseMarkBit]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + load_count - done_count;
    end
  end

  // Count the cycles of the tracked command from its offer to its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_age_q   <= '0;
      watch_port_q  <= '0;
      watch_die_q   <= '0;
    end else begin
      if (|mark) begin
        watch_armed_q <= 1'b1;
        watch_age_q   <= '0;
        watch_port_q  <= watch_port_i;
        watch_die_q   <= die_i[watch_port_i];
      end else if (watch_armed_q && watch_answer) begin
        watch_armed_q <= 1'b0;
        watch_done_q  <= 1'b1;
      end else if (watch_armed_q && watch_age_q != '1) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die failure: one die, declared once at a time the solver picks
  // ---------------------------------------------------------------------------

  logic declared_q;

  assign declare_valid = declare_i && !declared_q && !first_q;
  assign declare_die   = DieW'(declare_die_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      declared_q <= 1'b0;
    end else if (declare_valid) begin
      declared_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel sequencers: ready within ChanReadyMax, completion within NandLatencyMax
  // ---------------------------------------------------------------------------

  logic [NumChannels-1:0][AgeW-1:0] cmd_wait_q;
  logic [NumChannels-1:0][WaysPerChannel-1:0] busy_q;
  logic [NumChannels-1:0][WaysPerChannel-1:0][AgeW-1:0] busy_age_q;
  logic [NumChannels-1:0] cpl_valid_q;
  logic [NumChannels-1:0][WayIdxW-1:0] cpl_way_q;
  logic [NumChannels-1:0][2:0] cpl_status_q;
  logic [NumChannels-1:0][SectorsPerPage-1:0] cpl_mask_q;
  logic [NumChannels-1:0] cpl_load;
  logic [NumChannels-1:0] cmd_fire;
  logic [NumChannels-1:0] cpl_fire;

  assign chan_cmd_ready = chan_ready_i;
  assign cmd_fire = chan_cmd_valid & chan_cmd_ready;
  assign cpl_fire = chan_cpl_valid & chan_cpl_ready;

  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      chan_cpl_valid[ch] = cpl_valid_q[ch];
      chan_cpl[ch] = '0;
      chan_cpl[ch].way = WayW'(cpl_way_q[ch]);
      chan_cpl[ch].status = chan_status_e'(cpl_status_q[ch]);
      chan_cpl[ch].uncorr_mask = cpl_mask_q[ch];
    end
  end

  // Offer a completion only for a way with a command outstanding for a cycle or more, and
  // offer one once any way has waited NandLatencyMax cycles
  logic [NumChannels-1:0] due;

  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      due[ch] = 1'b0;
      for (int unsigned way = 0; way < WaysPerChannel; way++) begin
        if (busy_q[ch][way] && busy_age_q[ch][way] >= AgeW'(NandLatencyMax)) begin
          due[ch] = 1'b1;
        end
      end
      cpl_load[ch] = cpl_load_i[ch] && !cpl_valid_q[ch] && !first_q;
      if (cpl_load[ch]) begin
        assume (32'(cpl_way_i[ch]) < WaysPerChannel);
        assume (busy_q[ch][cpl_way_i[ch]] && busy_age_q[ch][cpl_way_i[ch]] != '0);
      end
      if (!cpl_valid_q[ch] && due[ch] && !first_q) begin
        assume (cpl_load_i[ch]);
      end
      assume (cpl_status_i[ch] <= 3'(CST_ERASE_FAIL));
      if (cmd_wait_q[ch] >= AgeW'(ChanReadyMax - 1)) begin
        assume (chan_ready_i[ch]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wait_q   <= '0;
      busy_q       <= '0;
      busy_age_q   <= '0;
      cpl_valid_q  <= '0;
      cpl_way_q    <= '0;
      cpl_status_q <= '0;
      cpl_mask_q   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        if (chan_cmd_valid[ch] && !chan_cmd_ready[ch]) begin
          cmd_wait_q[ch] <= cmd_wait_q[ch] + 1'b1;
        end else begin
          cmd_wait_q[ch] <= '0;
        end
        for (int unsigned way = 0; way < WaysPerChannel; way++) begin
          if (busy_q[ch][way] && busy_age_q[ch][way] != '1) begin
            busy_age_q[ch][way] <= busy_age_q[ch][way] + 1'b1;
          end
          if (cpl_fire[ch] && cpl_way_q[ch] == WayIdxW'(way)) begin
            busy_q[ch][way] <= 1'b0;
          end
          if (cmd_fire[ch] && chan_cmd[ch].way == WayW'(way)) begin
            busy_q[ch][way]     <= 1'b1;
            busy_age_q[ch][way] <= '0;
          end
        end
        if (cpl_load[ch]) begin
          cpl_valid_q[ch]  <= 1'b1;
          cpl_way_q[ch]    <= cpl_way_i[ch];
          cpl_status_q[ch] <= cpl_status_i[ch];
          cpl_mask_q[ch]   <= cpl_mask_i[ch];
        end else if (cpl_fire[ch]) begin
          cpl_valid_q[ch] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output ports: ready within PortReadyMax
  // ---------------------------------------------------------------------------

  logic [NumOutputs-1:0] out_valid;
  logic [NumOutputs-1:0][AgeW-1:0] out_wait_q;

  assign out_valid = {
    refresh_valid, erase_cpl_valid, prog_cpl_valid, recon_valid, addr_cpl_valid, host_cpl_valid
  };
  assign out_ready = out_ready_i;

  always_comb begin
    for (int unsigned port = 0; port < NumOutputs; port++) begin
      if (out_wait_q[port] >= AgeW'(PortReadyMax - 1)) begin
        assume (out_ready_i[port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wait_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumOutputs; port++) begin
        if (out_valid[port] && !out_ready[port]) begin
          out_wait_q[port] <= out_wait_q[port] + 1'b1;
        end else begin
          out_wait_q[port] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q) begin
      // The tracked command is answered within the bound
      if (watch_armed_q) begin
        assert (watch_age_q <= CountW'(Bound));
      end

      // No answer without a command, and no marker outside the tracked command
      assert (done_count <= in_flight_q);
      if (!watch_armed_q) begin
        assert (!watch_answer);
      end

      // A channel gets at most one command per way
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        if (chan_cmd_valid[ch]) begin
          assert (32'(chan_cmd[ch].way) < WaysPerChannel);
          assert (!busy_q[ch][WayIdxW'(chan_cmd[ch].way)]);
        end
      end
    end
  end

  // Show that every kind of command reaches its answer on a failed die, and that a command can
  // wait behind others
  always_comb begin
    if (!first_q) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        cover (watch_armed_q && watch_answer && watch_port_q == PortIdxW'(port)
               && failed_mask[watch_die_q]);
      end
      cover (watch_armed_q && watch_answer && watch_age_q >= CountW'(CoverAge));
    end
  end

endmodule
