// Reconstruction outcome of host reads with failed dies

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_ref_recon;

  typedef enum int {
    OUTCOME_UNMAPPED,
    OUTCOME_DATA,
    OUTCOME_LOST,
    OUTCOME_EITHER
  } outcome_e;

  mdn_ref_model model;

  // Dies declared failed, with the cycle of the declaration
  longint unsigned failed_dies[int unsigned];

  int unsigned errors;
  int unsigned stripe_reads;

  function new(mdn_ref_model model);
    this.model = model;
  endfunction

  function void error(string text);
    errors++;
    report_error({"recon model: ", text});
  endfunction

  function void die_failed(int unsigned die, longint unsigned now);
    if (!failed_dies.exists(die)) begin
      failed_dies[die] = now;
    end
  endfunction

  function sb_record_t read_record(int unsigned sb);
    logic [1023:0] bits;
    dram.read_bits(cfg.record_base + 40'(sb * SbRecordBytes), SbRecordBytes / 16, bits);
    return sb_record_t'(bits);
  endfunction

  // A sector read straight from NAND
  function bit readable(int unsigned die, int unsigned block, int unsigned page, int unsigned sector);
    mdn_tb_nand_page stored;
    longint unsigned page_key;
    page_key = mdn_tb_nand::key(die, block, page);
    stored = flash.get_page(die, block, page);
    if (failed_dies.exists(die) || flash.die_dead.exists(die) || stored == null || stored.failed) begin
      return 1'b0;
    end
    return !(flash.read_uncorr_at.exists(page_key) && flash.read_uncorr_at[page_key][sector]);
  endfunction

  // The record lists the stripe as unprotected, or lists more than it holds
  function bit listed(sb_record_t record, int unsigned page, int unsigned group);
    if (record.unprot_count > UnprotListMax) begin
      return 1'b1;
    end
    for (int unsigned i = 0; i < record.unprot_count; i++) begin
      if (record.unprot_list[i].row == page && record.unprot_list[i].group == group) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Rebuild one sector from the other members of its stripe as the die models
  // hold them. A failed parity page may still stand in a held slot, so that
  // case is left open unless the record lists the stripe unprotected.
  function outcome_e from_stripe(mdn_tb_nand::location_t where, logic [63:0] seed);
    sb_record_t record;
    mdn_ref_layout layout;
    mdn_tb_unit_data sum;
    int unsigned first;
    int unsigned others;
    bit open_case;
    record = read_record(where.block);
    if (listed(record, where.page, where.die / GroupWidth) || !record.member[where.die]) begin
      return OUTCOME_LOST;
    end
    layout = new();
    layout.build(record.member, record.rotation);
    first = (where.die / GroupWidth) * GroupWidth;
    others = 0;
    open_case = 1'b0;
    sum = mdn_tb_unit_data::zeros();
    for (int unsigned die = first; die < first + GroupWidth && die < NumDies; die++) begin
      mdn_tb_nand_page stored;
      if (die == where.die || !record.member[die]) begin
        continue;
      end
      others++;
      stored = flash.get_page(die, where.block, where.page);
      if (failed_dies.exists(die) || flash.die_dead.exists(die) || stored == null) begin
        return OUTCOME_LOST;
      end
      if (stored.failed) begin
        if (layout.role[die] != mdn_ref_layout::Parity) begin
          return OUTCOME_LOST;
        end
        open_case = 1'b1;
        continue;
      end
      if (!readable(die, where.block, where.page, where.sector)) begin
        return OUTCOME_LOST;
      end
      sum = sum.xor_with(stored.sector[where.sector]);
    end
    if (others == 0) begin
      return OUTCOME_LOST;
    end
    if (open_case) begin
      return OUTCOME_EITHER;
    end
    stripe_reads++;
    if (!sum.is_seed(seed)) begin
      error($sformatf(
            "stripe of die %0d block %0d page %0d sector %0d rebuilds %s, the sector holds %016h",
            where.die, where.block, where.page, where.sector, sum.describe(), seed));
      return OUTCOME_EITHER;
    end
    return OUTCOME_DATA;
  endfunction

  // Outcome of a read of the LBA now: its data is read from a live copy or
  // rebuilt from the stripe of a copy on a failed or unreadable page
  function outcome_e predict(int unsigned lba, output logic [63:0] seed);
    outcome_e best;
    mdn_tb_nand::location_t copies[$];
    seed = '0;
    if (!model.lbas.exists(lba) || model.lbas[lba].trimmed) begin
      return OUTCOME_UNMAPPED;
    end
    seed = model.lbas[lba].seed;
    if (!flash.seed_where.exists(seed) || flash.seed_where[seed].size() == 0) begin
      return OUTCOME_LOST;
    end
    best = OUTCOME_LOST;
    copies = flash.seed_where[seed];
    foreach (copies[index]) begin
      mdn_tb_nand::location_t where;
      outcome_e outcome;
      where = copies[index];
      if (readable(where.die, where.block, where.page, where.sector)) begin
        return OUTCOME_DATA;
      end
      outcome = from_stripe(where, seed);
      if (outcome == OUTCOME_DATA) begin
        return OUTCOME_DATA;
      end
      if (outcome == OUTCOME_EITHER) begin
        best = OUTCOME_EITHER;
      end
    end
    return best;
  endfunction

  // Set what reads of each LBA may return. With settled clear, an LBA that
  // can still change between the two answers is left open.
  function void apply(int unsigned lba_count, bit settled, output int unsigned data,
                      output int unsigned lost, output int unsigned open);
    data = 0;
    lost = 0;
    open = 0;
    for (int unsigned lba = 0; lba < lba_count; lba++) begin
      logic [63:0] seed;
      case (predict(lba, seed))
        OUTCOME_DATA: begin
          model.unreadable.delete(lba);
          model.lost.delete(lba);
          data++;
        end
        OUTCOME_LOST: begin
          model.unreadable[lba] = 1'b1;
          if (settled) begin
            model.lost[lba] = 1'b1;
          end
          lost++;
        end
        OUTCOME_EITHER: begin
          model.unreadable[lba] = 1'b1;
          model.lost.delete(lba);
          open++;
        end
        default: begin
          model.unreadable.delete(lba);
          model.lost.delete(lba);
        end
      endcase
    end
  endfunction

  // LBAs with a copy of their data on a die
  function void lbas_on_die(int unsigned die, int unsigned lba_count, ref int unsigned lbas[$]);
    lbas.delete();
    for (int unsigned lba = 0; lba < lba_count; lba++) begin
      logic [63:0] seed;
      mdn_tb_nand::location_t copies[$];
      if (!model.lbas.exists(lba) || model.lbas[lba].trimmed) begin
        continue;
      end
      seed = model.lbas[lba].seed;
      if (!flash.seed_where.exists(seed)) begin
        continue;
      end
      copies = flash.seed_where[seed];
      foreach (copies[index]) begin
        if (copies[index].die == die) begin
          lbas.push_back(lba);
          break;
        end
      end
    end
  endfunction

endclass
