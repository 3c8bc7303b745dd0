# Top-level test failures

Each case below was reduced from a failing top-level test. The expected
result comes from the interface specification and the bench reference model,
never from the design. Cycle numbers are clock cycles from the start of the
test, as the bench prints them. To rerun a case, use the test named in its
heading with the build and seed given.

## 1. APB not ready in the first access after reset

Test `top_registers` (any build, seed 1); the same assertion fires in every
test that reads a register straight after reset.

| | |
|---|---|
| Stimulus | `rst_ni` low for 8 cycles and released between clock edges. In the first cycle after it rises, an APB read of `ID` (0x000) is set up, and its access phase follows in the next cycle. |
| Expected | `pready` high in that access phase. The Reset section says APB works from the first cycle after `rst_ni` rises, and the register map says `pready` is high whenever the block is out of reset. |
| Seen | `pready` low in the first access phase and high one cycle later (bench assertion `a_apb_ready`). |

## 2. Command port open while quiesce is set

Test `top_trim` (proof build, seed 1), and every test that ends in a checkpoint.

| | |
|---|---|
| Stimulus | Start-up, a few commands, drain, then write `CTRL` = `ENABLE` and `QUIESCE`. |
| Expected | `host_cmd_ready_o` low from then on, because `CTRL.QUIESCE` stops host intake. |
| Seen | `host_cmd_ready_o` stays high. |

The Host command port section lists only reset, a clear `CTRL.ENABLE` and a
table that is not ready as reasons for the port not to be ready. If quiesce is
meant to leave intake open and rely on the host stopping, the register map
should say so, and the bench check will change with it.

## 3. Summary pages past the last data page hold zeros

Test `top_trim` (proof build, seed 1).

| | |
|---|---|
| Stimulus | 22 units written, flushed, then quiesce. Superblock 0 closes early with 6 data pages, and its summary row is row 2 with three data dies (1, 2 and 3). |
| Expected | Summary page 0 holds the P2L beats of pages 0 to 5 and all ones after them. Summary pages 1 and 2 cover page sequences from 1,024 up and read as all ones, since a beat past the last data page reads as all ones. |
| Seen | Summary pages 1 and 2 are programmed from the pad handle (four handles 0x140), so they read as zeros. In the default build 119 of the 120 summary pages of every superblock are zeros. |

## 4. Superblock table image packs 41-bit entries

Test `top_seq_write_read` (proof build, seed 1).

| | |
|---|---|
| Stimulus | 200 units written sequentially, then quiesce, `MAP_CLEAN` and `TABLE_SAVE`. |
| Expected | Six 42-bit entries per 32-byte word at `TABLE_BASE`, so superblock 1 is bits 83:42 of word 0, with a valid count of 84 and the closed state. |
| Seen | Read at a 42-bit stride, superblock 1 has a valid count of 42 and a wrong state, and superblock 2 has 8 for 32. Read at a 41-bit stride (the width of `sb_entry_t`), every entry matches. Either the image or the DRAM layout table in the specification must change. The bench reads the specification's stride; `+table_entry_bits=41` reads the design's. |

## 5. A program failure does not exclude the die

Test `top_prog_fail` (proof build, seed 1); also `tr_two_fails` and `top_die_fail_def`.

| | |
|---|---|
| Stimulus | The program of die 2, block 0, page 0 (the first page of data index 1) fails. 64 more units are written and flushed. |
| Expected | The failed block is retired and the die is excluded, because a new superblock leaves out a die that is "excluded after a program failure". `DIE_STATUS` of die 2 shows `EXCLUDED`, and superblock 1 has member mask 0xb. |
| Seen | `DIE_STATUS` of die 2 reads 0x00000000 and superblock 1 has member mask 0xf. With a dead die in the default build, `EXCLUDED` is set after the second failure, and `FAIL_COUNT` reads 0 after two consecutive failures (expected 2). |

## 6. Summary copy starts before the last P2L beat is written

Test `top_backpressure` (proof build, seeds 2 and 3).

| | |
|---|---|
| Stimulus | 40% random backpressure on every port. Superblock 1 fills its 21 data pages, and the last one (die 3, block 1, page 6, LBAs 0x58 to 0x5b) is issued at cycle 92,667. |
| Expected | Summary page 0 beat 20 holds the LBAs 0x5b, 0x5a, 0x59 and 0x58. |
| Seen | The summary copy reads `STAGING_BASE` + 0x100 to 0x140 at cycle 92,825. The staging write of page sequence 20 (`STAGING_BASE` + 0x140) has its write address only at cycle 95,709. The summary page is programmed at cycle 95,730 with beat 20 all ones, the stale beat of the superblock before. With seed 3 the same beat holds data that was never written. |

## 7. Outputs stay high until the first clock edge of a reset

Test `top_random_init` (default build, seed 1, random two-state start).

| | |
|---|---|
| Stimulus | The block starts from random two-state values. `rst_ni` falls at time 1, and the first rising clock edge comes 9 time units later. |
| Expected | No valid or ready output is high while `rst_ni` is low, since the reset is asynchronous. |
| Seen | At the first edge, `chan_cmd_valid_o` of 11 channels, `host_cpl_valid_o`, `dram_awvalid_o`, `dram_rready_o` and the buffer `arvalid`, `awvalid`, `wvalid` and `rready` are high. They clear one edge later. The block's own assertion `mdn_sched_no_ready_in_reset` fires too. |

## 8. Parity program later than 1,200 cycles

Tests `tr_parity_latency` (proof build, seeds 1 to 3) and `tr_pool_full` (default build, seed 1).

| | |
|---|---|
| Stimulus | Buffer read latency 8 to 64 cycles and write response 4 to 48, no channel backpressure, NAND programs of 150 to 400 cycles, `PAD_IDLE` 65,535. In the proof build, two 16 KiB writes, a pause long enough to XOR them, then the 16 KiB write that closes the stripe. |
| Expected | The stripe's parity program within 1,200 cycles of the last write's handshake, with the parity die idle. |
| Seen | 1,428 to 1,523 cycles in the proof build. In `tr_pool_full` (data programs of 90,000 to 100,000 cycles, parity programs of 300, writes at 6 GB/s) one stripe takes 3,507 cycles. The default build meets the target in `top_parity_latency` (1,143 to 1,162 cycles over seeds 1 to 8). |

## 9. Translation rate below one per 8 cycles

Test `top_read_rate` (default build, seed 1); `tr_translation_rate` (seed 2).

| | |
|---|---|
| Stimulus | 2^20 LBAs mapped before the test to pages of the NAND model. DRAM read latency 120 cycles from the address handshake to the first beat, and no backpressure anywhere. 3,000 random single-unit reads are sent as fast as the port takes them. |
| Expected | At most 8 cycles per read at the command port in steady state (reads 1,000 to 3,000). |
| Seen | 8.55 cycles per read (8.53 with seed 2). |

## 10. Host rejection entries do not carry the bare tag

Test `top_rejects` (proof build, seed 1).

| | |
|---|---|
| Stimulus | A read with tag 7 while a write holds tag 7. |
| Expected | An error-log entry with code 2 and information 7, as the error-log table gives the information word as the tag. |
| Seen | Information 0x00070002, which holds the op, the tag (bits 23:16) and the count. |
