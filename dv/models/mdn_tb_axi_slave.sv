// AXI4 memory slave with random latency, order and backpressure

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module mdn_tb_axi_slave
  import mdn_pkg::*;
  import mdn_tb_pkg::*;
#(
    parameter bit    IsBuffer = 1'b0,
    parameter string Name = "dram"
) (
    input logic clk_i,
    input logic rst_ni,

    // Read address and data
    input  logic                arvalid_i,
    output logic                arready_o,
    input  logic [  AxiIdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    output logic                rvalid_o,
    input  logic                rready_i,
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,

    // Write address, data and response
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [  AxiIdW-1:0] bid_o,
    output logic [         1:0] bresp_o
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;

  mdn_tb_axi_burst         reads               [$];
  mdn_tb_axi_burst         read_current;
  mdn_tb_axi_burst         write_addrs         [$];
  mdn_tb_axi_burst         writes              [$];
  mdn_tb_axi_burst         write_current;
  logic            [127:0] write_beats         [$];
  logic            [ 15:0] write_strbs         [$];
  int unsigned             write_lengths       [$];
  int unsigned             write_pending_beats;
  longint unsigned         serial;

  // Statistics
  int unsigned             read_bursts;
  int unsigned             write_bursts;
  int unsigned             read_errors;
  int unsigned             write_errors;
  int unsigned             read_latency_max;
  int unsigned             write_latency_max;
  int unsigned             protocol_errors;

  // Read the trace switch without a process of its own, so that switching
  // it on leaves the random draws of the other processes alone
  bit                      trace;
  bit                      trace_known;

  function automatic bit tracing();
    if (!trace_known) begin
      trace_known = 1'b1;
      trace = $test$plusargs({"trace_", Name});
    end
    return trace;
  endfunction

  function automatic mdn_tb_axi_knobs knobs();
    return IsBuffer ? buf_knobs : dram_knobs;
  endfunction

  function automatic logic [127:0] mem_read(logic [39:0] addr);
    return IsBuffer ? buffer.read_beat(addr) : dram.read_beat(addr);
  endfunction

  function automatic void mem_write(logic [39:0] addr, logic [127:0] data, logic [15:0] strb);
    if (IsBuffer) begin
      buffer.write_beat(addr, data, strb);
    end else begin
      dram.write_beat(addr, data, strb);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(99) < percent;
  endfunction

  function automatic bit hit_error(ref bit table_at[logic [39:0]], logic [39:0] addr,
                                   int unsigned len, int unsigned ppm);
    for (int unsigned index = 0; index <= len; index++) begin
      logic [39:0] beat_addr;
      beat_addr = addr + 40'(index * 16);
      if (table_at.exists(beat_addr)) begin
        table_at.delete(beat_addr);
        return 1'b1;
      end
    end
    return ppm != 0 && $urandom_range(999_999) < ppm;
  endfunction

  function automatic bit in_error_window(logic [39:0] addr);
    mdn_tb_axi_knobs k;
    k = knobs();
    return k.error_window_hi == '0 || (addr >= k.error_window_lo && addr < k.error_window_hi);
  endfunction

  function automatic logic [1:0] error_response();
    mdn_tb_axi_knobs k;
    k = knobs();
    if (k.error_resp != AxiRespOkay) begin
      return k.error_resp;
    end
    return $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
  endfunction

  // Read bursts over an address that fails a given number of times
  function automatic bit hit_repeated_error(logic [39:0] addr, int unsigned len);
    mdn_tb_axi_knobs k;
    k = knobs();
    for (int unsigned index = 0; index <= len; index++) begin
      logic [39:0] beat_addr;
      beat_addr = addr + 40'(index * 16);
      if (k.read_error_count_at.exists(beat_addr)) begin
        if (k.read_error_count_at[beat_addr] <= 1) begin
          k.read_error_count_at.delete(beat_addr);
        end else begin
          k.read_error_count_at[beat_addr]--;
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Mark single beats that answer with an error
  function automatic void mark_beat_errors(mdn_tb_axi_burst burst);
    mdn_tb_axi_knobs k;
    k = knobs();
    if (k.read_beat_error_port >= 0 && int'(burst.id[AxiIdW-1-:AxiPortW]) != k.read_beat_error_port) begin
      return;
    end
    for (int unsigned index = 0; index <= burst.len; index++) begin
      logic [39:0] beat_addr;
      beat_addr = burst.addr + 40'(index * 16);
      if (k.read_beat_error_at.exists(beat_addr)) begin
        burst.beat_resp[index] = k.read_beat_error_at[beat_addr];
        burst.data[index] = {4{32'hE44E_0BAD}};
        k.read_beat_error_at.delete(beat_addr);
        k.beat_errors.push_back('{cycle: cycle, id: burst.id, burst_addr: burst.addr, beat: index,
                                  resp: burst.beat_resp[index]});
        read_errors++;
        $display("%s: cycle %0d read id %0d addr %010h answers beat %0d with response %0d", Name,
                 cycle, burst.id, burst.addr, index, burst.beat_resp[index]);
      end
    end
  endfunction

  function automatic void check_burst(string channel, logic [39:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (burst !== BurstIncr || size !== Size16 || addr[3:0] !== 4'h0 ||
        (32'(addr[11:0]) + (32'(len) + 1) * 16) > 4096) begin
      protocol_errors++;
      report_error($sformatf(
                   "%s: %s burst addr %010h len %0d size %0d type %0d breaks the INCR 16-byte rules",
                   Name,
                   channel,
                   addr,
                   len,
                   size,
                   burst
                   ));
    end
  endfunction

  // Oldest burst of each ID whose time has come; pick one at random
  function automatic int pick(ref mdn_tb_axi_burst queue[$]);
    int candidates[$];
    bit seen[logic [5:0]];
    foreach (queue[index]) begin
      if (!seen.exists(queue[index].id)) begin
        seen[queue[index].id] = 1'b1;
        if (queue[index].due <= cycle) begin
          candidates.push_back(index);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void remove(ref mdn_tb_axi_burst queue[$], mdn_tb_axi_burst item);
    foreach (queue[index]) begin
      if (queue[index] == item) begin
        queue.delete(index);
        return;
      end
    end
  endfunction

  // Read channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      read_current = null;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
    end else begin
      mdn_tb_axi_knobs k;
      bit free;
      k = knobs();

      // Take a read address and sample the memory now
      if (arvalid_i && arready_o) begin
        mdn_tb_axi_burst burst;
        int unsigned error_ppm;
        check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i);
        burst = new();
        burst.id = arid_i;
        burst.addr = araddr_i;
        burst.len = arlen_i;
        burst.serial = serial++;
        burst.start = cycle;
        // A latency of L puts the first beat on the bus L cycles after the
        // address handshake
        burst.due = cycle + $urandom_range(k.read_latency_max, k.read_latency_min) - 1;
        burst.data = new[burst.len + 1];
        burst.resp = AxiRespOkay;
        error_ppm = in_error_window(burst.addr) ? k.read_error_ppm : 0;
        if (hit_error(k.read_error_at, burst.addr, burst.len, error_ppm) ||
            hit_repeated_error(burst.addr, burst.len)) begin
          burst.resp = error_response();
          read_errors++;
        end
        burst.beat_resp = new[burst.len + 1];
        for (int unsigned index = 0; index <= burst.len; index++) begin
          burst.data[index] = (burst.resp == AxiRespOkay) ?
              mem_read(burst.addr + 40'(index * 16)) : {4{32'hE44E_0BAD}};
          burst.beat_resp[index] = burst.resp;
        end
        if (burst.resp == AxiRespOkay) begin
          mark_beat_errors(burst);
        end
        reads.push_back(burst);
        read_bursts++;
        if (tracing()) begin
          $display("%s: cycle %0d read id %0d addr %010h len %0d resp %0d first beat %032h", Name,
                   cycle, burst.id, burst.addr, burst.len, burst.resp, burst.data[0]);
          if (burst.len < 8) begin
            foreach (burst.data[index]) begin
              $display("%s:   beat %0d %032h", Name, index, burst.data[index]);
            end
          end
        end
      end
      arready_o <= reads.size() < k.max_reads && chance(k.ar_ready_pct);

      // Present read beats
      free = !rvalid_o;
      if (rvalid_o && rready_i) begin
        read_current.index++;
        if (read_current.index > read_current.len) begin
          remove(reads, read_current);
          read_current = null;
        end else if (k.interleave) begin
          read_current = null;
        end
        free = 1'b1;
      end
      if (free) begin
        if (read_current == null) begin
          int chosen;
          chosen = pick(reads);
          if (chosen >= 0) begin
            read_current = reads[chosen];
            if (read_current.index == 0) begin
              int unsigned waited;
              waited = int'(cycle - read_current.start);
              if (waited > read_latency_max) begin
                read_latency_max = waited;
              end
            end
          end
        end
        if (read_current != null && chance(k.r_valid_pct)) begin
          rvalid_o <= 1'b1;
          rid_o <= read_current.id;
          rdata_o <= read_current.data[read_current.index];
          rresp_o <= read_current.beat_resp[read_current.index];
          rlast_o <= read_current.index == read_current.len;
        end else begin
          rvalid_o <= 1'b0;
        end
      end
    end
  end

  // Write channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addrs.delete();
      writes.delete();
      write_beats.delete();
      write_strbs.delete();
      write_lengths.delete();
      write_pending_beats = 0;
      write_current = null;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
    end else begin
      mdn_tb_axi_knobs k;
      bit free;
      k = knobs();

      if (awvalid_i && awready_o) begin
        mdn_tb_axi_burst burst;
        check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i);
        burst = new();
        burst.id = awid_i;
        burst.addr = awaddr_i;
        burst.len = awlen_i;
        burst.serial = serial++;
        write_addrs.push_back(burst);
        if (tracing()) begin
          $display("%s: cycle %0d write address id %0d addr %010h len %0d", Name, cycle, burst.id,
                   burst.addr, burst.len);
        end
      end

      // Collect data beats; a burst may arrive before its address
      if (wvalid_i && wready_o) begin
        write_beats.push_back(wdata_i);
        write_strbs.push_back(wstrb_i);
        write_pending_beats++;
        if (wlast_i) begin
          write_lengths.push_back(write_pending_beats);
          write_pending_beats = 0;
        end
      end

      // Pair each address with the next complete data burst
      while (write_addrs.size() != 0 && write_lengths.size() != 0) begin
        int unsigned beats;
        int unsigned error_ppm;
        mdn_tb_axi_burst burst;
        beats = write_lengths.pop_front();
        burst = write_addrs.pop_front();
        if (beats != burst.len + 1) begin
          protocol_errors++;
          report_error($sformatf(
                       "%s: write burst at %010h has %0d beats for len %0d",
                       Name,
                       burst.addr,
                       beats,
                       burst.len
                       ));
        end
        burst.data = new[beats];
        burst.strb = new[beats];
        for (int unsigned index = 0; index < beats; index++) begin
          burst.data[index] = write_beats.pop_front();
          burst.strb[index] = write_strbs.pop_front();
        end
        burst.start = cycle;
        burst.due   = cycle + $urandom_range(k.write_latency_max, k.write_latency_min) - 1;
        burst.resp  = AxiRespOkay;
        error_ppm = in_error_window(burst.addr) ? k.write_error_ppm : 0;
        if (hit_error(k.write_error_at, burst.addr, burst.len, error_ppm)) begin
          burst.resp = error_response();
          write_errors++;
        end
        writes.push_back(burst);
        write_bursts++;
      end
      awready_o <= write_addrs.size() + writes.size() < k.max_writes && chance(k.aw_ready_pct);
      wready_o  <= chance(k.w_ready_pct);

      // Apply a write when its response is first presented, so a read that
      // the response has not yet covered may still see the old data
      free = !bvalid_o;
      if (bvalid_o && bready_i) begin
        remove(writes, write_current);
        write_current = null;
        free = 1'b1;
      end
      if (free) begin
        int chosen;
        chosen = pick(writes);
        if (chosen >= 0 && chance(k.b_valid_pct)) begin
          int unsigned waited;
          write_current = writes[chosen];
          if (write_current.resp == AxiRespOkay) begin
            foreach (write_current.data[index]) begin
              mem_write(write_current.addr + 40'(index * 16), write_current.data[index],
                        write_current.strb[index]);
            end
          end
          waited = int'(cycle - write_current.start);
          if (waited > write_latency_max) begin
            write_latency_max = waited;
          end
          if (tracing()) begin
            $display("%s: cycle %0d write id %0d addr %010h len %0d resp %0d first beat %032h",
                     Name, cycle, write_current.id, write_current.addr, write_current.len,
                     write_current.resp, write_current.data[0]);
            if (write_current.len < 8) begin
              foreach (write_current.data[index]) begin
                $display("%s:   beat %0d %032h", Name, index, write_current.data[index]);
              end
            end
          end
          bvalid_o <= 1'b1;
          bid_o <= write_current.id;
          bresp_o <= write_current.resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
