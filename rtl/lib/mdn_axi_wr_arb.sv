// AXI write arbiter

`include "mdn_assert.svh"

module mdn_axi_wr_arb
  import mdn_pkg::*;
#(
    parameter int unsigned NumPorts   = 4,
    // Address grants whose data has not yet finished
    parameter int unsigned OrderDepth = 4,
    // Most grants to a locking port in a row while another port waits
    parameter int unsigned LockGrants = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Unit ports
    input  logic     port_aw_valid_i[NumPorts],
    output logic     port_aw_ready_o[NumPorts],
    input  axi_req_t port_aw_i      [NumPorts],
    input  logic     port_aw_lock_i [NumPorts],
    input  logic     port_aw_end_i  [NumPorts],
    input  logic     port_w_valid_i [NumPorts],
    output logic     port_w_ready_o [NumPorts],
    input  axi_w_t   port_w_i       [NumPorts],
    output logic     port_b_valid_o [NumPorts],
    input  logic     port_b_ready_i [NumPorts],
    output axi_b_t   port_b_o       [NumPorts],

    // Master port
    output logic                m_aw_valid_o,
    input  logic                m_aw_ready_i,
    output logic [  AxiIdW-1:0] m_aw_id_o,
    output logic [AxiAddrW-1:0] m_aw_addr_o,
    output logic [ AxiLenW-1:0] m_aw_len_o,
    output logic                m_w_valid_o,
    input  logic                m_w_ready_i,
    output logic [AxiDataW-1:0] m_w_data_o,
    output logic [AxiStrbW-1:0] m_w_strb_o,
    output logic                m_w_last_o,
    input  logic                m_b_valid_i,
    output logic                m_b_ready_o,
    input  logic [  AxiIdW-1:0] m_b_id_i,
    input  logic [         1:0] m_b_resp_i
);

  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned LockCountW = $clog2(LockGrants + 1);

  logic active_q;
  logic [NumPorts-1:0] aw_valid;
  logic [NumPorts-1:0] aw_lock;
  logic [NumPorts-1:0] aw_end;
  logic aw_locked;
  logic aw_waiting;
  logic lock_spent;
  logic lock_on;
  logic lock_gnt;
  logic lock_end_gnt;
  logic other_gnt;
  logic [LockCountW-1:0] lock_grants_q;
  logic [NumPorts-1:0] aw_req;
  logic [NumPorts-1:0] aw_gnt;
  logic [NumPorts-1:0] aw_ready;
  axi_req_t [NumPorts-1:0] aw_payload;
  logic [AxiPortW-1:0] aw_port;
  axi_req_t aw_sel;
  logic aw_take;
  logic aw_accept;
  logic aw_valid_q;
  logic [AxiIdW-1:0] aw_id_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic [AxiLenW-1:0] aw_len_q;
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  logic [AxiPortW-1:0] w_port;
  logic [OrderCountW-1:0] order_count;
  logic [NumPorts-1:0] w_hit;
  logic [NumPorts-1:0] w_valid;
  logic [NumPorts-1:0] w_ready;
  axi_w_t [NumPorts-1:0] w_payload;
  axi_w_t w_sel;
  logic w_sel_valid;
  logic [AxiPortW-1:0] b_port;
  logic [NumPorts-1:0] b_hit;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Grant a locking port alone, so that its bursts stay together on the write channel. While
  // another port waits, the lock is spent by a grant that the locking port marks as the end of
  // its group, or at the latest by LockGrants grants in a row. Then only the other ports are
  // granted until one of them has been.
  assign aw_locked    = (aw_lock != '0);
  assign aw_waiting   = ((aw_valid & ~aw_lock) != '0);
  assign lock_spent   = (lock_grants_q == LockCountW'(LockGrants));
  assign lock_on      = aw_locked && !lock_spent;
  assign lock_gnt     = aw_accept && ((aw_gnt & aw_lock) != '0);
  assign lock_end_gnt = aw_accept && ((aw_gnt & aw_lock & aw_end) != '0);
  assign other_gnt    = aw_accept && ((aw_gnt & ~aw_lock) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_grants_q <= '0;
    end else if (!aw_waiting || other_gnt) begin
      lock_grants_q <= '0;
    end else if (lock_end_gnt) begin
      lock_grants_q <= LockCountW'(LockGrants);
    end else if (lock_gnt) begin
      lock_grants_q <= lock_grants_q + 1'b1;
    end
  end

  // Arbitrate the address requests
  for (genvar port = 0; port < NumPorts; port++) begin : gen_aw_req
    assign aw_valid[port] = port_aw_valid_i[port];
    assign aw_lock[port] = port_aw_lock_i[port];
    assign aw_end[port] = port_aw_end_i[port];
    assign aw_req[port] = aw_valid[port] && (!aw_locked || (aw_lock[port] != lock_spent));
    assign aw_ready[port] = aw_take && aw_gnt[port];
    assign aw_payload[port] = port_aw_i[port];
    assign port_aw_ready_o[port] = aw_ready[port];
  end

  // Grants under a lock leave the round-robin pointer where it was
  mdn_rr_arb #(
      .N(NumPorts)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_req),
      .gnt_o    (aw_gnt),
      .advance_i(aw_accept && !lock_on)
  );

  // Encode and select the granted port
  always_comb begin
    aw_port = '0;
    aw_sel  = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (aw_gnt[port]) begin
        aw_port = AxiPortW'(port);
        aw_sel  = port_aw_i[port];
      end
    end
  end

  // A grant also needs room to record its port for the data beats
  assign aw_take   = active_q && order_push_ready && (!aw_valid_q || m_aw_ready_i);
  assign aw_accept = aw_take && (aw_gnt != '0);

  // Register the address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_take) begin
      aw_valid_q <= aw_accept;
    end else if (m_aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      aw_id_q   <= {aw_port, aw_sel.id};
      aw_addr_q <= aw_sel.addr;
      aw_len_q  <= aw_sel.len;
    end
  end

  assign m_aw_valid_o = aw_valid_q;
  assign m_aw_id_o = aw_id_q;
  assign m_aw_addr_o = aw_addr_q;
  assign m_aw_len_o = aw_len_q;

  // Queue the granted ports in address order
  mdn_fifo #(
      .Width(AxiPortW),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_accept),
      .push_ready_o(order_push_ready),
      .push_data_i (aw_port),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (w_port),
      .count_o     (order_count)
  );

  // Pass the beats of the port at the head until its last beat
  for (genvar port = 0; port < NumPorts; port++) begin : gen_w
    assign w_hit[port] = order_valid && (w_port == AxiPortW'(port));
    assign w_valid[port] = port_w_valid_i[port];
    assign w_ready[port] = active_q && w_hit[port] && m_w_ready_i;
    assign w_payload[port] = port_w_i[port];
    assign port_w_ready_o[port] = w_ready[port];
  end

  always_comb begin
    w_sel = '0;
    w_sel_valid = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (w_hit[port]) begin
        w_sel = w_payload[port];
        w_sel_valid = w_valid[port];
      end
    end
  end

  assign m_w_valid_o = active_q && w_sel_valid;
  assign m_w_data_o = w_sel.data;
  assign m_w_strb_o = w_sel.strb;
  assign m_w_last_o = w_sel.last;
  assign order_pop = m_w_valid_o && m_w_ready_i && m_w_last_o;

  // Route write responses by the port bits of the id
  assign b_port = m_b_id_i[AxiIdW-1-:AxiPortW];

  for (genvar port = 0; port < NumPorts; port++) begin : gen_b
    assign b_hit[port] = (b_port == AxiPortW'(port));
    assign port_b_valid_o[port] = active_q && m_b_valid_i && b_hit[port];
    assign port_b_o[port] = '{id: m_b_id_i[AxiUidW-1:0], resp: m_b_resp_i};
  end

  always_comb begin
    m_b_ready_o = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (b_hit[port]) begin
        m_b_ready_o = active_q && port_b_ready_i[port];
      end
    end
  end

  `MDN_ASSERT_INIT(mdn_axi_wr_arb_ports_check, NumPorts >= 1 && NumPorts <= (1 << AxiPortW))

  `MDN_ASSERT_HANDSHAKE(mdn_axi_wr_arb_m_aw, m_aw_valid_o, m_aw_ready_i, {m_aw_id_o, m_aw_addr_o,
                                                                          m_aw_len_o})
  `MDN_ASSERT_HANDSHAKE(mdn_axi_wr_arb_m_w, m_w_valid_o, m_w_ready_i, {m_w_data_o, m_w_strb_o,
                                                                       m_w_last_o})
  `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_m_aw_ready_known, m_aw_ready_i)
  `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_m_w_ready_known, m_w_ready_i)
  `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_m_b_valid_known, m_b_valid_i)
  `MDN_ASSERT(mdn_axi_wr_arb_b_port_range, m_b_valid_i |-> (b_hit != '0))
  `MDN_ASSERT(mdn_axi_wr_arb_aw_gnt_onehot, $onehot0(aw_gnt))
  `MDN_ASSERT_INIT(mdn_axi_wr_arb_lock_grants_check, LockGrants >= 1)
  `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_lock_known, aw_lock)
  `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_end_known, aw_end)
  `MDN_ASSERT(mdn_axi_wr_arb_lock_onehot, $onehot0(aw_lock))
  `MDN_ASSERT(mdn_axi_wr_arb_lock_alone, lock_on |-> (aw_gnt & ~aw_lock) == '0)
  `MDN_ASSERT(mdn_axi_wr_arb_lock_count, lock_grants_q <= LockCountW'(LockGrants))
  `MDN_COVER(mdn_axi_wr_arb_cover_lock_wait, lock_on && aw_waiting)
  `MDN_COVER(mdn_axi_wr_arb_cover_lock_spent, aw_locked && lock_spent)
  `MDN_COVER(mdn_axi_wr_arb_cover_lock_end, lock_end_gnt && aw_waiting)
  `MDN_ASSERT(mdn_axi_wr_arb_w_hit_onehot, $onehot0(w_hit))
  `MDN_ASSERT(mdn_axi_wr_arb_order_range, order_count <= OrderCountW'(OrderDepth))

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    `MDN_ASSERT_HANDSHAKE(mdn_axi_wr_arb_port_aw, aw_valid[port], aw_ready[port], {
                          aw_payload[port], aw_end[port]})
    `MDN_ASSERT_HANDSHAKE(mdn_axi_wr_arb_port_w, w_valid[port], w_ready[port], w_payload[port])
    `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_port_aw_valid_known, aw_valid[port])
    `MDN_ASSERT_KNOWN(mdn_axi_wr_arb_port_w_valid_known, w_valid[port])
  end

`ifdef MDN_ASSERTIONS_ON
  // Count the grants to other ports while each port waits
  localparam int unsigned WaitBound = NumPorts * (LockGrants + 1) - 1;
  localparam int unsigned WaitCountW = $clog2(WaitBound + 2);

  logic [NumPorts-1:0][WaitCountW-1:0] wait_grants_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_grants_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (!aw_valid[port] || aw_ready[port]) begin
          wait_grants_q[port] <= '0;
        end else if (aw_accept && wait_grants_q[port] != '1) begin
          wait_grants_q[port] <= wait_grants_q[port] + 1'b1;
        end
      end
    end
  end

  // A waiting port sees at most NumPorts - 1 grants by the round robin, and at most LockGrants
  // grants to a locking port before, between and after them
  for (genvar port = 0; port < NumPorts; port++) begin : gen_wait_checks
    `MDN_ASSERT(mdn_axi_wr_arb_wait_bounded, wait_grants_q[port] <= WaitCountW'(WaitBound))
  end

  // Count the grants to a locking port in a row while another port waits, and note a locked
  // group that has begun and not ended
  logic [LockCountW-1:0] row_grants_q;
  logic group_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_grants_q <= '0;
    end else if (!aw_waiting || other_gnt) begin
      row_grants_q <= '0;
    end else if (lock_gnt && row_grants_q != '1) begin
      row_grants_q <= row_grants_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_open_q <= 1'b0;
    end else if (lock_gnt) begin
      group_open_q <= !lock_end_gnt;
    end else if (!aw_locked) begin
      group_open_q <= 1'b0;
    end
  end

  // Another port goes between the bursts of a locked group only after LockGrants of them in a
  // row, and right after a group's end when it waits
  `MDN_ASSERT(mdn_axi_wr_arb_group_whole,
              other_gnt && aw_locked && group_open_q |-> row_grants_q == LockCountW'(LockGrants))
  `MDN_ASSERT(mdn_axi_wr_arb_end_lets_in, lock_end_gnt && aw_waiting |=> !lock_gnt)
`endif

endmodule
