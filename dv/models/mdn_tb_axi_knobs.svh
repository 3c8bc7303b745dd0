// Timing and fault settings of one AXI slave

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_axi_knobs;

  // Ready and valid rates, in percent of cycles
  int unsigned ar_ready_pct                  = 100;
  int unsigned aw_ready_pct                  = 100;
  int unsigned w_ready_pct                   = 100;
  int unsigned r_valid_pct                   = 100;
  int unsigned b_valid_pct                   = 100;

  // Cycles from the address handshake to the first read beat, and from the
  // last write beat to the write response
  int unsigned read_latency_min              = 4;
  int unsigned read_latency_max              = 16;
  int unsigned write_latency_min             = 2;
  int unsigned write_latency_max             = 12;

  int unsigned max_reads                     = 64;
  int unsigned max_writes                    = 64;

  // Read data of different IDs may interleave beat by beat
  bit          interleave                    = 1'b0;

  // Error responses, in parts per million of bursts, or at one address
  int unsigned read_error_ppm;
  int unsigned write_error_ppm;
  bit          read_error_at[logic  [39:0]];
  bit          write_error_at[logic [39:0]];

  // Bursts that the rates above can hit: those that start in [lo, hi), or
  // every burst while hi is zero
  logic [39:0] error_window_lo = '0;
  logic [39:0] error_window_hi = '0;

  // Response of a failed burst, or SLVERR and DECERR at random while OKAY
  logic [1:0]  error_resp = 2'b00;

  // Read bursts that touch the address fail this many more times
  int unsigned read_error_count_at[logic [39:0]];

  // One beat of a read burst answered with the given response while the
  // other beats of its burst are OKAY. Only bursts whose ID carries the port
  // in bits [5:4] are hit, or every burst when the port is -1.
  logic [1:0]  read_beat_error_at[logic [39:0]];
  int          read_beat_error_port = -1;

  // Beats answered with an error by the table above, in the order taken
  typedef struct {
    longint unsigned cycle;
    logic [5:0]      id;
    logic [39:0]     burst_addr;
    int unsigned     beat;
    logic [1:0]      resp;
  } beat_error_t;

  beat_error_t beat_errors[$];

  function void no_backpressure();
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    r_valid_pct  = 100;
    b_valid_pct  = 100;
  endfunction

  function void random_backpressure(int unsigned percent);
    ar_ready_pct = percent;
    aw_ready_pct = percent;
    w_ready_pct  = percent;
    r_valid_pct  = percent;
    b_valid_pct  = percent;
  endfunction

  function void latency(int unsigned read_min, int unsigned read_max, int unsigned write_min,
                        int unsigned write_max);
    read_latency_min  = read_min;
    read_latency_max  = read_max;
    write_latency_min = write_min;
    write_latency_max = write_max;
  endfunction

endclass
