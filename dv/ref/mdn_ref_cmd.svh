// One host command and what the model expects of it

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_ref_cmd;

  typedef enum int {
    EXPECT_DATA,
    EXPECT_UNMAPPED,
    EXPECT_UNCORR
  } unit_kind_e;

  typedef struct {
    unit_kind_e      kind;
    logic [63:0]     seed;
    int unsigned     write_handle;
    longint unsigned write_serial;
    bit              uncorr_allowed;
  } unit_expect_t;

  mdn_pkg::host_cmd_t        cmd;
  longint unsigned           serial;
  longint unsigned           accept_cycle;
  logic               [63:0] seeds          [];

  // Allowed command statuses, one bit per status code
  logic               [ 7:0] statuses;
  bit                        rejected;
  unit_expect_t              unit_expects   [];

  // Progress seen at the completion port
  bit                        unit_done      [];
  int unsigned               units_done;
  bit                        any_uncorr;
  int unsigned               unit_loc       [int unsigned];
  bit                        completed;
  longint unsigned           complete_cycle;

  // Writes whose handles a unit of this read was forwarded to
  longint unsigned           forwarded_to   [$ ];

  // Units whose LBA has several allowed values after a reset: the seeds, and
  // whether unmapped is one of them
  logic               [63:0] choice_seeds   [int unsigned][$];
  bit                        choice_unmapped[int unsigned];

  function bit is_op(mdn_pkg::host_op_e op);
    return cmd.op == op;
  endfunction

  function int unsigned count();
    return cmd.count;
  endfunction

  function string describe();
    return $sformatf(
        "%s tag %0d lba %0d count %0d handle %05h (serial %0d)",
        cmd.op inside {mdn_pkg::HOST_READ, mdn_pkg::HOST_WRITE, mdn_pkg::HOST_TRIM,
                                    mdn_pkg::HOST_FLUSH} ? cmd.op.name() :
                                    $sformatf(
            "op %0d", cmd.op
        ),
        cmd.tag,
        cmd.lba,
        cmd.count,
        cmd.handle,
        serial
    );
  endfunction

endclass
