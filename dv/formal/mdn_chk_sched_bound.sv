// Scheduler completion bound checker

module mdn_chk_sched_bound
  import mdn_pkg::*;
#(
    // Completion bound with NAND operations of ReferenceTime cycles or less
    parameter longint unsigned BoundCycles = 150_000,
    parameter longint unsigned ReferenceTime = 4_000,
    // Cycles between two searches for commands past the bound
    parameter longint unsigned ScanPeriod = 1_024
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         host_rd_fire_i,
    input rd_req_t                      host_rd_i,
    input logic                         addr_rd_fire_i,
    input rd_req_t                      addr_rd_i,
    input logic                         recon_rd_fire_i,
    input rd_req_t                      recon_rd_i,
    input logic                         prog_fire_i,
    input prog_desc_t                   prog_i,
    input logic                         par_prog_fire_i,
    input prog_desc_t                   par_prog_i,
    input logic                         erase_fire_i,
    input erase_req_t                   erase_i,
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
    input chan_cpl_t  [NumChannels-1:0] chan_cpl_i,
    input logic       [    NumDies-1:0] die_failed_mask_i
);

  typedef logic [63:0] key_t;

  localparam logic [3:0] KeyRead = 4'd1;
  localparam logic [3:0] KeyProg = 4'd2;
  localparam logic [3:0] KeyErase = 4'd3;

  longint unsigned pending[key_t][$];
  longint unsigned dispatched[NumDies];
  longint unsigned cycle_q;
  longint unsigned slowest_q;
  longint unsigned worst_q;
  logic armed_q;
  logic late_q;
  logic overdue_q;
  key_t late_key_q;
  longint unsigned late_age_q;

  function automatic key_t read_key(rd_src_e src, logic [RdCtxW-1:0] ctx);
    return {KeyRead, 34'(src), RdCtxW'(ctx)};
  endfunction

  function automatic key_t prog_key(page_addr_t addr);
    return {KeyProg, 30'(0), addr};
  endfunction

  function automatic key_t erase_key(logic [DieW-1:0] die, logic [BlockW-1:0] block);
    return {KeyErase, 40'(0), die, block};
  endfunction

  // Bound in effect, scaled by the slowest NAND operation seen as the interface guide scales it
  function automatic longint unsigned bound_now();
    if (slowest_q <= ReferenceTime) begin
      return BoundCycles;
    end
    return BoundCycles * slowest_q / ReferenceTime;
  endfunction

  // Note an accepted command
  function automatic void accept(key_t key);
    pending[key].push_back(cycle_q);
  endfunction

  // Take the oldest command of a key off the list and check its age
  function automatic void answer(key_t key);
    longint unsigned age;
    if (!pending.exists(key) || pending[key].size() == 0) begin
      return;
    end
    age = cycle_q - pending[key].pop_front();
    if (pending[key].size() == 0) begin
      pending.delete(key);
    end
    if (armed_q && age > worst_q) begin
      worst_q = age;
    end
    if (armed_q && age > bound_now()) begin
      late_q = 1'b1;
      late_key_q = key;
      late_age_q = age;
    end
  endfunction

  // Follow every command from its input queue to its answer. The bookkeeping is blocking, so
  // that an answer in the cycle of its own acceptance still finds its entry.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      cycle_q = 0;
      slowest_q = 0;
      worst_q = 0;
      armed_q = 1'b0;
      late_q = 1'b0;
      overdue_q = 1'b0;
    end else begin
      cycle_q = cycle_q + 1;
      late_q = 1'b0;
      overdue_q = 1'b0;
      if (die_failed_mask_i != '0) begin
        armed_q = 1'b1;
      end

      // Note the commands taken in this cycle
      if (host_rd_fire_i) begin
        accept(read_key(host_rd_i.src, host_rd_i.ctx));
      end
      if (addr_rd_fire_i) begin
        accept(read_key(addr_rd_i.src, addr_rd_i.ctx));
      end
      if (recon_rd_fire_i) begin
        accept(read_key(recon_rd_i.src, recon_rd_i.ctx));
      end
      if (prog_fire_i) begin
        accept(prog_key(prog_i.addr));
      end
      if (par_prog_fire_i) begin
        accept(prog_key(par_prog_i.addr));
      end
      if (erase_fire_i) begin
        accept(erase_key(erase_i.die, erase_i.block));
      end

      // Match the answers of this cycle
      if (host_cpl_fire_i) begin
        answer(read_key(host_cpl_i.src, host_cpl_i.ctx));
      end
      if (recon_fire_i && recon_i.src == RSRC_HOST) begin
        answer(read_key(recon_i.src, recon_i.ctx));
      end
      if (addr_cpl_fire_i) begin
        answer(read_key(addr_cpl_i.src, addr_cpl_i.ctx));
      end
      if (prog_cpl_fire_i) begin
        answer(prog_key(prog_cpl_i.desc.addr));
      end
      if (erase_cpl_fire_i) begin
        answer(erase_key(erase_cpl_i.die, erase_cpl_i.block));
      end

      // Time the NAND operations of every die
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        if (chan_cmd_fire_i[ch] && 32'(chan_cmd_i[ch].way) < WaysPerChannel) begin
          dispatched[32'(chan_cmd_i[ch].way)*NumChannels+ch] = cycle_q;
        end
        if (chan_cpl_fire_i[ch] && 32'(chan_cpl_i[ch].way) < WaysPerChannel) begin
          if (cycle_q - dispatched[32'(chan_cpl_i[ch].way)*NumChannels+ch] > slowest_q) begin
            slowest_q = cycle_q - dispatched[32'(chan_cpl_i[ch].way)*NumChannels+ch];
          end
        end
      end

      // Look for commands past the bound that have not been answered
      if (armed_q && cycle_q % ScanPeriod == 0) begin
        foreach (pending[key]) begin
          if (pending[key].size() != 0 && cycle_q - pending[key][0] > bound_now()) begin
            overdue_q  = 1'b1;
            late_key_q = key;
            late_age_q = cycle_q - pending[key][0];
          end
        end
      end
    end
  end

  // Every command is answered within the bound once a die has failed
  mdn_chk_sched_bound_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !late_q)
  else
    $error(
        "mdn sched bound: key %h answered after %0d cycles, bound %0d",
        late_key_q,
        late_age_q,
        bound_now()
    );

  mdn_chk_sched_bound_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overdue_q)
  else
    $error(
        "mdn sched bound: key %h waiting for %0d cycles, bound %0d",
        late_key_q,
        late_age_q,
        bound_now()
    );

  final begin
    if (armed_q) begin
      $display("mdn sched bound: longest answer %0d cycles with a failed die, bound %0d", worst_q,
               bound_now());
    end
  end

endmodule

bind mdn_sched mdn_chk_sched_bound u_chk_sched_bound (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .host_rd_fire_i   (host_rd_valid_i && host_rd_ready_o),
    .host_rd_i        (host_rd_i),
    .addr_rd_fire_i   (addr_rd_valid_i && addr_rd_ready_o),
    .addr_rd_i        (addr_rd_i),
    .recon_rd_fire_i  (recon_rd_valid_i && recon_rd_ready_o),
    .recon_rd_i       (recon_rd_i),
    .prog_fire_i      (prog_valid_i && prog_ready_o),
    .prog_i           (prog_i),
    .par_prog_fire_i  (par_prog_valid_i && par_prog_ready_o),
    .par_prog_i       (par_prog_i),
    .erase_fire_i     (erase_valid_i && erase_ready_o),
    .erase_i          (erase_i),
    .host_cpl_fire_i  (host_cpl_valid_o && host_cpl_ready_i),
    .host_cpl_i       (host_cpl_o),
    .addr_cpl_fire_i  (addr_cpl_valid_o && addr_cpl_ready_i),
    .addr_cpl_i       (addr_cpl_o),
    .recon_fire_i     (recon_valid_o && recon_ready_i),
    .recon_i          (recon_o),
    .prog_cpl_fire_i  (prog_cpl_valid_o && prog_cpl_ready_i),
    .prog_cpl_i       (prog_cpl_o),
    .erase_cpl_fire_i (erase_cpl_valid_o && erase_cpl_ready_i),
    .erase_cpl_i      (erase_cpl_o),
    .chan_cmd_fire_i  (chan_cmd_valid_o & chan_cmd_ready_i),
    .chan_cmd_i       (chan_cmd_o),
    .chan_cpl_fire_i  (chan_cpl_valid_i & chan_cpl_ready_o),
    .chan_cpl_i       (chan_cpl_i),
    .die_failed_mask_i(die_failed_mask_o)
);
