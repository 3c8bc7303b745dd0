// Placement of pages in one superblock

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_ref_layout;

  localparam int Unused = -1;
  localparam int Parity = -2;

  int unsigned num_dies;
  int unsigned group_width;
  logic [mdn_pkg::MaxDies-1:0] member;
  int unsigned rotation;

  // Data index of each die, or Parity or Unused
  int role[];

  // Dies in placement order of one row: data dies by data index
  int unsigned data_dies[$];

  // Parity die of each group; groups with fewer than two members have none
  int parity_of_group[];
  int group_of_die[];
  int unsigned data_per_row;

  function new(int unsigned num_dies = mdn_pkg::NumDies,
               int unsigned group_width = mdn_pkg::GroupWidth);
    this.num_dies = num_dies;
    this.group_width = group_width;
  endfunction

  function int unsigned num_groups();
    return (num_dies + group_width - 1) / group_width;
  endfunction

  function void build(logic [mdn_pkg::MaxDies-1:0] member, int unsigned rotation);
    this.member = member;
    this.rotation = rotation;
    role = new[num_dies];
    group_of_die = new[num_dies];
    parity_of_group = new[num_groups()];
    data_dies.delete();
    foreach (role[die]) begin
      role[die] = Unused;
      group_of_die[die] = die / group_width;
    end
    for (int unsigned group = 0; group < num_groups(); group++) begin
      int unsigned first;
      int unsigned members;
      int parity_die;
      first   = group * group_width;
      members = 0;
      for (int unsigned die = first; die < first + group_width && die < num_dies; die++) begin
        if (member[die]) begin
          members++;
        end
      end
      parity_of_group[group] = Unused;
      if (members < 2) begin
        continue;
      end

      // Parity at position r, or the next member above it, wrapping in the group
      parity_die = Unused;
      for (int unsigned step = 0; step < group_width; step++) begin
        int unsigned position;
        position = (rotation + step) % group_width;
        if (first + position < num_dies && member[first+position]) begin
          parity_die = first + position;
          break;
        end
      end
      parity_of_group[group] = parity_die;
      role[parity_die] = Parity;

      // Data members in ascending die order
      for (int unsigned die = first; die < first + group_width && die < num_dies; die++) begin
        if (member[die] && die != parity_die) begin
          role[die] = data_dies.size();
          data_dies.push_back(die);
        end
      end
    end
    data_per_row = data_dies.size();
  endfunction

  function bit is_member(int unsigned die);
    return role[die] != Unused;
  endfunction

  function longint unsigned page_seq(int unsigned row, int unsigned die);
    return longint'(row) * data_per_row + longint'(role[die]);
  endfunction

  // Data dies of the stripe of one group
  function void stripe_dies(int unsigned group, ref int unsigned dies[$]);
    dies.delete();
    foreach (data_dies[index]) begin
      if (group_of_die[data_dies[index]] == group) begin
        dies.push_back(data_dies[index]);
      end
    end
  endfunction

  // Summary pages needed for a number of data pages
  function int unsigned summary_pages(longint unsigned data_pages);
    return int'((data_pages + 1023) / 1024);
  endfunction

endclass
