// Scheduler unit testbench

module tb;
  import mdn_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int NumPorts = 7;
  localparam int PortHost = 0;
  localparam int PortAddr = 1;
  localparam int PortProg = 2;
  localparam int PortPar = 3;
  localparam int PortErase = 4;
  localparam int PortClear = 5;
  localparam int PortRecon = 6;
  localparam int Never = 1000000000;
  localparam int RewriteSlots = 8;

  typedef enum int {
    K_HOST,
    K_ADDR,
    K_PROG,
    K_PAR,
    K_ERASE,
    K_CLEAR
  } kind_e;
  typedef enum int {
    S_SEND,
    S_ACCEPTED,
    S_QUEUED,
    S_OUT,
    S_CHAN_DONE,
    S_DONE,
    S_LOST
  } state_e;

  typedef struct {
    kind_e                   kind;
    int                      die;
    int                      block;
    int                      page;
    rd_src_e                 src;
    logic [3:0]              mask;
    logic [3:0][HandleW-1:0] handle;
    prog_desc_t              desc;
    int                      t_pop;
    int                      t_acc;
    int                      t_cpl;
    int                      t_rep;
    int                      t_clear;
    bit                      drained;
    state_e                  state;
    int                      pending;
    int                      orig;
    bit                      rw_entry;
    bit                      failed_data;
    bit                      forwarded;
  } req_t;

  typedef struct {
    rd_status_e status;
    logic [3:0] mask;
  } exp_rd_t;

  typedef struct {
    rd_src_e            src;
    int                 die;
    int                 block;
    int                 page;
    logic [HandleW-1:0] handle;
    bit                 die_failed;
  } exp_recon_t;

  // Pending-program lookup in flight
  typedef struct {
    int die;
    int block;
    int page;
    int t_req;
  } look_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   seed;
  int   watchdog_limit;

  // Traffic knobs
  int   bp_out;
  int   bp_chan;
  int   lat_min;
  int   lat_max;
  int   p_uncorr;
  int   p_corr;
  int   p_pfail;
  int   p_efail;
  int   gap;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic host_rd_valid, host_rd_ready;
  rd_req_t host_rd;
  logic host_cpl_valid, host_cpl_ready;
  rd_cpl_t host_cpl;
  logic addr_rd_valid, addr_rd_ready;
  rd_req_t addr_rd;
  logic recon_rd_valid, recon_rd_ready;
  rd_req_t recon_rd;
  logic addr_cpl_valid, addr_cpl_ready;
  rd_cpl_t addr_cpl;
  logic recon_valid, recon_ready;
  recon_req_t recon;
  logic prog_valid, prog_ready;
  prog_desc_t prog;
  logic par_valid, par_ready;
  prog_desc_t par;
  logic prog_cpl_valid, prog_cpl_ready;
  prog_cpl_t prog_cpl;
  logic clear_valid, clear_ready;
  page_addr_t clear;
  logic erase_valid, erase_ready;
  erase_req_t erase;
  logic erase_cpl_valid, erase_cpl_ready;
  erase_cpl_t erase_cpl;
  logic gc_fwd_valid;
  logic [HandleW-1:0] gc_fwd_handle;
  logic refresh_valid, refresh_ready;
  sb_flag_t refresh;
  logic [NumChannels-1:0] chan_cmd_valid, chan_cmd_ready;
  chan_cmd_t [NumChannels-1:0] chan_cmd;
  logic [NumChannels-1:0] chan_cpl_valid, chan_cpl_ready;
  chan_cpl_t [NumChannels-1:0] chan_cpl;
  logic die_declare_valid;
  logic [DieW-1:0] die_declare;
  logic die_clear_valid;
  logic [DieW-1:0] die_clear;
  logic [NumDies-1:0] die_failed_mask, die_excl_mask;
  logic die_fail_evt;
  logic [DieW-1:0] die_fail_evt_die;
  logic [DieW-1:0] die_sel;
  logic [7:0] die_fail_count;
  logic evt_read, evt_program, evt_erase, idle;
  logic err_valid, err_ready;
  err_entry_t err;
  logic pend_req_valid, pend_req_ready;
  page_addr_t pend_req;
  logic pend_rsp_valid, pend_rsp_pending, pend_rsp_program;

  mdn_sched dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .host_rd_valid_i    (host_rd_valid),
      .host_rd_ready_o    (host_rd_ready),
      .host_rd_i          (host_rd),
      .host_cpl_valid_o   (host_cpl_valid),
      .host_cpl_ready_i   (host_cpl_ready),
      .host_cpl_o         (host_cpl),
      .addr_rd_valid_i    (addr_rd_valid),
      .addr_rd_ready_o    (addr_rd_ready),
      .addr_rd_i          (addr_rd),
      .recon_rd_valid_i   (recon_rd_valid),
      .recon_rd_ready_o   (recon_rd_ready),
      .recon_rd_i         (recon_rd),
      .addr_cpl_valid_o   (addr_cpl_valid),
      .addr_cpl_ready_i   (addr_cpl_ready),
      .addr_cpl_o         (addr_cpl),
      .recon_valid_o      (recon_valid),
      .recon_ready_i      (recon_ready),
      .recon_o            (recon),
      .prog_valid_i       (prog_valid),
      .prog_ready_o       (prog_ready),
      .prog_i             (prog),
      .par_prog_valid_i   (par_valid),
      .par_prog_ready_o   (par_ready),
      .par_prog_i         (par),
      .prog_cpl_valid_o   (prog_cpl_valid),
      .prog_cpl_ready_i   (prog_cpl_ready),
      .prog_cpl_o         (prog_cpl),
      .fail_clear_valid_i (clear_valid),
      .fail_clear_ready_o (clear_ready),
      .fail_clear_i       (clear),
      .pend_req_valid_i   (pend_req_valid),
      .pend_req_ready_o   (pend_req_ready),
      .pend_req_i         (pend_req),
      .pend_rsp_valid_o   (pend_rsp_valid),
      .pend_rsp_pending_o (pend_rsp_pending),
      .pend_rsp_program_o (pend_rsp_program),
      .erase_valid_i      (erase_valid),
      .erase_ready_o      (erase_ready),
      .erase_i            (erase),
      .erase_cpl_valid_o  (erase_cpl_valid),
      .erase_cpl_ready_i  (erase_cpl_ready),
      .erase_cpl_o        (erase_cpl),
      .gc_fwd_valid_o     (gc_fwd_valid),
      .gc_fwd_handle_o    (gc_fwd_handle),
      .refresh_valid_o    (refresh_valid),
      .refresh_ready_i    (refresh_ready),
      .refresh_o          (refresh),
      .chan_cmd_valid_o   (chan_cmd_valid),
      .chan_cmd_ready_i   (chan_cmd_ready),
      .chan_cmd_o         (chan_cmd),
      .chan_cpl_valid_i   (chan_cpl_valid),
      .chan_cpl_ready_o   (chan_cpl_ready),
      .chan_cpl_i         (chan_cpl),
      .die_declare_valid_i(die_declare_valid),
      .die_declare_i      (die_declare),
      .die_clear_valid_i  (die_clear_valid),
      .die_clear_i        (die_clear),
      .die_failed_mask_o  (die_failed_mask),
      .die_excl_mask_o    (die_excl_mask),
      .die_fail_evt_o     (die_fail_evt),
      .die_fail_evt_die_o (die_fail_evt_die),
      .die_sel_i          (die_sel),
      .die_fail_count_o   (die_fail_count),
      .evt_read_o         (evt_read),
      .evt_program_o      (evt_program),
      .evt_erase_o        (evt_erase),
      .idle_o             (idle),
      .err_valid_o        (err_valid),
      .err_ready_i        (err_ready),
      .err_o              (err)
  );

  // The queue rules apply from the cycle a request leaves its input queue, so
  // the bench watches those pops; every expected value still comes from the model.
  logic [NumPorts-1:0] pop;
  assign pop = {
    dut.u_core.rrd_pop_o,
    dut.u_core.clear_pop_o,
    dut.u_core.erase_pop_o,
    dut.u_core.par_pop_o,
    dut.u_core.prog_pop_o,
    dut.u_core.ard_pop_o,
    dut.u_core.hrd_pop_o
  };

  // Start the clock after reset has fallen, so the flops reset before the first edge
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  req_t               req              [int];
  int                 next_id;
  int                 send_q           [   NumPorts] [$];
  int                 acc_q            [   NumPorts] [$];
  int                 gap_left         [   NumPorts];
  int                 die_q            [    NumDies] [$];
  exp_rd_t            exp_host         [int];
  exp_rd_t            exp_addr         [int];
  exp_recon_t         exp_recon        [int];
  prog_cpl_t          exp_prog         [int];
  bit                 exp_erase        [int];
  int                 exp_refresh      [int];
  int                 exp_evt          [          $];
  int                 ctx_id           [int];
  int                 seq_id           [int];
  int                 erase_id         [int];
  int                 addr_users       [int];
  int                 progs_at         [int]         [$];
  int                 rw_live;
  int                 rewrite_q        [          $];
  int                 clear_at         [          $];
  int                 clear_id         [          $];

  // Channel and die model
  int                 out_id           [    NumDies];
  int                 out_due          [    NumDies];
  chan_status_e       out_status       [    NumDies];
  logic         [3:0] out_umask        [    NumDies];
  int                 win_start        [    NumDies];
  int                 burst_lo         [    NumDies];
  int                 burst_hi         [    NumDies];
  int                 par_reads_lo     [    NumDies];
  int                 reads_since_par  [    NumDies];
  int                 since_other      [    NumDies];
  int                 rp_fire_cycle    [    NumDies] [$];
  int                 other_fire_cycle [int];
  int                 fail_cnt         [    NumDies];
  bit                 m_failed         [    NumDies];
  int                 m_failed_at      [    NumDies];
  bit                 m_excl           [    NumDies];
  int                 m_change_at      [    NumDies];
  int                 m_count_at       [    NumDies];
  int                 sel_prev;
  bit                 dead             [    NumDies];
  int                 presenting       [NumChannels];
  bit                 cpl_spurious     [NumChannels] [$];
  int                 trace_die;
  string              trace            [          $];

  // Counters
  int                 n_dispatch;
  int                 n_forward;
  int                 n_forward_rw;
  int                 n_gc_fwd;
  int                 n_recon;
  int                 n_drain;
  int                 n_refresh;
  int                 n_die_fail;
  int                 n_err;
  int                 n_done;
  int                 n_recon_rd_cpl;
  int                 n_ok_cpl;
  bit                 recon_hold;
  bit                 rewrite_hold;
  int                 bp_prog_cpl;
  int                 n_err_full;
  int                 in_dut;
  int                 spurious_ch = -1;
  int                 spurious_way;
  bit                 spurious_done;
  err_entry_t         last_err;
  int                 measure_on;
  int                 measure_cycles;
  int                 measure_dispatch;
  int                 measure_first;
  int                 measure_last;

  // Pending-program lookups: the share of cycles that start one, the lookups in flight, the
  // pages to look up next, and what the checks saw
  int                 p_pend;
  look_t              look_q           [          $];
  look_t              look_send_q      [          $];
  int                 n_pend_busy;
  int                 n_pend_free;
  int                 n_pend_failed_free;
  int                 n_pend_owed_free;
  int                 n_pend_any;
  bit                 host_hold;
  bit                 addr_hold;
  bit                 erase_hold;
  bit [NumChannels-1:0] chan_hold;

  function automatic int die_of(int way, int ch);
    return way * NumChannels + ch;
  endfunction

  function automatic int addr_key(int die, int block, int page);
    return (die * NumBlocks + block) * PagesPerBlock + page;
  endfunction

  function automatic int rnd(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Request builders
  // ---------------------------------------------------------------------------

  function automatic int new_id();
    next_id++;
    return next_id;
  endfunction

  function automatic logic [3:0][HandleW-1:0] handles_for(int id);
    logic [3:0][HandleW-1:0] h;
    for (int i = 0; i < 4; i++) h[i] = HandleW'(id * 4 + i);
    return h;
  endfunction

  function automatic int add_host(int die, int block, int page, int sector);
    int   id = new_id();
    req_t r;
    r.kind = K_HOST;
    r.die = die;
    r.block = block;
    r.page = page;
    r.src = RSRC_HOST;
    r.mask = 4'b1 << sector;
    r.handle = '0;
    r.handle[sector] = HandleW'(id);
    r.state = S_SEND;
    r.t_pop = Never;
    r.t_acc = Never;
    r.t_cpl = Never;
    r.t_rep = Never;
    r.t_clear = Never;
    r.drained = 0;
    r.orig = -1;
    req[id] = r;
    ctx_id[id] = id;
    send_q[PortHost].push_back(id);
    return id;
  endfunction

  function automatic int add_addr(int die, int block, int page, rd_src_e src, logic [3:0] mask);
    int   id = new_id();
    req_t r;
    r.kind = K_ADDR;
    r.die = die;
    r.block = block;
    r.page = page;
    r.src = src;
    r.mask = mask;
    r.handle = handles_for(id);
    r.state = S_SEND;
    r.t_pop = Never;
    r.t_acc = Never;
    r.t_cpl = Never;
    r.t_rep = Never;
    r.t_clear = Never;
    r.drained = 0;
    r.orig = -1;
    req[id] = r;
    ctx_id[id] = id;
    send_q[(src==RSRC_RECON)?PortRecon : PortAddr].push_back(id);
    return id;
  endfunction

  function automatic int add_prog(int die, int block, int page, prog_kind_e kind, stream_e stream);
    int   id = new_id();
    req_t r;
    r.kind = (kind == PK_PARITY) ? K_PAR : K_PROG;
    r.die = die;
    r.block = block;
    r.page = page;
    r.mask = 4'hf;
    r.handle = handles_for(id);
    r.desc = '0;
    r.desc.kind = kind;
    r.desc.stream = stream;
    r.desc.addr = '{die: DieW'(die), block: BlockW'(block), page: PageW'(page)};
    r.desc.handle = r.handle;
    r.desc.unit_mask = 4'($urandom);
    for (int i = 0; i < 4; i++) r.desc.tag[i] = TagW'($urandom);
    r.desc.slot = SlotW'($urandom % NumSlots);
    r.desc.page_seq = PageSeqW'(id);
    r.desc.rewrite = 1'b0;
    r.desc.pool_idx = ProgPoolIdxW'($urandom);
    r.state = S_SEND;
    r.t_pop = Never;
    r.t_acc = Never;
    r.t_cpl = Never;
    r.t_rep = Never;
    r.t_clear = Never;
    r.drained = 0;
    r.orig = -1;
    req[id] = r;
    seq_id[id] = id;
    addr_users[addr_key(die, block, page)]++;
    progs_at[addr_key(die, block, page)].push_back(id);
    send_q[(kind==PK_PARITY)?PortPar : PortProg].push_back(id);
    return id;
  endfunction

  // Rewrite of a failed data page at a new address, reusing its pool entry
  function automatic int add_rewrite(int orig, int die, int block, int page, int pool_idx);
    int   id = new_id();
    req_t r;
    r = req[orig];
    r.kind = K_PROG;
    r.die = die;
    r.block = block;
    r.page = page;
    r.desc.addr = '{die: DieW'(die), block: BlockW'(block), page: PageW'(page)};
    r.desc.page_seq = PageSeqW'(id);
    r.desc.slot = SlotW'($urandom % NumSlots);
    r.desc.rewrite = 1'b1;
    r.desc.pool_idx = ProgPoolIdxW'(pool_idx);
    r.state = S_SEND;
    r.t_pop = Never;
    r.t_acc = Never;
    r.t_cpl = Never;
    r.t_rep = Never;
    r.t_clear = Never;
    r.drained = 0;
    r.orig = orig;
    r.rw_entry = 0;
    r.failed_data = 0;
    r.forwarded = 0;
    req[id] = r;
    seq_id[id] = id;
    addr_users[addr_key(die, block, page)]++;
    progs_at[addr_key(die, block, page)].push_back(id);
    send_q[PortProg].push_back(id);
    return id;
  endfunction

  function automatic int add_erase(int die, int block);
    int   id = new_id();
    req_t r;
    r.kind = K_ERASE;
    r.die = die;
    r.block = block;
    r.page = 0;
    r.state = S_SEND;
    r.t_pop = Never;
    r.t_acc = Never;
    r.t_cpl = Never;
    r.t_rep = Never;
    r.t_clear = Never;
    r.drained = 0;
    r.orig = -1;
    req[id] = r;
    erase_id[die*NumBlocks+block] = id;
    send_q[PortErase].push_back(id);
    return id;
  endfunction

  function automatic void add_clear(int orig);
    int   id = new_id();
    req_t r;
    r = req[orig];
    r.kind = K_CLEAR;
    r.state = S_SEND;
    r.orig = orig;
    req[id] = r;
    send_q[PortClear].push_back(id);
  endfunction

  // ---------------------------------------------------------------------------
  // Queue rule checks at dispatch
  // ---------------------------------------------------------------------------

  function automatic bit is_prog_kind(int id);
    return req[id].kind == K_PROG || req[id].kind == K_PAR || req[id].kind == K_ERASE;
  endfunction

  // Match a channel command against the die queue and check the order rules
  function automatic void on_dispatch(int ch, chan_cmd_t cmd);
    int die = die_of(int'(cmd.way), ch);
    int found = -1;
    int lower;
    bit elig_prog = 0;
    bit any_prog = 0;
    bit elig_read = 0;
    bit elig_parity = 0;
    bit older_parity = 0;
    bit other_due;
    if (die >= NumDies) begin
      fail($sformatf("command on channel %0d for way %0d past the build", ch, cmd.way));
      return;
    end
    if (out_id[die] >= 0) begin
      fail($sformatf("second command outstanding on die %0d", die));
    end
    for (int i = die_q[die].size() - 1; i >= 0; i--) begin
      if (req[die_q[die][i]].state != S_QUEUED) die_q[die].delete(i);
    end
    for (int i = 0; i < die_q[die].size(); i++) begin
      int   id = die_q[die][i];
      req_t r = req[id];
      bit   same;
      if (r.state != S_QUEUED) continue;
      unique case (r.kind)
        K_HOST, K_ADDR:
        same = cmd.op == CH_READ && int'(cmd.block) == r.block
            && int'(cmd.page) == r.page && cmd.sector_mask == r.mask && cmd.handle == r.handle;
        K_PROG, K_PAR:
        same = cmd.op == CH_PROGRAM && int'(cmd.block) == r.block
            && int'(cmd.page) == r.page && cmd.sector_mask == 4'hf && cmd.handle == r.handle;
        default: same = cmd.op == CH_ERASE && int'(cmd.block) == r.block;
      endcase
      if (same) begin
        found = id;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "channel %0d way %0d command op %0d block %0d page %0d mask %b handles %h matches no queued request",
           ch,
           cmd.way,
           cmd.op,
           cmd.block,
           cmd.page,
           cmd.sector_mask,
           cmd.handle
           ));
      for (int i = 0; i < die_q[die].size(); i++) begin
        $display("  queued %0d kind %0d block %0d page %0d mask %b handles %h", die_q[die][i],
                 req[die_q[die][i]].kind, req[die_q[die][i]].block, req[die_q[die][i]].page,
                 req[die_q[die][i]].mask, req[die_q[die][i]].handle);
      end
      return;
    end
    // Earliest cycle the scheduler could have chosen this die
    lower = (win_start[die] > req[found].t_pop) ? win_start[die] + 2 : req[found].t_pop + 2;

    // Gather what was surely queued when the die was chosen
    for (int i = 0; i < die_q[die].size(); i++) begin
      int   id = die_q[die][i];
      req_t r = req[id];
      if (id == found || r.state != S_QUEUED) continue;
      if (r.kind == K_PAR && r.t_pop < lower) elig_parity = 1;
      if (r.kind == K_PAR && req[found].kind == K_PAR && r.t_pop < req[found].t_pop)
        older_parity = 1;
      if ((r.kind == K_PROG || r.kind == K_ERASE) && r.t_pop < lower) elig_prog = 1;
      if ((r.kind == K_PROG || r.kind == K_ERASE) && r.t_pop < cycle) any_prog = 1;
      if (((r.kind == K_HOST && !maybe_forwarded(
              id
          )) || (r.kind == K_ADDR && !was_parked(
              id
          ))) && r.t_pop < lower) begin
        elig_read = 1;
      end
    end

    if (m_failed[die] && m_failed_at[die] + 1 <= lower) begin
      fail($sformatf("command dispatched to failed die %0d", die));
    end
    // A program or erase that is not parity is due after READ_BURST reads and parity programs
    other_due = elig_prog && burst_lo[die] >= int'(cfg.read_burst);
    if (req[found].kind == K_HOST || req[found].kind == K_ADDR) begin
      if (other_due) begin
        fail($sformatf(
             "die %0d: read dispatched after %0d reads and parity programs while a program waited",
             die, burst_lo[die]));
      end
      if (elig_parity && par_reads_lo[die] >= 1) begin
        fail($sformatf("die %0d: second read dispatched while a parity program waited", die));
      end
      if (elig_parity) par_reads_lo[die]++;
      reads_since_par[die]++;
      burst_lo[die] = elig_prog ? burst_lo[die] + 1 : 0;
      burst_hi[die] = any_prog ? burst_hi[die] + 1 : 0;
      since_other[die]++;
      check_no_forward_missed(found);
      check_no_wait_missed(found);
    end else if (req[found].kind == K_PAR) begin
      if (other_due) begin
        fail($sformatf("die %0d: parity program dispatched after %0d reads and parity programs while a program waited",
                       die, burst_lo[die]));
      end
      if (elig_read && reads_since_par[die] == 0) begin
        fail($sformatf("die %0d: parity program dispatched ahead of a waiting read", die));
      end
      if (older_parity) begin
        fail($sformatf("die %0d: parity program dispatched ahead of an older one", die));
      end
      par_reads_lo[die] = 0;
      reads_since_par[die] = 0;
      burst_lo[die] = elig_prog ? burst_lo[die] + 1 : 0;
      burst_hi[die] = any_prog ? burst_hi[die] + 1 : 0;
      since_other[die]++;
    end else begin
      if ((elig_read || elig_parity) && burst_hi[die] < int'(cfg.read_burst)) begin
        fail($sformatf(
             "die %0d: program dispatched ahead of a waiting read or parity program (burst %0d)",
             die, burst_hi[die]));
      end
      burst_lo[die] = 0;
      burst_hi[die] = 0;
      since_other[die] = 0;
    end
    if (req[found].kind == K_PROG || req[found].kind == K_ERASE) begin
      other_fire_cycle[found] = cycle;
    end else begin
      rp_fire_cycle[die].push_back(cycle);
    end
    if (die == trace_die) begin
      trace.push_back(
          req[found].kind == K_PAR ? "X" :
                      (req[found].kind == K_HOST || req[found].kind == K_ADDR) ? "R" : "P");
    end
    req[found].state = S_OUT;
    out_id[die] = found;
    out_due[die] = cycle + rnd(lat_min, lat_max);
    pick_status(die, found);
    n_dispatch++;
    if (measure_on != 0) begin
      if (measure_dispatch == 0) measure_first = cycle;
      measure_last = cycle;
      measure_dispatch++;
    end
  endfunction

  // An address read that met a pending program of its page waits outside the queue
  function automatic bit was_parked(int id);
    req_t r = req[id];
    int   key = addr_key(r.die, r.block, r.page);
    if (!progs_at.exists(key)) return 0;
    for (int i = 0; i < progs_at[key].size(); i++) begin
      req_t p = req[progs_at[key][i]];
      if (p.t_pop != Never && p.t_pop <= r.t_pop && r.t_pop <= p.t_cpl + 1) return 1;
    end
    return 0;
  endfunction

  // A host read that may have been answered from a record never joins the queue
  function automatic bit maybe_forwarded(int id);
    req_t r = req[id];
    int   key = addr_key(r.die, r.block, r.page);
    if (!progs_at.exists(key)) return 0;
    for (int i = 0; i < progs_at[key].size(); i++) begin
      req_t p = req[progs_at[key][i]];
      if (p.t_pop == Never) continue;
      if (p.t_pop <= r.t_pop + 1 && r.t_pop <= p.t_cpl + 1) return 1;
      if (p.failed_data && r.t_pop + 1 >= p.t_cpl && r.t_pop <= p.t_clear + 2) return 1;
    end
    return 0;
  endfunction

  // A host read sent to NAND must not have had a live record or rewrite entry
  function automatic void check_no_forward_missed(int id);
    req_t r = req[id];
    int   key = addr_key(r.die, r.block, r.page);
    if (r.kind != K_HOST) return;
    if (!progs_at.exists(key)) return;
    for (int i = 0; i < progs_at[key].size(); i++) begin
      int   pid = progs_at[key][i];
      req_t p = req[pid];
      if (p.t_pop == Never) continue;
      if (p.t_pop + 1 < r.t_pop && r.t_pop + 1 < p.t_cpl) begin
        fail($sformatf(
             "host read %0d went to NAND while program %0d of its page was pending", id, pid));
      end
      if (p.rw_entry && p.t_cpl + 2 < r.t_pop && r.t_pop + 2 < p.t_clear) begin
        fail($sformatf("host read %0d went to NAND while page of %0d awaited rewrite", id, pid));
      end
    end
  endfunction

  // An address read must not reach NAND before a pending program of its page reports
  function automatic void check_no_wait_missed(int id);
    req_t r = req[id];
    int   key = addr_key(r.die, r.block, r.page);
    if (r.kind != K_ADDR) return;
    if (!progs_at.exists(key)) return;
    for (int i = 0; i < progs_at[key].size(); i++) begin
      int   pid = progs_at[key][i];
      req_t p = req[pid];
      if (p.t_pop == Never) continue;
      if (p.t_pop < r.t_pop && r.t_pop <= p.t_cpl && p.t_cpl > cycle) begin
        fail($sformatf("address read %0d reached NAND before program %0d reported", id, pid));
      end
    end
  endfunction

  // Status the channel model returns for a command
  function automatic void pick_status(int die, int id);
    int roll = rnd(0, 99);
    out_umask[die] = 4'b0;
    if (req[id].kind == K_HOST || req[id].kind == K_ADDR) begin
      if (dead[die] || roll < p_uncorr) begin
        out_status[die] = CST_UNCORR;
        out_umask[die]  = 4'hf;
        if (!dead[die]) begin
          do out_umask[die] = req[id].mask & 4'($urandom); while (out_umask[die] == 0);
        end
      end else if (roll < p_uncorr + p_corr) begin
        out_status[die] = CST_CORR_HIGH;
      end else begin
        out_status[die] = CST_OK;
      end
    end else if (req[id].kind == K_ERASE) begin
      out_status[die] = (dead[die] || roll < p_efail) ? CST_ERASE_FAIL : CST_OK;
    end else begin
      out_status[die] = (dead[die] || roll < p_pfail) ? CST_PROG_FAIL : CST_OK;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Completion model
  // ---------------------------------------------------------------------------

  function automatic void set_mask_change(int die);
    m_change_at[die] = cycle;
  endfunction

  function automatic void on_completion(int die, chan_cpl_t cpl);
    int   id = out_id[die];
    req_t r;
    bit   failure;
    if (id < 0) begin
      fail($sformatf("completion on die %0d with nothing outstanding (way %0d)", die, cpl.way));
      return;
    end
    r = req[id];
    out_id[die] = -1;
    win_start[die] = cycle;
    req[id].t_cpl = cycle;
    req[id].state = S_CHAN_DONE;
    failure = cpl.status == CST_UNCORR || cpl.status == CST_PROG_FAIL
        || cpl.status == CST_ERASE_FAIL;

    // Count consecutive failures
    fail_cnt[die] = failure ? ((fail_cnt[die] == 255) ? 255 : fail_cnt[die] + 1) : 0;
    m_count_at[die] = cycle;
    if (failure && cfg.fail_threshold != 0 && fail_cnt[die] >= int'(cfg.fail_threshold)
        && !m_failed[die]) begin
      m_failed[die] = 1;
      m_failed_at[die] = cycle + 1;
      set_mask_change(die);
      exp_evt.push_back(die);
    end

    unique case (r.kind)
      K_HOST, K_ADDR: begin
        logic [3:0] bad = (cpl.status == CST_UNCORR) ? (cpl.uncorr_mask & r.mask) : 4'b0;
        req[id].pending = 0;
        if (bad != 0) begin
          if (r.kind == K_ADDR) begin
            exp_addr[id] = '{status: RD_UNCORR, mask: bad};
            req[id].pending++;
          end
          if (r.src != RSRC_RECON) begin
            for (int s = 0; s < 4; s++) begin
              if (bad[s]) begin
                exp_recon[id*4+s] = '{
                    src: r.src,
                    die: die,
                    block: r.block,
                    page: r.page,
                    handle: r.handle[s],
                    die_failed: 0
                };
                req[id].pending++;
              end
            end
          end
        end else begin
          if (r.kind == K_HOST) exp_host[id] = '{status: RD_OK, mask: 4'b0};
          else exp_addr[id] = '{status: RD_OK, mask: 4'b0};
          req[id].pending = 1;
          if (cpl.status == CST_CORR_HIGH) exp_refresh[r.block]++;
        end
      end
      K_PROG, K_PAR: begin
        prog_cpl_t e;
        e.desc = r.desc;
        e.status = (cpl.status == CST_OK) ? PS_OK : PS_FAIL;
        exp_prog[id] = e;
        req[id].pending = 1;
        // Only firmware lifts an exclusion, so a later good program leaves it set
        if (cpl.status != CST_OK) m_excl[die] = 1;
        set_mask_change(die);
        if (cpl.status != CST_OK && r.desc.kind == PK_DATA) begin
          req[id].failed_data = 1;
          req[id].rw_entry = (rw_live < RewriteSlots / 2);
          rw_live++;
        end
      end
      default: begin
        exp_erase[id]   = (cpl.status == CST_OK);
        req[id].pending = 1;
      end
    endcase
  endfunction

  function automatic void finish_output(int id);
    req[id].pending--;
    if (req[id].pending <= 0) begin
      req[id].state = S_DONE;
      in_dut--;
      n_done++;
      if (req[id].kind == K_PROG || req[id].kind == K_PAR) begin
        addr_users[addr_key(req[id].die, req[id].block, req[id].page)]--;
      end
    end
  endfunction

  // A queued read of a failed die produces its drain outputs
  function automatic bit drain_read(int id);
    req_t r = req[id];
    if (r.state != S_QUEUED || !m_failed[r.die]) return 0;
    req[id].state   = S_CHAN_DONE;
    req[id].pending = 0;
    n_drain++;
    if (r.kind == K_ADDR) begin
      exp_addr[id] = '{status: RD_UNCORR, mask: r.mask};
      req[id].pending++;
    end
    if (r.src != RSRC_RECON) begin
      for (int s = 0; s < 4; s++) begin
        if (r.mask[s]) begin
          exp_recon[id*4+s] = '{
              src: r.src,
              die: r.die,
              block: r.block,
              page: r.page,
              handle: r.handle[s],
              die_failed: 1
          };
          req[id].pending++;
        end
      end
    end
    return 1;
  endfunction

  // A host read answered from a program record or a rewrite entry
  function automatic void check_forward(int id, rd_cpl_t c);
    req_t r = req[id];
    bit   ok = 0;
    int   sector = 0;
    int   key = addr_key(r.die, r.block, r.page);
    for (int s = 0; s < 4; s++) if (r.mask[s]) sector = s;
    if (progs_at.exists(key))
      for (int i = 0; i < progs_at[key].size(); i++) begin
        int   pid = progs_at[key][i];
        req_t p = req[pid];
        bit   live;
        if (p.t_pop == Never) continue;
        live = (p.t_pop <= r.t_pop + 1 && r.t_pop <= p.t_cpl + 1);
        if (p.failed_data && r.t_pop >= p.t_cpl && r.t_pop <= p.t_clear + 2) begin
          live = 1;
          if (r.t_pop > p.t_cpl + 1) n_forward_rw++;
        end
        if (live && c.fwd_handle == p.handle[sector]
          && c.fwd_gc == (p.desc.stream == STREAM_GC)) begin
          ok = 1;
          if (c.fwd_gc) begin
            if (!gc_fwd_seen(c.fwd_handle)) fail($sformatf("no gc_fwd pulse for read %0d", id));
          end
        end
      end
    if (!ok)
      fail($sformatf(
           "host read %0d forwarded to handle %0h with no matching program", id, c.fwd_handle));
    n_forward++;
  endfunction

  int gc_fwd_log[$];
  function automatic bit gc_fwd_seen(logic [HandleW-1:0] h);
    foreach (gc_fwd_log[i]) begin
      if (gc_fwd_log[i] == int'(h)) begin
        gc_fwd_log.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Output observers
  // ---------------------------------------------------------------------------

  function automatic void on_host_cpl(rd_cpl_t c);
    int id = int'(c.ctx);
    if (!req.exists(id) || req[id].kind != K_HOST) begin
      fail($sformatf("host completion with unknown ctx %0h", c.ctx));
      return;
    end
    if (c.src != RSRC_HOST) fail("host completion with another source");
    if (c.status == RD_FORWARD) begin
      if (req[id].state != S_QUEUED) fail($sformatf("forward of read %0d already handled", id));
      check_forward(id, c);
      req[id].state = S_DONE;
      req[id].forwarded = 1;
      in_dut--;
      n_done++;
      return;
    end
    if (!exp_host.exists(id)) begin
      fail($sformatf("unexpected host completion for read %0d status %0d", id, c.status));
      return;
    end
    if (c.status != exp_host[id].status) fail($sformatf("host read %0d status %0d", id, c.status));
    if (c.status == RD_OK) n_ok_cpl++;
    exp_host.delete(id);
    finish_output(id);
  endfunction

  function automatic void on_addr_cpl(rd_cpl_t c);
    int id = int'(c.ctx);
    if (!req.exists(id) || req[id].kind != K_ADDR) begin
      fail($sformatf("address completion with unknown ctx %0h", c.ctx));
      return;
    end
    if (!exp_addr.exists(id)) void'(drain_read(id));
    if (!exp_addr.exists(id)) begin
      fail($sformatf("unexpected address completion for read %0d", id));
      return;
    end
    if (c.src != req[id].src || c.status != exp_addr[id].status
        || c.uncorr_mask != exp_addr[id].mask) begin
      fail($sformatf(
           "address read %0d: status %0d mask %b, expected %0d %b",
           id,
           c.status,
           c.uncorr_mask,
           exp_addr[id].status,
           exp_addr[id].mask
           ));
    end
    if (c.src == RSRC_RECON) n_recon_rd_cpl++;
    else if (c.status == RD_OK) n_ok_cpl++;
    exp_addr.delete(id);
    finish_output(id);
  endfunction

  function automatic void on_recon(recon_req_t c);
    int id = int'(c.ctx);
    int key = id * 4 + int'(c.addr.sector);
    exp_recon_t e;
    if (!req.exists(id)) begin
      fail($sformatf("reconstruction request with unknown ctx %0h", c.ctx));
      return;
    end
    if (!exp_recon.exists(key)) void'(drain_read(id));
    if (!exp_recon.exists(key)) begin
      fail($sformatf("unexpected reconstruction for read %0d sector %0d", id, c.addr.sector));
      return;
    end
    e = exp_recon[key];
    if (c.src != e.src || int'(c.addr.die) != e.die || int'(c.addr.block) != e.block
        || int'(c.addr.page) != e.page || c.handle != e.handle || c.die_failed != e.die_failed) begin
      fail($sformatf("reconstruction for read %0d sector %0d has wrong fields", id, c.addr.sector));
    end
    n_recon++;
    exp_recon.delete(key);
    finish_output(id);
  endfunction

  function automatic void on_prog_cpl(prog_cpl_t c);
    int id = int'(c.desc.page_seq);
    prog_desc_t want;
    if (!req.exists(id) || !(req[id].kind == K_PROG || req[id].kind == K_PAR)) begin
      fail($sformatf("program completion with unknown page_seq %0d", id));
      return;
    end
    want = req[id].desc;
    req[id].t_rep = cycle;
    req[id].drained = (c.status == PS_DIE_FAIL);
    if (c.status == PS_DIE_FAIL) begin
      if (req[id].state != S_QUEUED || !m_failed[req[id].die]) begin
        fail($sformatf(
             "program %0d completed as die failure but die %0d is not failed or it ran",
             id,
             req[id].die
             ));
      end
      n_drain++;
      req[id].t_cpl = m_failed_at[req[id].die];
      if (want.kind == PK_DATA) begin
        req[id].failed_data = 1;
        req[id].rw_entry = 0;
        rw_live++;
      end
    end else if (!exp_prog.exists(id)) begin
      fail($sformatf("unexpected program completion %0d", id));
      return;
    end else begin
      if (c.status != exp_prog[id].status) begin
        fail($sformatf("program %0d status %0d expected %0d", id, c.status, exp_prog[id].status));
      end
      exp_prog.delete(id);
    end
    // The pool index is the scheduler's own choice, except for a rewrite
    if (req[id].orig < 0) want.pool_idx = c.desc.pool_idx;
    if (c.desc != want) fail($sformatf("program %0d descriptor differs", id));
    req[id].desc.pool_idx = c.desc.pool_idx;
    if (req[id].failed_data) rewrite_q.push_back(id);
    req[id].state = S_DONE;
    in_dut--;
    n_done++;
    addr_users[addr_key(req[id].die, req[id].block, req[id].page)]--;
  endfunction

  function automatic void on_erase_cpl(erase_cpl_t c);
    int key = int'(c.die) * NumBlocks + int'(c.block);
    int id;
    if (!erase_id.exists(key)) begin
      fail($sformatf("erase completion for unknown die %0d block %0d", c.die, c.block));
      return;
    end
    id = erase_id[key];
    if (!exp_erase.exists(id)) begin
      if (req[id].state == S_QUEUED && m_failed[req[id].die] && !c.ok) begin
        n_drain++;
      end else begin
        fail($sformatf("unexpected erase completion %0d", id));
      end
    end else begin
      if (c.ok != exp_erase[id]) fail($sformatf("erase %0d ok %0d", id, c.ok));
      exp_erase.delete(id);
    end
    erase_id.delete(key);
    req[id].state = S_DONE;
    in_dut--;
    n_done++;
  endfunction

  // ---------------------------------------------------------------------------
  // Pending-program lookups
  // ---------------------------------------------------------------------------

  // A program's page is pending from the cycle its descriptor is taken at its port until its
  // completion is taken from the channel, whatever the status and whether or not the report
  // has left. A drained program ends some time between its die's failure and its report, and
  // a program lost in a reset ends at the reset. Give the earliest and latest end.
  function automatic void pend_end(int id, output int end_min, output int end_max);
    req_t p = req[id];
    if (p.drained) begin
      end_min = m_failed_at[p.die] - 1;
      end_max = p.t_rep;
    end else if (p.t_cpl != Never) begin
      end_min = p.t_cpl;
      end_max = p.t_cpl;
    end else if (m_failed[p.die]) begin
      end_min = m_failed_at[p.die] - 1;
      end_max = Never;
    end else begin
      end_min = Never;
      end_max = Never;
    end
  endfunction

  // The lookup compares in the cycle before its answer. A program taken by the cycle of the
  // request and not ended before the answer is surely pending. One taken after the compare
  // or ended by the request surely is not.
  function automatic void check_pend(look_t l, bit pending, bit from_record);
    int  key = addr_key(l.die, l.block, l.page);
    bit  busy = 0;
    bit  free = 1;
    bit  failed_waiting = 0;
    bit  report_waiting = 0;
    n_pend_any++;
    if (progs_at.exists(key)) begin
      foreach (progs_at[key][i]) begin
        int   pid = progs_at[key][i];
        req_t p = req[pid];
        int   end_min;
        int   end_max;
        if (p.t_acc == Never || p.t_acc >= cycle) continue;
        pend_end(pid, end_min, end_max);
        if (p.t_acc <= l.t_req && end_min >= cycle) busy = 1;
        if (!(end_max <= l.t_req)) free = 0;
        if (end_max <= l.t_req && p.failed_data && !p.drained && p.t_clear > cycle) begin
          failed_waiting = 1;
        end
        if (end_max <= l.t_req && !p.drained && p.t_rep > cycle) report_waiting = 1;
      end
    end
    if (from_record != pending) begin
      fail($sformatf("lookup of die %0d block %0d page %0d: program flag %0d with pending %0d",
                     l.die, l.block, l.page, from_record, pending));
    end
    if (busy && !pending) begin
      fail($sformatf("lookup of die %0d block %0d page %0d requested at %0d answered not pending",
                     l.die, l.block, l.page, l.t_req));
    end
    if (free && pending) begin
      fail($sformatf("lookup of die %0d block %0d page %0d requested at %0d answered pending%s%s",
                     l.die, l.block, l.page, l.t_req,
                     failed_waiting ? " for a failed page awaiting its rewrite" : "",
                     report_waiting ? " for a processed program whose report waits" : ""));
    end
    if (busy) n_pend_busy++;
    if (free) n_pend_free++;
    if (free && failed_waiting) n_pend_failed_free++;
    if (free && report_waiting) n_pend_owed_free++;
  endfunction

  // Look up the page of a recent program, the page of a failed program, or any page
  function automatic look_t pick_lookup();
    look_t l;
    int    die;
    int    block;
    int    page;
    if (look_send_q.size() != 0) return look_send_q.pop_front();
    pick_read_addr(die, block, page);
    l.die   = die;
    l.block = block;
    l.page  = page;
    l.t_req = Never;
    return l;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked bench: sample handshakes, update the model, drive the next cycle
  // ---------------------------------------------------------------------------

  logic [NumPorts-1:0] in_valid;
  logic [NumPorts-1:0] in_ready;
  assign in_valid = {
    recon_rd_valid, clear_valid, erase_valid, par_valid, prog_valid, addr_rd_valid, host_rd_valid
  };
  assign in_ready = {
    recon_rd_ready, clear_ready, erase_ready, par_ready, prog_ready, addr_rd_ready, host_rd_ready
  };

  function automatic void drive_port(int port, int id);
    req_t r = req[id];
    unique case (port)
      PortHost:
      host_rd <= '{
          src: RSRC_HOST,
          ctx: RdCtxW'(id),
          addr: '{die: DieW'(r.die), block: BlockW'(r.block), page: PageW'(r.page)},
          sector_mask: r.mask,
          handle: r.handle
      };
      PortAddr, PortRecon: begin
        rd_req_t r_req;
        r_req = '{
            src: r.src,
            ctx: RdCtxW'(id),
            addr: '{die: DieW'(r.die), block: BlockW'(r.block), page: PageW'(r.page)},
            sector_mask: r.mask,
            handle: r.handle
        };
        if (port == PortRecon) recon_rd <= r_req;
        else addr_rd <= r_req;
      end
      PortProg: begin
        prog_desc_t d = r.desc;
        // A rewrite carries unrelated handles and tags, which the pool entry overrides
        if (d.rewrite) begin
          d.handle = {4{HandleW'($urandom)}};
          d.tag = {4{TagW'($urandom)}};
          d.unit_mask = 4'($urandom);
        end
        prog <= d;
      end
      PortPar: par <= r.desc;
      PortErase: erase <= '{die: DieW'(r.die), block: BlockW'(r.block)};
      default: clear <= '{die: DieW'(r.die), block: BlockW'(r.block), page: PageW'(r.page)};
    endcase
  endfunction

  task automatic set_valid(int port, logic value);
    unique case (port)
      PortHost:  host_rd_valid <= value;
      PortAddr:  addr_rd_valid <= value;
      PortProg:  prog_valid <= value;
      PortPar:   par_valid <= value;
      PortErase: erase_valid <= value;
      PortRecon: recon_rd_valid <= value;
      default:   clear_valid <= value;
    endcase
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n && idle && in_dut > 0) fail($sformatf("idle with %0d requests inside", in_dut));
    if (!rst_n) begin
      // Nothing may be accepted in reset
      if (in_ready != '0) fail("input ready during reset");
      if (host_cpl_valid || prog_cpl_valid || chan_cmd_valid != '0) fail("output valid in reset");
    end else begin

      // Inputs taken by the scheduler and popped into its queues
      for (int port = 0; port < NumPorts; port++) begin
        if (pop[port]) begin
          automatic int id;
          automatic int at = 0;
          automatic page_addr_t popped;
          // A program or parity program may pass those of other dies, never one of its own
          popped = (port == PortPar) ? dut.u_core.par_i.addr : dut.u_core.prog_i.addr;
          if (port == PortProg || port == PortPar) begin
            while (at < acc_q[port].size() && req[acc_q[port][at]].die != int'(popped.die)) at++;
          end
          if (at >= acc_q[port].size()) begin
            fail($sformatf("pop on port %0d with nothing accepted for it", port));
          end else begin
            id = acc_q[port][at];
            acc_q[port].delete(at);
            if ((port == PortProg || port == PortPar) && (req[id].block != int'(popped.block) ||
                                                           req[id].page != int'(popped.page))) begin
              fail($sformatf("program of die %0d popped out of its order", req[id].die));
            end
            req[id].t_pop = cycle;
            if (req[id].kind == K_CLEAR) begin
              req[req[id].orig].t_clear = cycle;
              rw_live--;
              req[id].state = S_DONE;
            end else begin
              req[id].state = S_QUEUED;
              die_q[req[id].die].push_back(id);
            end
          end
        end
        if (in_valid[port] && in_ready[port]) begin
          automatic int id = send_q[port].pop_front();
          req[id].state = S_ACCEPTED;
          req[id].t_acc = cycle;
          if (req[id].kind != K_CLEAR) in_dut++;
          acc_q[port].push_back(id);
          if (req[id].orig >= 0 && req[id].kind == K_PROG) begin
            // Clear the failed address a while after its rewrite is taken
            clear_at.push_back(cycle + rnd(20, 200));
            clear_id.push_back(req[id].orig);
          end
        end
      end

      // Channel commands
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (chan_cmd_valid[ch] && chan_cmd_ready[ch]) on_dispatch(ch, chan_cmd[ch]);
      end

      // Channel completions, modelled when the issue stage takes them from the
      // completion input registers, because every timing rule counts from there
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (dut.cpl_valid[ch] && dut.cpl_take[ch]) begin
          if (cpl_spurious[ch].size() == 0) begin
            fail($sformatf("channel %0d completion taken that the port never passed", ch));
          end else if (!cpl_spurious[ch].pop_front()) begin
            on_completion(die_of(int'(dut.cpl[ch].way), ch), dut.cpl[ch]);
          end
        end
        if (chan_cpl_valid[ch] && chan_cpl_ready[ch]) begin
          cpl_spurious[ch].push_back(ch == spurious_ch);
          if (ch != spurious_ch) begin
            // The completion is on its way, so the channel does not send it again
            out_due[die_of(int'(chan_cpl[ch].way), ch)] = Never;
            presenting[ch] = -1;
          end
        end
      end

      // Outputs
      if (gc_fwd_valid) begin
        gc_fwd_log.push_back(int'(gc_fwd_handle));
        n_gc_fwd++;
      end
      if (host_cpl_valid && host_cpl_ready) on_host_cpl(host_cpl);
      if (addr_cpl_valid && addr_cpl_ready) on_addr_cpl(addr_cpl);
      if (recon_valid && recon_ready) on_recon(recon);
      if (prog_cpl_valid && prog_cpl_ready) on_prog_cpl(prog_cpl);
      if (erase_cpl_valid && erase_cpl_ready) on_erase_cpl(erase_cpl);
      if (refresh_valid && refresh_ready) begin
        if (refresh.flag != SF_REFRESH || !exp_refresh.exists(
                int'(refresh.sb)
            ) || exp_refresh[int'(refresh.sb)] == 0) begin
          fail($sformatf("unexpected refresh flag for block %0d", refresh.sb));
        end else begin
          exp_refresh[int'(refresh.sb)]--;
        end
        n_refresh++;
      end
      if (die_fail_evt) begin
        if (exp_evt.size() == 0 || exp_evt[0] != int'(die_fail_evt_die)) begin
          fail($sformatf("unexpected die failure event for die %0d", die_fail_evt_die));
        end else begin
          void'(exp_evt.pop_front());
        end
        n_die_fail++;
      end
      if (err_valid && err_ready) begin
        if (err.src != ERR_SRC_SCHED) fail("error entry with another source");
        last_err = err;
        n_err++;
        if (err.code == err_code_e'(4'd13)) n_err_full++;
      end

      // Pending-program lookups, answered in order
      if (pend_rsp_valid) begin
        if (look_q.size() == 0) begin
          fail("pending-program answer with no lookup in flight");
        end else begin
          check_pend(look_q.pop_front(), pend_rsp_pending, pend_rsp_program);
        end
      end
      if (pend_req_valid && pend_req_ready) begin
        automatic look_t l;
        l.die = int'(pend_req.die);
        l.block = int'(pend_req.block);
        l.page = int'(pend_req.page);
        l.t_req = cycle;
        look_q.push_back(l);
      end

      // Failure and exclusion masks once they have settled
      for (int die = 0; die < NumDies; die++) begin
        if (cycle > m_change_at[die] + 3) begin
          if (die_failed_mask[die] != m_failed[die]) begin
            fail($sformatf(
                 "die %0d failed flag %0d, model %0d", die, die_failed_mask[die], m_failed[die]));
            m_change_at[die] = cycle;
          end
          if (die_excl_mask[die] != (m_failed[die] || m_excl[die])) begin
            fail($sformatf(
                 "die %0d exclusion flag %0d, model %0d",
                 die,
                 die_excl_mask[die],
                 m_failed[die] || m_excl[die]
                 ));
            m_change_at[die] = cycle;
          end
        end
      end
      if (exp_evt.size() != 0 && cycle > m_change_at[exp_evt[0]] + 6) begin
        fail($sformatf("die failure event for die %0d missing", exp_evt[0]));
        void'(exp_evt.pop_front());
      end

      // Failure count of the die selected in the previous cycle, as a register read
      // in the access phase after a DIE_SELECT write sees it
      if (sel_prev < NumDies && cycle >= m_count_at[sel_prev] + 2
          && int'(die_fail_count) != fail_cnt[sel_prev]) begin
        fail($sformatf(
             "die %0d selected: failure count %0d, model %0d",
             sel_prev,
             die_fail_count,
             fail_cnt[sel_prev]
             ));
        m_count_at[sel_prev] = cycle;
      end
    end

    // Allocator model: rewrite failed data pages, then clear them
    if (rst_n && !rewrite_hold && rewrite_q.size() != 0 && ($urandom % 8) == 0) begin
      automatic int orig = rewrite_q.pop_front();
      automatic int die;
      automatic int block;
      automatic int page;
      pick_free_addr(die, block, page);
      void'(add_rewrite(orig, die, block, page, int'(req[orig].desc.pool_idx)));
    end
    if (rst_n && clear_at.size() != 0 && cycle >= clear_at[0]) begin
      void'(clear_at.pop_front());
      add_clear(clear_id.pop_front());
    end

    // Drive inputs
    for (int port = 0; port < NumPorts; port++) begin
      automatic bit taken = rst_n && in_valid[port] && in_ready[port];
      if (!rst_n) begin
        set_valid(port, 1'b0);
      end else if (in_valid[port] && !taken) begin
        set_valid(port, 1'b1);
      end else if (gap_left[port] > 0) begin
        gap_left[port]--;
        set_valid(port, 1'b0);
      end else if (send_q[port].size() != 0) begin
        drive_port(port, send_q[port][0]);
        set_valid(port, 1'b1);
        gap_left[port] = rnd(0, gap);
      end else begin
        set_valid(port, 1'b0);
      end
    end

    // Drive lookups, holding each until it is taken
    if (!rst_n) begin
      pend_req_valid <= 1'b0;
    end else if (!(pend_req_valid && !pend_req_ready)) begin
      if (look_send_q.size() != 0 || rnd(0, 99) < p_pend) begin
        automatic look_t l = pick_lookup();
        pend_req_valid <= 1'b1;
        pend_req <= '{die: DieW'(l.die), block: BlockW'(l.block), page: PageW'(l.page)};
      end else begin
        pend_req_valid <= 1'b0;
      end
    end

    // Drive channel models and output readiness
    for (int ch = 0; ch < NumChannels; ch++) begin
      automatic bit keep = rst_n && chan_cpl_valid[ch] && !chan_cpl_ready[ch];
      if (ch == spurious_ch) begin
        if (chan_cpl_valid[ch] && chan_cpl_ready[ch]) begin
          chan_cpl_valid[ch] <= 1'b0;
          spurious_ch   = -1;
          spurious_done = 1;
        end else begin
          chan_cpl_valid[ch] <= 1'b1;
          chan_cpl[ch] <= '{way: WayW'(spurious_way), status: CST_OK, uncorr_mask: 4'b0};
        end
        continue;
      end
      chan_cmd_ready[ch] <= (rnd(0, 99) >= bp_chan) && !chan_hold[ch];
      if (keep) begin
        chan_cpl_valid[ch] <= 1'b1;
      end else begin
        automatic int best = -1;
        chan_cpl_valid[ch] <= 1'b0;
        if (rst_n && rnd(0, 99) >= bp_chan) begin
          for (int way = 0; way < WaysPerChannel; way++) begin
            automatic int die = die_of(way, ch);
            if (out_id[die] >= 0 && out_due[die] <= cycle && die != presenting[ch]
                && (best < 0 || out_due[die] < out_due[best])) begin
              best = die;
            end
          end
        end
        if (best >= 0 && !(chan_cpl_valid[ch] && chan_cpl_ready[ch] && presenting[ch] == best)) begin
          chan_cpl_valid[ch] <= 1'b1;
          chan_cpl[ch] <= '{
              way: WayW'(best / NumChannels),
              status: out_status[best],
              uncorr_mask: out_umask[best]
          };
          presenting[ch] = best;
        end
      end
    end
    host_cpl_ready <= !host_hold && (rnd(0, 99) >= bp_out);
    addr_cpl_ready <= !addr_hold && (rnd(0, 99) >= bp_out);
    recon_ready <= !recon_hold && (rnd(0, 99) >= bp_out);
    prog_cpl_ready <= rnd(0, 99) >= ((bp_prog_cpl >= 0) ? bp_prog_cpl : bp_out);
    erase_cpl_ready <= !erase_hold && (rnd(0, 99) >= bp_out);
    refresh_ready <= rnd(0, 99) >= bp_out;
    err_ready <= rnd(0, 99) >= bp_out;

    sel_prev = int'(die_sel);

    // Watchdog
    if (cycle > watchdog_limit) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  // Progress watchdog. NAND latency in this bench is at most 900 cycles and the longest
  // deliberate hold of an output port is 3,000, so 20,000 cycles with requests open and no
  // output transfer is a hang. It fires long before the cycle limit above.
  localparam int ProgressLimit = 20000;
  int last_output;
  always @(posedge clk) begin
    if (!rst_n || (host_cpl_valid && host_cpl_ready) || (addr_cpl_valid && addr_cpl_ready)
        || (recon_valid && recon_ready) || (prog_cpl_valid && prog_cpl_ready)
        || (erase_cpl_valid && erase_cpl_ready)) begin
      last_output = cycle;
    end else if (cycle - last_output > ProgressLimit) begin
      if (open_requests() != 0) begin
        fail($sformatf("no output for %0d cycles with %0d requests open", ProgressLimit,
                       open_requests()));
        $display("TEST FAILED");
        $finish;
      end
      last_output = cycle;
    end
  end

  // Fill levels reached, read from inside the scheduler for the coverage report only
  int max_rd_count;
  int max_addr_count;
  int max_np_count;
  int max_er_count;
  int max_park;
  int max_rw;
  always @(posedge clk) begin
    if (int'(dut.u_core.rd_count) > max_rd_count) max_rd_count = int'(dut.u_core.rd_count);
    if (int'(dut.u_core.addr_other_count) > max_addr_count)
      max_addr_count = int'(dut.u_core.addr_other_count);
    if (int'(dut.u_core.pg_np_count) > max_np_count) max_np_count = int'(dut.u_core.pg_np_count);
    if (int'(dut.u_core.pg_er_count) > max_er_count) max_er_count = int'(dut.u_core.pg_er_count);
    if (int'($countones(dut.u_core.u_pools.park_valid_q)) > max_park) begin
      max_park = $countones(dut.u_core.u_pools.park_valid_q);
    end
    if (int'($countones(dut.u_core.u_pools.rw_valid_q)) > max_rw) begin
      max_rw = $countones(dut.u_core.u_pools.rw_valid_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Address choice
  // ---------------------------------------------------------------------------

  function automatic bit die_usable(int die);
    return !m_failed[die] && !dead[die];
  endfunction

  function automatic void pick_free_addr(output int die, output int block, output int page);
    for (int tries = 0; tries < 1000; tries++) begin
      die   = rnd(0, NumDies - 1);
      block = rnd(0, NumBlocks - 1);
      page  = rnd(0, PagesPerBlock - 1);
      if (die_usable(die) && !addr_in_use(die, block, page)) return;
    end
  endfunction

  function automatic bit addr_in_use(int die, int block, int page);
    int key = addr_key(die, block, page);
    if (addr_users.exists(key) && addr_users[key] > 0) return 1;
    if (progs_at.exists(key))
      for (int i = 0; i < progs_at[key].size(); i++) begin
        if (req[progs_at[key][i]].failed_data && req[progs_at[key][i]].t_clear >= cycle) return 1;
      end
    return 0;
  endfunction

  // Read target: often the page of a recent program, to meet its record
  function automatic void pick_read_addr(output int die, output int block, output int page);
    if (($urandom % 100) < 35 && next_id > 0) begin
      for (int tries = 0; tries < 20; tries++) begin
        int pid = rnd(next_id > 64 ? next_id - 64 : 1, next_id);
        if (req.exists(pid) && (req[pid].kind == K_PROG || req[pid].kind == K_PAR)) begin
          die   = req[pid].die;
          block = req[pid].block;
          page  = req[pid].page;
          return;
        end
      end
    end
    die   = rnd(0, NumDies - 1);
    block = rnd(0, NumBlocks - 1);
    page  = rnd(0, PagesPerBlock - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // A read whose only open output is a reconstruction request, or a queued
  // host read of a failed die, which has no other output
  function automatic bit waits_for_recon(int id);
    req_t r = req[id];
    if (r.kind != K_HOST && r.kind != K_ADDR) return 0;
    if (r.src == RSRC_RECON) return 0;
    if (r.state == S_CHAN_DONE) return !exp_host.exists(id) && !exp_addr.exists(id);
    return r.state == S_QUEUED && r.kind == K_HOST && m_failed[r.die];
  endfunction

  function automatic int recon_waiting();
    int count = 0;
    foreach (req[id]) begin
      if (req[id].state != S_DONE && req[id].state != S_LOST && waits_for_recon(id)) count++;
    end
    return count;
  endfunction

  function automatic int open_requests();
    int count = 0;
    foreach (req[id]) begin
      if (req[id].state != S_DONE && req[id].state != S_LOST) count++;
    end
    return count;
  endfunction

  task automatic drain(string name);
    int start = cycle;
    while ((open_requests() != 0 || rewrite_q.size() != 0 || clear_at.size() != 0 || !idle)
           && cycle < start + 20000) begin
      @(posedge clk);
    end
    wait_cycles(10);
    if (open_requests() != 0) begin
      fail($sformatf("%s: %0d requests never finished", name, open_requests()));
      foreach (req[id]) begin
        if (req[id].state != S_DONE && req[id].state != S_LOST) begin
          $display("  open request %0d kind %0d state %0d die %0d", id, req[id].kind,
                   req[id].state, req[id].die);
          break;
        end
      end
    end
    if (!idle) fail($sformatf("%s: scheduler not idle after drain", name));
    if (exp_host.size() + exp_addr.size() + exp_recon.size() + exp_prog.size()
        + exp_erase.size() != 0) begin
      fail($sformatf("%s: expected outputs never seen", name));
    end
    foreach (exp_refresh[b]) begin
      if (exp_refresh[b] != 0) fail($sformatf("%s: refresh for block %0d missing", name, b));
    end
    $display(
        "[%0d] %s drained: dispatch %0d forward %0d (rewrite %0d) recon %0d drain %0d refresh %0d errors logged %0d",
        cycle, name, n_dispatch, n_forward, n_forward_rw, n_recon, n_drain, n_refresh, n_err);
  endtask

  task automatic random_traffic(int count);
    for (int op = 0; op < count; op++) begin
      int roll = rnd(0, 99);
      int die;
      int block;
      int page;
      while (send_q[PortHost].size() + send_q[PortAddr].size() + send_q[PortRecon].size()
             + send_q[PortProg].size() > 12) begin
        @(posedge clk);
      end
      if (roll < 45) begin
        pick_read_addr(die, block, page);
        void'(add_host(die, block, page, rnd(0, 3)));
      end else if (roll < 60) begin
        rd_src_e src = rd_src_e'(rnd(1, 3));
        pick_read_addr(die, block, page);
        void'(add_addr(die, block, page, src, 4'(rnd(1, 15))));
      end else if (roll < 88) begin
        pick_free_addr(die, block, page);
        if (die_usable(die)) begin
          void'(add_prog(
              die,
              block,
              page,
              prog_kind_e'(($urandom % 4 == 1) ? 0 : $urandom % 4),
              stream_e'($urandom % 2)
          ));
        end
      end else if (roll < 94) begin
        pick_free_addr(die, block, page);
        if (die_usable(die)) void'(add_prog(die, block, page, PK_PARITY, STREAM_HOST));
      end else begin
        die   = rnd(0, NumDies - 1);
        block = rnd(0, NumBlocks - 1);
        if (!erase_id.exists(die * NumBlocks + block)) void'(add_erase(die, block));
      end
      if (($urandom % 4) == 0) @(posedge clk);
    end
  endtask

  task automatic reset_model();
    foreach (req[id]) begin
      if (req[id].state != S_DONE) req[id].state = S_LOST;
      if (req[id].t_cpl == Never) req[id].t_cpl = cycle;
      if (req[id].t_clear == Never || req[id].t_clear > cycle) req[id].t_clear = cycle;
    end
    for (int port = 0; port < NumPorts; port++) begin
      send_q[port].delete();
      acc_q[port].delete();
    end
    for (int die = 0; die < NumDies; die++) begin
      die_q[die].delete();
      out_id[die] = -1;
      win_start[die] = cycle;
      burst_lo[die] = 0;
      burst_hi[die] = 0;
      par_reads_lo[die] = 0;
      reads_since_par[die] = 0;
      since_other[die] = 0;
      fail_cnt[die] = 0;
      m_failed[die] = 0;
      m_excl[die] = 0;
      m_change_at[die] = cycle + 4;
      m_count_at[die] = cycle + 4;
      dead[die] = 0;
    end
    for (int ch = 0; ch < NumChannels; ch++) begin
      presenting[ch] = -1;
      cpl_spurious[ch].delete();
    end
    exp_host.delete();
    exp_addr.delete();
    exp_recon.delete();
    exp_prog.delete();
    exp_erase.delete();
    exp_refresh.delete();
    exp_evt.delete();
    erase_id.delete();
    addr_users.delete();
    rewrite_q.delete();
    clear_at.delete();
    clear_id.delete();
    gc_fwd_log.delete();
    look_q.delete();
    look_send_q.delete();
    rw_live = 0;
    in_dut  = 0;
  endtask

  // Reset, with requests already waiting so that they meet the first cycle after it
  task automatic apply_reset(int length);
    int die;
    int block;
    int page;
    rst_n <= 1'b0;
    @(posedge clk);
    reset_model();
    wait_cycles(length);
    for (int i = 0; i < 4; i++) begin
      pick_read_addr(die, block, page);
      void'(add_host(die, block, page, i));
      pick_free_addr(die, block, page);
      void'(add_prog(die, block, page, PK_DATA, STREAM_HOST));
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic pulse_declare(int die);
    die_declare <= DieW'(die);
    die_declare_valid <= 1'b1;
    @(posedge clk);
    die_declare_valid <= 1'b0;
    m_failed[die] = 1;
    m_failed_at[die] = cycle + 1;
    m_change_at[die] = cycle;
  endtask

  task automatic pulse_clear(int die);
    die_clear <= DieW'(die);
    die_clear_valid <= 1'b1;
    @(posedge clk);
    die_clear_valid <= 1'b0;
    m_excl[die] = 0;
    m_change_at[die] = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  task automatic check_trace(string want);
    string got = "";
    foreach (trace[i]) got = {got, trace[i]};
    if (got != want)
      fail($sformatf("directed order on die %0d: %s, expected %s", trace_die, got, want));
  endtask

  task automatic directed();
    int id;
    int fwd_before;
    int die_a = 0;
    int die_b = (NumDies > 1) ? 1 : 0;
    int die_c = (NumDies > 2) ? 2 : 0;
    int die_d = (NumDies > 3) ? 3 : 0;

    $display("[%0d] directed: forward from a pending record", cycle);
    lat_min = 300;
    lat_max = 300;
    void'(add_host(die_a, 0, 0, 0));
    wait_cycles(20);
    void'(add_prog(die_a, 1, 1, PK_DATA, STREAM_HOST));
    void'(add_prog(die_a, 1, 2, PK_DATA, STREAM_GC));
    wait_cycles(20);
    fwd_before = n_forward;
    void'(add_host(die_a, 1, 1, 2));
    void'(add_host(die_a, 1, 2, 3));
    wait_cycles(40);
    if (n_forward != fwd_before + 2) fail("directed forward: expected two forwarded reads");
    if (n_gc_fwd == 0) fail("directed forward: no gc_fwd pulse for the GC program");
    drain("forward");

    $display("[%0d] directed: address read waits for the program of its page", cycle);
    void'(add_host(die_b, 0, 3, 0));
    wait_cycles(20);
    void'(add_prog(die_b, 2, 5, PK_DATA, STREAM_HOST));
    wait_cycles(10);
    id = add_addr(die_b, 2, 5, RSRC_GC, 4'b0110);
    wait_cycles(20);
    if (dut.u_core.u_pools.park_valid_q == '0) fail("directed wait: address read was not held");
    drain("wait");
    if (req[id].t_cpl <= req[id-1].t_cpl) fail("directed wait: read ran before the program");

    $display("[%0d] directed: read burst and parity first", cycle);
    cfg.read_burst = 2;
    trace_die = die_c;
    lat_min = 30;
    lat_max = 30;
    trace.delete();
    void'(add_host(die_c, 0, 0, 1));
    wait_cycles(8);
    for (int i = 0; i < 2; i++) void'(add_prog(die_c, 3, i, PK_DATA, STREAM_HOST));
    wait_cycles(8);
    for (int i = 0; i < 6; i++) void'(add_host(die_c, 4, i, 0));
    drain("burst");
    check_trace("RRRPRRPRR");
    trace.delete();
    void'(add_host(die_c, 0, 0, 1));
    wait_cycles(8);
    void'(add_prog(die_c, 3, 4, PK_DATA, STREAM_HOST));
    wait_cycles(8);
    for (int i = 0; i < 6; i++) void'(add_host(die_c, 4, i, 0));
    wait_cycles(8);
    void'(add_prog(die_c, 3, 7, PK_PARITY, STREAM_HOST));
    drain("parity");
    check_trace("RRXPRRRRR");
    trace_die = -1;
    cfg.read_burst = 4;

    $display("[%0d] directed: program failure, rewrite and forwarding", cycle);
    lat_min = 100;
    lat_max = 100;
    p_pfail = 100;
    id = add_prog(die_d, 5, 5, PK_DATA, STREAM_HOST);
    while (req[id].t_cpl == Never) @(posedge clk);
    p_pfail = 0;
    wait_cycles(5);
    fwd_before = n_forward_rw;
    void'(add_host(die_d, 5, 5, 1));
    void'(add_host(die_d, 5, 5, 2));
    drain("rewrite");
    if (n_forward_rw < fwd_before + 2)
      fail("directed rewrite: reads of the failed page not forwarded");
    if (!req[id].failed_data) fail("directed rewrite: program did not fail");

    $display("[%0d] directed: read errors, refresh and erase failure", cycle);
    lat_min  = 5;
    lat_max  = 20;
    p_uncorr = 100;
    void'(add_host(die_a, 6, 1, 2));
    void'(add_addr(die_a, 6, 2, RSRC_GC, 4'b1111));
    void'(add_addr(die_b, 6, 3, RSRC_RECON, 4'b0011));
    void'(add_addr(die_c, 6, 4, RSRC_REBUILD, 4'b1000));
    drain("uncorrectable");
    p_uncorr = 0;
    p_corr   = 100;
    void'(add_host(die_a, 7, 1, 0));
    void'(add_addr(die_b, 7, 2, RSRC_GC, 4'b0101));
    drain("corrected");
    p_corr  = 0;
    p_efail = 100;
    void'(add_erase(die_c, 1));
    drain("erase fail");
    p_efail = 0;
    void'(add_erase(die_c, 2));
    drain("erase ok");

    $display("[%0d] directed: die failure by threshold", cycle);
    cfg.fail_threshold = 3;
    dead[die_b] = 1;
    lat_min = 50;
    lat_max = 50;
    for (int i = 0; i < 3; i++) void'(add_host(die_b, 1, i, 0));
    wait_cycles(10);
    void'(add_prog(die_b, 4, 4, PK_DATA, STREAM_GC));
    void'(add_addr(die_b, 1, 6, RSRC_GC, 4'b0011));
    void'(add_addr(die_b, 1, 7, RSRC_RECON, 4'b0001));
    void'(add_erase(die_b, 3));
    for (int i = 0; i < 3; i++) void'(add_host(die_b, 2, i, 1));
    die_sel <= DieW'(die_b);
    drain("threshold");
    $display("[%0d] die %0d failure count %0d", cycle, die_b, die_fail_count);
    if (int'(die_fail_count) != fail_cnt[die_b]) begin
      fail($sformatf("die %0d failure count %0d, model %0d", die_b, die_fail_count, fail_cnt[die_b]
           ));
    end
    if (!m_failed[die_b]) fail("directed threshold: die not failed in the model");
    if (n_die_fail == 0) fail("directed threshold: no die failure event");
    dead[die_b] = 0;
    void'(add_host(die_b, 2, 7, 3));
    drain("failed die read");

    $display("[%0d] directed: declare and clear", cycle);
    cfg.fail_threshold = 0;
    if (NumDies > 2) begin
      pulse_declare(die_c);
      void'(add_host(die_c, 0, 1, 0));
      void'(add_prog(die_c, 0, 2, PK_PAD, STREAM_HOST));
      drain("declared die");
      p_pfail = 100;
      void'(add_prog(die_d, 6, 6, PK_PAD, STREAM_HOST));
      drain("exclusion");
      p_pfail = 0;
      if (!die_excl_mask[die_d]) fail("directed clear: die not excluded after a failed program");
      pulse_clear(die_d);
      wait_cycles(5);
      if (die_excl_mask[die_d] != m_failed[die_d]) fail("directed clear: exclusion not cleared");
    end

    $display("[%0d] directed: exclusion and failure count after later programs", cycle);
    if (NumDies > 3) begin
      lat_min = 20;
      lat_max = 20;
      run_failed_program(die_d, NumBlocks - 1, 0);
      if (!m_excl[die_d] || !die_excl_mask[die_d]) begin
        fail("directed exclusion: die not excluded after a failed program");
      end
      void'(add_prog(die_d, NumBlocks - 1, 1, PK_PAD, STREAM_HOST));
      drain("good program after a failure");
      if (die_excl_mask[die_d] != m_excl[die_d]) begin
        fail($sformatf(
             "directed exclusion: flag %0d after a good program, model %0d",
             die_excl_mask[die_d],
             m_excl[die_d]
             ));
      end
      run_failed_program(die_d, NumBlocks - 1, 2);
      run_failed_program(die_d, NumBlocks - 1, 3);
      $display("[%0d] die %0d has failed %0d programs in a row", cycle, die_d, fail_cnt[die_d]);
      select_under_load(die_d, die_a);
      pulse_clear(die_d);
      wait_cycles(5);
      if (die_excl_mask[die_d] != m_failed[die_d])
        fail("directed exclusion: clear did not lift it");
    end
    cfg.fail_threshold = 0;
    lat_min = 5;
    lat_max = 60;

    $display("[%0d] directed: completion with nothing outstanding", cycle);
    // The assertion guards a rule of the interface, so it is silenced for this case only
    $assertoff(0, tb.dut.u_core.u_issue.mdn_sched_issue_no_spurious_cpl);
    spurious_cpl(die_a);
    drain("spurious");
    $asserton(0, tb.dut.u_core.u_issue.mdn_sched_issue_no_spurious_cpl);
  endtask

  // One pad program that fails, completed and drained
  task automatic run_failed_program(int die, int block, int page);
    int id;
    p_pfail = 100;
    id = add_prog(die, block, page, PK_PAD, STREAM_HOST);
    while (req[id].t_cpl == Never) @(posedge clk);
    p_pfail = 0;
    drain("failed program");
  endtask

  // Switch the selection between two dies while reads keep the other dies busy,
  // and read the count in the cycle after each switch
  task automatic select_under_load(int die, int other);
    int loaded = 0;
    gap = 0;
    lat_min = 5;
    lat_max = 15;
    for (int round = 0; round < 6; round++) begin
      for (int target = 0; target < NumDies; target++) begin
        if (target != die && target != other) begin
          void'(add_host(target, NumBlocks - 1, round % PagesPerBlock, round % 4));
        end
      end
    end
    for (int step = 0; step < 40; step++) begin
      int chosen = (step % 2 == 0) ? die : other;
      die_sel <= DieW'(chosen);
      wait_cycles(2);
      if (in_dut > 0) loaded++;
      if (int'(die_fail_count) != fail_cnt[chosen]) begin
        fail($sformatf(
             "die %0d selected: failure count %0d in the next cycle, model %0d",
             chosen,
             die_fail_count,
             fail_cnt[chosen]
             ));
      end
      wait_cycles(rnd(0, 2));
    end
    $display("[%0d] selection switched 40 times, %0d times with reads in flight", cycle, loaded);
    drain("selection under load");
    gap = 2;
  endtask

  // Present one completion on an idle way and expect only an error entry
  task automatic spurious_cpl(int die);
    int errs = n_err;
    int ch = die % NumChannels;
    spurious_way  = die / NumChannels;
    spurious_done = 0;
    spurious_ch   = ch;
    while (!spurious_done) @(posedge clk);
    wait_cycles(30);
    if (n_err != errs + 1 || last_err.code != err_code_e'(4'd12)) begin
      fail("spurious completion: no error entry of its own code");
    end
  endtask

  // Hold recon_ready low while uncorrectable reads, drains of a failed die and
  // reconstruction reads arrive. Everything but the reconstruction requests
  // must still finish, and each request must come out once after the release.
  task automatic recon_held(int failed_die);
    int start;
    int recon_start;
    int ok_start;
    int die;
    int block;
    int page;
    $display("[%0d] reconstruction port held, die %0d failed", cycle, failed_die);
    recon_hold = 1;
    p_uncorr = 40;
    p_corr = 5;
    p_pfail = 0;
    p_efail = 0;
    lat_min = 5;
    lat_max = 60;

    // Fill the reconstruction queue with failed sectors of live dies
    for (int i = 0; i < 24; i++) begin
      pick_read_addr(die, block, page);
      if (m_failed[die]) die = (failed_die + 1) % NumDies;
      void'(add_host(die, block, page, rnd(0, 3)));
      if (i % 3 == 0) begin
        pick_read_addr(die, block, page);
        void'(add_addr(die, block, page, RSRC_GC, 4'(rnd(1, 15))));
      end
    end
    wait_cycles(600);
    $display("[%0d] %0d reads wait for reconstruction", cycle, recon_waiting());
    if (recon_waiting() <= 2) fail("reconstruction queue not filled before the drains");

    // Drain reads of a newly failed die behind the full queue
    pulse_declare(failed_die);
    for (int i = 0; i < 12; i++) begin
      block = rnd(0, NumBlocks - 1);
      page  = rnd(0, PagesPerBlock - 1);
      void'(add_host(failed_die, block, page, rnd(0, 3)));
      if (i % 2 == 0) void'(add_addr(failed_die, block, page, RSRC_REBUILD, 4'(rnd(1, 15))));
    end

    // Reconstruction reads, good reads and programs must still complete
    recon_start = n_recon_rd_cpl;
    ok_start = n_ok_cpl;
    for (int i = 0; i < 40; i++) begin
      pick_read_addr(die, block, page);
      void'(add_addr(die, block, page, RSRC_RECON, 4'(rnd(1, 15))));
      pick_read_addr(die, block, page);
      if (!m_failed[die]) void'(add_host(die, block, page, rnd(0, 3)));
      pick_free_addr(die, block, page);
      if (die_usable(die) && (i % 2 == 0)) begin
        void'(add_prog(die, block, page, PK_DATA, STREAM_HOST));
      end
      if (i % 4 == 0) wait_cycles(rnd(10, 60));
    end

    start = cycle;
    while (open_requests() != recon_waiting() && cycle < start + 30000) @(posedge clk);
    $display(
        "[%0d] port held: %0d reads wait for reconstruction, %0d reconstruction reads and %0d good reads completed",
        cycle, recon_waiting(), n_recon_rd_cpl - recon_start, n_ok_cpl - ok_start);
    if (open_requests() != recon_waiting()) begin
      fail($sformatf(
           "%0d requests stopped behind the held reconstruction port",
           open_requests() - recon_waiting()
           ));
    end
    if (n_recon_rd_cpl == recon_start)
      fail("no reconstruction read completed while the port was held");
    if (n_ok_cpl == ok_start) fail("no good read completed while the port was held");
    if (recon_waiting() <= 2) fail("too few reads waited for reconstruction");

    // Release the port, each request must come out once with its sectors
    recon_hold = 0;
    drain("reconstruction held");
    p_uncorr = 0;
    p_corr   = 0;
  endtask

  // Hold the reconstruction port while host reads and more than 32 GC and
  // rebuild reads wait for it, then send reconstruction reads, which must
  // still be taken and complete while the port stays held
  task automatic held_many();
    int start;
    int recon_start;
    int held_addr;
    int die;
    int block;
    int page;
    $display("[%0d] many reads held for reconstruction", cycle);
    recon_hold = 1;
    p_uncorr = 100;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    lat_min = 5;
    lat_max = 60;

    // Fill the pool with failing host reads, then send more than 32 failing GC
    // and rebuild reads
    for (int i = 0; i < ReadPoolDepth; i++) begin
      pick_read_addr(die, block, page);
      void'(add_host(die, block, page, rnd(0, 3)));
    end
    wait_cycles(2000);
    for (int i = 0; i < 48; i++) begin
      pick_read_addr(die, block, page);
      void'(add_addr(die, block, page, (i % 2 == 0) ? RSRC_GC : RSRC_REBUILD, 4'(rnd(1, 15))));
    end
    wait_cycles(3000);
    held_addr = 0;
    foreach (req[id]) begin
      if (req[id].kind == K_ADDR && req[id].state != S_DONE && waits_for_recon(id)) held_addr++;
    end
    $display("[%0d] %0d reads wait for reconstruction, %0d of them GC or rebuild reads", cycle,
             recon_waiting(), held_addr);
    if (recon_waiting() < ReadPoolDepth * 3 / 4 || held_addr < 16) begin
      fail("too few reads wait for reconstruction to fill the read pool");
    end

    // Reconstruction reads must still be taken and complete
    p_uncorr = 0;
    recon_start = n_recon_rd_cpl;
    for (int i = 0; i < 16; i++) begin
      pick_read_addr(die, block, page);
      void'(add_addr(die, block, page, RSRC_RECON, 4'(rnd(1, 15))));
    end
    start = cycle;
    while (n_recon_rd_cpl - recon_start < 16 && cycle < start + 20000) @(posedge clk);
    $display("[%0d] %0d of 16 reconstruction reads completed with the port held", cycle,
             n_recon_rd_cpl - recon_start);
    if (n_recon_rd_cpl - recon_start < 16) begin
      fail("reconstruction reads stopped behind the reads held for reconstruction");
    end

    // Release the port, each request must come out once
    recon_hold = 0;
    drain("many reads held");
  endtask

  // Fail one data page more than the rewrite queue holds while the allocator
  // model holds every rewrite. The last failure logs error 13 and is not
  // forwarded, and the pages before it still are.
  task automatic rewrite_full();
    int prog_id[RewriteSlots+1];
    int read_id[RewriteSlots+1];
    int start;
    $display("[%0d] rewrite queue filled with failed data pages", cycle);
    rewrite_hold = 1;
    bp_out = 0;
    lat_min = 100;
    lat_max = 100;
    p_uncorr = 0;
    p_corr = 0;
    p_efail = 0;

    // Fail the pages one at a time, so that the last one finds the queue full
    p_pfail = 100;
    for (int i = 0; i <= RewriteSlots; i++) begin
      if (i == RewriteSlots && n_err_full != 0) begin
        fail($sformatf("error 13 logged with %0d pages awaiting rewrite", i));
      end
      prog_id[i] = add_prog(i % NumDies, 1, i, PK_DATA, STREAM_HOST);
      start = cycle;
      while (req[prog_id[i]].state != S_DONE && cycle < start + 5000) @(posedge clk);
      if (!req[prog_id[i]].failed_data) fail($sformatf("program %0d did not fail", prog_id[i]));
    end
    p_pfail = 0;
    wait_cycles(30);
    $display("[%0d] %0d pages failed, %0d rewrite-queue-full errors logged", cycle,
             RewriteSlots + 1, n_err_full);
    if (n_err_full != 1) fail($sformatf("%0d rewrite-queue-full errors, expected 1", n_err_full));

    // Read every failed page while the rewrites are held
    for (int i = 0; i <= RewriteSlots; i++) begin
      read_id[i] = add_host(i % NumDies, 1, i, rnd(0, 3));
    end
    start = cycle;
    while (cycle < start + 5000) begin
      automatic int open = 0;
      for (int i = 0; i <= RewriteSlots; i++) open += (req[read_id[i]].state != S_DONE);
      if (open == 0) break;
      @(posedge clk);
    end
    for (int i = 0; i <= RewriteSlots; i++) begin
      if (req[read_id[i]].state != S_DONE) begin
        fail($sformatf("read %0d of failed page %0d never completed", read_id[i], i));
      end else if (i < RewriteSlots && !req[read_id[i]].forwarded) begin
        fail($sformatf("read %0d of queued failed page %0d was not forwarded", read_id[i], i));
      end else if (i == RewriteSlots && req[read_id[i]].forwarded) begin
        fail($sformatf("read %0d of the page that found the queue full was forwarded",
                       read_id[i]));
      end
    end

    // Release the rewrites
    rewrite_hold = 0;
    drain("rewrite queue full");
  endtask

  // Queue lookups of the pages of the given programs and give them time to be answered
  task automatic look_up_pages(int ids[$]);
    int start;
    foreach (ids[i]) begin
      look_send_q.push_back('{die: req[ids[i]].die, block: req[ids[i]].block,
                              page: req[ids[i]].page, t_req: Never});
    end
    start = cycle;
    while (look_send_q.size() != 0 && cycle < start + 2000) @(posedge clk);
    wait_cycles(40);
    if (look_send_q.size() != 0) fail("pending-program lookups were never taken");
  endtask

  // Fail data pages while the allocator model holds their rewrites, and look the pages up.
  // Each waits in the rewrite queue and must be answered not pending, while a program that
  // has not completed must be answered pending, and host reads of the failed pages must
  // still be forwarded from the rewrite queue.
  task automatic failed_page_lookups();
    int failed[$];
    int live[$];
    int start;
    int failed_before;
    int busy_before;
    int fwd_before;
    $display("[%0d] lookups of failed pages that wait for their rewrites", cycle);
    rewrite_hold = 1;
    bp_out = 20;
    lat_min = 100;
    lat_max = 100;
    p_uncorr = 0;
    p_corr = 0;
    p_efail = 0;
    p_pfail = 100;
    for (int i = 0; i < 4; i++) failed.push_back(add_prog(i % NumDies, 2, i, PK_DATA, STREAM_HOST));
    start = cycle;
    while (cycle < start + 5000) begin
      automatic int open = 0;
      foreach (failed[i]) open += (req[failed[i]].t_rep == Never);
      if (open == 0) break;
      @(posedge clk);
    end
    foreach (failed[i]) begin
      if (!req[failed[i]].failed_data) fail($sformatf("program %0d did not fail", failed[i]));
    end
    p_pfail = 0;

    // Programs that stay on NAND while the lookups run
    lat_min = 3000;
    lat_max = 3000;
    for (int i = 0; i < 2; i++) live.push_back(add_prog((i + 1) % NumDies, 3, i, PK_DATA,
                                                        STREAM_HOST));
    wait_cycles(200);
    failed_before = n_pend_failed_free;
    busy_before = n_pend_busy;
    for (int round = 0; round < 3; round++) begin
      look_up_pages(failed);
      look_up_pages(live);
    end
    $display("[%0d] %0d lookups of failed pages answered not pending, %0d of live programs pending",
             cycle, n_pend_failed_free - failed_before, n_pend_busy - busy_before);
    if (n_pend_failed_free - failed_before < 3 * failed.size()) begin
      fail("too few lookups of failed pages were checked");
    end
    if (n_pend_busy - busy_before < 3 * live.size()) begin
      fail("too few lookups of live programs were checked");
    end

    // Reads of the failed pages are still answered from the rewrite queue
    fwd_before = n_forward_rw;
    foreach (failed[i]) void'(add_host(req[failed[i]].die, 2, i, rnd(0, 3)));
    wait_cycles(200);
    if (n_forward_rw < fwd_before + failed.size()) begin
      fail("reads of failed pages were not forwarded from the rewrite queue");
    end
    lat_min = 5;
    lat_max = 60;
    rewrite_hold = 0;
    drain("failed page lookups");
  endtask

  // Hold the report, host completion, address completion and erase completion ports while
  // reads, programs and erases complete. A die's programs are queued behind its read, so they
  // reach NAND only once the read's completion has been processed, with its output port held.
  // Every completion must be processed, every completed program's page answered not pending
  // before its report has left, and every report must come out once the ports are released.
  task automatic held_reports();
    int reads[$];
    int progs[$];
    int erases[$];
    int count;
    int start;
    int owed_before;
    int open;
    $display("[%0d] completions while the report and completion ports are held", cycle);
    bp_out = 0;
    bp_chan = 0;
    gap = 0;
    p_uncorr = 0;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    lat_min = 40;
    lat_max = 40;
    bp_prog_cpl = 100;
    host_hold = 1;
    addr_hold = 1;
    erase_hold = 1;
    count = (NumDies < 24) ? NumDies : 24;
    for (int die = 0; die < count; die++) begin
      if (die % 2 == 0) reads.push_back(add_host(die, 0, die % PagesPerBlock, die % 4));
      else reads.push_back(add_addr(die, 0, die % PagesPerBlock, RSRC_GC, 4'b0011));
    end
    wait_cycles(20);
    for (int round = 0; round < 2; round++) begin
      for (int die = 0; die < count; die++) begin
        progs.push_back(add_prog(die, 1 + round, die % PagesPerBlock, PK_DATA, STREAM_HOST));
      end
    end
    for (int die = 0; die < count && die < 4; die++) erases.push_back(add_erase(die, 3));

    // Every completion is processed with the ports held
    start = cycle;
    do begin
      @(posedge clk);
      open = 0;
      foreach (reads[i]) open += (req[reads[i]].t_cpl == Never);
      foreach (progs[i]) open += (req[progs[i]].t_cpl == Never);
      foreach (erases[i]) open += (req[erases[i]].t_cpl == Never);
    end while (open != 0 && cycle < start + 5000);
    if (open != 0) fail($sformatf("%0d completions not processed while the ports were held", open));
    foreach (progs[i]) begin
      if (req[progs[i]].t_rep != Never) fail($sformatf("report of program %0d left a held port",
                                                       progs[i]));
    end
    $display("[%0d] %0d reads, %0d programs and %0d erases completed with the ports held",
             cycle, reads.size(), progs.size(), erases.size());

    // Their pages are not pending, though no report has left
    owed_before = n_pend_owed_free;
    look_up_pages(progs);
    $display("[%0d] %0d lookups of completed programs answered not pending before their reports",
             cycle, n_pend_owed_free - owed_before);
    if (n_pend_owed_free - owed_before < progs.size()) begin
      fail("too few lookups of completed programs with held reports were checked");
    end

    // Release the ports, and every report and completion comes out once
    bp_prog_cpl = -1;
    host_hold = 0;
    addr_hold = 0;
    erase_hold = 0;
    drain("held reports");
    lat_min = 5;
    lat_max = 60;
    gap = 2;
  endtask

  // Hold the program completion port mostly low while many programs complete
  // back to back, so that the output queue is full whenever a completion is
  // in flight behind another
  task automatic prog_queue_full();
    int count;
    $display("[%0d] program completions against a full output queue", cycle);
    bp_out = 0;
    bp_chan = 0;
    bp_prog_cpl = 90;
    lat_min = 50;
    lat_max = 50;
    gap = 0;
    p_uncorr = 0;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    count = (NumDies < 48) ? NumDies : 48;
    for (int round = 0; round < 2; round++) begin
      for (int die = 0; die < count; die++) void'(add_prog(die, 3 + round, die % 8, PK_DATA,
                                                       STREAM_HOST));
      wait_cycles(400);
    end
    drain("program queue full");
    bp_prog_cpl = -1;
  endtask

  // Keep two host reads and one parity program waiting on a die, sending
  // the next one as soon as one leaves its input queue
  task automatic keep_die_loaded(int die, ref int reads[$], ref int parities[$],
                                 ref int sent);
    for (int i = reads.size() - 1; i >= 0; i--) begin
      if (req[reads[i]].state != S_SEND && req[reads[i]].state != S_ACCEPTED
          && req[reads[i]].state != S_QUEUED) reads.delete(i);
    end
    for (int i = parities.size() - 1; i >= 0; i--) begin
      if (req[parities[i]].state != S_SEND && req[parities[i]].state != S_ACCEPTED
          && req[parities[i]].state != S_QUEUED) parities.delete(i);
    end
    while (reads.size() < 2) begin
      reads.push_back(add_host(die, rnd(0, 1), rnd(0, PagesPerBlock - 1), rnd(0, 3)));
    end
    if (parities.size() == 0) begin
      parities.push_back(add_prog(die, 2, sent % PagesPerBlock, PK_PARITY, STREAM_HOST));
      sent++;
    end
  endtask

  // One die keeps a read and a parity program waiting while GC programs are
  // queued on it one at a time. The rule under test: a program that is not
  // parity goes after at most READ_BURST dispatches of reads and parity
  // programs. Channel commands are taken at once, so a command seen on the
  // channel more than Slack cycles after a program left its input queue was
  // chosen with that program already queued.
  task automatic parity_stream();
    localparam int Slack = 8;
    int die = (NumDies > 1) ? 1 : 0;
    int bursts[4] = '{1, 2, 4, 8};
    int reads[$];
    int parities[$];
    int sent = 0;
    int gc_sent = 0;
    int worst;
    $display("[%0d] GC programs on a die with a read and a parity program always waiting", cycle);
    bp_out = 0;
    bp_chan = 0;
    lat_min = 30;
    lat_max = 60;
    gap = 0;
    p_uncorr = 0;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    foreach (bursts[b]) begin
      cfg.read_burst = 8'(bursts[b]);
      worst = 0;
      for (int round = 0; round < 8; round++) begin
        int gc_id;
        int start;
        int passed;
        start = cycle;
        while (cycle < start + rnd(40, 400)) begin
          keep_die_loaded(die, reads, parities, sent);
          @(posedge clk);
        end
        gc_id = add_prog(die, 3 + (gc_sent / PagesPerBlock) % 2, gc_sent % PagesPerBlock, PK_DATA,
                         STREAM_GC);
        gc_sent++;
        start = cycle;
        while (!other_fire_cycle.exists(gc_id) && cycle < start + 50000) begin
          keep_die_loaded(die, reads, parities, sent);
          @(posedge clk);
        end
        if (!other_fire_cycle.exists(gc_id)) begin
          fail($sformatf("READ_BURST %0d: GC program %0d not dispatched in 50000 cycles",
                         bursts[b], gc_id));
          break;
        end
        passed = 0;
        foreach (rp_fire_cycle[die][i]) begin
          if (rp_fire_cycle[die][i] > req[gc_id].t_pop + Slack
              && rp_fire_cycle[die][i] < other_fire_cycle[gc_id]) passed++;
        end
        if (passed > worst) worst = passed;
        if (passed > bursts[b]) begin
          fail($sformatf("READ_BURST %0d: %0d reads and parity programs went ahead of GC program %0d",
                         bursts[b], passed, gc_id));
        end
        rp_fire_cycle[die].delete();
      end
      drain("parity stream");
      $display("[%0d] READ_BURST %0d: at most %0d reads and parity programs ahead of a GC program, %0d parity programs sent",
               cycle, bursts[b], worst, sent);
      $display("MEASURE sched_parity_stream_rb%0d_passed=%0d", bursts[b], worst);
    end
    cfg.read_burst = 4;
  endtask

  // Channel that round-robin order gives after the last one, among the given channels
  function automatic int rr_next(int last, bit [NumChannels-1:0] want);
    for (int step = 1; step <= NumChannels; step++) begin
      if (want[(last + step) % NumChannels]) return (last + step) % NumChannels;
    end
    return -1;
  endfunction

  // Fill the command queues of two channels, the second one last, and queue a third read on
  // each while neither has room. Both dies become ready in the cycle that both channels take a
  // command, after cycles with no die ready, so the channel choice starts from the channel
  // dispatched last, and the other channel must go first.
  task automatic chan_turns();
    int pairs[6][2] = '{'{1, 0}, '{0, 1}, '{NumChannels - 1, 0}, '{0, NumChannels - 1},
                        '{2, 3}, '{3, 2}};
    $display("[%0d] channel turns after cycles with no die ready", cycle);
    if (NumChannels < 4 || WaysPerChannel < 3) begin
      fail("the channel turn case needs 4 channels of 3 ways");
      return;
    end
    bp_out = 0;
    bp_chan = 0;
    gap = 0;
    lat_min = 40;
    lat_max = 40;
    p_uncorr = 0;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    foreach (pairs[round]) begin
      int first_ch = pairs[round][0];
      int last_ch = pairs[round][1];
      int late_die[2];
      int start;
      int expect_ch;
      int fired[2];
      late_die[0] = die_of(2, first_ch);
      late_die[1] = die_of(2, last_ch);
      chan_hold[first_ch] = 1;
      chan_hold[last_ch] = 1;
      @(posedge clk);

      // Fill the first channel's queue, then the last channel's
      for (int way = 0; way < 2; way++) void'(add_host(die_of(way, first_ch), 0, round, 0));
      wait_cycles(100);
      for (int way = 0; way < 2; way++) void'(add_host(die_of(way, last_ch), 0, round, 0));
      wait_cycles(100);
      if (!chan_cmd_valid[first_ch] || !chan_cmd_valid[last_ch]) begin
        fail($sformatf("channels %0d and %0d hold no command before the release", first_ch,
                       last_ch));
      end

      // Queue a read on a third way of each, which waits for room
      foreach (late_die[i]) rp_fire_cycle[late_die[i]].delete();
      foreach (late_die[i]) void'(add_host(late_die[i], 0, round, 0));
      wait_cycles(100);

      // Release both channels in the same cycle
      chan_hold[first_ch] = 0;
      chan_hold[last_ch] = 0;
      start = cycle;
      while ((rp_fire_cycle[late_die[0]].size() == 0 || rp_fire_cycle[late_die[1]].size() == 0)
             && cycle < start + 2000) begin
        @(posedge clk);
      end
      if (rp_fire_cycle[late_die[0]].size() == 0 || rp_fire_cycle[late_die[1]].size() == 0) begin
        fail($sformatf("channels %0d and %0d: a waiting read never reached its channel",
                       first_ch, last_ch));
      end else begin
        fired[0] = rp_fire_cycle[late_die[0]][0];
        fired[1] = rp_fire_cycle[late_die[1]][0];
        expect_ch = rr_next(last_ch, (NumChannels'(1) << first_ch) | (NumChannels'(1) << last_ch));
        $display("[%0d] channel %0d dispatched last: channel %0d read at %0d, channel %0d read at %0d",
                 cycle, last_ch, first_ch, fired[0], last_ch, fired[1]);
        if ((expect_ch == first_ch) ? (fired[0] > fired[1]) : (fired[1] > fired[0])) begin
          fail($sformatf("channel %0d dispatched last, yet channel %0d did not go first",
                         last_ch, expect_ch));
        end
      end
      drain("channel turns");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int ops;
    int skip_directed;
    int only_held;
    int only_rewrite_full;
    int only_prog_full;
    int only_parity_stream;
    int only_pend;
    int only_chan_turns;
    // Reseed only on request, else the simulator seed stands
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = -1;
    if (!$value$plusargs("bp_out=%d", bp_out)) bp_out = 20;
    if (!$value$plusargs("bp_chan=%d", bp_chan)) bp_chan = 20;
    if (!$value$plusargs("ops=%d", ops)) ops = 3000;
    if (!$value$plusargs("skip_directed=%d", skip_directed)) skip_directed = 0;
    if (!$value$plusargs("held_many=%d", only_held)) only_held = 0;
    if (!$value$plusargs("rewrite_full=%d", only_rewrite_full)) only_rewrite_full = 0;
    if (!$value$plusargs("prog_queue_full=%d", only_prog_full)) only_prog_full = 0;
    if (!$value$plusargs("parity_stream=%d", only_parity_stream)) only_parity_stream = 0;
    if (!$value$plusargs("pend_directed=%d", only_pend)) only_pend = 0;
    if (!$value$plusargs("chan_turns=%d", only_chan_turns)) only_chan_turns = 0;
    if (!$value$plusargs("pend=%d", p_pend)) p_pend = 20;
    host_hold = 0;
    addr_hold = 0;
    erase_hold = 0;
    chan_hold = '0;
    rewrite_hold = 0;
    bp_prog_cpl = -1;
    n_err_full = 0;
    watchdog_limit = 2000000;
    cycle = 0;
    errors = 0;
    next_id = 0;
    trace_die = -1;
    measure_on = 0;
    lat_min = 5;
    lat_max = 60;
    p_uncorr = 0;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    gap = 2;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.read_burst = 4;
    cfg.fail_threshold = 0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    host_rd_valid = 0;
    addr_rd_valid = 0;
    recon_rd_valid = 0;
    recon_rd = '0;
    prog_valid = 0;
    par_valid = 0;
    erase_valid = 0;
    clear_valid = 0;
    host_rd = '0;
    addr_rd = '0;
    prog = '0;
    par = '0;
    erase = '0;
    clear = '0;
    chan_cmd_ready = '0;
    chan_cpl_valid = '0;
    chan_cpl = '0;
    die_declare_valid = 0;
    die_declare = '0;
    die_clear_valid = 0;
    die_clear = '0;
    die_sel = '0;
    pend_req_valid = 0;
    pend_req = '0;
    host_cpl_ready = 0;
    addr_cpl_ready = 0;
    recon_ready = 0;
    recon_hold = 0;
    prog_cpl_ready = 0;
    erase_cpl_ready = 0;
    refresh_ready = 0;
    err_ready = 0;
    for (int port = 0; port < NumPorts; port++) gap_left[port] = 0;
    reset_model();
    $display("sched tb: %0d channels x %0d ways, seed %0d, %0d random operations", NumChannels,
             WaysPerChannel, seed, ops);
    wait_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_model();

    // The held-read case runs alone when asked for
    if (only_held != 0) begin
      held_many();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end

    // The full-queue, parity-stream, lookup and channel-turn cases run alone when asked for
    if (only_rewrite_full != 0 || only_prog_full != 0 || only_parity_stream != 0
        || only_pend != 0 || only_chan_turns != 0) begin
      if (only_rewrite_full != 0) rewrite_full();
      if (only_prog_full != 0) prog_queue_full();
      if (only_parity_stream != 0) parity_stream();
      if (only_pend != 0) begin
        failed_page_lookups();
        held_reports();
      end
      if (only_chan_turns != 0) chan_turns();
      $display("lookups: %0d checked, %0d pending, %0d not pending, %0d of failed pages, %0d before the report",
               n_pend_any, n_pend_busy, n_pend_free, n_pend_failed_free, n_pend_owed_free);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end

    if (skip_directed == 0) directed();

    $display("[%0d] random traffic with errors and backpressure", cycle);
    p_uncorr = 5;
    p_corr   = 5;
    p_pfail  = 3;
    p_efail  = 10;
    random_traffic(ops);
    drain("random");

    $display("[%0d] reset in mid-traffic", cycle);
    random_traffic(ops / 4);
    wait_cycles(rnd(5, 50));
    apply_reset(rnd(1, 8));
    // Traffic right after reset
    random_traffic(ops / 2);
    drain("after reset");

    $display("[%0d] failure threshold under random traffic", cycle);
    cfg.fail_threshold = 4;
    dead[NumDies-1] = 1;
    random_traffic(ops / 4);
    drain("random with a dying die");
    cfg.fail_threshold = 0;

    $display("[%0d] long NAND latency to fill the pools", cycle);
    lat_min = 300;
    lat_max = 900;
    gap = 0;
    p_pfail = 10;
    random_traffic(ops / 3);
    for (int i = 0; i < 40; i++) begin
      automatic int die = rnd(0, NumDies - 1);
      automatic int block = rnd(0, NumBlocks - 1);
      if (!erase_id.exists(die * NumBlocks + block)) void'(add_erase(die, block));
    end
    drain("pool stress");
    $display(
        "fill levels: read pool %0d, address reads %0d, programs %0d, erases %0d, parked %0d, rewrite queue %0d",
        max_rd_count, max_addr_count, max_np_count, max_er_count, max_park, max_rw);

    recon_held(0);

    $display("[%0d] dispatch rate with every die loaded", cycle);
    p_uncorr = 0;
    p_corr = 0;
    p_pfail = 0;
    p_efail = 0;
    bp_out = 0;
    bp_chan = 0;
    lat_min = 40;
    lat_max = 40;
    gap = 0;
    apply_reset(2);
    measure_on = 1;
    measure_dispatch = 0;
    for (int round = 0; round < 4; round++) begin
      for (int die = 0; die < NumDies; die++) void'(add_host(die, round, 0, 0));
    end
    drain("measure");
    measure_on = 0;
    measure_cycles = measure_last - measure_first + 1;
    $display("MEASURE sched_dispatch_per_cycle=%0.3f (%0d dispatches in %0d cycles)",
             real'(measure_dispatch) / real'(measure_cycles), measure_dispatch, measure_cycles);

    $display(
        "summary: %0d requests, %0d dispatches, %0d forwards, %0d die failure events, %0d drains",
        next_id, n_dispatch, n_forward, n_die_fail, n_drain);
    $display("lookups: %0d checked, %0d pending, %0d not pending, %0d of failed pages, %0d before the report",
             n_pend_any, n_pend_busy, n_pend_free, n_pend_failed_free, n_pend_owed_free);
    if (p_pend != 0 && (n_pend_busy == 0 || n_pend_free == 0)) begin
      fail("the lookups met no pending or no free page");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
