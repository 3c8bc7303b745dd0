// Scheduler core with free neighbours

module mdn_fv_sched_env
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // Configuration, chosen once
  logic [    BurstW-1:0] read_burst_q;
  logic [FailCountW-1:0] fail_threshold_q;

  always_ff @(posedge clk_i) begin
    read_burst_q <= read_burst_q;
    fail_threshold_q <= fail_threshold_q;
  end

  // Inputs, loaded with a free value in every cycle. The script gives every undriven
  // wire a free value at each of its uses, so each one has a single use, the register input.
  logic                            hrd_valid_next;
  logic                            hrd_valid;
  rd_req_t                         hrd_next;
  rd_req_t                         hrd;
  logic                            ard_valid_next;
  logic                            ard_valid;
  rd_req_t                         ard_next;
  rd_req_t                         ard;
  logic                            rrd_valid_next;
  logic                            rrd_valid;
  rd_req_t                         rrd_next;
  rd_req_t                         rrd;
  logic                            prog_valid_next;
  logic                            prog_valid;
  prog_desc_t                      prog_next;
  prog_desc_t                      prog;
  logic                            par_valid_next;
  logic                            par_valid;
  prog_desc_t                      par_next;
  prog_desc_t                      par;
  logic                            erase_valid_next;
  logic                            erase_valid;
  erase_req_t                      erase_next;
  erase_req_t                      erase;
  logic                            clear_valid_next;
  logic                            clear_valid;
  page_addr_t                      clear_next;
  page_addr_t                      clear;
  logic       [   NumChannels-1:0] chan_cpl_valid_next;
  logic       [   NumChannels-1:0] chan_cpl_valid;
  chan_cpl_t  [   NumChannels-1:0] chan_cpl_next;
  chan_cpl_t  [   NumChannels-1:0] chan_cpl;
  out_use_t                        space_next;
  out_use_t                        space;
  logic       [   NumChannels-1:0] chan_space_next;
  logic       [   NumChannels-1:0] chan_space;
  logic                            rd_late_free_next;
  logic                            rd_late_free;
  logic                            hold_push_next;
  logic                            hold_push;
  logic       [SectorsPerPage-1:0] hold_push_mask_next;
  logic       [SectorsPerPage-1:0] hold_push_mask;
  logic                            hold_push_failed_next;
  logic                            hold_push_failed;
  logic                            hold_push_cpl_next;
  logic                            hold_push_cpl;
  logic                            hold_push_refresh_next;
  logic                            hold_push_refresh;
  logic                            hold_push_recon_next;
  logic                            hold_push_recon;
  logic                            rep_room_prog_next;
  logic                            rep_room_prog;
  logic                            rep_room_erase_next;
  logic                            rep_room_erase;
  logic                            die_declare_valid_next;
  logic                            die_declare_valid;
  logic       [          DieW-1:0] die_declare_next;
  logic       [          DieW-1:0] die_declare;
  logic                            die_clear_valid_next;
  logic                            die_clear_valid;
  logic       [          DieW-1:0] die_clear_next;
  logic       [          DieW-1:0] die_clear;
  logic       [          DieW-1:0] die_sel_next;
  logic       [          DieW-1:0] die_sel;

  always_ff @(posedge clk_i) begin
    hrd_valid <= hrd_valid_next;
    hrd <= hrd_next;
    ard_valid <= ard_valid_next;
    ard <= ard_next;
    rrd_valid <= rrd_valid_next;
    rrd <= rrd_next;
    prog_valid <= prog_valid_next;
    prog <= prog_next;
    par_valid <= par_valid_next;
    par <= par_next;
    erase_valid <= erase_valid_next;
    erase <= erase_next;
    clear_valid <= clear_valid_next;
    clear <= clear_next;
    chan_cpl_valid <= chan_cpl_valid_next;
    chan_cpl <= chan_cpl_next;
    space <= space_next;
    chan_space <= chan_space_next;
    rd_late_free <= rd_late_free_next;
    hold_push <= hold_push_next;
    hold_push_mask <= hold_push_mask_next;
    hold_push_failed <= hold_push_failed_next;
    hold_push_cpl <= hold_push_cpl_next;
    hold_push_refresh <= hold_push_refresh_next;
    hold_push_recon <= hold_push_recon_next;
    rep_room_prog <= rep_room_prog_next;
    rep_room_erase <= rep_room_erase_next;
    die_declare_valid <= die_declare_valid_next;
    die_declare <= die_declare_next;
    die_clear_valid <= die_clear_valid_next;
    die_clear <= die_clear_next;
    die_sel <= die_sel_next;
  end

  logic                         hrd_pop;
  logic                         ard_pop;
  logic                         rrd_pop;
  logic                         prog_pop;
  logic                         par_pop;
  logic                         erase_pop;
  logic                         clear_pop;
  logic       [NumChannels-1:0] chan_cpl_ready;
  out_use_t                     b_use;
  logic       [   ChanIdxW-1:0] b_chan;
  out_use_t                     c_use;
  logic       [   ChanIdxW-1:0] c_chan;
  logic                         c_valid;
  out_info_t                    c_info;
  rd_desc_t                     c_rd_desc;
  handles_t                     c_rd_handle;
  prog_desc_t                   c_pg_desc;
  logic                         hold_valid;
  logic                         hold_host_cpl;
  logic                         hold_addr_cpl;
  logic       [ ProgPoolIdxW:0] pg_np_count;
  logic       [    NumDies-1:0] die_failed_mask;
  logic       [    NumDies-1:0] die_excl_mask;
  logic       [            7:0] die_fail_count;
  logic                         idle;

  mdn_sched_core u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_burst_i       (read_burst_q),
      .fail_threshold_i   (fail_threshold_q),
      .hrd_valid_i        (hrd_valid),
      .hrd_i              (hrd),
      .hrd_pop_o          (hrd_pop),
      .ard_valid_i        (ard_valid),
      .ard_i              (ard),
      .ard_pop_o          (ard_pop),
      .rrd_valid_i        (rrd_valid),
      .rrd_i              (rrd),
      .rrd_pop_o          (rrd_pop),
      .prog_valid_i       (prog_valid),
      .prog_i             (prog),
      .prog_pop_o         (prog_pop),
      .par_valid_i        (par_valid),
      .par_i              (par),
      .par_pop_o          (par_pop),
      .erase_valid_i      (erase_valid),
      .erase_i            (erase),
      .erase_pop_o        (erase_pop),
      .clear_valid_i      (clear_valid),
      .clear_i            (clear),
      .clear_pop_o        (clear_pop),
      .chan_cpl_valid_i   (chan_cpl_valid),
      .chan_cpl_ready_o   (chan_cpl_ready),
      .chan_cpl_i         (chan_cpl),
      .b_use_o            (b_use),
      .b_chan_o           (b_chan),
      .c_use_o            (c_use),
      .c_chan_o           (c_chan),
      .space_i            (space),
      .rep_room_prog_i    (rep_room_prog),
      .rep_room_erase_i   (rep_room_erase),
      .chan_space_i       (chan_space),
      .c_valid_o          (c_valid),
      .c_info_o           (c_info),
      .c_rd_desc_o        (c_rd_desc),
      .c_rd_handle_o      (c_rd_handle),
      .c_pg_desc_o        (c_pg_desc),
      .rd_late_free_i     (rd_late_free),
      .hold_push_i        (hold_push),
      .hold_push_mask_i   (hold_push_mask),
      .hold_push_failed_i (hold_push_failed),
      .hold_push_cpl_i    (hold_push_cpl),
      .hold_push_refresh_i(hold_push_refresh),
      .hold_push_recon_i  (hold_push_recon),
      .hold_valid_o       (hold_valid),
      .hold_host_cpl_o    (hold_host_cpl),
      .hold_addr_cpl_o    (hold_addr_cpl),
      .die_declare_valid_i(die_declare_valid),
      .die_declare_i      (die_declare),
      .die_clear_valid_i  (die_clear_valid),
      .die_clear_i        (die_clear),
      .die_failed_mask_o  (die_failed_mask),
      .die_excl_mask_o    (die_excl_mask),
      .die_sel_i          (die_sel),
      .die_fail_count_o   (die_fail_count),
      .idle_o             (idle),
      .pg_np_count_o      (pg_np_count),
      .pend_port_free_o   (),
      .pend_rd_i          (1'b0),
      .pend_rd_die_i      ('0),
      .pend_cmp_die_i     ('0),
      .pend_rec_o         (),
      .pend_rec_valid_o   ()
  );

  // Dispatch in the state stage, with the queue it takes
  logic               dispatch;
  logic [DieIdxW-1:0] dispatch_die;
  logic               dispatch_drain;
  logic               take_read;
  logic               take_parity;
  logic               take_other;

  assign dispatch = u_core.b_valid_q && (u_core.b_q.op == OP_DISPATCH);
  assign dispatch_die = u_core.b_q.die;
  assign dispatch_drain = u_core.b_q.drain;
  assign take_parity = dispatch && u_core.u_state.pick_parity;
  assign take_other = dispatch && u_core.u_state.pick_other;
  assign take_read = dispatch && !u_core.u_state.choose_prog && u_core.rd_nonempty_q[dispatch_die];

endmodule
