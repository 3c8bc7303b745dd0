// FIFO unit test

module tb_fifo_harness #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2,
    parameter int unsigned PushPercent = 60,
    parameter int unsigned PopPercent = 60
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned errors_o,
    output int unsigned pops_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [CountW-1:0] count;

  logic [Width-1:0] model[$];
  bit out_of_reset;
  bit push_taken;

  mdn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  initial begin
    errors_o = 0;
    pops_o = 0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    out_of_reset = 1'b0;
    push_taken = 1'b0;
  end

  // Check outputs before the edge, then update the model
  always @(posedge clk_i) begin
    push_taken = 1'b0;
    if (!rst_ni) begin
      if (push_ready || pop_valid) begin
        $error("Depth %0d: handshake open during reset", Depth);
        errors_o++;
      end
      model.delete();
      out_of_reset = 1'b0;
    end else begin
      if (count != CountW'(model.size())) begin
        $error("Depth %0d: count %0d, model holds %0d", Depth, count, model.size());
        errors_o++;
      end
      if (pop_valid != (model.size() != 0)) begin
        $error("Depth %0d: pop_valid %0b with %0d entries", Depth, pop_valid, model.size());
        errors_o++;
      end
      if (push_ready != (out_of_reset && model.size() < Depth)) begin
        $error("Depth %0d: push_ready %0b with %0d entries", Depth, push_ready, model.size());
        errors_o++;
      end
      if (pop_valid && pop_ready) begin
        if (model.size() == 0) begin
          $error("Depth %0d: pop from an empty model", Depth);
          errors_o++;
        end else begin
          if (pop_data !== model[0]) begin
            $error("Depth %0d: popped %h, expected %h", Depth, pop_data, model[0]);
            errors_o++;
          end
          void'(model.pop_front());
          pops_o++;
        end
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        push_taken = 1'b1;
      end
      out_of_reset = 1'b1;
    end
  end

  // Drive new stimulus away from the edge, holding an offered push
  always @(negedge clk_i) begin
    if (!push_valid || push_taken) begin
      push_valid = ($urandom_range(99) < PushPercent);
      push_data  = Width'($urandom);
    end
    pop_ready = ($urandom_range(99) < PopPercent);
  end

endmodule

module tb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned NumHarness = 4;

  logic clk;
  logic rst_n;
  int unsigned errors[NumHarness];
  int unsigned pops[NumHarness];
  int unsigned resets;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_fifo_harness #(
      .Width(8),
      .Depth(2)
  ) u_default (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[0]),
      .pops_o  (pops[0])
  );

  tb_fifo_harness #(
      .Width(1),
      .Depth(1)
  ) u_single (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[1]),
      .pops_o  (pops[1])
  );

  tb_fifo_harness #(
      .Width(13),
      .Depth(3),
      .PushPercent(80),
      .PopPercent(30)
  ) u_odd (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[2]),
      .pops_o  (pops[2])
  );

  tb_fifo_harness #(
      .Width(64),
      .Depth(16),
      .PushPercent(40),
      .PopPercent(70)
  ) u_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[3]),
      .pops_o  (pops[3])
  );

  // Reset at start and a few times in mid-traffic, off the clock edge
  initial begin
    int unsigned total_errors;
    resets = 0;
    // Give the reset a falling edge, so it also acts on a two-state start
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    #22 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle == Cycles / 2 || $urandom_range(2999) == 0) begin
        #2 rst_n = 1'b0;
        resets++;
        $display("reset %0d at cycle %0d", resets, cycle);
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #4 rst_n = 1'b1;
      end
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: pops %0d %0d %0d %0d", cycle, pops[0], pops[1], pops[2], pops[3]);
      end
    end

    total_errors = 0;
    foreach (errors[harness]) begin
      total_errors += errors[harness];
      if (pops[harness] < Cycles / 10) begin
        $error("harness %0d made only %0d pops", harness, pops[harness]);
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
