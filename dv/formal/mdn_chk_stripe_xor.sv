// Stripe XOR and P2L checker

module mdn_chk_stripe_xor
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      load_i,
    input alloc_page_t               page_i,
    input logic                      xor_fire_i,
    input xor_req_t                  xor_i,
    input logic                      par_fire_i,
    input prog_desc_t                par_desc_i,
    input logic                      p2l_fire_i,
    input p2l_beat_t                 p2l_i,
    input logic                      map_push_i,
    input alloc_page_t               held_page_i,
    input logic        [SectorW-1:0] map_sector_i
);

  localparam int unsigned NumSlotCodes = 1 << SlotW;

  typedef logic [1+BlockW+PageSeqW-1:0] page_key_t;

  int pages[NumSlotCodes];
  int unit_count[NumSlotCodes][SectorsPerPage];
  logic [LbaW-1:0] p2l_lba[page_key_t][SectorsPerPage];
  logic p2l_seen[page_key_t];
  logic [SectorsPerPage-1:0] held_real;
  page_key_t held_key;
  page_key_t load_key;
  page_key_t beat_key;
  logic [SectorsPerPage-1:0] beat_bad;
  logic [SectorsPerPage-1:0] beat_wrong;
  logic xor_over;
  logic par_short;

  assign held_key = {held_page_i.stream, held_page_i.addr.block, held_page_i.page_seq};
  assign load_key = {page_i.stream, page_i.addr.block, page_i.page_seq};
  assign beat_key = {p2l_i.stream, p2l_i.sb, p2l_i.page_seq};

  for (genvar sector = 0; sector < SectorsPerPage; sector++) begin : gen_real
    assign held_real[sector] = held_page_i.unit_mask[sector] && !held_page_i.lost[sector];
  end

  // Count the pages and units that each slot has taken since its stripe's first page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlotCodes; slot++) begin
        pages[slot] = 0;
        for (int sector = 0; sector < SectorsPerPage; sector++) begin
          unit_count[slot][sector] = 0;
        end
      end
      p2l_lba.delete();
      p2l_seen.delete();
    end else begin
      if (par_fire_i) begin
        pages[par_desc_i.slot] = 0;
        for (int sector = 0; sector < SectorsPerPage; sector++) begin
          unit_count[par_desc_i.slot][sector] = 0;
        end
      end
      if (load_i) begin
        // Forget the beat of an earlier use of the same superblock
        p2l_seen.delete(load_key);
        if (page_i.first) begin
          pages[page_i.slot] = 0;
          for (int sector = 0; sector < SectorsPerPage; sector++) begin
            unit_count[page_i.slot][sector] = 0;
          end
        end
        if (page_i.xor_en) begin
          pages[page_i.slot] = pages[page_i.slot] + 1;
        end
      end
      if (xor_fire_i) begin
        unit_count[xor_i.slot][xor_i.sector] = unit_count[xor_i.slot][xor_i.sector] + 1;
      end
      if (p2l_fire_i) begin
        p2l_seen[beat_key] = 1'b1;
        for (int sector = 0; sector < SectorsPerPage; sector++) begin
          p2l_lba[beat_key][sector] = p2l_i.lba[sector];
        end
      end
    end
  end

  always_comb begin
    xor_over  = 1'b0;
    par_short = 1'b0;
    if (xor_fire_i) begin
      xor_over = (unit_count[xor_i.slot][xor_i.sector] >= pages[xor_i.slot]);
    end
    if (par_fire_i) begin
      for (int sector = 0; sector < SectorsPerPage; sector++) begin
        if (unit_count[par_desc_i.slot][sector] != pages[par_desc_i.slot]) begin
          par_short = 1'b1;
        end
      end
    end
  end

  // A map update names the LBA that the page's P2L beat holds for the same sector
  always_comb begin
    beat_bad = '0;
    if (map_push_i && !held_page_i.rewrite && held_page_i.p2l_en && p2l_seen.exists(held_key)) begin
      beat_bad[map_sector_i] = held_real[map_sector_i]
          && (p2l_lba[held_key][map_sector_i] != held_page_i.lba[map_sector_i]);
    end
  end

  // A P2L beat that leaves after some of its page's map updates names their LBAs too
  always_comb begin
    beat_wrong = '0;
    if (p2l_fire_i && beat_key == held_key && !held_page_i.rewrite) begin
      for (int sector = 0; sector < SectorsPerPage; sector++) begin
        beat_wrong[sector] = held_real[sector] && (p2l_i.lba[sector] != held_page_i.lba[sector]);
      end
    end
  end

  // Each page's unit enters its slot once, and all have entered before the parity descriptor
  mdn_chk_stripe_xor_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xor_fire_i |-> !xor_over)
  else
    $error(
        "mdn stripe XOR: slot %0d sector %0d took more units than pages", xor_i.slot, xor_i.sector
    );

  mdn_chk_stripe_xor_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_fire_i |-> !par_short)
  else $error("mdn stripe XOR: parity descriptor of slot %0d before every unit", par_desc_i.slot);

  mdn_chk_stripe_p2l_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_push_i |-> beat_bad == '0)
  else $error("mdn stripe P2L: map update and P2L beat disagree");

  mdn_chk_stripe_p2l_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2l_fire_i |-> beat_wrong == '0)
  else $error("mdn stripe P2L: P2L beat and its page's LBAs disagree");

endmodule

bind mdn_alloc_issue mdn_chk_stripe_xor u_chk_stripe_xor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_i      (load),
    .page_i      (page_i[pick_gc]),
    .xor_fire_i  (xor_valid_o && xor_ready_i),
    .xor_i       (xor_o),
    .par_fire_i  (par_desc_valid_o && par_desc_ready_i),
    .par_desc_i  (par_desc_o),
    .p2l_fire_i  (p2l_valid_o && p2l_ready_i),
    .p2l_i       (p2l_o),
    .map_push_i  (map_push_valid && map_push_ready),
    .held_page_i (page_q),
    .map_sector_i(map_sector)
);
