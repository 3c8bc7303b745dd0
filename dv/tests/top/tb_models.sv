// Self-test of the bench models, without the block

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb;

  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_ref_pkg::*;

  logic clk = 1'b1;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    mdn_tb_pkg::cycle <= mdn_tb_pkg::cycle + 1;
  end

  // AXI master side of the slave under test
  logic                     arvalid;
  logic                     arready;
  logic      [  AxiIdW-1:0] arid;
  logic      [AxiAddrW-1:0] araddr;
  logic      [         7:0] arlen;
  logic                     rvalid;
  logic                     rready;
  logic      [  AxiIdW-1:0] rid;
  logic      [AxiDataW-1:0] rdata;
  logic      [         1:0] rresp;
  logic                     rlast;
  logic                     awvalid;
  logic                     awready;
  logic      [  AxiIdW-1:0] awid;
  logic      [AxiAddrW-1:0] awaddr;
  logic      [         7:0] awlen;
  logic                     wvalid;
  logic                     wready;
  logic      [AxiDataW-1:0] wdata;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic      [  AxiIdW-1:0] bid;
  logic      [         1:0] bresp;

  // Channel side of the sequencer under test
  logic                     cmd_valid;
  logic                     cmd_ready;
  chan_cmd_t                cmd;
  logic                     cpl_valid;
  logic                     cpl_ready;
  chan_cpl_t                cpl;

  mdn_tb_axi_slave #(
      .IsBuffer(1'b0),
      .Name    ("dram")
  ) u_dram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (3'd4),
      .arburst_i(2'b01),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (3'd4),
      .awburst_i(2'b01),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  ('1),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bid_o    (bid),
      .bresp_o  (bresp)
  );

  mdn_tb_chan_seq #(
      .Channel(1)
  ) u_seq (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i      (cmd),
      .cpl_valid_o(cpl_valid),
      .cpl_ready_i(cpl_ready),
      .cpl_o      (cpl)
  );

  int unsigned failures;

  // Transfers sampled at the edge, read by the tasks one unit after it
  bit ar_fired;
  bit aw_fired;
  bit w_fired;
  bit b_seen;
  bit cmd_fired;
  bit cpl_fired;

  always @(posedge clk) begin
    ar_fired <= arvalid && arready;
    aw_fired <= awvalid && awready;
    w_fired <= wvalid && wready;
    b_seen <= bvalid;
    cmd_fired <= cmd_valid && cmd_ready;
    cpl_fired <= cpl_valid && cpl_ready;
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic void check(bit condition, string what);
    if (!condition) begin
      failures++;
      $error("models: %s", what);
    end
  endfunction

  // Patterns are linear in the seed and decode back
  task automatic test_pattern();
    mdn_tb_unit_data a;
    mdn_tb_unit_data b;
    mdn_tb_unit_data sum;
    logic [127:0] words[];
    logic [63:0] seed;
    $display("models: patterns");
    a   = mdn_tb_unit_data::from_seed(64'h1234_5678_9ABC_DEF1);
    b   = mdn_tb_unit_data::from_seed(64'h0F0F_1111_2222_3333);
    sum = a.xor_with(b);
    check(sum.is_pattern && sum.seed == (a.seed ^ b.seed), "XOR of patterns is a pattern");
    words = new[256];
    for (int unsigned index = 0; index < 256; index++) begin
      words[index] = a.beat(index) ^ b.beat(index);
      check(index == 0 || a.beat(index) != a.beat(index - 1), "beats differ");
    end
    check(mdn_tb_pattern::decode(words, seed) && seed == (a.seed ^ b.seed), "beats decode");
    words[77][5] = ~words[77][5];
    check(!mdn_tb_pattern::decode(words, seed), "one flipped bit breaks the decode");
    check(mdn_tb_unit_data::zeros().beat(9) == '0, "zero seed gives zeros");
    check(mdn_tb_unit_data::erased().beat(200) == '1, "erased reads all ones");
    check(!a.equals(b) && a.equals(a.copy()), "equality");
  endtask

  // Buffer units, raw beats and partial writes
  task automatic test_buffer();
    mdn_tb_unit_data unit;
    $display("models: buffer");
    buffer.base = 40'h80_0000_0000;
    buffer.set_seed(7, 64'h1111);
    check(buffer.holds_seed(7, 64'h1111), "seed is held");
    buffer.write_beat(buffer.addr_of(7, 3), '0, 16'h00FF);
    unit = buffer.get_unit(7);
    check(!unit.is_pattern, "a partial write breaks the pattern");
    check(unit.beat(3) [127:64] == mdn_tb_pattern::beat(64'h1111, 3) [127:64] && unit.beat(3
          ) [63:0] == '0, "strobes merge");
    for (int unsigned index = 0; index < 256; index++) begin
      buffer.write_beat(buffer.addr_of(9, index), mdn_tb_pattern::beat(64'h2222, index), '1);
    end
    check(buffer.holds_seed(9, 64'h2222), "raw beats of a pattern decode");
    buffer.set_seed(9, 64'h3333);
    check(buffer.holds_seed(9, 64'h3333), "a new seed replaces raw beats");
    check(!buffer.holds_seed(10, 64'h0), "unwritten handle is not zeros");
  endtask

  // NAND storage, faults and the seed index
  task automatic test_flash();
    mdn_tb_unit_data data[4];
    mdn_tb_unit_data back[4];
    logic [3:0] uncorr;
    mdn_tb_nand::location_t where;
    int unsigned errors_before;
    $display("models: NAND");
    foreach (data[sector]) begin
      data[sector] = mdn_tb_unit_data::from_seed(64'hA000 + sector);
    end
    check(flash.program_page(3, 2, 1, data, 0) == CST_OK, "program ok");
    check(flash.read_page(3, 2, 1, 4'b0110, back, uncorr
          ) == CST_OK && back[0] == null && back[1].is_seed(64'hA001) && back[2].is_seed(64'hA002),
          "read back");
    check(flash.find_seed(64'hA003, where) == 1 && where.die == 3 && where.sector == 3,
          "seed index");
    expected_errors = 1;
    void'(flash.program_page(3, 2, 1, data, 0));
    check(flash.violations == 1 && expected_errors == 0, "second program without erase is flagged");
    check(flash.erase_block(3, 2) == CST_OK && !flash.is_programmed(3, 2, 1) && flash.find_seed(
          64'hA003, where) == 0, "erase clears");
    void'(flash.read_page(3, 2, 1, 4'b1111, back, uncorr));
    check(back[0].is_seed(mdn_tb_unit_data::ErasedSeed), "erased page reads ones");
    flash.program_fail_at[mdn_tb_nand::key(3, 2, 4)] = 1'b1;
    check(flash.program_page(3, 2, 4, data, 0) == CST_PROG_FAIL, "injected program failure");
    check(flash.read_page(3, 2, 4, 4'b1001, back, uncorr) == CST_UNCORR && uncorr == 4'b1001,
          "failed page reads uncorrectable");
    check(flash.program_page(3, 2, 5, data, 0) == CST_OK, "one-shot failure");
    flash.read_uncorr_at[mdn_tb_nand::key(3, 2, 5)] = 4'b0100;
    check(flash.read_page(3, 2, 5, 4'b1111, back, uncorr
          ) == CST_UNCORR && uncorr == 4'b0100 && back[0].is_seed(64'hA000) && back[2] == null,
          "injected read fault");
    flash.die_dead[3] = 1'b1;
    check(flash.program_page(3, 2, 6, data, 0) == CST_PROG_FAIL && flash.erase_block(3, 3
          ) == CST_ERASE_FAIL, "dead die fails");
    flash.die_dead.delete();
  endtask

  // Placement of parity and data in a row
  task automatic test_layout();
    mdn_ref_layout layout;
    $display("models: layout");
    layout = new(8, 4);
    layout.build(8'hFF, 1);
    check(layout.parity_of_group[0] == 1 && layout.parity_of_group[1] == 5, "parity at r");
    check(
        layout.data_dies.size() == 6 && layout.data_dies[0] == 0 && layout.data_dies[1] == 2 &&
          layout.data_dies[3] == 4,
        "data in die order");
    layout.build(8'b1101_1101, 1);
    check(layout.parity_of_group[0] == 2 && layout.parity_of_group[1] == 6,
          "parity moves above a hole");
    layout.build(8'b1000_0110, 3);
    check(
        layout.parity_of_group[0] == 1 && layout.parity_of_group[1] == -1 &&
          layout.data_dies.size() == 1,
        "wrap in the group, lone member skipped");
    layout = new(10, 4);
    layout.build(10'h3FF, 3);
    check(layout.parity_of_group[2] == 8, "short last group wraps");
  endtask

  // Host command semantics of the model
  task automatic test_ref();
    mdn_ref_model model;
    mdn_ref_cmd entry;
    host_cmd_t cmd;
    logic [63:0] seeds[];
    logic [63:0] none[];
    logic [63:0] seed;
    $display("models: reference model");
    model = new(100);
    seeds = new[2];
    seeds[0] = 64'h11;
    seeds[1] = 64'h12;
    cmd = '{op: HOST_WRITE, tag: 1, lba: 10, count: 2, handle: 20'h100};
    entry = model.accept(cmd, seeds, 0);
    check(!entry.rejected, "write accepted");
    cmd   = '{op: HOST_READ, tag: 2, lba: 9, count: 3, handle: 20'h200};
    entry = model.accept(cmd, none, 0);
    check(
        entry.unit_expects[0].kind == mdn_ref_cmd::EXPECT_UNMAPPED &&
          entry.unit_expects[1].seed == 64'h11 && entry.unit_expects[1].write_handle == 20'h100 &&
          entry.unit_expects[2].write_handle == 20'h101,
        "read expectations");
    cmd = '{op: HOST_TRIM, tag: 3, lba: 11, count: 1, handle: 0};
    void'(model.accept(cmd, none, 0));
    check(model.expect_lba(11, seed) == 0 && model.expect_lba(10, seed) == 1, "trim");
    check(entry.unit_expects[2].kind == mdn_ref_cmd::EXPECT_DATA, "earlier read keeps its answer");
    cmd   = '{op: HOST_READ, tag: 2, lba: 0, count: 1, handle: 0};
    entry = model.accept(cmd, none, 0);
    check(entry.rejected && entry.statuses[HST_TAG_BUSY], "tag busy");
    cmd   = '{op: HOST_WRITE, tag: 9, lba: 99, count: 2, handle: 0};
    entry = model.accept(cmd, none, 0);
    check(entry.rejected && entry.statuses == 8'b1 << HST_RANGE, "range");
    cmd   = '{op: HOST_TRIM, tag: 9, lba: 5, count: 0, handle: 0};
    entry = model.accept(cmd, none, 0);
    check(entry.statuses == 8'b1 << HST_ZERO_COUNT, "zero count");
    cmd   = '{op: host_op_e'(3'd6), tag: 9, lba: 5, count: 1, handle: 0};
    entry = model.accept(cmd, none, 0);
    check(entry.statuses == 8'b1 << HST_BAD_OP, "bad op");
    cmd   = '{op: HOST_FLUSH, tag: 9, lba: 500, count: 0, handle: 0};
    entry = model.accept(cmd, none, 0);
    check(!entry.rejected, "flush ignores lba and count");
  endtask

  // AXI slave: random bursts on several IDs, data and same-ID order
  logic [39:0] expected_addr[logic [AxiIdW-1:0]][$];
  int unsigned beats_seen;
  int unsigned bursts_seen;

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      logic [39:0] addr;
      check(expected_addr.exists(rid) && expected_addr[rid].size() != 0, "read data has a request");
      if (expected_addr.exists(rid) && expected_addr[rid].size() != 0) begin
        addr = expected_addr[rid].pop_front();
        check(rresp != AxiRespOkay || rdata == {addr[39:4], 92'h0}, "read data matches");
      end
      beats_seen++;
      if (rlast) begin
        bursts_seen++;
      end
    end
  end

  task automatic test_axi();
    $display("models: AXI slave");
    dram_knobs.random_backpressure(50);
    dram_knobs.latency(1, 30, 1, 20);
    for (int unsigned beat = 0; beat < 512; beat++) begin
      dram.write_beat(40'h1000 + beat * 16, {36'(40'h1000 + beat * 16 >> 4), 92'h0}, '1);
    end
    fork
      begin
        for (int unsigned burst = 0; burst < 60; burst++) begin
          logic [39:0] addr;
          logic [7:0] len;
          logic [AxiIdW-1:0] id;
          id   = $urandom_range(3);
          len  = $urandom_range(7);
          addr = 40'h1000 + $urandom_range(200) * 16;
          for (int unsigned beat = 0; beat <= len; beat++) begin
            expected_addr[id].push_back(addr + beat * 16);
          end
          arvalid = 1'b1;
          arid = id;
          araddr = addr;
          arlen = len;
          do begin
            step();
          end while (!ar_fired);
          arvalid = 1'b0;
        end
      end
      begin
        repeat (3000) begin
          rready = $urandom_range(1);
          step();
        end
        rready = 1'b1;
      end
    join
    repeat (200) step();
    check(bursts_seen == 60, $sformatf("60 read bursts returned (%0d)", bursts_seen));

    // A write takes effect by its response
    awvalid = 1'b1;
    awid = 6'd5;
    awaddr = 40'h8000;
    awlen = 8'd1;
    wvalid = 1'b1;
    wdata = 128'hCAFE;
    wlast = 1'b0;
    bready = 1'b0;
    fork
      begin
        do begin
          step();
        end while (!aw_fired);
        awvalid = 1'b0;
      end
      begin
        do begin
          step();
        end while (!w_fired);
        wdata = 128'hBEEF;
        wlast = 1'b1;
        do begin
          step();
        end while (!w_fired);
        wvalid = 1'b0;
      end
    join
    while (!b_seen) begin
      step();
    end
    check(dram.read_beat(40'h8000) == 128'hCAFE && dram.read_beat(40'h8010
          ) == 128'hBEEF && bresp == AxiRespOkay, "write applied by its response");
    bready = 1'b1;
    step();
  endtask

  // Channel sequencer: one command per way, read data before completion
  task automatic test_sequencer();
    mdn_tb_unit_data data[4];
    mdn_tb_nand_page page;
    int unsigned completions;
    $display("models: channel sequencer");
    chan_knobs.cmd_ready_pct = 60;
    chan_knobs.latency(5, 20, 10, 30);
    buffer.set_seed(40, 64'h4040);
    buffer.set_seed(41, 64'h4141);
    buffer.set_seed(42, 64'h4242);
    buffer.set_seed(43, 64'h4343);
    cpl_ready = 1'b1;
    fork
      begin
        for (int unsigned way = 0; way < WaysPerChannel; way++) begin
          send_cmd('{op: CH_PROGRAM, way: way, block: 1, page: 0, sector_mask: '1,
                   handle: '{20'd43, 20'd42, 20'd41, 20'd40}});
        end
      end
      begin
        while (completions < WaysPerChannel) begin
          step();
          if (cpl_fired) begin
            completions++;
          end
        end
      end
    join
    buffer.set_seed(40, 64'h0);
    check(flash.get_page(1 * NumChannels + 1, 1, 0) != null || WaysPerChannel == 1,
          "program on way 1 of channel 1 stored");
    page = flash.get_page(1, 1, 0);
    check(page.sector[0].is_seed(64'h4040), "data taken at issue");
    send_cmd('{op: CH_READ, way: 0, block: 1, page: 0, sector_mask: 4'b0010,
             handle: '{20'd0, 20'd0, 20'd50, 20'd0}});
    while (!cpl_fired) begin
      step();
    end
    check(buffer.holds_seed(50, 64'h4141), "read data in the buffer at completion");
    step();
    expected_errors = 1;
    chan_knobs.latency(200, 200, 200, 200);
    send_cmd('{op: CH_READ, way: 0, block: 1, page: 0, sector_mask: 4'b0001,
             handle: '{20'd0, 20'd0, 20'd0, 20'd51}});
    send_cmd('{op: CH_READ, way: 0, block: 1, page: 0, sector_mask: 4'b0001,
             handle: '{20'd0, 20'd0, 20'd0, 20'd51}});
    step();
    check(u_seq.violations == 1 && expected_errors == 0, "second command on a busy way is flagged");
  endtask

  task automatic send_cmd(chan_cmd_t command);
    cmd_valid = 1'b1;
    cmd = command;
    do begin
      step();
    end while (!cmd_fired);
    cmd_valid = 1'b0;
  endtask

  initial begin
    create_world();
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    cmd_valid = 1'b0;
    cpl_ready = 1'b0;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    step();
    test_pattern();
    test_buffer();
    test_flash();
    test_layout();
    test_ref();
    test_axi();
    test_sequencer();
    if (failures == 0 && error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("models: %0d failures", failures + error_count);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (50_000) step();
    $error("models: watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
