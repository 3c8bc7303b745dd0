// Checkpoint checks of NAND, DRAM and the model

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_checker;

  // Bits per superblock entry in the saved table image
  int unsigned table_entry_bits = 41;
  localparam logic [31:0] AllOnes = 32'hFFFF_FFFF;

  typedef struct {
    int unsigned     sb;
    int unsigned     row;
    int unsigned     die;
    longint unsigned start_cycle;
    longint unsigned issue_cycle;
    longint unsigned idle_cycles;
    bit              padded;       // the stripe ends in pad units
    bit              flushed;      // a flush asked for that pad
  } parity_sample_t;

  mdn_ref_model                  model;

  // Test settings the checks depend on
  logic            [MaxDies-1:0] retired[int unsigned];
  bit                            ordered_units                                           = 1'b1;
  bit                            expect_rotation_from_zero                               = 1'b1;

  // Superblocks a loaded table image keeps out of use
  bit                            image_retired[int unsigned];

  // Superblocks that GC erased or filled; their pages are checked as they go
  bit                            gc_touched[int unsigned];

  // Victims that error 15 reported not empty, which GC leaves relocating
  bit                            left_relocating[int unsigned];

  // Failed pages whose rewrite was left unmapped, so their units stay mapped
  // to them, and the superblocks that must close held because of them
  bit                            kept_failed_pages[longint unsigned];
  bit                            held_superblocks[int unsigned];
  int unsigned                   kept_lbas;

  // Results
  int unsigned                   checks;
  int unsigned                   errors;
  int unsigned                   used_superblocks           [                        $];
  mdn_ref_layout                 layouts[int unsigned];
  int unsigned                   summary_rows[int unsigned];
  longint unsigned               expected_programs;
  longint unsigned               seen_programs;
  longint unsigned               kind_count                 [mdn_tb_chan_event::kind_e];
  parity_sample_t                parity_samples             [                        $];

  function new(mdn_ref_model model);
    this.model = model;
  endfunction

  function void error(string text);
    errors++;
    report_error({"check: ", text});
  endfunction

  function sb_record_t read_record(int unsigned sb);
    logic [1023:0] bits;
    dram.read_bits(cfg.record_base + 40'(sb * SbRecordBytes), SbRecordBytes / 16, bits);
    return sb_record_t'(bits);
  endfunction

  function sb_entry_t read_table_entry(int unsigned sb);
    logic [255:0] word;
    int unsigned word_index;
    int unsigned slot;
    word_index = sb / SbPerWord;
    slot = sb % SbPerWord;
    word[127:0] = dram.read_beat(cfg.table_base + 40'(word_index * 32));
    word[255:128] = dram.read_beat(cfg.table_base + 40'(word_index * 32 + 16));
    return sb_entry_t'(word[slot*table_entry_bits+:SbEntryW]);
  endfunction

  function logic [31:0] l2p_entry(int unsigned lba);
    return dram.read32(cfg.l2p_base + 40'(lba) * 4);
  endfunction

  // Superblocks that received programs, in order of their first program
  function void find_used();
    bit seen[int unsigned];
    used_superblocks.delete();
    gc_touched.delete();
    foreach (chan_events[index]) begin
      if (chan_events[index].cmd.op == CH_ERASE ||
          chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
        gc_touched[chan_events[index].cmd.block] = 1'b1;
      end
    end
    if (gc_touched.num() != 0) begin
      expect_rotation_from_zero = 1'b0;
    end
    foreach (chan_events[index]) begin
      if (gc_touched.exists(chan_events[index].cmd.block)) begin
        continue;
      end
      if (chan_events[index].cmd.op == CH_PROGRAM && !seen.exists(
              chan_events[index].cmd.block
          )) begin
        seen[chan_events[index].cmd.block] = 1'b1;
        used_superblocks.push_back(chan_events[index].cmd.block);
      end
    end
  endfunction

  // A die with a program failure reported before a cycle
  function bit die_failed_program_before(int unsigned die, longint unsigned limit_cycle);
    foreach (chan_events[index]) begin
      if (chan_events[index].die == die && chan_events[index].cmd.op == CH_PROGRAM &&
          chan_events[index].done && chan_events[index].status == CST_PROG_FAIL &&
          chan_events[index].done_cycle < limit_cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Dies whose program in one superblock failed, so that their block is retired
  function logic [MaxDies-1:0] failed_blocks(int unsigned sb);
    logic [MaxDies-1:0] dies;
    dies = '0;
    foreach (chan_events[index]) begin
      if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.block == sb &&
          chan_events[index].done && chan_events[index].status == CST_PROG_FAIL) begin
        dies[chan_events[index].die] = 1'b1;
      end
    end
    return dies;
  endfunction

  function longint unsigned first_program_cycle(int unsigned sb);
    foreach (chan_events[index]) begin
      if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.block == sb) begin
        return chan_events[index].issue_cycle;
      end
    end
    return 0;
  endfunction

  // The rotation counter is control state, so it starts again at each reset
  function int unsigned opens_since_reset(int unsigned order);
    longint unsigned opened;
    longint unsigned last_reset;
    int unsigned count;
    opened = first_program_cycle(used_superblocks[order]);
    last_reset = 0;
    foreach (reset_cycles[index]) begin
      if (reset_cycles[index] < opened && reset_cycles[index] > last_reset) begin
        last_reset = reset_cycles[index];
      end
    end
    count = 0;
    for (int unsigned earlier = 0; earlier < order; earlier++) begin
      if (first_program_cycle(used_superblocks[earlier]) > last_reset) begin
        count++;
      end
    end
    return count;
  endfunction

  // A group of at least two members in a member mask
  function bit has_member_pair(logic [MaxDies-1:0] member);
    for (int unsigned first = 0; first < NumDies; first += GroupWidth) begin
      int unsigned members;
      members = 0;
      for (int unsigned die = first; die < first + GroupWidth && die < NumDies; die++) begin
        members += member[die];
      end
      if (members >= 2) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Dies whose block of a superblock is neither retired by firmware nor failed
  function logic [MaxDies-1:0] all_unretired(int unsigned sb);
    logic [MaxDies-1:0] dies;
    dies = '0;
    for (int unsigned die = 0; die < NumDies; die++) begin
      dies[die] = !(retired.exists(sb) && retired[sb][die]);
    end
    return dies;
  endfunction

  function void keep_failed_page(int unsigned die, int unsigned block, int unsigned page);
    kept_failed_pages[mdn_tb_nand::key(die, block, page)] = 1'b1;
    held_superblocks[block] = 1'b1;
  endfunction

  // Record, member mask, rotation and layout of every used superblock
  // A die that failed a program before the superblock took its first program
  // must be left out; one that failed later may or may not be
  function void check_records();
    foreach (used_superblocks[order]) begin
      int unsigned sb;
      sb_record_t record;
      logic [MaxDies-1:0] must;
      logic [MaxDies-1:0] may;
      bit in_range;
      mdn_ref_layout layout;
      sb = used_superblocks[order];
      record = read_record(sb);
      must = '0;
      may = '0;
      for (int unsigned die = 0; die < NumDies; die++) begin
        bit is_retired;
        bit failed_before;
        bit failed_ever;
        is_retired = retired.exists(sb) && retired[sb][die];
        failed_before = die_failed_program_before(die, first_program_cycle(sb));
        failed_ever = die_failed_program_before(die, '1);
        may[die] = !is_retired && !failed_before;
        must[die] = may[die] && !failed_ever;
      end
      checks++;
      // The exclusions after program failures are dropped for a superblock they would leave
      // without a group of two members, so a mask of every unretired die is expected then
      in_range = (record.member & ~may) == '0 && (must & ~record.member) == '0;
      if (!in_range && !has_member_pair(must) &&
          record.member == (all_unretired(sb) & MaxDies'({NumDies{1'b1}}))) begin
        $display("check: superblock %0d opened without the exclusions, members %h", sb,
                 record.member[NumDies-1:0]);
      end else if (!in_range) begin
        error($sformatf(
              "superblock %0d member mask %h, expected %h, or fewer the dies %h whose program failure may have come after the open",
              sb,
              record.member[NumDies-1:0],
              must[NumDies-1:0],
              may[NumDies-1:0] & ~must[NumDies-1:0]
              ));
      end
      if (retired.exists(sb) && record.retired != (retired[sb] | failed_blocks(sb))) begin
        error($sformatf(
              "superblock %0d retired mask %h, firmware wrote %h and programs failed on %h",
              sb,
              record.retired[NumDies-1:0],
              retired[sb][NumDies-1:0],
              failed_blocks(sb)
              ));
      end
      if (expect_rotation_from_zero && record.rotation != GroupPosW'(opens_since_reset(
              order
          ) % GroupWidth)) begin
        error($sformatf(
              "superblock %0d, opened as number %0d since reset, has rotation %0d, expected %0d",
              sb,
              opens_since_reset(
                  order
              ),
              record.rotation,
              opens_since_reset(
                  order
              ) % GroupWidth
              ));
      end
      layout = new();
      layout.build(record.member, record.rotation);
      layouts[sb] = layout;
      $display(
          "check: superblock %0d members %h rotation %0d, %0d data pages a row, first parity die %0d, summary row %0d",
          sb, record.member[NumDies-1:0], record.rotation, layout.data_per_row,
          layout.parity_of_group[0], record.summary_row);
      summary_rows[sb] = record.summary_row;
    end
  endfunction

  // Page of a stripe member as data meant for parity, failed pages included
  function mdn_tb_unit_data page_sector(int unsigned die, int unsigned sb, int unsigned row,
                                        int unsigned sector);
    mdn_tb_nand_page page;
    page = flash.get_page(die, sb, row);
    if (page == null) begin
      return null;
    end
    return page.sector[sector];
  endfunction

  // Parity page of every stripe against the XOR of its data pages as stored.
  // A stripe with no data page programmed is skipped; in a data row a stripe
  // that has one must be whole.
  function void check_parity(int unsigned sb, int unsigned row, bit data_row);
    mdn_ref_layout layout;
    layout = layouts[sb];
    for (int unsigned group = 0; group < layout.num_groups(); group++) begin
      int unsigned dies[$];
      int parity_die;
      int unsigned present;
      parity_die = layout.parity_of_group[group];
      if (parity_die < 0) begin
        continue;
      end
      layout.stripe_dies(group, dies);
      present = 0;
      foreach (dies[index]) begin
        if (flash.is_programmed(dies[index], sb, row)) begin
          present++;
        end
      end
      if (present == 0 && !flash.is_programmed(parity_die, sb, row)) begin
        continue;
      end
      checks++;
      if (present != dies.size() || !flash.is_programmed(parity_die, sb, row)) begin
        if (data_row || flash.is_programmed(parity_die, sb, row)) begin
          error($sformatf(
                "superblock %0d row %0d group %0d: %0d of %0d data pages and %s parity page programmed",
                sb,
                row,
                group,
                present,
                dies.size(),
                flash.is_programmed(
                    parity_die, sb, row
                ) ? "the" : "no"
                ));
        end
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        mdn_tb_unit_data sum;
        mdn_tb_unit_data stored;
        sum = mdn_tb_unit_data::zeros();
        foreach (dies[index]) begin
          sum = sum.xor_with(page_sector(dies[index], sb, row, sector));
        end
        stored = page_sector(parity_die, sb, row, sector);
        if (!stored.equals(sum)) begin
          error($sformatf(
                "superblock %0d row %0d group %0d sector %0d: parity on die %0d holds %s, XOR of the stripe is %s",
                sb,
                row,
                group,
                sector,
                parity_die,
                stored.describe(),
                sum.describe()
                ));
        end
      end
    end
  endfunction

  // Expected summary beat of one data page
  function logic [127:0] summary_beat(int unsigned sb, int unsigned row, int unsigned die);
    logic [127:0] beat;
    bit kept;
    kept = kept_failed_pages.exists(mdn_tb_nand::key(die, sb, row));
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_unit_data unit;
      unit = page_sector(die, sb, row, sector);
      beat[sector*32+:32] = AllOnes;
      if (unit != null && unit.is_pattern && model.seed_lba.exists(unit.seed) &&
          (kept || !kept_seed(unit.seed))) begin
        beat[sector*32+:32] = model.seed_lba[unit.seed];
      end
    end
    return beat;
  endfunction

  // Current data of an LBA that stays mapped to a kept failed page. Its
  // rewrite names no LBA, so that page's summary beat is all ones.
  function bit kept_seed(logic [63:0] seed);
    int unsigned lba;
    logic [63:0] current;
    logic [31:0] entry;
    l2p_entry_t where;
    if (kept_failed_pages.num() == 0) begin
      return 1'b0;
    end
    lba = model.seed_lba[seed];
    if (model.expect_lba(lba, current) != 1 || current != seed) begin
      return 1'b0;
    end
    entry = l2p_entry(lba);
    if (entry == L2pUnmapped || entry == L2pLost) begin
      return 1'b0;
    end
    where = l2p_entry_t'(entry);
    return kept_failed_pages.exists(mdn_tb_nand::key(where.die, where.block, where.page));
  endfunction

  // Data rows, summary row and order of units in one closed superblock. The
  // data pages are a prefix of the placement order, so an early close may
  // leave the last data row partly written; every stripe it touched is whole.
  function void check_superblock(int unsigned sb, ref longint unsigned last_serial);
    mdn_ref_layout layout;
    int unsigned summary_row;
    longint unsigned data_pages;
    int unsigned data_rows;
    sb_record_t record;
    logic [127:0] expected_beats[$];
    int unsigned bad_pages;
    layout = layouts[sb];
    record = read_record(sb);
    summary_row = record.summary_row;
    data_pages = record.data_pages;
    checks++;
    if (layout.data_per_row == 0) begin
      error($sformatf("superblock %0d has no usable group", sb));
      return;
    end
    data_rows = (data_pages + layout.data_per_row - 1) / layout.data_per_row;
    if (summary_row != PagesPerBlock - 1 && summary_row != data_rows) begin
      error($sformatf(
            "superblock %0d: summary row %0d after %0d data pages in rows of %0d",
            sb,
            summary_row,
            data_pages,
            layout.data_per_row
            ));
    end
    if (data_pages > longint'(summary_row) * layout.data_per_row) begin
      error($sformatf(
            "superblock %0d: %0d data pages do not fit below summary row %0d",
            sb,
            data_pages,
            summary_row
            ));
    end

    // Programmed pages of the data rows
    for (int unsigned row = 0; row < PagesPerBlock; row++) begin
      for (int unsigned die = 0; die < NumDies; die++) begin
        longint unsigned page_seq;
        bit programmed;
        programmed = flash.is_programmed(die, sb, row);
        if (programmed && !layout.is_member(die)) begin
          error($sformatf(
                "superblock %0d row %0d: die %0d is programmed but not a member", sb, row, die));
          continue;
        end
        if (row > summary_row) begin
          if (programmed) begin
            error($sformatf(
                  "superblock %0d: die %0d programmed in row %0d, past summary row %0d",
                  sb,
                  die,
                  row,
                  summary_row
                  ));
          end
          continue;
        end
        if (row == summary_row || !layout.is_member(die)) begin
          continue;
        end
        if (layout.role[die] >= 0) begin
          page_seq = layout.page_seq(row, die);
          if (page_seq < data_pages && !programmed) begin
            error($sformatf(
                  "superblock %0d: data page %0d (row %0d die %0d) was never programmed",
                  sb,
                  page_seq,
                  row,
                  die
                  ));
          end
          if (page_seq >= data_pages && programmed) begin
            error($sformatf(
                  "superblock %0d: die %0d programmed in row %0d past the %0d data pages",
                  sb,
                  die,
                  row,
                  data_pages
                  ));
          end
        end
        if (programmed) begin
          expected_programs++;
        end
      end
    end

    // Parity of every stripe the data pages touched
    for (int unsigned row = 0; row < summary_row; row++) begin
      check_parity(sb, row, 1'b1);
    end

    // Units in placement order follow acceptance order
    for (longint unsigned page_seq = 0; page_seq < data_pages; page_seq++) begin
      int unsigned row;
      int unsigned die;
      mdn_tb_nand_page page;
      row = page_seq / layout.data_per_row;
      die = layout.data_dies[page_seq%layout.data_per_row];
      expected_beats.push_back(summary_beat(sb, row, die));
      page = flash.get_page(die, sb, row);
      if (page == null || page.failed) begin
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        mdn_tb_unit_data unit;
        unit = page.sector[sector];
        if (unit.is_seed(mdn_tb_unit_data::ZeroSeed)) begin
          continue;
        end
        if (!unit.is_pattern || !model.seed_serial.exists(unit.seed)) begin
          error($sformatf(
                "superblock %0d row %0d die %0d sector %0d holds %s, no host unit",
                sb,
                row,
                die,
                sector,
                unit.describe()
                ));
          continue;
        end
        if (ordered_units && model.seed_serial[unit.seed] < last_serial) begin
          error($sformatf(
                "superblock %0d row %0d die %0d sector %0d: unit of command %0d placed after one of command %0d",
                sb,
                row,
                die,
                sector,
                model.seed_serial[unit.seed],
                last_serial
                ));
        end
        last_serial = model.seed_serial[unit.seed];
      end
    end

    // Summary row: the first ceil(data pages / 1024) data pages hold the
    // summary, and the data pages after them are pad pages of zeros
    bad_pages = 0;
    foreach (layout.data_dies[index]) begin
      int unsigned mismatched;
      int first_bad;
      logic [127:0] first_seen;
      logic [127:0] first_expected;
      if (page_sector(layout.data_dies[index], sb, summary_row, 0) == null) begin
        error($sformatf(
              "superblock %0d: data page %0d of summary row %0d (die %0d) was never programmed",
              sb,
              index,
              summary_row,
              layout.data_dies[index]
              ));
        continue;
      end
      expected_programs++;
      mismatched = 0;
      first_bad  = -1;
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        mdn_tb_unit_data unit;
        unit = page_sector(layout.data_dies[index], sb, summary_row, sector);
        for (int unsigned beat = 0; beat < 256; beat++) begin
          longint unsigned page_seq;
          logic [127:0] expected;
          page_seq = longint'(index) * 1024 + sector * 256 + beat;
          if (index >= layout.summary_pages(data_pages)) begin
            expected = '0;
          end else begin
            expected = page_seq < expected_beats.size() ? expected_beats[page_seq] : '1;
          end
          if (unit.beat(beat) !== expected) begin
            if (first_bad < 0) begin
              first_bad = sector * 256 + beat;
              first_seen = unit.beat(beat);
              first_expected = expected;
            end
            mismatched++;
          end
        end
      end
      checks++;
      if (mismatched != 0 && bad_pages == 0) begin
        error($sformatf(
              "superblock %0d summary page %0d (die %0d, %0d data pages in the superblock): %0d beats differ, first beat %0d holds %032h, expected %032h%s",
              sb,
              index,
              layout.data_dies[index],
              expected_beats.size(),
              mismatched,
              first_bad,
              first_seen,
              first_expected,
              describe_data_page(
                  sb, layout, longint'(index) * 1024 + first_bad
              )
              ));
      end
      if (mismatched != 0) begin
        bad_pages++;
      end
    end
    if (bad_pages > 1) begin
      error($sformatf("superblock %0d: %0d summary pages differ in all", sb, bad_pages));
    end

    // Parity pages of the summary row, where programmed
    foreach (layout.parity_of_group[group]) begin
      if (layout.parity_of_group[group] >= 0 && flash.is_programmed(
              layout.parity_of_group[group], sb, summary_row
          )) begin
        expected_programs++;
      end
    end
    check_parity(sb, summary_row, 1'b0);
  endfunction

  function string describe_data_page(int unsigned sb, mdn_ref_layout layout,
                                     longint unsigned page_seq);
    int unsigned row;
    int unsigned die;
    mdn_tb_nand_page page;
    row  = page_seq / layout.data_per_row;
    die  = layout.data_dies[page_seq%layout.data_per_row];
    page = flash.get_page(die, sb, row);
    if (page_seq >= longint'(PagesPerBlock) * layout.data_per_row || page == null) begin
      return "";
    end
    return $sformatf(
        " (data page %0d is row %0d die %0d: %s, %s, %s, %s)",
        page_seq,
        row,
        die,
        page.sector[0].describe(),
        page.sector[1].describe(),
        page.sector[2].describe(),
        page.sector[3].describe()
    );
  endfunction

  function int unsigned count_parity(mdn_ref_layout layout);
    int unsigned parity;
    parity = 0;
    foreach (layout.parity_of_group[group]) begin
      if (layout.parity_of_group[group] >= 0) begin
        parity++;
      end
    end
    return parity;
  endfunction

  // L2P image against the model and the NAND contents
  function void check_l2p(int unsigned first_lba, int unsigned lba_count,
                          ref int unsigned valid[int unsigned]);
    kept_lbas = 0;
    for (int unsigned lba = first_lba; lba < first_lba + lba_count; lba++) begin
      logic [31:0] entry;
      logic [63:0] seed;
      int unsigned state;
      l2p_entry_t where;
      mdn_tb_unit_data unit;
      entry = l2p_entry(lba);
      state = model.expect_lba(lba, seed);
      checks++;
      if (entry != L2pUnmapped && entry != L2pLost) begin
        where = l2p_entry_t'(entry);
        if (!valid.exists(where.block)) begin
          valid[where.block] = 0;
        end
        valid[where.block]++;
      end
      if (state == 0) begin
        if (entry != L2pUnmapped) begin
          error($sformatf("L2P of lba %0d is %08h, expected unmapped", lba, entry));
        end
        continue;
      end
      if (state == 2) begin
        continue;
      end
      if (entry == L2pUnmapped || entry == L2pLost) begin
        error($sformatf("L2P of lba %0d is %08h, expected pattern %016h", lba, entry, seed));
        continue;
      end
      unit = page_sector(where.die, where.block, where.page, where.sector);
      if (kept_failed_pages.exists(mdn_tb_nand::key(where.die, where.block, where.page)) &&
          flash.get_page(where.die, where.block, where.page).failed) begin
        $display("check: lba %0d stays on failed page die %0d block %0d page %0d", lba, where.die,
                 where.block, where.page);
        kept_lbas++;
        continue;
      end
      if (unit == null || !unit.is_seed(
              seed
          ) || flash.get_page(
              where.die, where.block, where.page
          ).failed) begin
        mdn_tb_nand::location_t found;
        void'(flash.find_seed(seed, found));
        error($sformatf(
              "L2P of lba %0d points to die %0d block %0d page %0d sector %0d holding %s; its data %016h is at die %0d block %0d page %0d sector %0d",
              lba,
              where.die,
              where.block,
              where.page,
              where.sector,
              unit == null ? "nothing" : unit.describe(),
              seed,
              found.die,
              found.block,
              found.page,
              found.sector
              ));
      end
    end
  endfunction

  // Saved superblock table against counts derived from the L2P image
  function void check_table(ref int unsigned valid[int unsigned]);
    bit used[int unsigned];
    foreach (used_superblocks[index]) begin
      used[used_superblocks[index]] = 1'b1;
    end
    for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
      sb_entry_t   entry;
      int unsigned expected;
      entry = read_table_entry(sb);
      expected = valid.exists(sb) ? valid[sb] : 0;
      checks++;
      if (entry.valid_count != ValidCountW'(expected)) begin
        error($sformatf(
              "table image: superblock %0d valid count %0d, L2P maps %0d units into it",
              sb,
              entry.valid_count,
              expected
              ));
      end
      if (held_superblocks.exists(sb) != (entry.state == SB_HELD)) begin
        error($sformatf("table image: superblock %0d is %s, held expected %0d", sb,
                        entry.state.name(), held_superblocks.exists(sb)));
        continue;
      end
      if (entry.state == SB_HELD) begin
        continue;
      end
      // GC erases a victim whose every block has failed without a NAND erase
      if (used.exists(sb) && entry.state != SB_CLOSED &&
          !(gc_touched.num() != 0 && entry.state == SB_RELOCATING) &&
          !(left_relocating.exists(sb) && entry.state == SB_RELOCATING) &&
          !(entry.state == SB_FREE && entry.erase_count != 0 &&
            (all_unretired(sb) & ~failed_blocks(sb) & MaxDies'({NumDies{1'b1}})) == '0)) begin
        error($sformatf(
              "table image: superblock %0d is %s after quiesce, expected closed",
              sb,
              entry.state.name()
              ));
      end
      if (gc_touched.exists(sb) || image_retired.exists(sb)) begin
        continue;
      end
      if (!used.exists(sb) && entry.state != SB_FREE) begin
        error($sformatf(
              "table image: unused superblock %0d is %s, expected free", sb, entry.state.name()));
      end
    end
  endfunction

  // Programs seen at the ports against the pages the placement accounts for
  function void check_programs();
    kind_count.delete();
    seen_programs = 0;
    foreach (chan_events[index]) begin
      mdn_tb_chan_event event_entry;
      mdn_ref_layout layout;
      event_entry = chan_events[index];
      if (!kind_count.exists(event_entry.kind)) begin
        kind_count[event_entry.kind] = 0;
      end
      kind_count[event_entry.kind]++;
      if (event_entry.cmd.op != CH_PROGRAM) begin
        continue;
      end
      if (!layouts.exists(event_entry.cmd.block)) begin
        continue;
      end
      seen_programs++;
      layout = layouts[event_entry.cmd.block];
      checks++;
      case (event_entry.kind)
        mdn_tb_chan_event::KIND_PARITY: begin
          if (layout.role[event_entry.die] != mdn_ref_layout::Parity) begin
            error($sformatf("parity program on a data die: %s", event_entry.describe()));
          end
        end
        mdn_tb_chan_event::KIND_SUMMARY: begin
          if (layout.role[event_entry.die] < 0 ||
              event_entry.cmd.page != summary_rows[event_entry.cmd.block]) begin
            error(
                $sformatf(
                "summary program off the summary row or on a parity die: %s", event_entry.describe()
                ));
          end
        end
        default: begin
          if (layout.role[event_entry.die] < 0) begin
            error($sformatf("data program on a parity die: %s", event_entry.describe()));
          end
        end
      endcase
    end
  endfunction

  // Cycles a die had a command outstanding within a window
  function longint unsigned busy_cycles(int unsigned die, longint unsigned first,
                                        longint unsigned last);
    longint unsigned total;
    total = 0;
    foreach (chan_events[index]) begin
      longint unsigned from;
      longint unsigned till;
      if (chan_events[index].die != die) begin
        continue;
      end
      from = chan_events[index].issue_cycle;
      till = chan_events[index].done ? chan_events[index].done_cycle : last;
      if (from < first) begin
        from = first;
      end
      if (till > last) begin
        till = last;
      end
      if (till > from) begin
        total += till - from;
      end
    end
    return total;
  endfunction

  // Latency of every parity program from the command that supplied the last
  // unit of its stripe, or from the flush that padded it; needs the layouts
  // of a checkpoint
  function void measure_parity();
    parity_samples.delete();
    foreach (chan_events[index]) begin
      mdn_tb_chan_event event_entry;
      mdn_ref_layout layout;
      parity_sample_t sample;
      int unsigned dies[$];
      longint unsigned last_serial;
      bit complete;
      event_entry = chan_events[index];
      if (event_entry.kind != mdn_tb_chan_event::KIND_PARITY || !layouts.exists(
              event_entry.cmd.block
          ) || event_entry.cmd.page >= summary_rows[event_entry.cmd.block]) begin
        continue;
      end
      layout = layouts[event_entry.cmd.block];
      layout.stripe_dies(layout.group_of_die[event_entry.die], dies);
      sample.sb = event_entry.cmd.block;
      sample.row = event_entry.cmd.page;
      sample.die = event_entry.die;
      sample.issue_cycle = event_entry.issue_cycle;
      sample.padded = 1'b0;
      sample.flushed = 1'b0;
      last_serial = 0;
      complete = 1'b1;
      foreach (dies[position]) begin
        for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
          mdn_tb_unit_data unit;
          unit = page_sector(dies[position], sample.sb, sample.row, sector);
          if (unit == null) begin
            complete = 1'b0;
          end else if (unit.is_seed(mdn_tb_unit_data::ZeroSeed)) begin
            sample.padded = 1'b1;
          end else if (unit.is_pattern && model.seed_serial.exists(unit.seed)) begin
            sample.padded = 1'b0;
            if (model.seed_serial[unit.seed] > last_serial) begin
              last_serial = model.seed_serial[unit.seed];
            end
          end
        end
      end
      if (!complete || last_serial == 0) begin
        continue;
      end
      sample.start_cycle = model.serial_cycle[last_serial];
      if (sample.padded) begin
        foreach (model.flush_serials[position]) begin
          longint unsigned flush_cycle;
          flush_cycle = model.serial_cycle[model.flush_serials[position]];
          if (model.flush_serials[position] > last_serial && flush_cycle <= sample.issue_cycle) begin
            sample.flushed = 1'b1;
            if (flush_cycle > sample.start_cycle) begin
              sample.start_cycle = flush_cycle;
            end
            break;
          end
        end
      end
      sample.idle_cycles = (sample.issue_cycle - sample.start_cycle) -
          busy_cycles(sample.die, sample.start_cycle, sample.issue_cycle);
      parity_samples.push_back(sample);
    end
  endfunction

  // Every check of a checkpoint, after quiesce, map clean and table save
  function void check_checkpoint(int unsigned lba_count);
    int unsigned valid[int unsigned];
    longint unsigned last_serial;
    longint unsigned failures;
    $display("check: checkpoint over %0d LBAs", lba_count);
    find_used();
    check_records();
    expected_programs = 0;
    last_serial = 0;
    foreach (used_superblocks[index]) begin
      check_superblock(used_superblocks[index], last_serial);
    end
    check_programs();
    failures = 0;
    foreach (chan_events[index]) begin
      if (chan_events[index].cmd.op == CH_PROGRAM && layouts.exists(chan_events[index].cmd.block) &&
          chan_events[index].status == CST_PROG_FAIL) begin
        failures++;
      end
    end
    checks++;
    if (seen_programs != expected_programs) begin
      error($sformatf(
            "%0d programs issued; placement accounts for %0d pages (%0d of the programs failed)",
            seen_programs,
            expected_programs,
            failures
            ));
    end
    check_l2p(0, lba_count, valid);
    check_table(valid);
    $display(
        "check: %0d superblocks, %0d programs for %0d host units, %0.3f programs per unit",
        used_superblocks.size(), seen_programs, model.host_units_written,
        model.host_units_written == 0 ? 0.0 : real'(seen_programs) / real'(model.host_units_written));
    $display("check: %0d checks, %0d errors", checks, errors);
  endfunction

endclass
