// AXI read arbiter unit test

module tb;
  import mdn_pkg::*;

  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumUids = 4;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned DrainCycles = 5000;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned MaxLen = 7;
  localparam int unsigned SeqW = 14;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } burst_t;

  logic clk;
  logic rst_n;

  logic port_ar_valid[NumPorts];
  logic port_ar_ready[NumPorts];
  axi_req_t port_ar[NumPorts];
  logic port_r_valid[NumPorts];
  logic port_r_ready[NumPorts];
  axi_r_t port_r[NumPorts];

  logic m_ar_valid;
  logic m_ar_ready;
  logic [AxiIdW-1:0] m_ar_id;
  logic [AxiAddrW-1:0] m_ar_addr;
  logic [AxiLenW-1:0] m_ar_len;
  logic m_r_valid;
  logic m_r_ready;
  logic [AxiIdW-1:0] m_r_id;
  logic [AxiDataW-1:0] m_r_data;
  logic [1:0] m_r_resp;
  logic m_r_last;

  // Port model state
  burst_t expect_q[NumPorts*NumUids][$];
  int unsigned beat_count[NumPorts*NumUids];
  int unsigned outstanding[NumPorts];
  int unsigned sequence_number[NumPorts];
  int unsigned bursts_done[NumPorts];
  bit ar_taken[NumPorts];
  bit issue_now[NumPorts];

  // Slave model state
  burst_t slave_q[$];
  burst_t slave_burst;
  bit slave_busy;
  int unsigned slave_beat;
  bit r_taken;

  int unsigned errors;
  int unsigned resets;
  bit draining;

  mdn_axi_rd_arb #(
      .NumPorts(NumPorts)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_ar_valid_i(port_ar_valid),
      .port_ar_ready_o(port_ar_ready),
      .port_ar_i      (port_ar),
      .port_r_valid_o (port_r_valid),
      .port_r_ready_i (port_r_ready),
      .port_r_o       (port_r),
      .m_ar_valid_o   (m_ar_valid),
      .m_ar_ready_i   (m_ar_ready),
      .m_ar_id_o      (m_ar_id),
      .m_ar_addr_o    (m_ar_addr),
      .m_ar_len_o     (m_ar_len),
      .m_r_valid_i    (m_r_valid),
      .m_r_ready_o    (m_r_ready),
      .m_r_id_i       (m_r_id),
      .m_r_data_i     (m_r_data),
      .m_r_resp_i     (m_r_resp),
      .m_r_last_i     (m_r_last)
  );

  function automatic logic [AxiDataW-1:0] beat_data(logic [AxiAddrW-1:0] addr, int unsigned beat);
    return {addr, 8'(beat), ~addr, ~8'(beat), addr[31:0]};
  endfunction

  function automatic logic [1:0] beat_resp(logic [AxiAddrW-1:0] addr, int unsigned beat);
    return 2'(addr[5:4] + 2'(beat));
  endfunction

  // Pick a queued burst that no older burst of the same id precedes
  function automatic int unsigned pick_burst();
    int unsigned candidates[$];
    for (int unsigned index = 0; index < slave_q.size(); index++) begin
      bit older = 1'b0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        if (slave_q[earlier].id == slave_q[index].id) begin
          older = 1'b1;
        end
      end
      if (!older) begin
        candidates.push_back(index);
      end
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic clear_models();
    for (int unsigned slot = 0; slot < NumPorts * NumUids; slot++) begin
      expect_q[slot].delete();
      beat_count[slot] = 0;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      outstanding[port] = 0;
      ar_taken[port] = 1'b0;
      issue_now[port] = 1'b1;
    end
    slave_q.delete();
    slave_busy = 1'b0;
    slave_beat = 0;
    r_taken = 1'b0;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
    resets = 0;
    draining = 1'b0;
    m_ar_ready = 1'b0;
    m_r_valid = 1'b0;
    m_r_id = '0;
    m_r_data = '0;
    m_r_resp = '0;
    m_r_last = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_ar_valid[port] = 1'b0;
      port_ar[port] = '0;
      port_r_ready[port] = 1'b0;
      sequence_number[port] = 0;
      bursts_done[port] = 0;
    end
    clear_models();
  end

  // Check handshakes before the edge and update the models
  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_ar_valid || m_r_ready) begin
        $error("master handshake open during reset");
        errors++;
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (port_ar_ready[port] || port_r_valid[port]) begin
          $error("port %0d handshake open during reset", port);
          errors++;
        end
      end
      clear_models();
    end else begin
      // Address beats leaving the ports
      for (int unsigned port = 0; port < NumPorts; port++) begin
        ar_taken[port] = port_ar_valid[port] && port_ar_ready[port];
        if (ar_taken[port]) begin
          expect_q[port*NumUids+32'(port_ar[port].id)].push_back('{id: AxiIdW'(port_ar[port].id),
                                                                 addr: port_ar[port].addr,
                                                                 len: port_ar[port].len});
        end
      end

      // Address beats reaching the slave
      if (m_ar_valid && m_ar_ready) begin
        if (m_ar_id[AxiIdW-1-:AxiPortW] != m_ar_addr[AxiAddrW-1-:AxiPortW] ||
            m_ar_id[AxiUidW-1:0] != m_ar_addr[AxiAddrW-AxiPortW-1-:AxiUidW]) begin
          $error("request id %h does not match its address %h", m_ar_id, m_ar_addr);
          errors++;
        end
        slave_q.push_back('{id: m_ar_id, addr: m_ar_addr, len: m_ar_len});
      end

      // Read beats reaching the ports
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (port_r_valid[port] && port_r_ready[port]) begin
          automatic int unsigned slot = port * NumUids + 32'(port_r[port].id);
          if (32'(port_r[port].id) >= NumUids || expect_q[slot].size() == 0) begin
            $error("port %0d got a beat of id %0d that it never asked for", port, port_r[port].id);
            errors++;
          end else begin
            automatic burst_t head = expect_q[slot][0];
            automatic int unsigned beat = beat_count[slot];
            automatic logic last = (beat == int'(head.len));
            if (port_r[port].data !== beat_data(
                    head.addr, beat
                ) || port_r[port].resp !== beat_resp(
                    head.addr, beat
                ) || port_r[port].last !== last) begin
              $error("port %0d id %0d beat %0d of %h: got data %h resp %0d last %0b", port,
                     port_r[port].id, beat, head.addr, port_r[port].data, port_r[port].resp,
                     port_r[port].last);
              errors++;
            end
            if (last) begin
              void'(expect_q[slot].pop_front());
              beat_count[slot] = 0;
              outstanding[port]--;
              bursts_done[port]++;
            end else begin
              beat_count[slot]++;
            end
          end
        end
      end

      // Read beats leaving the slave
      r_taken = m_r_valid && m_r_ready;
      if (r_taken) begin
        if (slave_beat == int'(slave_burst.len)) begin
          slave_busy = 1'b0;
          slave_beat = 0;
        end else begin
          slave_beat++;
        end
      end
    end
  end

  // Drive ports and slave away from the edge
  always @(negedge clk) begin
    if (!rst_n) begin
      m_ar_ready = 1'b0;
      m_r_valid  = 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        port_ar_valid[port] = 1'b0;
        port_r_ready[port]  = 1'b0;
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (!port_ar_valid[port] || ar_taken[port]) begin
          port_ar_valid[port] = 1'b0;
          if (!draining && outstanding[port] < MaxOutstanding && (issue_now[port] || $urandom_range(
                  99
              ) < 40)) begin
            automatic logic [AxiUidW-1:0] uid = AxiUidW'($urandom_range(NumUids - 1));
            port_ar_valid[port] = 1'b1;
            port_ar[port].id = uid;
            port_ar[port].len = AxiLenW'($urandom_range(MaxLen));
            port_ar[port].addr = {
              AxiPortW'(port),
              uid,
              SeqW'(sequence_number[port]),
              (AxiAddrW - AxiPortW - AxiUidW - SeqW)'($urandom)
            };
            sequence_number[port]++;
            outstanding[port]++;
          end
          issue_now[port] = 1'b0;
          ar_taken[port]  = 1'b0;
        end
        port_r_ready[port] = ($urandom_range(99) < 70);
      end

      m_ar_ready = ($urandom_range(99) < 60);

      if (!slave_busy && slave_q.size() != 0 && $urandom_range(99) < 50) begin
        automatic int unsigned index = pick_burst();
        slave_burst = slave_q[index];
        slave_q.delete(index);
        slave_busy = 1'b1;
        slave_beat = 0;
      end
      if (!m_r_valid || r_taken) begin
        m_r_valid = slave_busy && ($urandom_range(99) < 80);
        m_r_id = slave_burst.id;
        m_r_data = beat_data(slave_burst.addr, slave_beat);
        m_r_resp = beat_resp(slave_burst.addr, slave_beat);
        m_r_last = (slave_beat == int'(slave_burst.len));
        r_taken = 1'b0;
      end
    end
  end

  // Reset at start and in mid-traffic, then drain
  initial begin
    int unsigned pending;
    // Give the reset a falling edge, so it also acts on a two-state start
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #22 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle == Cycles / 2 || $urandom_range(3999) == 0) begin
        #2 rst_n = 1'b0;
        resets++;
        $display("reset %0d at cycle %0d", resets, cycle);
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #4 rst_n = 1'b1;
      end
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: bursts %0d %0d %0d %0d", cycle, bursts_done[0], bursts_done[1],
                 bursts_done[2], bursts_done[3]);
      end
    end

    draining = 1'b1;
    for (int unsigned cycle = 0; cycle < DrainCycles; cycle++) begin
      @(posedge clk);
      pending = slave_q.size() + 32'(slave_busy);
      foreach (outstanding[port]) pending += outstanding[port];
      if (pending == 0) break;
    end
    if (pending != 0) begin
      $error("%0d bursts still open after the drain", pending);
      errors++;
    end

    foreach (bursts_done[port]) begin
      $display("port %0d finished %0d bursts", port, bursts_done[port]);
      if (bursts_done[port] < Cycles / 100) begin
        $error("port %0d finished only %0d bursts", port, bursts_done[port]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
