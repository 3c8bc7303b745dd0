// Sparse DRAM contents

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_mem;

  typedef struct {
    logic [39:0]  base;
    logic [39:0]  limit;
    logic [127:0] value;
  } fill_t;

  string                   name;
  logic            [127:0] beats[logic     [35:0]];

  // L2P region of a drive written before the test, computed on demand
  logic            [ 39:0] l2p_base;
  longint unsigned         premapped;
  fill_t                   fills      [$];
  logic            [127:0] unwritten;

  function new(string name);
    this.name = name;
    unwritten = {4{32'hDEAD_BEEF}};
  endfunction

  // Fill a region with one beat value, as firmware would with a memset
  function void fill(logic [39:0] base, longint unsigned bytes, logic [127:0] value);
    fill_t region;
    logic [35:0] key;
    logic [35:0] last;
    region.base  = base;
    region.limit = base + bytes;
    region.value = value;
    fills.push_back(region);
    last = (region.limit - 1) >> 4;

    // Drop older beats inside the region
    key  = base >> 4;
    if (!beats.exists(key) && !beats.next(key)) begin
      return;
    end
    while (key <= last) begin
      logic [35:0] doomed;
      bit more;
      doomed = key;
      more   = beats.next(key);
      beats.delete(doomed);
      if (!more) begin
        break;
      end
    end
  endfunction

  function logic [127:0] read_beat(logic [39:0] addr);
    logic [35:0] key;
    key = addr >> 4;
    if (beats.exists(key)) begin
      return beats[key];
    end
    if (premapped != 0 && addr >= l2p_base && addr < l2p_base + premapped * 4) begin
      logic [127:0] value;
      for (int unsigned slot = 0; slot < 4; slot++) begin
        value[slot*32+:32] = premapped_entry(((addr - l2p_base) >> 2) - addr[3:2] + slot);
      end
      return value;
    end
    for (int index = fills.size() - 1; index >= 0; index--) begin
      if (addr >= fills[index].base && addr < fills[index].limit) begin
        return fills[index].value;
      end
    end
    return unwritten;
  endfunction

  function void write_beat(logic [39:0] addr, logic [127:0] data, logic [15:0] strb);
    logic [127:0] merged;
    merged = read_beat(addr);
    for (int unsigned lane = 0; lane < 16; lane++) begin
      if (strb[lane]) begin
        merged[lane*8+:8] = data[lane*8+:8];
      end
    end
    beats[addr>>4] = merged;
  endfunction

  // Location of a premapped LBA: spread over every die, then sectors, pages
  // and blocks, starting at the upper half of the superblocks
  static function logic [31:0] premapped_entry(longint unsigned lba);
    mdn_pkg::l2p_entry_t entry;
    longint unsigned rest;
    entry.die = lba % mdn_pkg::NumDies;
    rest = lba / mdn_pkg::NumDies;
    entry.sector = rest % 4;
    rest = rest / 4;
    entry.page = rest % (mdn_pkg::PagesPerBlock - 1);
    rest = rest / (mdn_pkg::PagesPerBlock - 1);
    entry.block = mdn_pkg::NumBlocks / 2 + rest;
    return entry;
  endfunction

  function logic [31:0] read32(logic [39:0] addr);
    logic [127:0] data;
    data = read_beat(addr);
    return data[addr[3:2]*32+:32];
  endfunction

  function void write32(logic [39:0] addr, logic [31:0] value);
    logic [127:0] data;
    data = '0;
    data[addr[3:2]*32+:32] = value;
    write_beat(addr, data, 16'hF << (addr[3:2] * 4));
  endfunction

  // Read and write whole little-endian structures of several beats
  function void read_bits(logic [39:0] addr, int unsigned beat_count, ref logic [1023:0] value);
    value = '0;
    for (int unsigned index = 0; index < beat_count; index++) begin
      value[index*128+:128] = read_beat(addr + index * 16);
    end
  endfunction

  function void write_bits(logic [39:0] addr, int unsigned beat_count, logic [1023:0] value);
    for (int unsigned index = 0; index < beat_count; index++) begin
      write_beat(addr + index * 16, value[index*128+:128], '1);
    end
  endfunction

endclass
