// Timing settings of the channel sequencers

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_chan_knobs;

  int unsigned cmd_ready_pct = 100;

  int unsigned read_latency_min = 20;
  int unsigned read_latency_max = 60;
  int unsigned program_latency_min = 60;
  int unsigned program_latency_max = 200;
  int unsigned erase_latency_min = 100;
  int unsigned erase_latency_max = 300;

  // Parity programs may take their own time, to hold data programs in the
  // pool without holding the parity slots
  int unsigned parity_program_latency;

  // Programs of GC data pages still to fail
  int unsigned gc_program_fails;

  // Parity programs still to fail, the next ones issued
  int unsigned parity_program_fails;

  // Slower reads on chosen dies
  int unsigned die_read_latency[int unsigned];

  // Erase times of chosen dies
  int unsigned die_erase_latency[int unsigned];

  // Cycles a ready completion may wait before it is presented
  int unsigned cpl_delay_max = 3;

  // One completion to present on an idle way of this channel, with no command behind it
  int          spurious_channel = -1;
  int unsigned spurious_way;
  int unsigned spurious_sent;

  function void latency(int unsigned read_min, int unsigned read_max, int unsigned program_min,
                        int unsigned program_max);
    read_latency_min = read_min;
    read_latency_max = read_max;
    program_latency_min = program_min;
    program_latency_max = program_max;
  endfunction

endclass
