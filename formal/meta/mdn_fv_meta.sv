// Valid-count proof harness

module mdn_fv_meta
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic             change_load_i,
    input logic       [4:0] change_lba_i,
    input logic       [3:0] change_code_i,
    input l2p_entry_t       change_entry_i,
    input logic       [1:0] claim_load_i,
    input sb_claim_t  [1:0] claim_i,
    input logic       [1:0] claim_rsp_ready_i,
    input logic       [1:0] flag_load_i,
    input sb_flag_t   [1:0] flag_i
);

  localparam int unsigned ProofLbas = 32;
  localparam int unsigned CodeW = 4;
  localparam logic [CodeW-1:0] CodeUnmapped = 4'd8;
  localparam logic [CodeW-1:0] CodeLost = 4'd9;
  localparam int unsigned CountW = 6;

  // Build an entry from its code, keeping the solver's die, page and sector
  function automatic l2p_entry_t entry_of(logic [CodeW-1:0] code, l2p_entry_t fields);
    l2p_entry_t entry;
    if (code == CodeUnmapped) begin
      entry = l2p_entry_t'(L2pUnmapped);
    end else if (code == CodeLost) begin
      entry = l2p_entry_t'(L2pLost);
    end else begin
      entry = fields;
      entry.block = BlockW'(code[2:0]);
    end
    return entry;
  endfunction

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked superblock once
  logic [BlockW-1:0] watch_sb_q;

  always_ff @(posedge clk_i) begin
    watch_sb_q <= watch_sb_q;
  end

  always_comb begin
    assume (watch_sb_q < NumBlocks);
  end

  // ---------------------------------------------------------------------------
  // Map cache model: a flat L2P of the proof's LBAs, one change per update
  // ---------------------------------------------------------------------------

  logic [CodeW-1:0] l2p_q[ProofLbas];
  logic change_valid_q;
  logic [4:0] change_lba_q;
  logic [CodeW-1:0] change_code_q;
  l2p_entry_t change_fields_q;
  l2p_entry_t old_fields_q[ProofLbas];
  vc_change_t change;
  logic change_ready;

  always_comb begin
    assume (change_code_i <= CodeLost);
  end

  // Read the changed LBA's entry through a mux, so no index can fall outside the array
  always_comb begin
    change.old_entry = '0;
    for (int unsigned lba = 0; lba < ProofLbas; lba++) begin
      if (change_lba_q == 5'(lba)) begin
        change.old_entry = entry_of(l2p_q[lba], old_fields_q[lba]);
      end
    end
  end

  assign change.new_entry = entry_of(change_code_q, change_fields_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_valid_q <= 1'b0;
      change_lba_q <= '0;
      change_code_q <= CodeUnmapped;
      change_fields_q <= '0;
    end else if (!change_valid_q || change_ready) begin
      change_valid_q <= change_load_i;
      change_lba_q <= change_lba_i;
      change_code_q <= change_code_i;
      change_fields_q <= change_entry_i;
    end
  end

  // Every LBA starts unmapped, as after an initialized table
  for (genvar lba = 0; lba < ProofLbas; lba++) begin : gen_l2p
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        l2p_q[lba] <= CodeUnmapped;
        old_fields_q[lba] <= '0;
      end else if (change_valid_q && change_ready && change_lba_q == 5'(lba)) begin
        l2p_q[lba] <= change_code_q;
        old_fields_q[lba] <= change_fields_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Claims and flags share the table port, held until taken
  // ---------------------------------------------------------------------------

  logic claim_valid[2];
  logic claim_ready[2];
  sb_claim_t claim[2];
  logic claim_rsp_valid[2];
  logic claim_rsp_ready[2];
  sb_claim_rsp_t claim_rsp[2];
  logic flag_valid[2];
  logic flag_ready[2];
  sb_flag_t flag[2];
  logic [1:0] claim_valid_q;
  sb_claim_t [1:0] claim_q;
  logic [1:0] flag_valid_q;
  sb_flag_t [1:0] flag_q;

  for (genvar port = 0; port < 2; port++) begin : gen_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_valid_q[port] <= 1'b0;
        claim_q[port] <= '0;
        flag_valid_q[port] <= 1'b0;
        flag_q[port] <= '0;
      end else begin
        if (!claim_valid_q[port] || claim_ready[port]) begin
          claim_valid_q[port] <= claim_load_i[port];
          claim_q[port] <= claim_i[port];
        end
        if (!flag_valid_q[port] || flag_ready[port]) begin
          flag_valid_q[port] <= flag_load_i[port];
          flag_q[port] <= flag_i[port];
        end
      end
    end

    always_comb begin
      assume (claim_i[port].sb < NumBlocks);
      assume (flag_i[port].sb < NumBlocks);
    end

    assign claim_valid[port] = claim_valid_q[port];
    assign claim[port] = claim_q[port];
    assign claim_rsp_ready[port] = claim_rsp_ready_i[port];
    assign flag_valid[port] = flag_valid_q[port];
    assign flag[port] = flag_q[port];
  end

  // ---------------------------------------------------------------------------
  // Change buffer and table, initialized once after reset
  // ---------------------------------------------------------------------------

  logic pop_valid;
  logic pop_ready;
  logic [BlockW-1:0] pop_sb;
  logic signed [DeltaW-1:0] pop_delta;
  logic [3:0] buffer_used;
  logic init_sent_q;
  logic retire_valid;
  meta_retire_t retire;
  logic event_valid;
  err_entry_t event_entry;
  logic free_cand_valid;
  logic [BlockW-1:0] free_cand;
  logic [BlockW:0] free_count;
  logic scan_valid;
  sb_scan_beat_t scan;
  logic table_busy;
  logic table_ready;
  logic table_done;
  logic img_load_start;
  logic img_save_start;
  logic img_save_valid;
  logic [SbWordW-1:0] img_save_word;
  logic erased_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_sent_q <= 1'b0;
    end else begin
      init_sent_q <= 1'b1;
    end
  end

  mdn_meta_vc_buf u_vc_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .vc_valid_i (change_valid_q),
      .vc_ready_o (change_ready),
      .vc_i       (change),
      .pop_valid_o(pop_valid),
      .pop_ready_i(pop_ready),
      .pop_sb_o   (pop_sb),
      .pop_delta_o(pop_delta),
      .used_o     (buffer_used)
  );

  mdn_meta_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .claim_valid_i    (claim_valid),
      .claim_ready_o    (claim_ready),
      .claim_i          (claim),
      .claim_rsp_valid_o(claim_rsp_valid),
      .claim_rsp_ready_i(claim_rsp_ready),
      .claim_rsp_o      (claim_rsp),
      .flag_valid_i     (flag_valid),
      .flag_ready_o     (flag_ready),
      .flag_i           (flag),
      .erased_valid_i   (1'b0),
      .erased_ready_o   (erased_ready),
      .erased_i         ('0),
      .vc_valid_i       (pop_valid),
      .vc_ready_o       (pop_ready),
      .vc_sb_i          (pop_sb),
      .vc_delta_i       (pop_delta),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (1'b1),
      .retire_o         (retire),
      .err_valid_o      (event_valid),
      .err_o            (event_entry),
      .free_cand_valid_o(free_cand_valid),
      .free_cand_o      (free_cand),
      .free_count_o     (free_count),
      .scan_valid_o     (scan_valid),
      .scan_o           (scan),
      .table_cmd_valid_i(!init_sent_q && !first_q),
      .table_cmd_i      (TBL_INIT),
      .table_busy_o     (table_busy),
      .table_ready_o    (table_ready),
      .table_done_o     (table_done),
      .img_load_start_o (img_load_start),
      .img_save_start_o (img_save_start),
      .img_load_valid_i (1'b0),
      .img_load_word_i  ('0),
      .img_save_valid_o (img_save_valid),
      .img_save_ready_i (1'b1),
      .img_save_word_o  (img_save_word),
      .img_done_i       (1'b0),
      .img_error_i      (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Property: the table count equals the LBAs mapped into the superblock
  // ---------------------------------------------------------------------------

  logic [CountW-1:0] mapped_count;
  logic [SbWordW-1:0] table_word;
  sb_entry_t table_entry;
  logic settled;

  always_comb begin
    mapped_count = '0;
    for (int unsigned lba = 0; lba < ProofLbas; lba++) begin
      mapped_count = mapped_count + CountW'(l2p_q[lba] == {1'b0, watch_sb_q[2:0]});
    end
  end

  assign table_word = u_table.gen_one_ram.u_ram.gen_flops.storage_q[watch_sb_q>=BlockW'(SbPerWord)];
  assign table_entry = sb_entry_t'(table_word[SbEntryW*(
      (watch_sb_q >= BlockW'(SbPerWord)) ? watch_sb_q - BlockW'(SbPerWord) : watch_sb_q
  )+:SbEntryW]);

  // Nothing waits in the buffer, its input stage or the read-modify-write stages
  assign settled = table_ready && !table_busy && buffer_used == '0 && !u_table.a_valid_q
      && !u_table.l_valid_q && !u_table.p1_valid_q && !u_table.p2_valid_q;

  always_comb begin
    if (!first_q && settled) begin
      assert (table_entry.valid_count == ValidCountW'(mapped_count));
    end
  end

endmodule
