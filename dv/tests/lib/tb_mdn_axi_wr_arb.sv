// AXI write arbiter unit test

module tb;
  import mdn_pkg::*;

  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumUids = 4;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned DrainCycles = 5000;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned MaxLen = 7;
  localparam int unsigned SeqW = 14;
  localparam int unsigned MaxLockCycles = 200;
  localparam int unsigned LockGrants = 4;
  localparam int unsigned MaxGroup = LockGrants + 2;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } burst_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } response_t;

  logic clk;
  logic rst_n;

  logic port_aw_valid[NumPorts];
  logic port_aw_ready[NumPorts];
  axi_req_t port_aw[NumPorts];
  logic port_aw_lock[NumPorts];
  logic port_aw_end[NumPorts];
  logic port_w_valid[NumPorts];
  logic port_w_ready[NumPorts];
  axi_w_t port_w[NumPorts];
  logic port_b_valid[NumPorts];
  logic port_b_ready[NumPorts];
  axi_b_t port_b[NumPorts];

  logic m_aw_valid;
  logic m_aw_ready;
  logic [AxiIdW-1:0] m_aw_id;
  logic [AxiAddrW-1:0] m_aw_addr;
  logic [AxiLenW-1:0] m_aw_len;
  logic m_w_valid;
  logic m_w_ready;
  logic [AxiDataW-1:0] m_w_data;
  logic [AxiStrbW-1:0] m_w_strb;
  logic m_w_last;
  logic m_b_valid;
  logic m_b_ready;
  logic [AxiIdW-1:0] m_b_id;
  logic [1:0] m_b_resp;

  // Port model state
  burst_t data_q[NumPorts][$];
  int unsigned data_beat[NumPorts];
  burst_t expect_q[NumPorts*NumUids][$];
  int unsigned outstanding[NumPorts];
  int unsigned sequence_number[NumPorts];
  int unsigned bursts_done[NumPorts];
  bit aw_taken[NumPorts];
  bit w_taken[NumPorts];
  bit b_taken;
  bit issue_now[NumPorts];

  // Groups of bursts: the size of each port's current group, the bursts of it offered and
  // granted, and the size of the group of the burst on offer
  int unsigned group_size[NumPorts];
  int unsigned group_offered[NumPorts];
  int unsigned group_granted[NumPorts];
  int unsigned offer_size[NumPorts];

  // Lock state: the holder and the cycles it keeps the lock
  int unsigned lock_port;
  int unsigned lock_left;
  int unsigned locked_grants;
  int unsigned lock_waits;
  int unsigned lock_row;
  int unsigned lock_spent_grants;
  bit lock_held;
  bit other_waiting;
  bit other_taken;
  bit lock_end_seen;

  // Locks that rise and fall only between the holder's groups, and the group of the holder
  // that must not be split: one of at most LockGrants bursts, wholly under such a lock, that
  // starts with no grant to the holder in a row or right after a whole group under it
  bit lock_aligned;
  bit group_checked;
  bit group_after_whole;
  int unsigned checked_groups;
  int unsigned waited_groups;
  int unsigned end_entries;
  bit checked_waited;

  // Slave model state
  burst_t slave_aw_q[$];
  axi_w_t slave_w_q[$];
  int unsigned slave_beat;
  response_t slave_b_q[$];
  response_t slave_response;
  bit slave_busy;

  int unsigned errors;
  int unsigned resets;
  int unsigned early_beats;
  bit draining;

  mdn_axi_wr_arb #(
      .NumPorts  (NumPorts),
      .LockGrants(LockGrants)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_aw_valid_i(port_aw_valid),
      .port_aw_ready_o(port_aw_ready),
      .port_aw_i      (port_aw),
      .port_aw_lock_i (port_aw_lock),
      .port_aw_end_i  (port_aw_end),
      .port_w_valid_i (port_w_valid),
      .port_w_ready_o (port_w_ready),
      .port_w_i       (port_w),
      .port_b_valid_o (port_b_valid),
      .port_b_ready_i (port_b_ready),
      .port_b_o       (port_b),
      .m_aw_valid_o   (m_aw_valid),
      .m_aw_ready_i   (m_aw_ready),
      .m_aw_id_o      (m_aw_id),
      .m_aw_addr_o    (m_aw_addr),
      .m_aw_len_o     (m_aw_len),
      .m_w_valid_o    (m_w_valid),
      .m_w_ready_i    (m_w_ready),
      .m_w_data_o     (m_w_data),
      .m_w_strb_o     (m_w_strb),
      .m_w_last_o     (m_w_last),
      .m_b_valid_i    (m_b_valid),
      .m_b_ready_o    (m_b_ready),
      .m_b_id_i       (m_b_id),
      .m_b_resp_i     (m_b_resp)
  );

  function automatic logic [AxiDataW-1:0] beat_data(logic [AxiAddrW-1:0] addr, int unsigned beat);
    return {addr, 8'(beat), ~addr, ~8'(beat), addr[31:0]};
  endfunction

  function automatic logic [AxiStrbW-1:0] beat_strb(logic [AxiAddrW-1:0] addr, int unsigned beat);
    return AxiStrbW'(addr[15:0] ^ 16'(beat * 16'h1357));
  endfunction

  function automatic logic [1:0] burst_resp(logic [AxiAddrW-1:0] addr);
    return addr[7:6];
  endfunction

  // Pick a response that no older response of the same id precedes
  function automatic int unsigned pick_response();
    int unsigned candidates[$];
    for (int unsigned index = 0; index < slave_b_q.size(); index++) begin
      bit older = 1'b0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        if (slave_b_q[earlier].id == slave_b_q[index].id) begin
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
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      data_q[port].delete();
      data_beat[port] = 0;
      outstanding[port] = 0;
      aw_taken[port] = 1'b0;
      w_taken[port] = 1'b0;
      issue_now[port] = 1'b1;
      group_size[port] = 0;
      group_offered[port] = 0;
      group_granted[port] = 0;
      offer_size[port] = 0;
    end
    b_taken = 1'b0;
    lock_left = 0;
    lock_row = 0;
    lock_end_seen = 1'b0;
    lock_aligned = 1'b0;
    group_checked = 1'b0;
    group_after_whole = 1'b0;
    checked_waited = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_aw_lock[port] = 1'b0;
      port_aw_end[port] = 1'b0;
    end
    slave_aw_q.delete();
    slave_w_q.delete();
    slave_b_q.delete();
    slave_beat = 0;
    slave_busy = 1'b0;
  endtask

  // Match buffered data beats to the oldest open address
  task automatic match_beats();
    while (slave_aw_q.size() != 0 && slave_w_q.size() != 0) begin
      automatic burst_t head = slave_aw_q[0];
      automatic axi_w_t beat = slave_w_q.pop_front();
      automatic logic   last = (slave_beat == int'(head.len));
      if (beat.data !== beat_data(
              head.addr, slave_beat
          ) || beat.strb !== beat_strb(
              head.addr, slave_beat
          ) || beat.last !== last) begin
        $error("beat %0d of %h (id %h): got data %h strb %h last %0b", slave_beat, head.addr,
               head.id, beat.data, beat.strb, beat.last);
        errors++;
      end
      if (last) begin
        void'(slave_aw_q.pop_front());
        slave_b_q.push_back('{id: head.id, resp: burst_resp(head.addr)});
        slave_beat = 0;
      end else begin
        slave_beat++;
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
    resets = 0;
    early_beats = 0;
    draining = 1'b0;
    locked_grants = 0;
    lock_waits = 0;
    lock_spent_grants = 0;
    checked_groups = 0;
    waited_groups = 0;
    end_entries = 0;
    m_aw_ready = 1'b0;
    m_w_ready = 1'b0;
    m_b_valid = 1'b0;
    m_b_id = '0;
    m_b_resp = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_aw_valid[port] = 1'b0;
      port_aw[port] = '0;
      port_w_valid[port] = 1'b0;
      port_w[port] = '0;
      port_b_ready[port] = 1'b0;
      sequence_number[port] = 0;
      bursts_done[port] = 0;
    end
    clear_models();
  end

  // Check handshakes before the edge and update the models
  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_aw_valid || m_w_valid || m_b_ready) begin
        $error("master handshake open during reset");
        errors++;
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (port_aw_ready[port] || port_w_ready[port] || port_b_valid[port]) begin
          $error("port %0d handshake open during reset", port);
          errors++;
        end
      end
      clear_models();
    end else begin
      // Transfers at the ports. A port that holds the lock is granted alone. While another port
      // waits, the lock is spent by a grant of the end of the holder's group or by LockGrants
      // grants in a row, and then the waiting ports go first.
      lock_held = (lock_left != 0);
      other_waiting = 1'b0;
      other_taken = 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        aw_taken[port] = port_aw_valid[port] && port_aw_ready[port];
        if (lock_held && port == lock_port) begin
          if (aw_taken[port]) begin
            locked_grants++;
            if (lock_row == LockGrants || lock_end_seen) begin
              $error("port %0d granted a lock after %0d grants in a row%s", port, lock_row,
                     lock_end_seen ? " and the end of its group" : "");
              errors++;
            end
          end
        end else begin
          other_waiting |= port_aw_valid[port];
          other_taken |= aw_taken[port];
          if (lock_held && port_aw_valid[port]) begin
            lock_waits++;
            checked_waited |= group_checked;
          end
          if (lock_held && aw_taken[port]) begin
            if (group_checked && group_granted[lock_port] != 0) begin
              $error("port %0d granted after %0d of the %0d bursts of a group of lock holder %0d",
                     port, group_granted[lock_port], group_size[lock_port], lock_port);
              errors++;
            end
            if (lock_row == LockGrants) begin
              lock_spent_grants++;
            end else if (lock_end_seen) begin
              end_entries++;
            end else begin
              $error("port %0d granted while port %0d holds the lock", port, lock_port);
              errors++;
            end
          end
        end
        if (aw_taken[port]) begin
          expect_q[port*NumUids+32'(port_aw[port].id)].push_back('{id: AxiIdW'(port_aw[port].id),
                                                                 addr: port_aw[port].addr,
                                                                 len: port_aw[port].len});
        end
        w_taken[port] = port_w_valid[port] && port_w_ready[port];
        if (w_taken[port]) begin
          if (data_beat[port] == int'(data_q[port][0].len)) begin
            void'(data_q[port].pop_front());
            data_beat[port] = 0;
          end else begin
            data_beat[port]++;
          end
        end
        if (port_b_valid[port] && port_b_ready[port]) begin
          automatic int unsigned slot = port * NumUids + 32'(port_b[port].id);
          if (32'(port_b[port].id) >= NumUids || expect_q[slot].size() == 0) begin
            $error("port %0d got a response of id %0d that it never asked for", port,
                   port_b[port].id);
            errors++;
          end else begin
            automatic burst_t head = expect_q[slot].pop_front();
            if (port_b[port].resp !== burst_resp(head.addr)) begin
              $error("port %0d id %0d response %0d for %h", port, port_b[port].id,
                     port_b[port].resp, head.addr);
              errors++;
            end
            outstanding[port]--;
            bursts_done[port]++;
          end
        end
      end

      // Follow the groups of every port and the checked group of the holder
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (aw_taken[port]) begin
          automatic bit group_end = port_aw_end[port];
          automatic bit under_lock = lock_held && port == lock_port;
          if (under_lock && group_granted[port] == 0) begin
            group_checked = lock_aligned && offer_size[port] <= LockGrants &&
                (lock_row == 0 || group_after_whole);
            checked_waited = other_waiting;
          end
          group_granted[port]++;
          if (group_end) begin
            if (under_lock && group_checked) begin
              checked_groups++;
              if (checked_waited) begin
                waited_groups++;
              end
            end
            if (port == lock_port) begin
              group_after_whole = under_lock && lock_aligned;
            end
            group_granted[port] = 0;
            if (under_lock) begin
              group_checked = 1'b0;
            end
          end
        end
      end

      if (!other_waiting || other_taken) begin
        lock_row = 0;
        lock_end_seen = 1'b0;
      end else if (lock_held && aw_taken[lock_port]) begin
        lock_row++;
        lock_end_seen = port_aw_end[lock_port];
      end

      // Transfers at the slave
      if (m_aw_valid && m_aw_ready) begin
        if (m_aw_id[AxiIdW-1-:AxiPortW] != m_aw_addr[AxiAddrW-1-:AxiPortW] ||
            m_aw_id[AxiUidW-1:0] != m_aw_addr[AxiAddrW-AxiPortW-1-:AxiUidW]) begin
          $error("request id %h does not match its address %h", m_aw_id, m_aw_addr);
          errors++;
        end
        slave_aw_q.push_back('{id: m_aw_id, addr: m_aw_addr, len: m_aw_len});
      end
      if (m_w_valid && m_w_ready) begin
        if (slave_aw_q.size() == 0) begin
          early_beats++;
        end
        slave_w_q.push_back('{data: m_w_data, strb: m_w_strb, last: m_w_last});
      end
      match_beats();
      b_taken = m_b_valid && m_b_ready;
    end
  end

  // Drive ports and slave away from the edge
  always @(negedge clk) begin
    if (!rst_n) begin
      m_aw_ready = 1'b0;
      m_w_ready  = 1'b0;
      m_b_valid  = 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        port_aw_valid[port] = 1'b0;
        port_w_valid[port]  = 1'b0;
        port_b_ready[port]  = 1'b0;
      end
    end else begin
      // Take or keep the lock for a while, one port at a time. Half the locks rise and fall
      // only between groups of the holder, as a unit's lock does that covers whole groups.
      if (lock_left > 1 || (lock_left == 1 && (!lock_aligned || draining ||
                                                group_granted[lock_port] == 0))) begin
        lock_left--;
      end else if (lock_left == 0 && !draining && $urandom_range(99) < 2) begin
        lock_port = $urandom_range(NumPorts - 1);
        lock_aligned = $urandom_range(1);
        if (!lock_aligned || group_granted[lock_port] == 0) begin
          lock_left = $urandom_range(MaxLockCycles, 1);
          group_checked = 1'b0;
          group_after_whole = 1'b0;
        end
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        port_aw_lock[port] = (lock_left != 0) && (port == lock_port);
      end
      if (lock_left == 0) begin
        group_checked = 1'b0;
        group_after_whole = 1'b0;
      end

      for (int unsigned port = 0; port < NumPorts; port++) begin
        // Offer a new address, queueing its data at once
        if (!port_aw_valid[port] || aw_taken[port]) begin
          port_aw_valid[port] = 1'b0;
          if (!draining && outstanding[port] < MaxOutstanding && (issue_now[port] || $urandom_range(
                  99
              ) < 30)) begin
            automatic logic [AxiUidW-1:0] uid = AxiUidW'($urandom_range(NumUids - 1));
            automatic burst_t burst;
            burst.id = AxiIdW'(uid);
            burst.len = AxiLenW'($urandom_range(MaxLen));
            burst.addr = {
              AxiPortW'(port),
              uid,
              SeqW'(sequence_number[port]),
              (AxiAddrW - AxiPortW - AxiUidW - SeqW)'($urandom)
            };
            if (group_offered[port] == group_size[port]) begin
              group_size[port] = $urandom_range(MaxGroup, 1);
              group_offered[port] = 0;
            end
            group_offered[port]++;
            offer_size[port] = group_size[port];
            port_aw_valid[port] = 1'b1;
            port_aw[port] = '{id: uid, addr: burst.addr, len: burst.len};
            port_aw_end[port] = (group_offered[port] == group_size[port]);
            data_q[port].push_back(burst);
            sequence_number[port]++;
            outstanding[port]++;
          end
          issue_now[port] = 1'b0;
          aw_taken[port]  = 1'b0;
        end

        // Offer the next data beat, sometimes ahead of its address
        if (!port_w_valid[port] || w_taken[port]) begin
          port_w_valid[port] = 1'b0;
          if (data_q[port].size() != 0 && $urandom_range(99) < 70) begin
            automatic burst_t head = data_q[port][0];
            port_w_valid[port] = 1'b1;
            port_w[port] = '{
                data: beat_data(head.addr, data_beat[port]),
                strb: beat_strb(head.addr, data_beat[port]),
                last: (data_beat[port] == int'(head.len))
            };
          end
          w_taken[port] = 1'b0;
        end

        port_b_ready[port] = ($urandom_range(99) < 70);
      end

      m_aw_ready = ($urandom_range(99) < 50);
      m_w_ready  = ($urandom_range(99) < 70);

      if (!m_b_valid || b_taken) begin
        m_b_valid = 1'b0;
        if (slave_b_q.size() != 0 && $urandom_range(99) < 60) begin
          automatic int unsigned index = pick_response();
          slave_response = slave_b_q[index];
          slave_b_q.delete(index);
          m_b_valid = 1'b1;
          m_b_id = slave_response.id;
          m_b_resp = slave_response.resp;
        end
        b_taken = 1'b0;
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
      pending = slave_aw_q.size() + slave_w_q.size() + slave_b_q.size() + 32'(m_b_valid);
      foreach (outstanding[port]) pending += outstanding[port];
      if (pending == 0) break;
    end
    if (pending != 0) begin
      $error("%0d bursts or beats still open after the drain", pending);
      errors++;
    end

    $display("%0d data beats reached the slave ahead of their address", early_beats);
    $display("%0d grants to the lock holder, %0d port-cycles waiting for a lock, %0d grants past one",
             locked_grants, lock_waits, lock_spent_grants);
    $display("%0d grants after the end of a group, %0d whole groups checked, %0d of them with a port waiting",
             end_entries, checked_groups, waited_groups);
    if (locked_grants == 0 || lock_waits == 0 || lock_spent_grants == 0) begin
      $error("no grant under a lock, no port waiting for one or none granted past one");
      errors++;
    end
    if (end_entries == 0 || waited_groups == 0) begin
      $error("no port let in at the end of a group, or no checked group with a port waiting");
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
