// Functional cover points of the top-level bench

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// The coverage script finds the points by this macro's name
`define MDN_TB_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

module mdn_tb_cover
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      host_cmd_fire_i,
    input host_cmd_t host_cmd_i,
    input logic      host_cpl_fire_i,
    input host_cpl_t host_cpl_i,

    input logic       map_valid_i,
    input logic [1:0] map_kind_i,
    input map_op_e    map_op_i,
    input logic       map_hit_i,
    input logic       map_merge_i,
    input logic       map_miss_i,
    input logic       map_gc_fire_i,
    input map_req_t   map_gc_i,

    input logic       err_valid_i[NumErrSrcs],
    input logic       err_ready_i[NumErrSrcs],
    input err_entry_t err_i      [NumErrSrcs],

    input logic         [NumSlots-1:0][1:0] slot_state_i,
    input slot_stripe_t [NumSlots-1:0]      slot_stripe_i,
    input logic                             held_valid_i,
    input logic                             lend_fire_i,

    input logic       prog_fire_i,
    input prog_desc_t prog_i,
    input logic       prog_final_i,
    input logic       prog_cpl_fire_i,
    input prog_cpl_t  prog_cpl_i,

    input logic       job_fire_i,
    input reloc_job_t job_i,
    input logic       gc_unit_fire_i,
    input gc_unit_t   gc_unit_i,

    input logic victim_evt_i,

    input logic credit_throttle_i,
    input logic credit_empty_i,
    input logic credit_wait_i,

    input logic [          1:0] rebuild_state_i,
    input logic                 rebuild_busy_i,
    input logic                 rebuild_resume_i,
    input logic [NumDies-1:0]   die_failed_mask_i,
    input logic                 die_fail_evt_i,
    input logic                 die_declare_valid_i
);

  // Encodings of the map cache's token kind and the rebuild unit's state
  localparam logic [1:0] MapKindRequest = 2'd0;
  localparam logic [1:0] RebuildIdle = 2'd0;
  localparam logic [1:0] RebuildClose = 2'd1;
  localparam logic [1:0] RebuildWalk = 2'd2;
  localparam logic [1:0] RebuildDrain = 2'd3;

  localparam logic [1:0] SlotFree = 2'd0;
  localparam logic [1:0] SlotTaken = 2'd1;
  localparam logic [1:0] SlotHeld = 2'd2;

  // Host read units by where their data came from
  logic unit_read;
  assign unit_read = host_cpl_fire_i && host_cpl_i.kind == CPL_UNIT;

  `MDN_TB_COVER(read_from_nand, unit_read && host_cpl_i.loc == LOC_OWN)
  `MDN_TB_COVER(read_forward_write, unit_read && host_cpl_i.loc == LOC_WRITE)
  `MDN_TB_COVER(read_forward_gc, unit_read && host_cpl_i.loc == LOC_GC)
  `MDN_TB_COVER(read_unmapped, unit_read && host_cpl_i.loc == LOC_UNMAPPED)
  `MDN_TB_COVER(read_uncorrectable, unit_read && host_cpl_i.loc == LOC_UNCORR)

  // Map cache requests by op and hit, merge into a pending miss, or new miss
  logic map_request;
  assign map_request = map_valid_i && map_kind_i == MapKindRequest;

  `MDN_TB_COVER(map_lookup_hit, map_request && map_op_i == MAP_LOOKUP && map_hit_i)
  `MDN_TB_COVER(map_lookup_merge, map_request && map_op_i == MAP_LOOKUP && map_merge_i)
  `MDN_TB_COVER(map_lookup_miss, map_request && map_op_i == MAP_LOOKUP && map_miss_i)
  `MDN_TB_COVER(map_update_hit, map_request && map_op_i == MAP_UPDATE && map_hit_i)
  `MDN_TB_COVER(map_update_merge, map_request && map_op_i == MAP_UPDATE && map_merge_i)
  `MDN_TB_COVER(map_update_miss, map_request && map_op_i == MAP_UPDATE && map_miss_i)
  `MDN_TB_COVER(map_cond_update_hit, map_request && map_op_i == MAP_COND_UPDATE && map_hit_i)
  `MDN_TB_COVER(map_cond_update_merge, map_request && map_op_i == MAP_COND_UPDATE && map_merge_i)
  `MDN_TB_COVER(map_cond_update_miss, map_request && map_op_i == MAP_COND_UPDATE && map_miss_i)

  // Error log entries by source and code, as each unit can report them
  logic [NumErrSrcs-1:0] err_fire;
  for (genvar source = 0; source < NumErrSrcs; source++) begin : gen_err_fire
    assign err_fire[source] = err_valid_i[source] && err_ready_i[source];
  end

`define MDN_TB_COVER_ERR(name, source, err_code) \
  `MDN_TB_COVER(name, err_fire[source] && err_i[source].code == err_code)

  `MDN_TB_COVER_ERR(err_front_range, ERR_SRC_FRONT, ERR_HOST_RANGE)
  `MDN_TB_COVER_ERR(err_front_count, ERR_SRC_FRONT, ERR_HOST_COUNT)
  `MDN_TB_COVER_ERR(err_front_tag, ERR_SRC_FRONT, ERR_HOST_TAG)
  `MDN_TB_COVER_ERR(err_front_op, ERR_SRC_FRONT, ERR_HOST_OP)
  `MDN_TB_COVER_ERR(err_front_axi, ERR_SRC_FRONT, ERR_AXI)
  `MDN_TB_COVER_ERR(err_mapc_axi, ERR_SRC_MAPC, ERR_AXI)
  `MDN_TB_COVER_ERR(err_alloc_axi, ERR_SRC_ALLOC, ERR_AXI)
  `MDN_TB_COVER_ERR(err_alloc_prog_fail, ERR_SRC_ALLOC, ERR_PROG_FAIL)
  `MDN_TB_COVER_ERR(err_alloc_unprotected, ERR_SRC_ALLOC, ERR_UNPROTECTED)
  `MDN_TB_COVER_ERR(err_alloc_lost, ERR_SRC_ALLOC, ERR_LOST)
  `MDN_TB_COVER_ERR(err_alloc_parity_fail, ERR_SRC_ALLOC, ERR_PARITY_FAIL)
  `MDN_TB_COVER_ERR(err_parity_axi, ERR_SRC_PARITY, ERR_AXI)
  `MDN_TB_COVER_ERR(err_sched_prog_fail, ERR_SRC_SCHED, ERR_PROG_FAIL)
  `MDN_TB_COVER_ERR(err_sched_erase_fail, ERR_SRC_SCHED, ERR_ERASE_FAIL)
  `MDN_TB_COVER_ERR(err_sched_uncorr, ERR_SRC_SCHED, ERR_UNCORR)
  `MDN_TB_COVER_ERR(err_sched_die_failed, ERR_SRC_SCHED, ERR_DIE_FAILED)
  `MDN_TB_COVER_ERR(err_sched_spurious_cpl, ERR_SRC_SCHED, ERR_SPURIOUS_CPL)
  `MDN_TB_COVER_ERR(err_sched_rewrite_full, ERR_SRC_SCHED, ERR_REWRITE_FULL)
  `MDN_TB_COVER_ERR(err_meta_axi, ERR_SRC_META, ERR_AXI)
  `MDN_TB_COVER_ERR(err_meta_erase_fail, ERR_SRC_META, ERR_ERASE_FAIL)
  `MDN_TB_COVER_ERR(err_gc_axi, ERR_SRC_GC, ERR_AXI)
  `MDN_TB_COVER_ERR(err_gc_lost, ERR_SRC_GC, ERR_LOST)
  `MDN_TB_COVER_ERR(err_gc_pinned, ERR_SRC_GC, ERR_GC_PINNED)
  `MDN_TB_COVER_ERR(err_gc_not_empty, ERR_SRC_GC, ERR_NOT_EMPTY)
  `MDN_TB_COVER_ERR(err_recon_axi, ERR_SRC_RECON, ERR_AXI)
  `MDN_TB_COVER_ERR(err_recon_uncorr, ERR_SRC_RECON, ERR_UNCORR)

`undef MDN_TB_COVER_ERR

  // Parity slots
  logic [NumSlots-1:0] slot_free;
  logic [NumSlots-1:0] slot_taken;
  logic [NumSlots-1:0] slot_held;
  logic [NumSlots-1:0] slot_unprotected;
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    assign slot_free[slot] = slot_state_i[slot] == SlotFree;
    assign slot_taken[slot] = slot_state_i[slot] == SlotTaken;
    assign slot_held[slot] = slot_state_i[slot] == SlotHeld;
    assign slot_unprotected[slot] = slot_stripe_i[slot].valid && slot_stripe_i[slot].unprotected;
  end

  `MDN_TB_COVER(slot_any_taken, slot_taken != '0)
  `MDN_TB_COVER(slot_any_held, slot_held != '0)
  `MDN_TB_COVER(slot_none_free, slot_free == '0)
  `MDN_TB_COVER(slot_held_none_free, slot_held != '0 && slot_free == '0)
  `MDN_TB_COVER(slot_quarter_lent, lend_fire_i)
  `MDN_TB_COVER(slot_quarter_lent_while_held, lend_fire_i && slot_held != '0)
  `MDN_TB_COVER(slot_unprotected_stripe, slot_unprotected != '0)

  // Program failures of a stripe's last data page and of parity pages. The
  // lookups into the bench's own tables are registered, so those points
  // land one cycle after the completion.
  bit   final_data[page_addr_t];
  logic prog_failed;
  logic final_data_failed_q;
  assign prog_failed = prog_cpl_fire_i && prog_cpl_i.status != PS_OK;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_data.delete();
      final_data_failed_q <= 1'b0;
    end else begin
      final_data_failed_q <= prog_failed && prog_cpl_i.desc.kind == PK_DATA &&
          final_data.exists(prog_cpl_i.desc.addr);
      if (prog_fire_i && prog_i.kind == PK_DATA && prog_final_i) begin
        final_data[prog_i.addr] = 1'b1;
      end
      if (prog_cpl_fire_i && prog_cpl_i.desc.kind == PK_DATA) begin
        final_data.delete(prog_cpl_i.desc.addr);
      end
    end
  end

  `MDN_TB_COVER(prog_fail_data, prog_failed && prog_cpl_i.desc.kind == PK_DATA)
  `MDN_TB_COVER(prog_fail_last_data_page, final_data_failed_q)
  `MDN_TB_COVER(prog_fail_parity, prog_failed && prog_cpl_i.desc.kind == PK_PARITY)
  `MDN_TB_COVER(prog_fail_parity_slot_held,
                prog_failed && prog_cpl_i.desc.kind == PK_PARITY && held_valid_i)
  `MDN_TB_COVER(prog_fail_gc_stream, prog_failed && prog_cpl_i.desc.stream == STREAM_GC)

  // Relocation jobs by kind
  // GC picks its victims inside the unit, so the victim point watches its pick event
  `MDN_TB_COVER(job_victim, victim_evt_i)
  `MDN_TB_COVER(job_rebuild, job_fire_i && job_i.kind == JOB_REBUILD)
  `MDN_TB_COVER(job_repair, job_fire_i && job_i.kind == JOB_REPAIR)

  // Host writes and trims of an LBA whose relocation is in flight, from the
  // hand-over to the GC stream until the conditional map update is sent
  int unsigned relocating[int unsigned];
  logic write_meets_relocation_q;
  logic trim_meets_relocation_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relocating.delete();
      write_meets_relocation_q <= 1'b0;
      trim_meets_relocation_q <= 1'b0;
    end else begin
      bit meets;
      meets = 1'b0;
      if (host_cmd_fire_i) begin
        for (int unsigned unit = 0; unit < host_cmd_i.count; unit++) begin
          if (relocating.exists(host_cmd_i.lba + unit)) begin
            meets = 1'b1;
          end
        end
      end
      write_meets_relocation_q <= meets && host_cmd_i.op == HOST_WRITE;
      trim_meets_relocation_q <= meets && host_cmd_i.op == HOST_TRIM;
      if (gc_unit_fire_i && !gc_unit_i.lost) begin
        relocating[gc_unit_i.lba] = relocating.exists(gc_unit_i.lba) ?
            relocating[gc_unit_i.lba] + 1 : 1;
      end
      if (map_gc_fire_i && map_gc_i.op == MAP_COND_UPDATE && relocating.exists(map_gc_i.lba)) begin
        if (relocating[map_gc_i.lba] <= 1) begin
          relocating.delete(map_gc_i.lba);
        end else begin
          relocating[map_gc_i.lba]--;
        end
      end
    end
  end

  `MDN_TB_COVER(write_meets_relocation, write_meets_relocation_q)
  `MDN_TB_COVER(trim_meets_relocation, trim_meets_relocation_q)

  // Credits. The throttle input counts only while the host stream is enabled, because the
  // free count reads zero until the table is initialized.
  `MDN_TB_COVER(credit_zero, credit_throttle_i && credit_empty_i)
  `MDN_TB_COVER(credit_host_waits, credit_wait_i)

  // Rebuild states, a second failure during a rebuild and a reset in one
  logic [$clog2(NumDies+1)-1:0] failed_count;
  logic rebuild_seen_q;
  logic reset_in_rebuild;

  assign failed_count = $countones(die_failed_mask_i);

  always @(posedge clk_i) begin
    rebuild_seen_q <= rst_ni ? rebuild_busy_i : rebuild_seen_q;
  end

  assign reset_in_rebuild = !rst_ni && rebuild_seen_q;

  `MDN_TB_COVER(rebuild_idle, rebuild_state_i == RebuildIdle)
  `MDN_TB_COVER(rebuild_close, rebuild_state_i == RebuildClose)
  `MDN_TB_COVER(rebuild_walk, rebuild_state_i == RebuildWalk)
  `MDN_TB_COVER(rebuild_drain, rebuild_state_i == RebuildDrain)
  `MDN_TB_COVER(rebuild_second_failure,
                rebuild_busy_i && (die_fail_evt_i || die_declare_valid_i))
  `MDN_TB_COVER(rebuild_two_dies_failed, failed_count >= 2)
  `MDN_TB_COVER(rebuild_resume_from_checkpoint, rebuild_resume_i)
  `MDN_TB_COVER(die_failed_by_threshold, die_fail_evt_i)
  `MDN_TB_COVER(die_declared_by_firmware, die_declare_valid_i)

  // The reset itself is the event here, so this point has no disable
  reset_mid_rebuild: cover property (@(posedge clk_i) reset_in_rebuild);

endmodule

`undef MDN_TB_COVER
