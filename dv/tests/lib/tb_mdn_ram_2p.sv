// Two-port RAM wrapper unit test

module tb_ram_2p_harness #(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned WritePercent = 50,
    parameter int unsigned ReadPercent = 50
) (
    input  logic        clk_i,
    output int unsigned errors_o,
    output int unsigned checks_o,
    output int unsigned collisions_o
);

  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned Chunks = (Width + 31) / 32;

  logic wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic [Width-1:0] wr_mask;
  logic rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;

  logic [Width-1:0] model[logic [AddrW-1:0]];
  logic [Width-1:0] model_known[logic [AddrW-1:0]];
  bit expect_known;
  logic [Width-1:0] expect_data;
  logic [Width-1:0] expect_mask;

  mdn_ram_2p #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Chunks*32-1:0] value;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[Width-1:0];
  endfunction

  initial begin
    errors_o = 0;
    checks_o = 0;
    collisions_o = 0;
    expect_known = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wr_mask = '0;
  end

  // Check the held read data, then read the old word and write the new one
  always @(posedge clk_i) begin
    if (expect_known) begin
      checks_o++;
      if ((rd_data & expect_mask) !== (expect_data & expect_mask)) begin
        $error("%0dx%0d: read %h, expected %h under %h", Words, Width, rd_data, expect_data,
               expect_mask);
        errors_o++;
      end
    end
    if (rd_en) begin
      expect_known = model.exists(rd_addr);
      if (expect_known) begin
        expect_data = model[rd_addr];
        expect_mask = model_known[rd_addr];
      end
      if (wr_en && wr_addr == rd_addr && expect_known) begin
        collisions_o++;
      end
    end
    if (wr_en) begin
      if (!model.exists(wr_addr)) begin
        model[wr_addr] = '0;
        model_known[wr_addr] = '0;
      end
      model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      model_known[wr_addr] |= wr_mask;
    end
  end

  // Drive random ports, a quarter of the reads aimed at the word being written and
  // a quarter of the writes under a random mask
  always @(negedge clk_i) begin
    wr_en   = ($urandom_range(99) < WritePercent);
    wr_addr = AddrW'($urandom_range(Words - 1));
    wr_data = random_word();
    wr_mask = ($urandom_range(3) == 0) ? random_word() : '1;
    rd_en   = ($urandom_range(99) < ReadPercent);
    rd_addr = ($urandom_range(3) == 0) ? wr_addr : AddrW'($urandom_range(Words - 1));
  end

endmodule

module tb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumHarness = 4;

  logic clk;
  int unsigned errors[NumHarness];
  int unsigned checks[NumHarness];
  int unsigned collisions[NumHarness];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_ram_2p_harness #(
      .Words(128),
      .Width(64)
  ) u_default (
      .clk_i       (clk),
      .errors_o    (errors[0]),
      .checks_o    (checks[0]),
      .collisions_o(collisions[0])
  );

  tb_ram_2p_harness #(
      .Words(16),
      .Width(8)
  ) u_flops (
      .clk_i       (clk),
      .errors_o    (errors[1]),
      .checks_o    (checks[1]),
      .collisions_o(collisions[1])
  );

  tb_ram_2p_harness #(
      .Words(32),
      .Width(92),
      .WritePercent(70)
  ) u_columns (
      .clk_i       (clk),
      .errors_o    (errors[2]),
      .checks_o    (checks[2]),
      .collisions_o(collisions[2])
  );

  tb_ram_2p_harness #(
      .Words(200),
      .Width(50),
      .ReadPercent(80)
  ) u_rows (
      .clk_i       (clk),
      .errors_o    (errors[3]),
      .checks_o    (checks[3]),
      .collisions_o(collisions[3])
  );

  initial begin
    int unsigned total_errors;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: checks %0d %0d %0d %0d", cycle, checks[0], checks[1], checks[2],
                 checks[3]);
      end
    end

    total_errors = 0;
    foreach (errors[harness]) begin
      total_errors += errors[harness];
      if (checks[harness] < Cycles / 4 || collisions[harness] < Cycles / 50) begin
        $error("harness %0d made only %0d checks and %0d collisions", harness, checks[harness],
               collisions[harness]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
