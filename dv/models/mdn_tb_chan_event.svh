// One command seen on a channel port

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_chan_event;

  typedef enum int {
    KIND_READ,
    KIND_ERASE,
    KIND_DATA,
    KIND_PAD,
    KIND_PARITY,
    KIND_SUMMARY,
    KIND_GC_DATA,
    KIND_OTHER
  } kind_e;

  longint unsigned             serial;
  longint unsigned             issue_cycle;
  longint unsigned             done_cycle;
  bit                          done;
  int unsigned                 channel;
  int unsigned                 way;
  int unsigned                 die;
  mdn_pkg::chan_cmd_t          cmd;
  kind_e                       kind;
  mdn_pkg::chan_status_e       status;
  logic                  [3:0] uncorr_mask;

  function string describe();
    return $sformatf(
        "%s die %0d block %0d page %0d handles %05h %05h %05h %05h at cycle %0d",
        kind.name(),
        die,
        cmd.block,
        cmd.page,
        cmd.handle[0],
        cmd.handle[1],
        cmd.handle[2],
        cmd.handle[3],
        issue_cycle
    );
  endfunction

endclass
