// NAND dies

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_nand;

  typedef struct {
    int unsigned die;
    int unsigned block;
    int unsigned page;
    int unsigned sector;
  } location_t;

  // Contents, keyed by die, block and page
  mdn_tb_nand_page       pages[longint unsigned];
  bit                    block_pages[int unsigned][longint unsigned];
  location_t             seed_where[logic                     [63:0]][$];
  bit                    die_dead[int unsigned];

  // Faults at one address or on one die
  bit                    program_fail_at[longint unsigned];
  bit                    program_fail_blank_at[longint unsigned];
  int unsigned           program_fails_on_die[int unsigned];
  bit                    erase_fail_at[longint unsigned];
  logic            [3:0] read_uncorr_at[longint unsigned];
  bit                    read_corr_high_at[longint unsigned];

  // Random faults, in parts per million of operations
  int unsigned           program_fail_ppm;
  int unsigned           erase_fail_ppm;
  int unsigned           read_uncorr_ppm;

  // Blocks from this index up hold data written before the test, where no
  // page has been programmed since
  int unsigned           premapped_from                                   = '1;

  // Counters
  int unsigned           programs;
  int unsigned           program_failures;
  int unsigned           reads;
  int unsigned           erased_reads;
  int unsigned           erases;
  int unsigned           violations;

  static function longint unsigned key(int unsigned die, int unsigned block, int unsigned page);
    return (longint'(die) << 32) | (longint'(block) << 12) | longint'(page);
  endfunction

  function bit is_programmed(int unsigned die, int unsigned block, int unsigned page);
    return pages.exists(key(die, block, page));
  endfunction

  function mdn_tb_nand_page get_page(int unsigned die, int unsigned block, int unsigned page);
    longint unsigned page_key;
    page_key = key(die, block, page);
    if (pages.exists(page_key)) begin
      return pages[page_key];
    end
    return null;
  endfunction

  // Readable locations of a pattern seed
  function int unsigned find_seed(logic [63:0] seed, output location_t where);
    if (!seed_where.exists(seed) || seed_where[seed].size() == 0) begin
      return 0;
    end
    where = seed_where[seed][0];
    return seed_where[seed].size();
  endfunction

  static function logic [63:0] premapped_seed(int unsigned die, int unsigned block,
                                              int unsigned page, int unsigned sector);
    logic [63:0] value;
    value = {8'h2C, 8'(die), 12'(block), 10'(page), 2'(sector), 24'h5EED01};
    return value ^ (value << 21) ^ 64'h0123_4567_89AB_CDEF;
  endfunction

  function bit draw(int unsigned ppm);
    if (ppm == 0) begin
      return 1'b0;
    end
    return $urandom_range(999_999) < ppm;
  endfunction

  // Program a page with data captured when the command was issued
  function mdn_pkg::chan_status_e program_page(int unsigned die, int unsigned block,
                                               int unsigned page, mdn_tb_unit_data data[4],
                                               longint unsigned cycle);
    longint unsigned page_key;
    mdn_tb_nand_page entry;
    bit fail;
    page_key = key(die, block, page);
    programs++;
    if (pages.exists(page_key)) begin
      violations++;
      report_error(
          $sformatf(
          "nand: die %0d block %0d page %0d programmed twice without an erase", die, block, page));
    end
    fail = die_dead.exists(die) || draw(program_fail_ppm);
    if (program_fail_at.exists(page_key)) begin
      program_fail_at.delete(page_key);
      fail = 1'b1;
    end
    if (program_fails_on_die.exists(die) && program_fails_on_die[die] != 0) begin
      program_fails_on_die[die]--;
      fail = 1'b1;
    end
    entry = new();
    entry.failed = fail;
    entry.blank = fail && program_fail_blank_at.exists(page_key);
    entry.program_cycle = cycle;
    for (int unsigned sector = 0; sector < 4; sector++) begin
      entry.sector[sector] = data[sector];
    end
    pages[page_key] = entry;
    block_pages[block][page_key] = 1'b1;
    if (fail) begin
      program_failures++;
      return mdn_pkg::CST_PROG_FAIL;
    end
    for (int unsigned sector = 0; sector < 4; sector++) begin
      if (data[sector].is_pattern) begin
        location_t where;
        where = '{die: die, block: block, page: page, sector: sector};
        seed_where[data[sector].seed].push_back(where);
      end
    end
    return mdn_pkg::CST_OK;
  endfunction

  // Read sectors; an erased page reads as all ones
  function mdn_pkg::chan_status_e read_page(int unsigned die, int unsigned block, int unsigned page,
                                            logic [3:0] mask, output mdn_tb_unit_data data[4],
                                            output logic [3:0] uncorr);
    longint unsigned page_key;
    mdn_pkg::chan_status_e status;
    page_key = key(die, block, page);
    reads++;
    uncorr = '0;
    status = mdn_pkg::CST_OK;
    for (int unsigned sector = 0; sector < 4; sector++) begin
      data[sector] = null;
    end
    if (die_dead.exists(die)) begin
      uncorr = mask;
      return mdn_pkg::CST_UNCORR;
    end
    if (!pages.exists(page_key) && block >= premapped_from) begin
      for (int unsigned sector = 0; sector < 4; sector++) begin
        data[sector] = mask[sector] ?
            mdn_tb_unit_data::from_seed(premapped_seed(die, block, page, sector)) : null;
      end
      return status;
    end
    if (!pages.exists(page_key)) begin
      erased_reads++;
      for (int unsigned sector = 0; sector < 4; sector++) begin
        data[sector] = mdn_tb_unit_data::erased();
      end
      return status;
    end
    if (pages[page_key].blank) begin
      for (int unsigned sector = 0; sector < 4; sector++) begin
        data[sector] = mask[sector] ? mdn_tb_unit_data::erased() : null;
      end
      return status;
    end
    if (pages[page_key].failed) begin
      uncorr = mask;
    end else begin
      if (read_uncorr_at.exists(page_key)) begin
        uncorr = read_uncorr_at[page_key] & mask;
      end
      for (int unsigned sector = 0; sector < 4; sector++) begin
        if (mask[sector] && draw(read_uncorr_ppm)) begin
          uncorr[sector] = 1'b1;
        end
      end
    end
    for (int unsigned sector = 0; sector < 4; sector++) begin
      if (mask[sector] && !uncorr[sector]) begin
        data[sector] = pages[page_key].sector[sector];
      end
    end
    if (uncorr != '0) begin
      status = mdn_pkg::CST_UNCORR;
    end else if (read_corr_high_at.exists(page_key)) begin
      status = mdn_pkg::CST_CORR_HIGH;
    end
    return status;
  endfunction

  function mdn_pkg::chan_status_e erase_block(int unsigned die, int unsigned block);
    longint unsigned block_key;
    bit fail;
    erases++;
    for (int unsigned page = 0; page < mdn_pkg::PagesPerBlock; page++) begin
      longint unsigned page_key;
      page_key = key(die, block, page);
      if (pages.exists(page_key)) begin
        if (!pages[page_key].failed) begin
          for (int unsigned sector = 0; sector < 4; sector++) begin
            forget(pages[page_key].sector[sector], die, block, page, sector);
          end
        end
        pages.delete(page_key);
        if (block_pages.exists(block)) begin
          block_pages[block].delete(page_key);
        end
      end
    end
    block_key = key(die, block, 0);
    fail = die_dead.exists(die) || draw(erase_fail_ppm);
    if (erase_fail_at.exists(block_key)) begin
      erase_fail_at.delete(block_key);
      fail = 1'b1;
    end
    return fail ? mdn_pkg::CST_ERASE_FAIL : mdn_pkg::CST_OK;
  endfunction

  function void forget(mdn_tb_unit_data data, int unsigned die, int unsigned block,
                       int unsigned page, int unsigned sector);
    if (!data.is_pattern || !seed_where.exists(data.seed)) begin
      return;
    end
    for (int index = 0; index < seed_where[data.seed].size(); index++) begin
      location_t where;
      where = seed_where[data.seed][index];
      if (where.die == die && where.block == block && where.page == page &&
          where.sector == sector) begin
        seed_where[data.seed].delete(index);
        index--;
      end
    end
  endfunction

  // Programmed pages of one block over every die
  function void pages_in_block(int unsigned block, ref longint unsigned keys[$]);
    longint unsigned page_key;
    keys.delete();
    if (!block_pages.exists(block) || !block_pages[block].first(page_key)) begin
      return;
    end
    do begin
      keys.push_back(page_key);
    end while (block_pages[block].next(page_key));
  endfunction

  static function int unsigned die_of_key(longint unsigned page_key);
    return int'(page_key >> 32);
  endfunction

  static function int unsigned page_of_key(longint unsigned page_key);
    return int'(page_key & 64'hFFF);
  endfunction

  // Store a page directly, to prepare a drive that was written before
  function void preload(int unsigned die, int unsigned block, int unsigned page,
                        mdn_tb_unit_data data[4]);
    void'(program_page(die, block, page, data, 0));
    programs--;
  endfunction

endclass
