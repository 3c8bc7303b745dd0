// Scheduler dispatch count and read wait checker

module mdn_chk_sched_bound
  import mdn_pkg::*;
#(
    // Cycles allowed per dispatch for the pipeline, the channel handshake and the completion
    // queue, on top of the NAND times
    parameter longint unsigned StepCycles = 64
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [            7:0] read_burst_i,
    input logic                         out_held_i,
    input logic                         host_rd_pop_i,
    input rd_req_t                      host_rd_pop_data_i,
    input logic                         addr_rd_pop_i,
    input rd_req_t                      addr_rd_pop_data_i,
    input logic                         recon_rd_pop_i,
    input rd_req_t                      recon_rd_pop_data_i,
    input logic                         prog_pop_i,
    input prog_desc_t                   prog_pop_data_i,
    input logic                         par_pop_i,
    input prog_desc_t                   par_pop_data_i,
    input logic                         erase_pop_i,
    input erase_req_t                   erase_pop_data_i,
    input logic                         host_cpl_fire_i,
    input rd_cpl_t                      host_cpl_i,
    input logic                         addr_cpl_fire_i,
    input rd_cpl_t                      addr_cpl_i,
    input logic                         recon_fire_i,
    input recon_req_t                   recon_i,
    input logic                         prog_cpl_fire_i,
    input prog_cpl_t                    prog_cpl_i,
    input logic                         erase_cpl_fire_i,
    input erase_cpl_t                   erase_cpl_i,
    input logic       [NumChannels-1:0] chan_cmd_fire_i,
    input chan_cmd_t  [NumChannels-1:0] chan_cmd_i,
    input logic       [NumChannels-1:0] chan_cpl_fire_i,
    input chan_cpl_t  [NumChannels-1:0] chan_cpl_i
);

  // Commands queued on a die, from the pop of their input queue to their dispatch
  typedef enum int {
    QueuedRead,
    QueuedParity,
    QueuedOther
  } queued_kind_e;

  typedef struct {
    queued_kind_e    kind;
    logic            checked;
    rd_req_t         read;
    page_addr_t      addr;
    logic            erase;
    int unsigned     ahead;
    longint unsigned popped;
    longint unsigned held_at_pop;
    longint unsigned reads_at_pop;
    longint unsigned parity_at_pop;
    longint unsigned other_at_pop;
  } queued_t;

  // A host read on the channel, for its wait to the completion
  typedef struct {
    logic            valid;
    int unsigned     ahead;
    longint unsigned popped;
    longint unsigned held_at_pop;
  } timed_read_t;

  queued_t         queued[NumDies][$];
  timed_read_t     timed[NumDies];
  longint unsigned reads_sent[NumDies];
  longint unsigned parity_sent[NumDies];
  longint unsigned other_sent[NumDies];
  longint unsigned dispatched_at[NumDies];
  logic            read_out[NumDies];
  longint unsigned cycle_q;
  longint unsigned held_q;
  longint unsigned read_time_q;
  longint unsigned op_time_q;
  logic            bad_q;
  string           bad_text_q;
  int unsigned     worst_read_ops_q;
  int unsigned     worst_parity_reads_q;
  int unsigned     worst_other_passes_q;
  longint unsigned worst_wait_q;
  longint unsigned worst_wait_bound_q;
  int unsigned     worst_other_reads_q;
  int unsigned     worst_member_reads_q;

  function automatic int unsigned burst();
    return 32'(read_burst_i);
  endfunction

  // Programs and erases, parity ones included, that may pass a read with k reads queued ahead
  // of it on its die. One more is allowed for a command that was chosen before the read arrived
  // and reached its channel after it.
  function automatic longint unsigned read_ops_limit(int unsigned ahead);
    return longint'(ahead) + 2 + (2 * longint'(ahead) + 1) / burst() + 1;
  endfunction

  // Reads that may pass a parity program with p parity programs queued ahead of it, and reads
  // and parity programs that may pass a program or erase with j others ahead of it, each with
  // one more for a command chosen before the pop
  function automatic longint unsigned parity_reads_limit(int unsigned ahead);
    return longint'(ahead) + 1 + 1;
  endfunction

  function automatic longint unsigned other_passes_limit(int unsigned ahead);
    return (longint'(ahead) + 1) * burst() + 1;
  endfunction

  // Wait of a read from its pop to its completion: the reads ahead, itself and a command in
  // flight, and every program and erase that may pass it. Cycles in which a completion or
  // reconstruction output of the scheduler is held by its receiver are added by the caller,
  // because the die stays busy until its completion can leave.
  function automatic longint unsigned read_wait_bound(int unsigned ahead);
    longint unsigned ops;
    ops = read_ops_limit(ahead);
    return (longint'(ahead) + 2) * read_time_q + ops * op_time_q
        + (longint'(ahead) + 2 + ops) * StepCycles;
  endfunction

  function automatic void flag(string text);
    if (!bad_q) begin
      bad_q = 1'b1;
      bad_text_q = text;
    end
  endfunction

  function automatic void push(int unsigned die, queued_t entry);
    int unsigned ahead;
    ahead = 0;
    foreach (queued[die][index]) begin
      if (queued[die][index].kind == entry.kind) begin
        ahead++;
      end
    end
    entry.ahead = ahead;
    entry.popped = cycle_q;
    entry.held_at_pop = held_q;
    entry.reads_at_pop = reads_sent[die];
    entry.parity_at_pop = parity_sent[die];
    entry.other_at_pop = other_sent[die];
    queued[die].push_back(entry);
  endfunction

  function automatic queued_t clear_entry();
    queued_t entry;
    entry.kind = QueuedRead;
    entry.checked = 1'b0;
    entry.read = '0;
    entry.addr = '0;
    entry.erase = 1'b0;
    entry.ahead = 0;
    entry.popped = 0;
    entry.held_at_pop = 0;
    entry.reads_at_pop = 0;
    entry.parity_at_pop = 0;
    entry.other_at_pop = 0;
    return entry;
  endfunction

  // Reads that the term K of the completion bound counts: at most 30 GC and rebuild reads in
  // all, because two address entries are kept for reconstruction, and at most one member read
  // of each reconstruction on a die
  function automatic void check_read_counts(int unsigned die);
    int unsigned other;
    int unsigned member;
    other = 0;
    member = 0;
    for (int unsigned each = 0; each < NumDies; each++) begin
      foreach (queued[each][index]) begin
        if (queued[each][index].kind != QueuedRead) begin
          continue;
        end
        if (queued[each][index].read.src inside {RSRC_GC, RSRC_REBUILD}) begin
          other++;
        end else if (queued[each][index].read.src == RSRC_RECON && each == die) begin
          member++;
        end
      end
    end
    if (other > worst_other_reads_q) begin
      worst_other_reads_q = other;
    end
    if (member > worst_member_reads_q) begin
      worst_member_reads_q = member;
    end
    if (other > ReadPoolAddrDepth - ReadPoolReconKeep) begin
      flag($sformatf("%0d GC and rebuild reads queued, limit %0d", other,
                     ReadPoolAddrDepth - ReadPoolReconKeep));
    end
    if (member > ReconInFlight) begin
      flag($sformatf("%0d reconstruction member reads queued on die %0d, limit %0d", member, die,
                     ReconInFlight));
    end
  endfunction

  function automatic void read_popped(rd_req_t req, logic checked);
    queued_t entry;
    if (32'(req.addr.die) >= NumDies) begin
      return;
    end
    entry = clear_entry();
    entry.kind = QueuedRead;
    entry.checked = checked;
    entry.read = req;
    entry.addr = req.addr;
    push(32'(req.addr.die), entry);
    check_read_counts(32'(req.addr.die));
  endfunction

  function automatic void prog_popped(page_addr_t addr, logic parity, logic erase);
    queued_t entry;
    if (32'(addr.die) >= NumDies) begin
      return;
    end
    entry = clear_entry();
    entry.kind = parity ? QueuedParity : QueuedOther;
    entry.checked = 1'b1;
    entry.addr = addr;
    entry.erase = erase;
    push(32'(addr.die), entry);
  endfunction

  // Check every command still queued on a die against its own limit
  function automatic void check_die(int unsigned die);
    foreach (queued[die][index]) begin
      queued_t entry;
      longint unsigned passed;
      entry = queued[die][index];
      if (!entry.checked) begin
        continue;
      end
      unique case (entry.kind)
        QueuedRead: begin
          passed = (parity_sent[die] - entry.parity_at_pop) + (other_sent[die] - entry.other_at_pop);
          if (burst() != 0 && passed > read_ops_limit(entry.ahead)) begin
            flag($sformatf("%0d programs and erases passed a host read on die %0d with %0d reads ahead, limit %0d",
                           passed, die, entry.ahead, read_ops_limit(entry.ahead)));
          end
          if (burst() != 0 && 32'(passed) > worst_read_ops_q) begin
            worst_read_ops_q = 32'(passed);
          end
        end
        QueuedParity: begin
          passed = reads_sent[die] - entry.reads_at_pop;
          if (passed > parity_reads_limit(entry.ahead)) begin
            flag($sformatf("%0d reads passed a parity program on die %0d with %0d ahead, limit %0d",
                           passed, die, entry.ahead, parity_reads_limit(entry.ahead)));
          end
          if (32'(passed) > worst_parity_reads_q) begin
            worst_parity_reads_q = 32'(passed);
          end
        end
        default: begin
          passed = (reads_sent[die] - entry.reads_at_pop) + (parity_sent[die] - entry.parity_at_pop);
          if (passed > other_passes_limit(entry.ahead)) begin
            flag($sformatf("%0d reads and parity programs passed a program or erase on die %0d with %0d ahead, limit %0d",
                           passed, die, entry.ahead, other_passes_limit(entry.ahead)));
          end
          if (32'(passed) > worst_other_passes_q) begin
            worst_other_passes_q = 32'(passed);
          end
        end
      endcase
    end
  endfunction

  function automatic bit same_read(rd_req_t req, chan_cmd_t cmd);
    if (cmd.block != req.addr.block || cmd.page != req.addr.page
        || cmd.sector_mask != req.sector_mask) begin
      return 1'b0;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (req.sector_mask[sector] && cmd.handle[sector] != req.handle[sector]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Take the dispatched command off its die queue and count it
  function automatic void dispatched(int unsigned die, chan_cmd_t cmd);
    int found;
    found = -1;
    foreach (queued[die][index]) begin
      queued_t entry;
      entry = queued[die][index];
      if (cmd.op == CH_READ && entry.kind == QueuedRead && same_read(entry.read, cmd)) begin
        found = index;
      end else if (cmd.op == CH_PROGRAM && entry.kind != QueuedRead && !entry.erase
                   && entry.addr.block == cmd.block && entry.addr.page == cmd.page) begin
        found = index;
      end else if (cmd.op == CH_ERASE && entry.kind == QueuedOther && entry.erase
                   && entry.addr.block == cmd.block) begin
        found = index;
      end
      if (found >= 0) begin
        break;
      end
    end
    timed[die].valid = 1'b0;
    dispatched_at[die] = cycle_q;
    read_out[die] = cmd.op == CH_READ;
    if (found >= 0) begin
      queued_t entry;
      entry = queued[die][found];
      queued[die].delete(found);
      if (entry.kind == QueuedRead && entry.checked && burst() != 0) begin
        timed[die].valid = 1'b1;
        timed[die].ahead = entry.ahead;
        timed[die].popped = entry.popped;
        timed[die].held_at_pop = entry.held_at_pop;
      end
      unique case (entry.kind)
        QueuedRead: reads_sent[die]++;
        QueuedParity: parity_sent[die]++;
        default: other_sent[die]++;
      endcase
    end else begin
      // A command whose pop was not seen, for example one taken just after reset
      unique case (cmd.op)
        CH_READ: reads_sent[die]++;
        default: other_sent[die]++;
      endcase
    end
    check_die(die);
  endfunction

  // Forget a command answered without a dispatch (forwarded or drained)
  function automatic void forget_read(rd_src_e src, logic [RdCtxW-1:0] ctx);
    for (int unsigned die = 0; die < NumDies; die++) begin
      foreach (queued[die][index]) begin
        if (queued[die][index].kind == QueuedRead && queued[die][index].read.src == src
            && queued[die][index].read.ctx == ctx) begin
          queued[die].delete(index);
          return;
        end
      end
    end
  endfunction

  function automatic page_addr_t erase_addr(logic [DieW-1:0] die, logic [BlockW-1:0] block);
    page_addr_t addr;
    addr = '0;
    addr.die = die;
    addr.block = block;
    return addr;
  endfunction

  function automatic void forget_prog(page_addr_t addr, logic erase);
    if (32'(addr.die) >= NumDies) begin
      return;
    end
    foreach (queued[addr.die][index]) begin
      if (queued[addr.die][index].kind != QueuedRead && queued[addr.die][index].erase == erase
          && queued[addr.die][index].addr.block == addr.block
          && (erase || queued[addr.die][index].addr.page == addr.page)) begin
        queued[addr.die].delete(index);
        return;
      end
    end
  endfunction

  // The bookkeeping is blocking, so that a pop and a dispatch in one cycle keep their order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q = 0;
      held_q = 0;
      read_time_q = 0;
      op_time_q = 0;
      bad_q = 1'b0;
      for (int unsigned die = 0; die < NumDies; die++) begin
        queued[die].delete();
        timed[die].valid = 1'b0;
        read_out[die] = 1'b0;
        dispatched_at[die] = 0;
        reads_sent[die] = 0;
        parity_sent[die] = 0;
        other_sent[die] = 0;
      end
    end else begin
      cycle_q = cycle_q + 1;
      if (out_held_i) begin
        held_q = held_q + 1;
      end
      bad_q = 1'b0;

      // Note the commands that enter the die queues
      if (host_rd_pop_i) begin
        read_popped(host_rd_pop_data_i, 1'b1);
      end
      if (addr_rd_pop_i) begin
        read_popped(addr_rd_pop_data_i, 1'b0);
      end
      if (recon_rd_pop_i) begin
        read_popped(recon_rd_pop_data_i, 1'b0);
      end
      if (prog_pop_i) begin
        prog_popped(prog_pop_data_i.addr, 1'b0, 1'b0);
      end
      if (par_pop_i) begin
        prog_popped(par_pop_data_i.addr, 1'b1, 1'b0);
      end
      if (erase_pop_i) begin
        prog_popped(erase_addr(erase_pop_data_i.die, erase_pop_data_i.block), 1'b0, 1'b1);
      end

      // Drop the ones answered without a dispatch
      if (host_cpl_fire_i) begin
        forget_read(host_cpl_i.src, host_cpl_i.ctx);
      end
      if (addr_cpl_fire_i) begin
        forget_read(addr_cpl_i.src, addr_cpl_i.ctx);
      end
      if (recon_fire_i) begin
        forget_read(recon_i.src, recon_i.ctx);
      end
      if (prog_cpl_fire_i) begin
        forget_prog(prog_cpl_i.desc.addr, 1'b0);
      end
      if (erase_cpl_fire_i) begin
        forget_prog(erase_addr(erase_cpl_i.die, erase_cpl_i.block), 1'b1);
      end

      // Follow the dispatches and time the NAND operations and the host reads
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        int unsigned die;
        die = 32'(chan_cmd_i[ch].way) * NumChannels + ch;
        if (chan_cmd_fire_i[ch] && 32'(chan_cmd_i[ch].way) < WaysPerChannel && die < NumDies) begin
          dispatched(die, chan_cmd_i[ch]);
        end
        die = 32'(chan_cpl_i[ch].way) * NumChannels + ch;
        if (chan_cpl_fire_i[ch] && 32'(chan_cpl_i[ch].way) < WaysPerChannel && die < NumDies) begin
          if (read_out[die]) begin
            if (cycle_q - dispatched_at[die] > read_time_q) begin
              read_time_q = cycle_q - dispatched_at[die];
            end
          end else if (cycle_q - dispatched_at[die] > op_time_q) begin
            op_time_q = cycle_q - dispatched_at[die];
          end
          if (timed[die].valid) begin
            longint unsigned waited;
            longint unsigned bound;
            waited = cycle_q - timed[die].popped;
            bound = read_wait_bound(timed[die].ahead) + (held_q - timed[die].held_at_pop);
            if (waited > worst_wait_q) begin
              worst_wait_q = waited;
              worst_wait_bound_q = bound;
            end
            if (waited > bound) begin
              flag($sformatf("host read on die %0d with %0d reads ahead completed after %0d cycles, bound %0d",
                             die, timed[die].ahead, waited, bound));
            end
            timed[die].valid = 1'b0;
          end
        end
      end
    end
  end

  // Every count and wait stays within the dispatch rules of the interface guide
  mdn_chk_sched_bound_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_q)
  else $error("mdn sched bound: %s", bad_text_q);

  final begin
    $display("mdn sched bound: most passes seen: %0d programs and erases past a host read, %0d reads past a parity program, %0d reads and parity programs past a program or erase",
             worst_read_ops_q, worst_parity_reads_q, worst_other_passes_q);
    $display("mdn sched bound: longest host read wait %0d cycles against its bound %0d",
             worst_wait_q, worst_wait_bound_q);
    $display("mdn sched bound: most GC and rebuild reads queued %0d, most member reads on one die %0d",
             worst_other_reads_q, worst_member_reads_q);
  end

endmodule

bind mdn_sched mdn_chk_sched_bound u_chk_sched_bound (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .read_burst_i       (cfg_i.read_burst),
    .out_held_i         ((host_cpl_valid_o && !host_cpl_ready_i) || (addr_cpl_valid_o && !addr_cpl_ready_i)
                         || (recon_valid_o && !recon_ready_i) || (prog_cpl_valid_o && !prog_cpl_ready_i)
                         || (erase_cpl_valid_o && !erase_cpl_ready_i)),
    .host_rd_pop_i      (hrd_pop),
    .host_rd_pop_data_i (hrd),
    .addr_rd_pop_i      (ard_pop),
    .addr_rd_pop_data_i (ard),
    .recon_rd_pop_i     (rrd_pop),
    .recon_rd_pop_data_i(rrd),
    .prog_pop_i         (prog_pop),
    .prog_pop_data_i    (prog),
    .par_pop_i          (par_pop),
    .par_pop_data_i     (par),
    .erase_pop_i        (erase_pop),
    .erase_pop_data_i   (erase),
    .host_cpl_fire_i    (host_cpl_valid_o && host_cpl_ready_i),
    .host_cpl_i         (host_cpl_o),
    .addr_cpl_fire_i    (addr_cpl_valid_o && addr_cpl_ready_i),
    .addr_cpl_i         (addr_cpl_o),
    .recon_fire_i       (recon_valid_o && recon_ready_i),
    .recon_i            (recon_o),
    .prog_cpl_fire_i    (prog_cpl_valid_o && prog_cpl_ready_i),
    .prog_cpl_i         (prog_cpl_o),
    .erase_cpl_fire_i   (erase_cpl_valid_o && erase_cpl_ready_i),
    .erase_cpl_i        (erase_cpl_o),
    .chan_cmd_fire_i    (chan_cmd_valid_o & chan_cmd_ready_i),
    .chan_cmd_i         (chan_cmd_o),
    .chan_cpl_fire_i    (chan_cpl_valid_i & chan_cpl_ready_o),
    .chan_cpl_i         (chan_cpl_i)
);
