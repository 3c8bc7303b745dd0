// AXI slave model for unit tests

module tb_axi_slave
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     ar_valid_i,
    output logic     ar_ready_o,
    input  axi_req_t ar_i,
    output logic     r_valid_o,
    input  logic     r_ready_i,
    output axi_r_t   r_o,
    input  logic     aw_valid_i,
    output logic     aw_ready_o,
    input  axi_req_t aw_i,
    input  logic     w_valid_i,
    output logic     w_ready_o,
    input  axi_w_t   w_i,
    output logic     b_valid_o,
    input  logic     b_ready_i,
    output axi_b_t   b_o
);

  typedef struct packed {
    logic [AxiUidW-1:0]  id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
    longint unsigned     due;
  } rbeat_t;

  typedef struct packed {
    logic [AxiUidW-1:0]  id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
    logic                err;
  } awreq_t;

  typedef struct packed {
    logic [AxiUidW-1:0] id;
    logic [1:0]         resp;
    longint unsigned    due;
    int unsigned        serial;
  } bresp_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [AxiDataW-1:0] data;
    int unsigned         serial;
  } wpend_t;

  // Knobs, set by the test
  int unsigned ready_pct = 70;
  int unsigned valid_pct = 80;
  int unsigned min_latency = 2;
  int unsigned max_latency = 40;
  int unsigned rd_err_pct = 0;
  int unsigned wr_err_pct = 0;
  int unsigned max_outstanding = 64;

  // Write responses of one id held back while set
  bit hold_b = 1'b0;
  logic [AxiUidW-1:0] hold_b_id = '0;

  // Failures still to give at an address, on top of the random ones
  int unsigned rd_fail_next[logic [AxiAddrW-1:0]];
  int unsigned wr_fail_next[logic [AxiAddrW-1:0]];

  // Return the inverted contents with a read error, as a DRAM may return any data then
  bit rd_err_poison = 1'b0;

  // Contents and bookkeeping
  logic [AxiDataW-1:0] mem[longint unsigned];
  rbeat_t rq[$];
  awreq_t awq[$];
  bresp_t bq[$];
  wpend_t wq[$];
  longint unsigned now;
  int unsigned w_beat;
  int unsigned serial_next;
  int unsigned rd_errors;
  int unsigned wr_errors;
  logic [AxiAddrW-1:0] rd_err_addr[$];
  logic [AxiUidW-1:0] rd_err_id[$];
  logic [AxiAddrW-1:0] wr_err_addr[$];
  int unsigned rd_bursts;
  int unsigned wr_bursts;
  int r_pick;
  int b_pick;

  // Unwritten beats read as a pattern of their address
  function automatic logic [AxiDataW-1:0] pattern(logic [AxiAddrW-1:0] addr);
    logic [31:0] seed;
    seed = addr[35:4] ^ 32'h5A5A_1234;
    return {seed * 32'd2654435761, seed ^ 32'hFFFF_0000, seed * 32'd40503, ~seed};
  endfunction

  function automatic logic [AxiDataW-1:0] peek(logic [AxiAddrW-1:0] addr);
    longint unsigned key;
    key = longint'(addr >> 4);
    if (mem.exists(key)) begin
      return mem[key];
    end
    return pattern(addr);
  endfunction

  function automatic void poke(logic [AxiAddrW-1:0] addr, logic [AxiDataW-1:0] data);
    mem[longint'(addr>>4)] = data;
  endfunction

  function automatic bit rd_err_at(logic [AxiAddrW-1:0] addr);
    foreach (rd_err_addr[index]) begin
      if (rd_err_addr[index] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count the failed reads of one id at an address
  function automatic int unsigned rd_err_count(logic [AxiAddrW-1:0] addr, logic [AxiUidW-1:0] id);
    int unsigned count;
    count = 0;
    foreach (rd_err_addr[index]) begin
      if ((rd_err_addr[index] == addr) && (rd_err_id[index] == id)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned latency();
    return $urandom_range(max_latency, min_latency);
  endfunction

  // Drop everything in flight, as a reset of the interconnect would
  function automatic void flush();
    rq.delete();
    awq.delete();
    bq.delete();
    wq.delete();
    w_beat = 0;
  endfunction

  // Pick the oldest due beat of a randomly chosen id, so ids complete out of order
  function automatic int pick_read();
    int candidates[$];
    logic [15:0] seen;
    seen = '0;
    for (int index = 0; index < rq.size(); index++) begin
      if (!seen[rq[index].id]) begin
        seen[rq[index].id] = 1'b1;
        if (rq[index].due <= now) begin
          candidates.push_back(index);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_write_rsp();
    int candidates[$];
    logic [15:0] seen;
    seen = '0;
    for (int index = 0; index < bq.size(); index++) begin
      if (!seen[bq[index].id]) begin
        seen[bq[index].id] = 1'b1;
        if ((bq[index].due <= now) && !(hold_b && (bq[index].id == hold_b_id))) begin
          candidates.push_back(index);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  initial begin
    now = 0;
    w_beat = 0;
    serial_next = 0;
    rd_errors = 0;
    wr_errors = 0;
    rd_bursts = 0;
    wr_bursts = 0;
    r_pick = -1;
    b_pick = -1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_o <= 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      r_valid_o <= 1'b0;
      b_valid_o <= 1'b0;
      r_o <= '0;
      b_o <= '0;
      r_pick = -1;
      b_pick = -1;
      flush();
    end else begin
      now++;

      // Read address: data is taken from memory when the address is accepted
      if (ar_valid_i && ar_ready_o) begin
        logic err;
        longint unsigned due;
        err = ($urandom_range(99) < rd_err_pct);
        if (rd_fail_next.exists(ar_i.addr) && (rd_fail_next[ar_i.addr] != 0)) begin
          rd_fail_next[ar_i.addr]--;
          err = 1'b1;
        end
        due = now + latency();
        rd_bursts++;
        if (err) begin
          rd_errors++;
          rd_err_addr.push_back(ar_i.addr);
          rd_err_id.push_back(ar_i.id);
        end
        for (int beat = 0; beat <= int'(ar_i.len); beat++) begin
          rbeat_t item;
          item.id   = ar_i.id;
          item.data = peek(ar_i.addr + AxiAddrW'(beat * 16));
          if (err && rd_err_poison) item.data = ~item.data;
          item.resp = err ? AxiRespSlvErr : AxiRespOkay;
          item.last = (beat == int'(ar_i.len));
          item.due  = due + longint'(beat);
          rq.push_back(item);
        end
      end

      // Read data
      if (r_valid_o && r_ready_i) begin
        rq.delete(r_pick);
        r_valid_o <= 1'b0;
        r_pick = -1;
      end
      if ((r_pick < 0) && ($urandom_range(99) < valid_pct)) begin
        r_pick = pick_read();
        if (r_pick >= 0) begin
          r_valid_o <= 1'b1;
          r_o <= '{
              id: rq[r_pick].id,
              data: rq[r_pick].data,
              resp: rq[r_pick].resp,
              last: rq[r_pick].last
          };
        end
      end

      // Write address
      if (aw_valid_i && aw_ready_o) begin
        awreq_t item;
        item.id   = aw_i.id;
        item.addr = aw_i.addr;
        item.len  = aw_i.len;
        item.err  = ($urandom_range(99) < wr_err_pct);
        if (wr_fail_next.exists(aw_i.addr) && (wr_fail_next[aw_i.addr] != 0)) begin
          wr_fail_next[aw_i.addr]--;
          item.err = 1'b1;
        end
        awq.push_back(item);
        wr_bursts++;
      end

      // Write data, applied to memory only when the response is sent
      if (w_valid_i && w_ready_o) begin
        if (awq.size() == 0) begin
          $error("tb_axi_slave: write beat without an address");
        end else begin
          wpend_t item;
          item.addr   = awq[0].addr + AxiAddrW'(w_beat * 16);
          item.data   = w_i.data;
          item.serial = serial_next;
          if (w_i.strb != '1) begin
            $error("tb_axi_slave: partial strobe %h", w_i.strb);
          end
          if (!awq[0].err) begin
            wq.push_back(item);
          end
          if (w_i.last != (w_beat == int'(awq[0].len))) begin
            $error("tb_axi_slave: last flag wrong at beat %0d of %0d", w_beat, awq[0].len);
          end
          if (w_beat == int'(awq[0].len)) begin
            bresp_t rsp;
            rsp.id = awq[0].id;
            rsp.resp = awq[0].err ? AxiRespSlvErr : AxiRespOkay;
            rsp.due = now + latency();
            rsp.serial = serial_next;
            if (awq[0].err) begin
              wr_errors++;
              wr_err_addr.push_back(awq[0].addr);
            end
            bq.push_back(rsp);
            serial_next++;
            void'(awq.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // Write response
      if (b_valid_o && b_ready_i) begin
        for (int index = 0; index < wq.size(); index++) begin
          if (wq[index].serial == bq[b_pick].serial) begin
            poke(wq[index].addr, wq[index].data);
          end
        end
        for (int index = wq.size() - 1; index >= 0; index--) begin
          if (wq[index].serial == bq[b_pick].serial) begin
            wq.delete(index);
          end
        end
        bq.delete(b_pick);
        b_valid_o <= 1'b0;
        b_pick = -1;
      end
      if ((b_pick < 0) && ($urandom_range(99) < valid_pct)) begin
        b_pick = pick_write_rsp();
        if (b_pick >= 0) begin
          b_valid_o <= 1'b1;
          b_o <= '{id: bq[b_pick].id, resp: bq[b_pick].resp};
        end
      end

      // Random readiness, bounded by the outstanding limit
      ar_ready_o <= ($urandom_range(99) < ready_pct) && (rq.size() < max_outstanding * 8);
      aw_ready_o <= ($urandom_range(99) < ready_pct) && (awq.size() < max_outstanding);
      w_ready_o  <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
