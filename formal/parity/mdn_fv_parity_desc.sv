// Parity program release proof harness

module mdn_fv_parity_desc
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic                      take_i,
    input logic       [   SlotW-1:0] take_slot_i,
    input logic                      desc_load_i,
    input prog_desc_t                desc_i,
    input logic                      wt_done_i,
    input logic       [   SlotW-1:0] wt_slot_i,
    input logic       [QuarterW-1:0] wt_quarter_i,
    input logic                      free_i,
    input logic       [   SlotW-1:0] free_slot_i,
    input logic                      prog_ready_i,
    input logic                      unprot_ready_i,
    input logic                      err_ready_i,
    input logic                      b_error_i,
    input logic       [ HandleW-1:0] b_handle_i,
    input logic                      rerr_valid_i,
    input logic                      rerr_final_i,
    input logic                      rerr_recon_i,
    input logic       [   SlotW-1:0] rerr_slot_i,
    input logic       [ HandleW-1:0] rerr_handle_i,
    input logic                      wt_unprot_i,
    input cfg_t                      cfg_i
);

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // ---------------------------------------------------------------------------
  // Slot life from the harness side
  // ---------------------------------------------------------------------------

  logic       [NumSlots-1:0]                      taken_q;
  logic       [NumSlots-1:0]                      desc_seen_q;
  logic       [NumSlots-1:0][QuartersPerSlot-1:0] wt_seen_q;
  logic       [NumSlots-1:0]                      loaded_q;
  logic       [NumSlots-1:0]                      sent_q;
  page_addr_t [NumSlots-1:0]                      addr_q;

  logic                                           desc_valid_q;
  prog_desc_t                                     desc_q;
  logic                                           desc_ready;
  logic                                           prog_valid;
  prog_desc_t                                     prog;
  logic                                           unprot_valid;
  logic       [   SlotW-1:0]                      unprot_slot;
  logic                                           err_valid;
  err_entry_t                                     err;
  logic                                           idle;
  slot_free_t                                     slot_free;
  logic                                           wt_done;

  assign slot_free.slot = free_slot_i;
  assign slot_free.hold = 1'b0;

  // Hold a descriptor until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_q <= '0;
    end else if (!desc_valid_q || desc_ready) begin
      desc_valid_q <= desc_load_i;
      desc_q <= desc_i;
    end
  end

  mdn_parity_desc u_desc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .par_desc_valid_i (desc_valid_q),
      .par_desc_ready_o (desc_ready),
      .par_desc_i       (desc_q),
      .prog_valid_o     (prog_valid),
      .prog_ready_i     (prog_ready_i),
      .prog_o           (prog),
      .unprot_valid_o   (unprot_valid),
      .unprot_ready_i   (unprot_ready_i),
      .unprot_slot_o    (unprot_slot),
      .take_i           (take_i),
      .take_slot_i      (take_slot_i),
      .taken_i          (taken_q),
      .slot_free_valid_i(free_i),
      .slot_free_i      (slot_free),
      .wt_done_i        (wt_done),
      .wt_slot_i        (wt_slot_i),
      .b_error_i        (b_error_i),
      .b_handle_i       (b_handle_i),
      .rerr_valid_i     (rerr_valid_i),
      .rerr_final_i     (rerr_final_i),
      .rerr_recon_i     (rerr_recon_i),
      .rerr_slot_i      (rerr_slot_i),
      .rerr_handle_i    (rerr_handle_i),
      .wt_unprot_i      (wt_unprot_i),
      .err_valid_o      (err_valid),
      .err_ready_i      (err_ready_i),
      .err_o            (err),
      .idle_o           (idle)
  );

  assign wt_done = wt_done_i;

  // Neighbour rules: a stream takes a free slot and sends one descriptor for it, each quarter's
  // write-through is answered once, and a slot is freed only after its parity program has left
  always_comb begin
    if (take_i) begin
      assume (32'(take_slot_i) < NumSlots && !taken_q[take_slot_i]);
    end
    if (desc_load_i && (!desc_valid_q || desc_ready)) begin
      assume (32'(desc_i.slot) < NumSlots && taken_q[desc_i.slot] && !desc_seen_q[desc_i.slot]);
      assume (!(take_i && take_slot_i == desc_i.slot));
      assume (!(desc_valid_q && desc_q.slot == desc_i.slot));
    end
    if (wt_done_i) begin
      assume (32'(wt_slot_i) < NumSlots && taken_q[wt_slot_i]
              && !wt_seen_q[wt_slot_i][wt_quarter_i]);
      assume (!(take_i && take_slot_i == wt_slot_i));
    end
    if (wt_unprot_i) begin
      assume (32'(wt_slot_i) < NumSlots && taken_q[wt_slot_i]);
    end
    if (free_i) begin
      assume (32'(free_slot_i) < NumSlots && taken_q[free_slot_i] && sent_q[free_slot_i]);
      assume (!(take_i && take_slot_i == free_slot_i));
    end
  end

  logic prog_fire;

  assign prog_fire = prog_valid && prog_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      desc_seen_q <= '0;
      wt_seen_q <= '0;
      loaded_q <= '0;
      sent_q <= '0;
      addr_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (take_i && take_slot_i == SlotW'(slot)) begin
          taken_q[slot] <= 1'b1;
          desc_seen_q[slot] <= 1'b0;
          wt_seen_q[slot] <= '0;
          loaded_q[slot] <= 1'b0;
          sent_q[slot] <= 1'b0;
        end
        if (free_i && free_slot_i == SlotW'(slot)) begin
          taken_q[slot] <= 1'b0;
          desc_seen_q[slot] <= 1'b0;
          wt_seen_q[slot] <= '0;
          loaded_q[slot] <= 1'b0;
        end
      end
      if (desc_valid_q && desc_ready) begin
        desc_seen_q[desc_q.slot] <= 1'b1;
        addr_q[desc_q.slot] <= desc_q.addr;
      end
      if (wt_done_i) begin
        wt_seen_q[wt_slot_i][wt_quarter_i] <= 1'b1;
      end
      if (u_desc.prog_load) begin
        loaded_q[u_desc.send_slot] <= 1'b1;
      end
      if (prog_fire) begin
        sent_q[prog.slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  function automatic logic [2:0] quarters_seen(logic [QuartersPerSlot-1:0] seen);
    logic [2:0] count;
    count = '0;
    for (int unsigned quarter = 0; quarter < QuartersPerSlot; quarter++) begin
      count = count + 3'(seen[quarter]);
    end
    return count;
  endfunction

  always_comb begin
    if (!first_q) begin
      // The parity program of a slot leaves once per stripe, after its descriptor and the
      // answers of all four write-throughs, and carries the descriptor's address
      if (prog_fire) begin
        assert (32'(prog.slot) < NumSlots);
        assert (taken_q[prog.slot] && desc_seen_q[prog.slot] && !sent_q[prog.slot]);
        assert (wt_seen_q[prog.slot] == '1);
        assert (prog.addr == addr_q[prog.slot] && prog.kind == PK_PARITY);
      end

      // Supporting invariants: counts and flags of each slot, and the program on its way
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        assert (u_desc.wt_count_q[slot] == (loaded_q[slot] ? 3'd0 : quarters_seen(
            wt_seen_q[slot]
        )));
        assert (u_desc.desc_valid_q[slot] == (desc_seen_q[slot] && !loaded_q[slot]));
        if (u_desc.desc_valid_q[slot]) begin
          assert (u_desc.desc_q[slot].addr == addr_q[slot] && taken_q[slot]);
        end
        if (loaded_q[slot]) begin
          assert (desc_seen_q[slot] && wt_seen_q[slot] == '1 && taken_q[slot]);
        end
        if (sent_q[slot] && taken_q[slot]) begin
          assert (loaded_q[slot]);
        end
        if (!taken_q[slot]) begin
          assert (!desc_seen_q[slot] && wt_seen_q[slot] == '0 && !loaded_q[slot]);
        end
      end
      if (desc_valid_q) begin
        assert (32'(desc_q.slot) < NumSlots && taken_q[desc_q.slot] && !desc_seen_q[desc_q.slot]);
      end
      if (u_desc.prog_valid_q) begin
        assert (32'(u_desc.prog_q.slot) < NumSlots);
        assert (loaded_q[u_desc.prog_q.slot] && !sent_q[u_desc.prog_q.slot]);
        assert (u_desc.prog_q.addr == addr_q[u_desc.prog_q.slot] && u_desc.prog_q.kind == PK_PARITY);
      end
    end
  end

  // Reach a parity program, and two slots released back to back
  always_comb begin
    if (!first_q) begin
      cover (prog_fire);
      cover (prog_fire && sent_q != '0);
    end
  end

endmodule
