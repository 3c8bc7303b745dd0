// Single-port RAM wrapper unit test

module tb_ram_sp_harness #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256,
    parameter int unsigned ReqPercent = 70,
    parameter int unsigned WritePercent = 50
) (
    input  logic        clk_i,
    output int unsigned errors_o,
    output int unsigned checks_o
);

  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned Chunks = (Width + 31) / 32;

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model[logic [AddrW-1:0]];
  bit expect_known;
  logic [Width-1:0] expect_data;

  mdn_ram_sp #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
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
    expect_known = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  // Check the held read data, then apply this edge's request to the model
  always @(posedge clk_i) begin
    if (expect_known) begin
      checks_o++;
      if (rdata !== expect_data) begin
        $error("%0dx%0d: read %h, expected %h", Words, Width, rdata, expect_data);
        errors_o++;
      end
    end
    if (req && !we) begin
      expect_known = model.exists(addr);
      if (expect_known) begin
        expect_data = model[addr];
      end
    end
    if (req && we) begin
      model[addr] = wdata;
    end
  end

  // Drive a random request away from the edge
  always @(negedge clk_i) begin
    req   = ($urandom_range(99) < ReqPercent);
    we    = ($urandom_range(99) < WritePercent);
    addr  = AddrW'($urandom_range(Words - 1));
    wdata = random_word();
  end

endmodule

module tb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumHarness = 7;

  logic clk;
  int unsigned errors[NumHarness];
  int unsigned checks[NumHarness];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_ram_sp_harness #(
      .Words(256),
      .Width(256)
  ) u_default (
      .clk_i   (clk),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_ram_sp_harness #(
      .Words(32),
      .Width(8)
  ) u_flops (
      .clk_i   (clk),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  tb_ram_sp_harness #(
      .Words(128),
      .Width(128)
  ) u_columns (
      .clk_i   (clk),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_ram_sp_harness #(
      .Words(683),
      .Width(40),
      .ReqPercent(90),
      .WritePercent(60)
  ) u_rows (
      .clk_i   (clk),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  tb_ram_sp_harness #(
      .Words(64),
      .Width(256),
      .ReqPercent(40)
  ) u_descriptors (
      .clk_i   (clk),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  tb_ram_sp_harness #(
      .Words(128),
      .Width(96)
  ) u_padded (
      .clk_i   (clk),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  tb_ram_sp_harness #(
      .Words(256),
      .Width(68)
  ) u_split (
      .clk_i   (clk),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  initial begin
    int unsigned total_errors;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: checks %0d %0d %0d %0d %0d %0d %0d", cycle, checks[0], checks[1],
                 checks[2], checks[3], checks[4], checks[5], checks[6]);
      end
    end

    total_errors = 0;
    foreach (errors[harness]) begin
      total_errors += errors[harness];
      if (checks[harness] < Cycles / 4) begin
        $error("harness %0d made only %0d checks", harness, checks[harness]);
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
