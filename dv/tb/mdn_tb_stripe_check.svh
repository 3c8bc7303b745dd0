// Parity of every stripe as the die models hold it

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_stripe_check;

  int unsigned      cursor;
  mdn_tb_chan_event parity_programs[$];
  bit               gc_pages       [longint unsigned];

  int unsigned      checked;
  int unsigned      gc_checked;
  int unsigned      errors;

  // A stripe whose parity transfer was given up holds zeros in place of the
  // lost part of its parity, so a test that provokes one counts the stripes
  // of superblocks flagged unprotected apart. The flag can land in the
  // record after the parity program reports, so such a test compares every
  // stripe only when its superblock is erased or at the end.
  bit               skip_unprotected;
  int unsigned      unprotected_skipped;

  function void error(string text);
    errors++;
    report_error({"stripes: ", text});
  endfunction

  function sb_record_t read_record(int unsigned sb);
    logic [1023:0] bits;
    dram.read_bits(cfg.record_base + 40'(sb * SbRecordBytes), SbRecordBytes / 16, bits);
    return sb_record_t'(bits);
  endfunction

  // Take new commands; a stripe is compared once its pages have all been
  // programmed, and at the latest when its superblock is erased
  function void observe();
    while (cursor < chan_events.size()) begin
      mdn_tb_chan_event event_entry;
      event_entry = chan_events[cursor];
      cursor++;
      if (event_entry.kind == mdn_tb_chan_event::KIND_PARITY) begin
        parity_programs.push_back(event_entry);
      end
      if (event_entry.kind == mdn_tb_chan_event::KIND_GC_DATA) begin
        gc_pages[mdn_tb_nand::key(event_entry.die, event_entry.cmd.block, event_entry.cmd.page)] =
            1'b1;
      end
      if (event_entry.cmd.op == CH_ERASE) begin
        settle_block(event_entry.cmd.block, event_entry.die);
      end
    end
    for (int index = 0; index < parity_programs.size(); index++) begin
      if (try_stripe(parity_programs[index], 1'b0)) begin
        parity_programs.delete(index);
        index--;
      end
    end
  endfunction

  // Before an erase every stripe of the block must be whole and checked
  function void settle_block(int unsigned block, int unsigned die);
    for (int index = 0; index < parity_programs.size(); index++) begin
      if (parity_programs[index].cmd.block == block) begin
        void'(try_stripe(parity_programs[index], 1'b1));
        parity_programs.delete(index);
        index--;
      end
    end
    for (int unsigned page = 0; page < PagesPerBlock; page++) begin
      gc_pages.delete(mdn_tb_nand::key(die, block, page));
    end
  endfunction

  function void settle_all();
    for (int index = 0; index < parity_programs.size(); index++) begin
      void'(try_stripe(parity_programs[index], 1'b1));
    end
    parity_programs.delete();
  endfunction

  // Compare one stripe, or report whether it is still waiting for pages
  function bit try_stripe(mdn_tb_chan_event parity, bit final_check);
    sb_record_t record;
    mdn_ref_layout layout;
    int unsigned dies[$];
    int unsigned sb;
    int unsigned row;
    bit gc_stripe;
    if ((!parity.done || skip_unprotected) && !final_check) begin
      return 1'b0;
    end
    if (!parity.done || parity.status != CST_OK) begin
      return 1'b1;
    end
    sb = parity.cmd.block;
    row = parity.cmd.page;
    record = read_record(sb);
    if (skip_unprotected && record.flags[RecFlagUnprotected]) begin
      unprotected_skipped++;
      return 1'b1;
    end
    layout = new();
    layout.build(record.member, record.rotation);
    if (layout.role[parity.die] != mdn_ref_layout::Parity) begin
      error($sformatf("parity program on a die that is no parity member: %s", parity.describe()));
      return 1'b1;
    end
    layout.stripe_dies(layout.group_of_die[parity.die], dies);
    gc_stripe = 1'b0;
    foreach (dies[index]) begin
      if (!flash.is_programmed(dies[index], sb, row)) begin
        if (final_check) begin
          error($sformatf("stripe of %s is missing data die %0d", parity.describe(), dies[index]));
          return 1'b1;
        end
        return 1'b0;
      end
      if (gc_pages.exists(mdn_tb_nand::key(dies[index], sb, row))) begin
        gc_stripe = 1'b1;
      end
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_unit_data sum;
      mdn_tb_nand_page page;
      sum = mdn_tb_unit_data::zeros();
      foreach (dies[index]) begin
        page = flash.get_page(dies[index], sb, row);
        sum  = sum.xor_with(page.sector[sector]);
      end
      page = flash.get_page(parity.die, sb, row);
      if (!page.sector[sector].equals(sum)) begin
        error($sformatf(
              "%s stripe of superblock %0d row %0d: parity sector %0d on die %0d holds %s, XOR of the stripe is %s",
              gc_stripe ? "GC" : "host", sb, row, sector, parity.die,
              page.sector[sector].describe(), sum.describe()));
      end
    end
    checked++;
    if (gc_stripe) begin
      gc_checked++;
    end
    return 1'b1;
  endfunction

endclass
