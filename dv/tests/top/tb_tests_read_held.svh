// Host reads of a line held for a program report, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Reads of unmapped LBAs need one map-cache miss and no NAND read, so each completes within a
// few DRAM line reads
localparam int unsigned HeldReadBound = 2_000;
localparam int unsigned HeldLineReads = 20;
localparam int unsigned HeldOtherReads = 15;

// Tell whether a map-cache write-back entry waits for a report. The netlist of the gate-level
// runs has no such name, and those runs do not run this test.
function automatic bit read_held_waits();
`ifndef MDN_GATES
  return u_dut.u_mapc.wb_waits != '0;
`else
  return 1'b0;
`endif
endfunction

// Line 0 is overwritten with a long program and then evicted, so its write-back entry waits
// for the report. Reads of the line's older entries and of unmapped LBAs in other lines must
// still complete at the rate of a miss, long before the program reports.
task automatic test_read_after_write_held();
  longint unsigned start;
  longint unsigned worst;
  mdn_ref_cmd others[$];
  bit held_seen;
  new_world(OrderSetStride * OrderSetLines);
  chan_knobs.latency(40, 200, 400, 1000);
  bring_up();
  u_host.quiet = 1'b1;

  // Write line 0 whole and one page in each other line of set 0
  u_host.write(0, 2 * SectorsPerPage);
  for (int unsigned line = 1; line < OrderSetLines; line++) begin
    u_host.write(line * OrderSetStride, SectorsPerPage);
  end
  u_host.flush();
  drain(400_000);

  // Overwrite lbas 0 to 3 with a program that outlasts the reads
  chan_knobs.latency(40, 200, OrderLongProgram, OrderLongProgram);
  u_host.write(0, SectorsPerPage);
  start = mdn_tb_pkg::cycle;
  while (count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1) == 0 &&
         mdn_tb_pkg::cycle - start < 20_000) begin
    step();
  end
  if (count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1) == 0) begin
    pair_not_reached("the overwrite never reached NAND");
  end
  repeat (200) step();
  $display("tb: cycle %0d, overwrite of lbas 0 to %0d on NAND", mdn_tb_pkg::cycle,
           SectorsPerPage - 1);

  // Miss into set 0 until line 0 waits in a write-back entry
  held_seen = 1'b0;
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned line = 1; line < OrderSetLines; line++) begin
      u_host.read(line * OrderSetStride, 1);
      for (int unsigned wait_cycle = 0; wait_cycle < 300; wait_cycle++) begin
        step();
        held_seen |= read_held_waits();
      end
    end
  end
  if (!held_seen || !read_held_waits()) begin
    pair_not_reached("no write-back entry waits for the overwrite's report");
  end

  // Reads of the line's older entries, then of unmapped LBAs in other lines
  $display("tb: cycle %0d, %0d reads of lbas %0d to %0d", mdn_tb_pkg::cycle, HeldLineReads,
           SectorsPerPage, 2 * SectorsPerPage - 1);
  for (int unsigned read_idx = 0; read_idx < HeldLineReads; read_idx++) begin
    u_host.read(SectorsPerPage + read_idx % SectorsPerPage, 1);
  end
  start = mdn_tb_pkg::cycle;
  for (int unsigned read_idx = 0; read_idx < HeldOtherReads; read_idx++) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_READ, (read_idx + 1) * 8, 1, entry);
    others.push_back(entry);
  end
  $display("tb: cycle %0d, %0d reads of unmapped lbas sent", mdn_tb_pkg::cycle, HeldOtherReads);

  // Wait for the unmapped reads, with the program still running
  while (mdn_tb_pkg::cycle - start < 4 * HeldReadBound) begin
    bit all_done;
    all_done = 1'b1;
    foreach (others[index]) begin
      all_done &= others[index].completed;
    end
    if (all_done) break;
    step();
  end
  worst = 0;
  foreach (others[index]) begin
    if (!others[index].completed) begin
      worst = mdn_tb_pkg::cycle - start;
      report_error($sformatf("tb: %s has not completed %0d cycles after the reads began",
                             others[index].describe(), worst));
    end else if (others[index].complete_cycle - start > worst) begin
      worst = others[index].complete_cycle - start;
    end
  end
  $display("tb: cycle %0d, unmapped reads done within %0d cycles, bound %0d", mdn_tb_pkg::cycle,
           worst, HeldReadBound);
  if (worst > HeldReadBound) begin
    report_error($sformatf("tb: unmapped reads took %0d cycles, bound %0d", worst,
                           HeldReadBound));
  end
  if (count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1) == 0) begin
    pair_not_reached("the overwrite reported before the reads were measured");
  end

  // Let the program report, then check every LBA against the model
  drain(400_000);
  chan_knobs.latency(40, 200, 400, 1000);
  checkpoint(OrderSetStride * OrderSetLines);
endtask
