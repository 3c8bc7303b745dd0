// Data buffer contents, addressed by handle

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_buffer;

  localparam int unsigned BeatsPerUnit = mdn_tb_unit_data::BeatsPerUnit;

  logic [39:0] base;
  logic [63:0] seed_of[int unsigned];
  logic [127:0] beats[logic [35:0]];
  int unsigned raw_count[int unsigned];
  int unsigned out_of_range;

  function new();
    base = '0;
  endfunction

  function bit handle_of(logic [39:0] addr, output int unsigned handle);
    logic [39:0] offset;
    if (addr < base) begin
      handle = 0;
      return 1'b0;
    end
    offset = addr - base;
    handle = int'(offset >> 12);
    return offset < (40'd1 << 32);
  endfunction

  function logic [39:0] addr_of(int unsigned handle, int unsigned index);
    return base + (40'(handle) << 12) + 40'(index * 16);
  endfunction

  // Set a whole unit, as the host driver or a NAND read does
  function void set_unit(int unsigned handle, mdn_tb_unit_data data);
    clear_raw(handle);
    if (data.is_pattern) begin
      seed_of[handle] = data.seed;
    end else begin
      seed_of.delete(handle);
      for (int unsigned index = 0; index < BeatsPerUnit; index++) begin
        beats[addr_of(handle, index)>>4] = data.words[index];
      end
      raw_count[handle] = BeatsPerUnit;
    end
  endfunction

  function void set_seed(int unsigned handle, logic [63:0] seed);
    clear_raw(handle);
    seed_of[handle] = seed;
  endfunction

  function void clear_raw(int unsigned handle);
    if (raw_count.exists(handle) && raw_count[handle] != 0) begin
      for (int unsigned index = 0; index < BeatsPerUnit; index++) begin
        beats.delete(addr_of(handle, index) >> 4);
      end
    end
    raw_count.delete(handle);
  endfunction

  // Content of a unit as it stands now
  function mdn_tb_unit_data get_unit(int unsigned handle);
    logic [127:0] words[];
    if (seed_of.exists(handle) && (!raw_count.exists(handle) || raw_count[handle] == 0)) begin
      return mdn_tb_unit_data::from_seed(seed_of[handle]);
    end
    words = new[BeatsPerUnit];
    for (int unsigned index = 0; index < BeatsPerUnit; index++) begin
      words[index] = read_beat(addr_of(handle, index));
    end
    return mdn_tb_unit_data::from_words(words);
  endfunction

  function bit holds_seed(int unsigned handle, logic [63:0] seed);
    mdn_tb_unit_data unit;
    unit = get_unit(handle);
    return unit.is_seed(seed);
  endfunction

  // Beats that nobody wrote read as a value no test expects
  function logic [127:0] read_beat(logic [39:0] addr);
    int unsigned handle;
    logic [35:0] key;
    key = addr >> 4;
    if (beats.exists(key)) begin
      return beats[key];
    end
    if (handle_of(addr, handle) && seed_of.exists(handle)) begin
      return mdn_tb_pattern::beat(seed_of[handle], (addr >> 4) & 8'hFF);
    end
    return {32'hBAD0_0000 | 32'(addr[35:4]), 32'h5A5A_A5A5, 32'(addr[35:4]), 32'hC3C3_3C3C};
  endfunction

  function void write_beat(logic [39:0] addr, logic [127:0] data, logic [15:0] strb);
    int unsigned handle;
    logic [35:0] key;
    logic [127:0] merged;
    if (!handle_of(addr, handle)) begin
      out_of_range++;
      report_error($sformatf(
                   "buffer: write at %010h outside the handle space (base %010h)", addr, base));
      return;
    end
    key = addr >> 4;
    check_not_held(handle, "AXI write");
    merged = read_beat(addr);
    for (int unsigned lane = 0; lane < 16; lane++) begin
      if (strb[lane]) begin
        merged[lane*8+:8] = data[lane*8+:8];
      end
    end
    if (!beats.exists(key)) begin
      if (!raw_count.exists(handle)) begin
        raw_count[handle] = 0;
      end
      raw_count[handle]++;
    end
    beats[key] = merged;
  endfunction

endclass
