// AXI read arbiter

`include "mdn_assert.svh"

module mdn_axi_rd_arb
  import mdn_pkg::*;
#(
    parameter int unsigned NumPorts = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Unit ports
    input  logic     port_ar_valid_i[NumPorts],
    output logic     port_ar_ready_o[NumPorts],
    input  axi_req_t port_ar_i      [NumPorts],
    output logic     port_r_valid_o [NumPorts],
    input  logic     port_r_ready_i [NumPorts],
    output axi_r_t   port_r_o       [NumPorts],

    // Master port
    output logic                m_ar_valid_o,
    input  logic                m_ar_ready_i,
    output logic [  AxiIdW-1:0] m_ar_id_o,
    output logic [AxiAddrW-1:0] m_ar_addr_o,
    output logic [ AxiLenW-1:0] m_ar_len_o,
    input  logic                m_r_valid_i,
    output logic                m_r_ready_o,
    input  logic [  AxiIdW-1:0] m_r_id_i,
    input  logic [AxiDataW-1:0] m_r_data_i,
    input  logic [         1:0] m_r_resp_i,
    input  logic                m_r_last_i
);

  logic active_q;
  logic [NumPorts-1:0] ar_req;
  logic [NumPorts-1:0] ar_gnt;
  logic [NumPorts-1:0] ar_ready;
  axi_req_t [NumPorts-1:0] ar_payload;
  logic [AxiPortW-1:0] ar_port;
  axi_req_t ar_sel;
  logic ar_take;
  logic ar_accept;
  logic ar_valid_q;
  logic [AxiIdW-1:0] ar_id_q;
  logic [AxiAddrW-1:0] ar_addr_q;
  logic [AxiLenW-1:0] ar_len_q;
  logic [AxiPortW-1:0] r_port;
  logic [NumPorts-1:0] r_hit;
  logic [NumPorts-1:0] r_ready;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Arbitrate the address requests
  for (genvar port = 0; port < NumPorts; port++) begin : gen_ar_req
    assign ar_req[port] = port_ar_valid_i[port];
    assign ar_ready[port] = ar_take && ar_gnt[port];
    assign ar_payload[port] = port_ar_i[port];
    assign port_ar_ready_o[port] = ar_ready[port];
  end

  mdn_rr_arb #(
      .N(NumPorts)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_req),
      .gnt_o    (ar_gnt),
      .advance_i(ar_accept)
  );

  // Encode and select the granted port
  always_comb begin
    ar_port = '0;
    ar_sel  = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (ar_gnt[port]) begin
        ar_port = AxiPortW'(port);
        ar_sel  = port_ar_i[port];
      end
    end
  end

  assign ar_take   = active_q && (!ar_valid_q || m_ar_ready_i);
  assign ar_accept = ar_take && (ar_gnt != '0);

  // Register the address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_take) begin
      ar_valid_q <= ar_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_accept) begin
      ar_id_q   <= {ar_port, ar_sel.id};
      ar_addr_q <= ar_sel.addr;
      ar_len_q  <= ar_sel.len;
    end
  end

  assign m_ar_valid_o = ar_valid_q;
  assign m_ar_id_o = ar_id_q;
  assign m_ar_addr_o = ar_addr_q;
  assign m_ar_len_o = ar_len_q;

  // Route read data by the port bits of the id
  assign r_port = m_r_id_i[AxiIdW-1-:AxiPortW];

  for (genvar port = 0; port < NumPorts; port++) begin : gen_r
    assign r_hit[port] = (r_port == AxiPortW'(port));
    assign r_ready[port] = port_r_ready_i[port];
    assign port_r_valid_o[port] = active_q && m_r_valid_i && r_hit[port];
    assign port_r_o[port] = '{
            id: m_r_id_i[AxiUidW-1:0],
            data: m_r_data_i,
            resp: m_r_resp_i,
            last: m_r_last_i
        };
  end

  always_comb begin
    m_r_ready_o = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (r_hit[port]) begin
        m_r_ready_o = active_q && r_ready[port];
      end
    end
  end

  `MDN_ASSERT_INIT(mdn_axi_rd_arb_ports_check, NumPorts >= 1 && NumPorts <= (1 << AxiPortW))

  `MDN_ASSERT_HANDSHAKE(mdn_axi_rd_arb_m_ar, m_ar_valid_o, m_ar_ready_i, {m_ar_id_o, m_ar_addr_o,
                                                                          m_ar_len_o})
  `MDN_ASSERT_KNOWN(mdn_axi_rd_arb_m_ar_ready_known, m_ar_ready_i)
  `MDN_ASSERT_KNOWN(mdn_axi_rd_arb_m_r_valid_known, m_r_valid_i)
  `MDN_ASSERT(mdn_axi_rd_arb_r_port_range, m_r_valid_i |-> (r_hit != '0))
  `MDN_ASSERT(mdn_axi_rd_arb_ar_gnt_onehot, $onehot0(ar_gnt))

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    `MDN_ASSERT_HANDSHAKE(mdn_axi_rd_arb_port_ar, ar_req[port], ar_ready[port], ar_payload[port])
    `MDN_ASSERT_KNOWN(mdn_axi_rd_arb_port_ar_valid_known, ar_req[port])
    `MDN_ASSERT(mdn_axi_rd_arb_port_r_known,
                m_r_valid_i && r_hit[port] |-> !$isunknown(r_ready[port]))
  end

endmodule
