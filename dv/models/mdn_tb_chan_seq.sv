// NAND channel sequencer

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module mdn_tb_chan_seq
  import mdn_pkg::*;
  import mdn_tb_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      cmd_valid_i,
    output logic      cmd_ready_o,
    input  chan_cmd_t cmd_i,

    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    output chan_cpl_t cpl_o
);

  // Outstanding command of each way
  bit               busy      [WaysPerChannel];
  longint unsigned  due       [WaysPerChannel];
  mdn_tb_chan_event pending   [WaysPerChannel];
  mdn_tb_unit_data  captured  [WaysPerChannel] [SectorsPerPage];
  int               presented;

  // Marks a presented completion that has no command behind it
  localparam int SpuriousWay = -2;

  bit               trace;

  initial begin
    trace = $test$plusargs("trace_chan");
  end

  // Statistics
  int unsigned commands;
  int unsigned violations;
  int unsigned max_outstanding;

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned latency(chan_op_e op);
    case (op)
      CH_READ: return $urandom_range(chan_knobs.read_latency_max, chan_knobs.read_latency_min);
      CH_PROGRAM:
      return $urandom_range(chan_knobs.program_latency_max, chan_knobs.program_latency_min);
      default: return $urandom_range(chan_knobs.erase_latency_max, chan_knobs.erase_latency_min);
    endcase
  endfunction

  // Carry out an operation on the dies when its completion is first presented
  function automatic chan_cpl_t perform(int unsigned way);
    mdn_tb_chan_event event_entry;
    chan_cpl_t cpl;
    mdn_tb_unit_data data[SectorsPerPage];
    logic [3:0] uncorr;
    event_entry = pending[way];
    cpl.way = WayW'(way);
    cpl.uncorr_mask = '0;
    case (event_entry.cmd.op)
      CH_READ: begin
        cpl.status = flash.read_page(
            event_entry.die,
            event_entry.cmd.block,
            event_entry.cmd.page,
            event_entry.cmd.sector_mask,
            data,
            uncorr
        );
        cpl.uncorr_mask = uncorr;
        for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
          if (event_entry.cmd.sector_mask[sector]) begin
            check_not_held(event_entry.cmd.handle[sector], "NAND read");
          end
          if (event_entry.cmd.sector_mask[sector] && data[sector] != null) begin
            buffer.set_unit(event_entry.cmd.handle[sector], data[sector]);
          end
        end
      end
      CH_PROGRAM: begin
        for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
          data[sector] = captured[way][sector];
        end
        if (event_entry.kind == mdn_tb_chan_event::KIND_GC_DATA && chan_knobs.gc_program_fails != 0) begin
          chan_knobs.gc_program_fails--;
          flash.program_fail_at[mdn_tb_nand::key(
              event_entry.die, event_entry.cmd.block, event_entry.cmd.page
          )] = 1'b1;
        end
        if (event_entry.kind == mdn_tb_chan_event::KIND_PARITY && chan_knobs.parity_program_fails != 0) begin
          chan_knobs.parity_program_fails--;
          flash.program_fail_at[mdn_tb_nand::key(
              event_entry.die, event_entry.cmd.block, event_entry.cmd.page
          )] = 1'b1;
        end
        cpl.status = flash.program_page(event_entry.die, event_entry.cmd.block,
                                        event_entry.cmd.page, data, cycle);
      end
      default: begin
        cpl.status = flash.erase_block(event_entry.die, event_entry.cmd.block);
      end
    endcase
    event_entry.status = cpl.status;
    event_entry.uncorr_mask = cpl.uncorr_mask;
    return cpl;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned way = 0; way < WaysPerChannel; way++) begin
        busy[way] = 1'b0;
        pending[way] = null;
      end
      presented = -1;
      cmd_ready_o <= 1'b0;
      cpl_valid_o <= 1'b0;
      cpl_o <= '0;
    end else begin
      bit free;
      int ready_ways[$];
      int unsigned outstanding;

      // Accept a command
      if (cmd_valid_i && cmd_ready_o) begin
        mdn_tb_chan_event event_entry;
        commands++;
        event_entry = new();
        event_entry.serial = chan_serial++;
        event_entry.issue_cycle = cycle;
        event_entry.channel = Channel;
        event_entry.way = cmd_i.way;
        event_entry.die = cmd_i.way * NumChannels + Channel;
        event_entry.cmd = cmd_i;
        case (cmd_i.op)
          CH_READ: event_entry.kind = mdn_tb_chan_event::KIND_READ;
          CH_ERASE: event_entry.kind = mdn_tb_chan_event::KIND_ERASE;
          CH_PROGRAM: event_entry.kind = program_kind(cmd_i);
          default: event_entry.kind = mdn_tb_chan_event::KIND_OTHER;
        endcase
        if (cmd_i.way >= WaysPerChannel || cmd_i.block >= NumBlocks ||
            cmd_i.page >= PagesPerBlock || !(cmd_i.op inside {CH_READ, CH_PROGRAM, CH_ERASE})) begin
          violations++;
          report_error(
              $sformatf(
              "channel %0d: command outside the geometry: %s", Channel, event_entry.describe()));
        end else if (busy[cmd_i.way]) begin
          violations++;
          report_error($sformatf(
                       "channel %0d: second command on way %0d while one is outstanding: %s",
                       Channel,
                       cmd_i.way,
                       event_entry.describe()
                       ));
        end else begin
          if (cmd_i.op == CH_READ && cmd_i.sector_mask == '0) begin
            violations++;
            report_error(
                $sformatf(
                "channel %0d: read with an empty sector mask: %s", Channel, event_entry.describe()
                ));
          end
          if (cmd_i.op == CH_PROGRAM && cmd_i.sector_mask != '1) begin
            violations++;
            report_error($sformatf(
                         "channel %0d: program without a full sector mask: %s",
                         Channel,
                         event_entry.describe()
                         ));
          end

          // Take program data from the buffer now
          if (cmd_i.op == CH_PROGRAM) begin
            for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
              captured[cmd_i.way][sector] = buffer.get_unit(cmd_i.handle[sector]);
            end
          end
          busy[cmd_i.way] = 1'b1;
          due[cmd_i.way]  = cycle + latency(cmd_i.op);
          if (event_entry.kind == mdn_tb_chan_event::KIND_PARITY &&
              chan_knobs.parity_program_latency != 0) begin
            due[cmd_i.way] = cycle + chan_knobs.parity_program_latency;
          end
          if (cmd_i.op == CH_READ && chan_knobs.die_read_latency.exists(event_entry.die)) begin
            due[cmd_i.way] = cycle + chan_knobs.die_read_latency[event_entry.die];
          end
          if (cmd_i.op == CH_ERASE && chan_knobs.die_erase_latency.exists(event_entry.die)) begin
            due[cmd_i.way] = cycle + chan_knobs.die_erase_latency[event_entry.die];
          end
          pending[cmd_i.way] = event_entry;
          chan_events.push_back(event_entry);
          if (trace) begin
            $display("chan: %s", event_entry.describe());
          end
        end
      end
      // Take no command while a completion with no command behind it waits
      cmd_ready_o <= chance(chan_knobs.cmd_ready_pct) && (chan_knobs.spurious_channel != Channel);

      outstanding = 0;
      for (int unsigned way = 0; way < WaysPerChannel; way++) begin
        if (busy[way]) begin
          outstanding++;
        end
      end
      if (outstanding > max_outstanding) begin
        max_outstanding = outstanding;
      end

      // Present completions in any order across ways
      free = !cpl_valid_o;
      if (cpl_valid_o && cpl_ready_i && presented == SpuriousWay) begin
        chan_knobs.spurious_channel = -1;
        chan_knobs.spurious_sent++;
        presented = -1;
        free = 1'b1;
      end else if (cpl_valid_o && cpl_ready_i) begin
        pending[presented].done = 1'b1;
        pending[presented].done_cycle = cycle;
        busy[presented] = 1'b0;
        pending[presented] = null;
        presented = -1;
        free = 1'b1;
      end

      // Present the completion with no command once the whole channel is idle
      if (free && chan_knobs.spurious_channel == Channel && outstanding == 0 &&
          !(cmd_valid_i && cmd_ready_o)) begin
        presented = SpuriousWay;
        cpl_o <= '{way: WayW'(chan_knobs.spurious_way), status: CST_OK, uncorr_mask: '0};
        cpl_valid_o <= 1'b1;
        free = 1'b0;
        $display("chan: cycle %0d, channel %0d presents a completion on idle way %0d", cycle,
                 Channel, chan_knobs.spurious_way);
      end
      if (free) begin
        ready_ways.delete();
        for (int unsigned way = 0; way < WaysPerChannel; way++) begin
          if (busy[way] && due[way] <= cycle) begin
            ready_ways.push_back(way);
          end
        end
        if (ready_ways.size() != 0 && chance(100 / (chan_knobs.cpl_delay_max + 1))) begin
          presented = ready_ways[$urandom_range(ready_ways.size()-1)];
          cpl_o <= perform(presented);
          cpl_valid_o <= 1'b1;
        end else begin
          cpl_valid_o <= 1'b0;
        end
      end
    end
  end

endmodule
