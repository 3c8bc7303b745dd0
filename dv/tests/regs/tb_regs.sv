// Register block testbench

module tb;
  import mdn_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map as the test sees it
  // ---------------------------------------------------------------------------

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C
  } access_e;

  typedef struct {
    string name;
    int unsigned offset;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
    bit locked;
  } reg_desc_t;

  reg_desc_t regs[$];

  function automatic void add(string name, int unsigned offset, access_e access, logic [31:0] reset,
                              logic [31:0] mask, bit locked);
    reg_desc_t item;
    item.name   = name;
    item.offset = offset;
    item.access = access;
    item.reset  = reset;
    item.mask   = mask;
    item.locked = locked;
    regs.push_back(item);
  endfunction

  function automatic void build_map();
    logic [31:0] geometry;
    geometry = {8'($clog2(CacheLines)), 8'(GroupWidth), 8'(WaysPerChannel), 8'(NumChannels)};
    add("ID", 'h000, ACC_RO, 32'h4D44_4E46, '0, 0);
    add("GEOMETRY", 'h004, ACC_RO, geometry, '0, 0);
    add("GEOMETRY2", 'h008, ACC_RO, {16'(PagesPerBlock), 16'(NumBlocks)}, '0, 0);
    add("CTRL", 'h010, ACC_RW, 0, 32'h3, 0);
    add("STATUS", 'h014, ACC_RO, 0, '0, 0);
    add("COMMAND", 'h018, ACC_WO, 0, '0, 0);
    add("CAPACITY", 'h020, ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add("L2P_BASE_LO", 'h028, ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add("L2P_BASE_HI", 'h02C, ACC_RW, 0, 32'hFF, 1);
    add("RECORD_BASE_LO", 'h030, ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add("RECORD_BASE_HI", 'h034, ACC_RW, 0, 32'hFF, 1);
    add("STAGING_BASE_LO", 'h038, ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add("STAGING_BASE_HI", 'h03C, ACC_RW, 0, 32'hFF, 1);
    add("TABLE_BASE_LO", 'h040, ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add("TABLE_BASE_HI", 'h044, ACC_RW, 0, 32'hFF, 1);
    add("BUFFER_BASE_LO", 'h048, ACC_RW, 0, 32'hFFFF_FFFF, 1);
    add("BUFFER_BASE_HI", 'h04C, ACC_RW, 0, 32'hFF, 1);
    add("PARITY_HANDLE", 'h050, ACC_RW, 0, 32'hF_FFFF, 1);
    add("PAD_HANDLE", 'h054, ACC_RW, 0, 32'hF_FFFF, 1);
    add("SUMMARY_HANDLE", 'h058, ACC_RW, 0, 32'hF_FFFF, 1);
    add("GC_HANDLE", 'h05C, ACC_RW, 0, 32'hF_FFFF, 1);
    add("GC_HANDLE_COUNT", 'h060, ACC_RW, 0, 32'hF_FFFF, 1);
    add("RECON_HANDLE", 'h064, ACC_RW, 0, 32'hF_FFFF, 1);
    add("PAD_IDLE", 'h068, ACC_RW, 1024, 32'hFFFF, 1);
    add("READ_BURST", 'h06C, ACC_RW, 8, 32'hFF, 1);
    add("FAIL_THRESHOLD", 'h070, ACC_RW, 4, 32'hFF, 1);
    add("GC_THRESHOLD", 'h074, ACC_RW, 4, 32'h1FFF, 1);
    add("WL_THRESHOLD", 'h078, ACC_RW, 1000, 32'h3FFF, 1);
    add("GC_START", 'h07C, ACC_RW, 8, 32'h1FFF, 1);
    add("FREE_COUNT", 'h080, ACC_RO, 0, '0, 0);
    add("INT_STATUS", 'h084, ACC_W1C, 0, 32'hFF, 0);
    add("INT_ENABLE", 'h088, ACC_RW, 0, 32'hFF, 0);
    add("WL_RATIO", 'h08C, ACC_RW, 4, 32'hFF, 1);
    add("ERR_LOG_HEAD", 'h090, ACC_RO, 0, '0, 0);
    add("ERR_LOG_INFO", 'h094, ACC_RO, 0, '0, 0);
    add("ERR_LOG_POP", 'h098, ACC_WO, 0, '0, 0);
    add("ERR_LOG_COUNT", 'h09C, ACC_RO, 0, '0, 0);
    add("DIE_SELECT", 'h0A0, ACC_RW, 0, 32'hFF, 0);
    add("DIE_STATUS", 'h0A4, ACC_RO, 0, '0, 0);
    add("DIE_COMMAND", 'h0A8, ACC_WO, 0, '0, 0);
    add("REBUILD_STATUS", 'h0B0, ACC_RO, 0, '0, 0);
    add("REBUILD_CHECKPOINT", 'h0B4, ACC_RW, 0, 32'h1FFF, 0);
    add("REBUILD_PROGRESS", 'h0B8, ACC_RO, 0, '0, 0);
    add("HOST_COMMANDS", 'h0C0, ACC_RO, 0, '0, 0);
    add("MAP_LOOKUPS", 'h0C4, ACC_RO, 0, '0, 0);
    add("MAP_MISSES", 'h0C8, ACC_RO, 0, '0, 0);
    add("NAND_READS", 'h0CC, ACC_RO, 0, '0, 0);
    add("NAND_PROGRAMS", 'h0D0, ACC_RO, 0, '0, 0);
    add("NAND_ERASES", 'h0D4, ACC_RO, 0, '0, 0);
    add("STRIPES_CLOSED", 'h0D8, ACC_RO, 0, '0, 0);
    add("PAD_PAGES", 'h0DC, ACC_RO, 0, '0, 0);
  endfunction

  function automatic int find_reg(int unsigned offset);
    foreach (regs[index]) begin
      if (regs[index].offset == offset) return index;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;
  bit test_done;

  // Reset falls before the first clock edge, so it acts from any start state
  initial begin
    rst_n = 1'b1;
    clk   = 1'b0;
    #1 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic            [ApbAddrW-1:0] paddr;
  logic            [ApbDataW-1:0] pwdata;
  logic            [ApbDataW-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  cfg_t                           cfg;
  logic                           table_cmd_valid;
  table_cmd_e                     table_cmd;
  logic                           table_busy;
  logic                           table_ready;
  logic                           table_done;
  logic                           clean;
  logic                           clean_busy;
  logic                           die_declare_valid;
  logic            [    DieW-1:0] die_declare;
  logic                           die_clear_valid;
  logic            [    DieW-1:0] die_clear;
  logic            [    DieW-1:0] die_sel;
  logic            [ NumDies-1:0] die_failed_mask;
  logic            [ NumDies-1:0] die_excl_mask;
  logic            [         7:0] die_fail_count;
  logic                           die_fail_evt;
  logic            [    BlockW:0] free_count;
  logic                           pad_ready;
  logic                           idle;
  logic                           credit_wait;
  logic                           sb_wait;
  logic                           gc_no_space;
  logic            [         7:0] evt;
  rebuild_status_t                rebuild_status;
  logic            [    BlockW:0] rebuild_ckpt;
  logic            [    BlockW:0] rebuild_progress;
  logic                           rebuild_ckpt_wr_valid;
  logic            [    BlockW:0] rebuild_ckpt_wr;
  logic                           rebuild_done_evt;
  logic                           rebuild_second_evt;
  logic                           err_valid             [NumErrSrcs];
  logic                           err_ready             [NumErrSrcs];
  err_entry_t                     err                   [NumErrSrcs];
  logic                           irq;

  mdn_regs dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .psel_i                 (psel),
      .penable_i              (penable),
      .pwrite_i               (pwrite),
      .paddr_i                (paddr),
      .pwdata_i               (pwdata),
      .prdata_o               (prdata),
      .pready_o               (pready),
      .pslverr_o              (pslverr),
      .cfg_o                  (cfg),
      .table_cmd_valid_o      (table_cmd_valid),
      .table_cmd_o            (table_cmd),
      .table_busy_i           (table_busy),
      .table_ready_i          (table_ready),
      .table_done_i           (table_done),
      .clean_o                (clean),
      .clean_busy_i           (clean_busy),
      .die_declare_valid_o    (die_declare_valid),
      .die_declare_o          (die_declare),
      .die_clear_valid_o      (die_clear_valid),
      .die_clear_o            (die_clear),
      .die_sel_o              (die_sel),
      .die_failed_mask_i      (die_failed_mask),
      .die_excl_mask_i        (die_excl_mask),
      .die_fail_count_i       (die_fail_count),
      .die_fail_evt_i         (die_fail_evt),
      .free_count_i           (free_count),
      .pad_ready_i            (pad_ready),
      .idle_i                 (idle),
      .credit_wait_i          (credit_wait),
      .sb_wait_i              (sb_wait),
      .gc_no_space_i          (gc_no_space),
      .rebuild_status_i       (rebuild_status),
      .rebuild_ckpt_i         (rebuild_ckpt),
      .rebuild_progress_i     (rebuild_progress),
      .rebuild_ckpt_wr_valid_o(rebuild_ckpt_wr_valid),
      .rebuild_ckpt_wr_o      (rebuild_ckpt_wr),
      .rebuild_done_evt_i     (rebuild_done_evt),
      .rebuild_second_evt_i   (rebuild_second_evt),
      .evt_host_cmd_i         (evt[0]),
      .evt_map_lookup_i       (evt[1]),
      .evt_map_miss_i         (evt[2]),
      .evt_nand_read_i        (evt[3]),
      .evt_nand_program_i     (evt[4]),
      .evt_nand_erase_i       (evt[5]),
      .evt_stripe_close_i     (evt[6]),
      .evt_pad_page_i         (evt[7]),
      .err_valid_i            (err_valid),
      .err_ready_o            (err_ready),
      .err_i                  (err),
      .irq_o                  (irq)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  logic [31:0] model_value[int];
  logic [7:0] model_int_status;
  logic [31:0] model_counter[8];
  err_entry_t model_log[$];
  int model_overflow;
  int rr_next;
  int cmd_seen;
  int clean_seen;
  int declare_seen;
  int clear_seen;
  int ckpt_seen;
  logic [BlockW:0] last_ckpt;
  table_cmd_e last_cmd;
  logic [DieW-1:0] last_declare;
  logic [DieW-1:0] last_clear;
  bit events_on;
  bit hold_die_evt;
  bit model_check_grant;

  function automatic void model_reset();
    model_value.delete();
    foreach (regs[index]) begin
      model_value[regs[index].offset] = regs[index].reset;
    end
    model_int_status = '0;
    for (int index = 0; index < 8; index++) model_counter[index] = '0;
    model_log.delete();
    model_overflow = 0;
    rr_next = 0;
  endfunction

  // Values of the read-only registers that follow the inputs
  function automatic logic [31:0] expected_read(int unsigned offset);
    logic [31:0] value;
    int die;
    value = model_value.exists(offset) ? model_value[offset] : '0;
    die   = int'(model_value['h0A0]);
    unique case (offset)
      'h014:
      value = {
        21'd0,
        model_no_space_now,
        model_sb_held && model_sb_now,
        model_credit_held && model_credit_now,
        model_sb_now,
        model_credit_now,
        pad_ready,
        idle,
        clean_busy,
        table_busy,
        table_ready,
        model_value['h010][0] && table_ready
      };
      'h018, 'h098, 'h0A8: value = '0;
      'h080: value = 32'(free_count);
      'h0B0: begin
        value = '0;
        value[0] = rebuild_status.busy;
        value[15:8] = rebuild_status.die;
        value[18:16] = rebuild_status.queued;
        value[31:24] = rebuild_status.done_count;
      end
      'h0B4: value = 32'(rebuild_ckpt);
      'h0B8: value = 32'(rebuild_progress);
      'h084: value = 32'(model_int_status);
      'h090:
      value = (model_log.size() > 0) ?
          {1'b1, 19'd0, model_log[0].src, 3'd0, model_log[0].code} : '0;
      'h094: value = (model_log.size() > 0) ? model_log[0].info : '0;
      'h09C: value = {16'(model_overflow), 8'd0, 8'(model_log.size())};
      'h0A4: begin
        value = '0;
        if (die < NumDies) begin
          value = {16'd0, die_fail_count, 6'd0, die_excl_mask[die], die_failed_mask[die]};
        end
      end
      default: begin
        if ((offset >= 'h0C0) && (offset <= 'h0DC)) value = model_counter[(offset-'h0C0)/4];
      end
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  // Drive on falling edges with blocking assignments, sample on the access edge
  task automatic apb(input bit write, input int unsigned offset, input logic [31:0] data,
                     output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = ApbAddrW'(offset);
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Apply a write to the model as the register map defines it
  function automatic void model_write(int unsigned offset, logic [31:0] data, output bit slverr);
    int index;
    index  = find_reg(offset);
    slverr = 1'b0;
    if (index < 0) begin
      slverr = 1'b1;
      return;
    end
    if (regs[index].locked && model_value['h010][0]) begin
      slverr = 1'b1;
      return;
    end
    if ((offset == 'h018) && (data[1:0] != '0) && model_value['h010][0] && table_ready) begin
      slverr = 1'b1;
      return;
    end
    unique case (regs[index].access)
      ACC_RW:  model_value[offset] = data & regs[index].mask;
      ACC_W1C: ;
      default: ;
    endcase
  endfunction

  task automatic write_check(input int unsigned offset, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    bit expect_err;
    model_write(offset, data, expect_err);
    apb(1'b1, offset, data, rdata, slverr);
    if (slverr !== expect_err) begin
      fail($sformatf("write %03h: pslverr %0d, expected %0d", offset, slverr, expect_err));
    end
  endtask

  // The expected value is taken at the falling edge before the access edge, when model and
  // registers have settled for that cycle
  task automatic read_check(input int unsigned offset);
    logic [31:0] rdata;
    logic slverr;
    logic [31:0] expect_value;
    bit expect_err;
    expect_err = (find_reg(offset) < 0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ApbAddrW'(offset);
    @(negedge clk);
    penable = 1'b1;
    expect_value = expected_read(offset);
    @(posedge clk);
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (slverr !== expect_err) begin
      fail($sformatf("read %03h: pslverr %0d, expected %0d", offset, slverr, expect_err));
    end
    if (!expect_err && (rdata !== expect_value)) begin
      fail($sformatf("read %03h: %08h, expected %08h", offset, rdata, expect_value));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event and error sources
  // ---------------------------------------------------------------------------

  err_entry_t  err_jobs [NumErrSrcs][$];
  int unsigned err_rate;

  // Grant round-robin as the specification states, from the source after the last grant
  function automatic int expected_grant();
    for (int step = 0; step < NumErrSrcs; step++) begin
      int src;
      src = (rr_next + step) % NumErrSrcs;
      if (err_valid[src]) return src;
    end
    return -1;
  endfunction

  // Host stream waits as STATUS shows them: each wait as it was in the cycle before, and
  // whether it was seen in every cycle since the last read of STATUS
  bit model_credit_now;
  bit model_sb_now;
  bit model_no_space_now;
  bit model_credit_held;
  bit model_sb_held;
  int held_reads;
  int broken_reads;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_credit_now  <= 1'b0;
      model_sb_now      <= 1'b0;
      model_no_space_now <= 1'b0;
      model_credit_held <= 1'b0;
      model_sb_held     <= 1'b0;
    end else begin
      bit status_read;
      status_read = psel && penable && !pwrite && (paddr == ApbAddrW'('h014));
      if (status_read) begin
        if (model_credit_held && model_credit_now) held_reads++;
        else if (model_credit_now) broken_reads++;
      end
      model_credit_now  <= credit_wait;
      model_sb_now      <= sb_wait;
      model_no_space_now <= gc_no_space;
      model_credit_held <= status_read || (model_credit_held && model_credit_now);
      model_sb_held     <= status_read || (model_sb_held && model_sb_now);
    end
  end

  // Model the log, interrupts and counters at every edge, in the order the hardware applies them
  bit clean_prev;
  bit no_space_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int src = 0; src < NumErrSrcs; src++) err_valid[src] <= 1'b0;
      evt <= '0;
      rebuild_done_evt <= 1'b0;
      rebuild_second_evt <= 1'b0;
      die_fail_evt <= 1'b0;
      table_done <= 1'b0;
      clean_prev = 1'b0;
      no_space_prev = 1'b0;
    end else begin
      int grant;
      int held;
      bit apb_wr;
      logic [7:0] set;
      apb_wr = psel && penable && pwrite;
      grant  = expected_grant();
      for (int src = 0; src < NumErrSrcs; src++) begin
        if (err_ready[src] !== (src == grant)) begin
          fail($sformatf("error port %0d ready %0d, expected grant %0d", src, err_ready[src], grant
               ));
        end
      end
      set  = '0;
      held = model_log.size();
      if (apb_wr && (paddr == 'h098) && (held > 0)) void'(model_log.pop_front());
      if (grant >= 0) begin
        if (held < 16) begin
          model_log.push_back(err[grant]);
          set[0] = 1'b1;
        end else begin
          if (model_overflow < 65535) model_overflow++;
          set[4] = 1'b1;
        end
        rr_next = (grant + 1) % NumErrSrcs;
      end
      set[1] = die_fail_evt;
      set[2] = table_done;
      set[3] = clean_prev && !clean_busy;
      set[5] = rebuild_done_evt;
      set[6] = rebuild_second_evt;
      set[7] = gc_no_space && !no_space_prev;
      no_space_prev = gc_no_space;
      clean_prev = clean_busy;
      if (apb_wr && (paddr == 'h084)) begin
        model_int_status = (model_int_status & ~pwdata[7:0]) | set;
      end else begin
        model_int_status = model_int_status | set;
      end
      for (int index = 0; index < 8; index++) begin
        if (evt[index]) model_counter[index] += 1;
      end

      for (int src = 0; src < NumErrSrcs; src++) begin
        if (!err_valid[src] || err_ready[src]) begin
          if ((err_jobs[src].size() > 0) && ($urandom_range(99) < err_rate)) begin
            err_valid[src] <= 1'b1;
            err[src] <= err_jobs[src].pop_front();
          end else begin
            err_valid[src] <= 1'b0;
          end
        end
      end
      evt <= events_on ? 8'($urandom) : '0;
      rebuild_done_evt <= events_on && ($urandom_range(19) == 0);
      rebuild_second_evt <= events_on && ($urandom_range(19) == 0);
      die_fail_evt <= (events_on && ($urandom_range(99) == 0)) || hold_die_evt;
      table_done <= events_on && ($urandom_range(99) == 0);
    end
  end

  // Pulses toward the other units
  always @(posedge clk) begin
    if (rst_n) begin
      if (table_cmd_valid) begin
        cmd_seen++;
        last_cmd = table_cmd;
      end
      if (clean) clean_seen++;
      if (die_declare_valid) begin
        declare_seen++;
        last_declare = die_declare;
      end
      if (die_clear_valid) begin
        clear_seen++;
        last_clear = die_clear;
      end
      if (rebuild_ckpt_wr_valid) begin
        ckpt_seen++;
        last_ckpt = rebuild_ckpt_wr;
      end
    end
  end

  task automatic check_irq(input string what);
    logic expect_irq;
    @(negedge clk);
    expect_irq = |(model_int_status & model_value['h088][7:0]);
    if (irq !== expect_irq) fail($sformatf("%s: irq %0d, expected %0d", what, irq, expect_irq));
  endtask

  task automatic check_cfg(input string what);
    if (cfg.enable !== (model_value['h010][0] && table_ready)) begin
      fail($sformatf("%s: cfg enable %0d", what, cfg.enable));
    end
    if (cfg.quiesce !== model_value['h010][1]) fail($sformatf("%s: cfg quiesce", what));
    if (cfg.capacity !== model_value['h020]) fail($sformatf("%s: cfg capacity", what));
    if (cfg.l2p_base !== {model_value['h02C][7:0], model_value['h028]})
      fail($sformatf("%s: l2p base", what));
    if (cfg.record_base !== {model_value['h034][7:0], model_value['h030]})
      fail($sformatf("%s: record base", what));
    if (cfg.staging_base !== {model_value['h03C][7:0], model_value['h038]})
      fail($sformatf("%s: staging base", what));
    if (cfg.table_base !== {model_value['h044][7:0], model_value['h040]})
      fail($sformatf("%s: table base", what));
    if (cfg.buffer_base !== {model_value['h04C][7:0], model_value['h048]})
      fail($sformatf("%s: buffer base", what));
    if (cfg.parity_handle_base !== model_value['h050][HandleW-1:0])
      fail($sformatf("%s: parity handle", what));
    if (cfg.pad_handle !== model_value['h054][HandleW-1:0]) fail($sformatf("%s: pad handle", what));
    if (cfg.summary_handle_base !== model_value['h058][HandleW-1:0])
      fail($sformatf("%s: summary handle", what));
    if (cfg.gc_handle_base !== model_value['h05C][HandleW-1:0])
      fail($sformatf("%s: gc handle", what));
    if (cfg.gc_handle_count !== model_value['h060][HandleW-1:0])
      fail($sformatf("%s: gc handle count", what));
    if (cfg.recon_handle_base !== model_value['h064][HandleW-1:0])
      fail($sformatf("%s: recon handle", what));
    if (cfg.pad_idle !== model_value['h068][15:0]) fail($sformatf("%s: pad idle", what));
    if (cfg.read_burst !== model_value['h06C][7:0]) fail($sformatf("%s: read burst", what));
    if (cfg.fail_threshold !== model_value['h070][7:0]) fail($sformatf("%s: fail threshold", what));
    if (cfg.gc_threshold !== model_value['h074][BlockW:0])
      fail($sformatf("%s: gc threshold", what));
    if (cfg.wl_threshold !== model_value['h078][EraseCountW-1:0])
      fail($sformatf("%s: wl threshold", what));
  endtask

  task automatic read_all(input string what);
    foreach (regs[index]) read_check(regs[index].offset);
    check_cfg(what);
    check_irq(what);
  endtask

  task automatic randomize_inputs();
    table_busy <= 1'b0;
    table_ready <= 1'($urandom);
    clean_busy <= 1'b0;
    die_failed_mask <= NumDies'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    die_excl_mask <= NumDies'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    die_fail_count <= 8'($urandom);
    free_count <= (BlockW + 1)'($urandom_range(NumBlocks));
    pad_ready <= 1'($urandom);
    idle <= 1'($urandom);
    credit_wait <= 1'($urandom);
    sb_wait <= 1'($urandom);
    gc_no_space <= ($urandom_range(3) == 0);
    rebuild_status <= rebuild_status_t'($urandom);
    rebuild_ckpt <= (BlockW + 1)'($urandom);
    rebuild_progress <= (BlockW + 1)'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    logic [31:0] rdata;
    logic slverr;
    int seed;
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    errors = 0;
    test_done = 1'b0;
    cmd_seen = 0;
    clean_seen = 0;
    declare_seen = 0;
    clear_seen = 0;
    ckpt_seen = 0;
    events_on = 1'b0;
    hold_die_evt = 1'b0;
    err_rate = 0;
    build_map();
    model_reset();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    table_busy = 1'b0;
    table_ready = 1'b0;
    clean_busy = 1'b0;
    die_failed_mask = '0;
    die_excl_mask = '0;
    die_fail_count = '0;
    free_count = '0;
    pad_ready = 1'b0;
    idle = 1'b0;
    credit_wait = 1'b0;
    sb_wait = 1'b0;
    gc_no_space = 1'b0;
    held_reads = 0;
    broken_reads = 0;
    rebuild_status = '0;
    rebuild_ckpt = '0;
    rebuild_progress = '0;
    $display("regs test: %0d registers, first draw %0d", regs.size(), $urandom_range(9999));

    // Read ID with its access phase in the first cycle after reset ends
    repeat (3) @(posedge clk);
    @(negedge clk);
    psel = 1'b1;
    paddr = 'h000;
    pwrite = 1'b0;
    rst_n = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    if (!pready || pslverr || (prdata !== 32'h4D44_4E46)) begin
      fail($sformatf(
           "first access after reset: ready %0d err %0d data %08h", pready, pslverr, prdata));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    $display("[%0d] reset values of every register", cycle);
    read_all("reset values");

    $display("[%0d] read and write every register while disabled", cycle);
    for (int round = 0; round < 4; round++) begin
      randomize_inputs();
      foreach (regs[index]) begin
        if ((regs[index].access == ACC_RW) && (regs[index].offset != 'h010)) begin
          write_check(regs[index].offset, $urandom);
        end else if (regs[index].access == ACC_RO) begin
          write_check(regs[index].offset, $urandom);
        end
      end
      read_all($sformatf("round %0d", round));
    end

    $display("[%0d] configuration locked while enabled", cycle);
    table_ready <= 1'b0;
    write_check('h010, 32'h1);
    read_all("enabled without a ready table");
    table_ready <= 1'b1;
    read_all("enabled");
    foreach (regs[index]) begin
      if (regs[index].locked) write_check(regs[index].offset, $urandom);
    end
    write_check('h088, 32'h1F);
    write_check('h0A0, 32'(NumDies - 1));
    read_all("writes while enabled");
    write_check('h010, 32'h2);
    write_check('h020, 32'h1234_5678);
    read_all("quiesce and disabled again");

    $display("[%0d] unmapped and unaligned addresses", cycle);
    for (int index = 0; index < 200; index++) begin
      int unsigned offset;
      offset = $urandom_range(4095);
      if (find_reg(offset) < 0) begin
        apb(1'b0, offset, '0, rdata, slverr);
        if (slverr !== 1'b1) fail($sformatf("read of unmapped %03h: no pslverr", offset));
        write_check(offset, $urandom);
      end
    end
    read_all("after unmapped accesses");

    $display("[%0d] commands and die controls", cycle);
    write_check('h018, 32'h1);
    repeat (2) @(posedge clk);
    if ((cmd_seen != 1) || (last_cmd != TBL_INIT)) fail("TABLE_INIT command not sent");
    write_check('h018, 32'h2);
    repeat (2) @(posedge clk);
    if ((cmd_seen != 2) || (last_cmd != TBL_LOAD)) fail("TABLE_LOAD command not sent");
    write_check('h018, 32'h4);
    repeat (2) @(posedge clk);
    if ((cmd_seen != 3) || (last_cmd != TBL_SAVE)) fail("TABLE_SAVE command not sent");
    table_busy <= 1'b1;
    write_check('h018, 32'h1);
    repeat (2) @(posedge clk);
    if (cmd_seen != 3) fail("table command not ignored while busy");
    table_busy <= 1'b0;

    $display("[%0d] table init and load refused while enabled", cycle);
    table_ready <= 1'b1;
    @(posedge clk);
    write_check('h010, 32'h1);
    write_check('h018, 32'h1);
    write_check('h018, 32'h2);
    write_check('h018, 32'h7);
    repeat (2) @(posedge clk);
    if (cmd_seen != 3) fail("table init or load sent while enabled");
    write_check('h018, 32'h4);
    repeat (2) @(posedge clk);
    if ((cmd_seen != 4) || (last_cmd != TBL_SAVE)) fail("TABLE_SAVE not sent while enabled");
    table_ready <= 1'b0;
    @(posedge clk);
    write_check('h018, 32'h2);
    repeat (2) @(posedge clk);
    if ((cmd_seen != 5) || (last_cmd != TBL_LOAD)) begin
      fail("TABLE_LOAD not sent while enabled without a ready table");
    end
    write_check('h010, 32'h2);
    write_check('h018, 32'h8);
    repeat (2) @(posedge clk);
    if (clean_seen != 1) fail("MAP_CLEAN not sent");
    clean_busy <= 1'b1;
    write_check('h018, 32'h8);
    repeat (2) @(posedge clk);
    if (clean_seen != 1) fail("MAP_CLEAN not ignored while busy");
    clean_busy <= 1'b0;
    @(posedge clk);
    read_all("clean done");
    if (!model_int_status[3]) fail("clean done not modeled");
    for (int index = 0; index < 8; index++) begin
      logic [DieW-1:0] die;
      die = DieW'($urandom_range(NumDies + 3));
      randomize_inputs();
      write_check('h0A0, 32'(die));
      read_check('h0A4);
      write_check('h0A8, 32'h1);
      write_check('h0A8, 32'h2);
      repeat (2) @(posedge clk);
      if ((last_declare != die) || (last_clear != die) || (die_sel !== die)) begin
        fail($sformatf(
             "die controls for die %0d: declare %0d clear %0d select %0d",
             die,
             last_declare,
             last_clear,
             die_sel
             ));
      end
    end
    if ((declare_seen != 8) || (clear_seen != 8)) fail("die command pulses missing");

    $display("[%0d] rebuild checkpoint writes reach the unit", cycle);
    begin
      int pulses_before;
      pulses_before = ckpt_seen;
      for (int index = 0; index < 6; index++) begin
        logic [31:0] value;
        value = $urandom;
        write_check('h0B4, value);
        repeat (2) @(posedge clk);
        if ((ckpt_seen != pulses_before + index + 1) || (last_ckpt !== value[BlockW:0])) begin
          fail($sformatf(
               "checkpoint write %08h: %0d pulses, value %0h",
               value,
               ckpt_seen - pulses_before,
               last_ckpt
               ));
        end
      end
      write_check('h0B0, $urandom);
      write_check('h0B8, $urandom);
      repeat (2) @(posedge clk);
      if (ckpt_seen != pulses_before + 6) fail("checkpoint pulse from another register");
    end

    $display("[%0d] a cause in the same cycle as its clear", cycle);
    write_check('h088, 32'hFF);
    write_check('h084, 32'hFF);
    // Raise DIE_FAILED exactly at the edge that clears it
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 'h084;
    pwdata = 32'hFF;
    hold_die_evt = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    hold_die_evt = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (model_int_status != 8'b0000_0010) begin
      fail($sformatf("model INT_STATUS %05b after a clear that met a cause", model_int_status));
    end
    read_check('h084);
    check_irq("cause met by a clear");
    write_check('h084, 32'hFF);
    read_check('h084);
    check_irq("cleared");

    $display("[%0d] counters, interrupts and the error log under random traffic", cycle);
    for (int src = 0; src < NumErrSrcs; src++) begin
      for (int index = 0; index < 6; index++) begin
        err_jobs[src].push_back('{src: err_src_e'(src), code: err_code_e'($urandom_range(16)),
                                info: $urandom});
      end
    end
    err_rate  = 60;
    events_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      int unsigned action;
      action = $urandom_range(5);
      unique case (action)
        0: write_check('h098, $urandom);
        1: write_check('h084, $urandom);
        2: write_check('h088, $urandom);
        default: read_check(regs[$urandom_range(regs.size()-1)].offset);
      endcase
      check_irq($sformatf("round %0d", round));
    end
    events_on = 1'b0;
    repeat (3) @(posedge clk);
    read_all("after traffic");
    $display("[%0d] log holds %0d, overflowed %0d", cycle, model_log.size(), model_overflow);
    if (model_overflow == 0) fail("the log never overflowed");
    while (model_log.size() > 0) begin
      read_check('h090);
      read_check('h094);
      read_check('h09C);
      write_check('h098, '0);
    end
    read_all("log drained");

    $display("[%0d] reset in the middle of traffic", cycle);
    for (int src = 0; src < NumErrSrcs; src++) begin
      err_jobs[src].push_back('{src: err_src_e'(src), code: ERR_AXI, info: $urandom});
    end
    events_on = 1'b1;
    repeat (7) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    events_on = 1'b0;
    for (int src = 0; src < NumErrSrcs; src++) err_jobs[src].delete();
    model_reset();
    @(negedge clk);
    if (pready !== 1'b0) fail("pready high during reset");
    rst_n = 1'b1;
    read_all("after mid-traffic reset");

    // Read STATUS after waits that hold, and after waits broken for one cycle
    $display("[%0d] host stream waits between reads of STATUS", cycle);
    for (int index = 0; index < 40; index++) begin
      bit credit_value;
      bit sb_value;
      credit_value = 1'($urandom);
      sb_value = 1'($urandom);
      credit_wait <= credit_value;
      sb_wait <= sb_value;
      repeat ($urandom_range(6)) @(posedge clk);
      if ($urandom_range(2) == 0) begin
        credit_wait <= !credit_value;
        sb_wait <= !sb_value;
        @(posedge clk);
        credit_wait <= credit_value;
        sb_wait <= sb_value;
        repeat ($urandom_range(3)) @(posedge clk);
      end
      read_check('h014);
    end

    // Both outcomes of the held wait must have been read
    $display("[%0d] STATUS read %0d times with a credit wait held, %0d with it broken", cycle,
             held_reads, broken_reads);
    if (held_reads == 0 || broken_reads == 0)
      fail("the held wait of STATUS was not read both ways");

    test_done = 1'b1;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  final begin
    if (!test_done) $display("TEST FAILED");
  end

endmodule
