# Top-level test failures

Each case below was reduced from a failing top-level test. The expected
result comes from the interface specification and the bench reference model,
never from the design. Cycle numbers are clock cycles from the start of the
test, as the bench prints them. To rerun a case, use the test named in its
heading with the build and seed given.

## Open

### 1. Parity program late at the edge of the buffer latency bound

Tests `top_parity_edge` (default build, seed 1) and `top_parity_edge_proof`
(proof build, seed 1).

| | |
|---|---|
| Stimulus | Buffer read latency 4 to 8 cycles and write response 120 to 124, so read plus write response stays within the 128 cycles of the bound. No channel backpressure, NAND programs of 150 to 400 cycles, `PAD_IDLE` 65,535. A 16 KiB write, then a flush two cycles later. |
| Expected | The stripe's parity program within 1,200 cycles of the flush handshake, with the parity die idle. |
| Seen | 1,252 cycles in the default build (parity on die 48, row 0) and 1,207 in the proof build. Stripes filled by host data alone take 1,178 to 1,184 cycles under the same latencies. |

## Resolved

These cases failed in earlier runs and pass now.

| Case | Resolution |
|---|---|
| APB not ready in the first access after reset | The specification now allows `pready` low for the two cycles in which the internal reset is released. |
| Command port open while `CTRL.QUIESCE` is set | The port now closes on quiesce, as the specification states. |
| Summary pages past the last data page hold zeros | The specification now makes the data pages after the needed summary pages pad pages of zeros. |
| Table image packed at a 41-bit stride | The specification now gives 41-bit entries. |
| A program failure does not exclude the die | The die is now excluded, and `DIE_STATUS` counts consecutive failures. |
| Summary copy read a staging beat before its write (`top_backpressure`, proof build, seeds 2 and 3) | The copy now waits until no P2L beat is pending. |
| Translation rate 8.55 cycles per read | Now 7.73. |
| Parity program after 1,428 to 1,523 cycles in the proof build | Now 1,171 at most. |
| Host rejection entries not carrying the bare tag | The specification now gives op, tag and count in the information word. |
| Outputs high until the first clock edge of a reset, from a random start | The reset now clears the outputs at once. |
| Parity program 3,507 cycles late while long data programs fill the pool (`tr_pool_full`) | Now 1,136 at most. |
| Channel completions stop once a rebuild job and a reconstruction meet (`top_rb_degraded_read`, `top_rb_rebuild`, proof build) | A read whose reconstruction requests find the scheduler's queue full is now held with its pool entry and sends them later, so completions never wait for the reconstruction port. All 160 commands of `top_rb_degraded_read` seed 1 now complete. |
| Quiesce while a victim relocates: every GC row took a superblock and IDLE never came (`top_gc_quiesce`) | The GC stream now closes on quiesce only once the GC unit has nothing more to place. |
| Uncorrectable GC source read fired the GC unit's assertion (`top_gc_uncorr_source`) | Reconstruction results now name their sector in every completion. |
| A second parity failure while a slot is held logged no error 9 (`top_rb_parity_second`) | The design logs error 11 for the held slot and error 9 for the second stripe. The bench expected error 11 twice, and it compared stripes of superblock 0 after GC had erased it, whose parity pages stay on the retired block. Both checks now follow the specification. `alloc_parsecond` fails the second parity program while the first hold is still owed and a third once the hold is shown. |
| GC stripes padded at group width 32 with 128 GC handles: rows 4 and 5 of the GC superblock held 4 and 16 relocated units with 120 and 108 pad units (`top_hz_gc_wide_fill`, deep build, seed 1) | GC handles now return once their page has programmed and been read for parity. Only the job's last stripe holds pad units (20 relocated units and 104 pad units). |
| Reconstruction AXI entry with an information word of zero after a SLVERR on beat 2 or a DECERR on beat 5 of its record read (`top_hz_recon_axi_error`, proof build, seeds 1 and 2) | The entry now carries the response of the burst's first failing beat (2 and 3) with the burst's ID. |
| GC assertion when a GC read is reconstructed, in the proof and default builds (`top_rb_degraded_read`, `top_rb_degraded_read_def`) | Reconstruction results now name their sector in every completion, so the GC unit clears the sector it waited for. |
| GC relocated full victims without end after the host writes stopped (`top_gc_wear_credit_tight`, proof build, seed 1): each pass at a free count equal to `GC_START` found one closed superblock, with all 84 units valid, and picked it | A normal victim is now picked only if its valid count is at most the gain limit (interface guide, Garbage collection), and GC shows `STATUS.GC_NO_SPACE` when no victim can give space. GC settles in both seeds. |

## Open questions

The GC tests predict what the specification leaves open as follows. Each
answer is an assumption until the specification states it.

| Question | Assumption in the bench |
|---|---|
| When is a victim picked, seen from the ports? | At the GC unit's read of the superblock record on the DRAM port (ID bits [5:4] = 2). The scan result may be older by the window `4 x 3 x SbWords + 300` cycles (one pass at the slowest scan rate, four times over, plus the claim). |
| What valid count did the scan see? | Map updates are not visible, so the model bounds each count over the window from the LBA history and the die contents. A pick fails only when another superblock, closed throughout the window, comes surely ahead of it. |
| What is the credit balance when the free count first falls to `GC_THRESHOLD`? | Not stated. The model sums each victim's grant, `4 x data_pages - valid_count`, within the valid-count bounds, and prints it without a check. |
| Is reconstruction part of the block? | The interface guide (Read) still says it is not and answers such a host read with loc 4, while the design guide lists the reconstruction unit and its guide takes host and GC reads. `top_read_fault` now expects the host read rebuilt from its stripe (loc 0, error 7 logged), and `top_gc_uncorr_source` runs with `+recon` and expects the sector rebuilt from its stripe. Without `+recon` it expects the sector lost (L2P `0xFFFF_FFFE`, error 10 with the LBA, host reads uncorrectable). |
| Are erase counts of a loaded table image used by the free candidate and the spread? | Yes. The wear-leveling tests load free entries with erase counts 0 and 20. Retired entries take no part in the spread. |
| Can a GC address read meet a queued program of the same page at the top level? | Not with GC alone: a superblock is pickable only after its summary row has programmed. The test picks an early-closed superblock at once under slow programs and fails on any NAND read of an erased page. |
| Is a victim picked that frees nothing? | The guides pick a victim while the free count is at or below `GC_START`, also one whose every unit is valid. A drive whose valid data leaves exactly `GC_START` superblocks free then relocates full victims for ever while idle (seen in `top_gc_fill` with 160 LBAs, 8 superblocks and `GC_START` 4). The fill now uses `GC_START` 3 and `GC_THRESHOLD` 2, which its compacted drive stays above. |
| How are flagged superblocks of the main-path tests handled once GC is in? | GC picks them whatever the free count, so those tests now see erases. The checkpoint leaves superblocks that were erased or filled by GC to the online stripe check and the L2P check. `GC_START` is written 0 in every test that does not set it, because its reset value 8 would start GC at once in the proof build. |
| Which sectors does a second failure in the same group lose? | Every sector whose only copies sit in stripes that hold both failed dies (or another erasure), decided when the rebuilds have settled. While the second failure is new, reads of the group may return the data or uncorrectable, and data is always checked. |
| Does a failed parity page whose slot is held count as an erasure? | No, the held slot stands in. The model leaves such a sector open (data or uncorrectable) unless the test knows the slot is held, as `top_rb_parity_held` does. |
| What may firmware do at a reset without quiesce? | The map and the table are not consistent then, and the specification promises only that the checkpoint names committed work. `top_rb_reset_abrupt` cleans the map and saves the table while the rebuild runs, without `CTRL.QUIESCE`, reads the checkpoint first and resumes from it. |
| Does an uncorrectable read count toward `FAIL_THRESHOLD`? | The ports say yes: four uncorrectable reads of die 5 in a row declared it failed (error 8) in the narrow build. The tests that make many reads uncorrectable without a failed die set `FAIL_THRESHOLD` to 255. |
| What does "relocated promptly" mean for a flagged superblock above `GC_START`? | Picked within four times the GC model's pick window plus 2,000 cycles after its summary row reports (3,296 cycles in the proof build). Seen: 60 to 74 cycles. |
| Which completion bound holds while GC relocates a victim whose source reads need reconstruction, with no failed die? | The failed-die bound of the interface guide (Performance), 150,000 cycles for commands of one to eight units. A read of more than eight units is measured apart. |
| How long may a rebuild take with no host traffic? | Twice the sum of, for each valid sector of the failed die, W - 1 member XORs, a write-out and one XOR in its GC stripe at 256 cycles each, and a read and a program at the slowest NAND times, plus 2,000 cycles per superblock for its job, plus four program times and 2,000 cycles each for the early closes. `top_hz_rb_idle_close` prints the bound with the run. |
| Does the parity unit's AXI error entry carry the response? | The parity unit guide gives the handle and the read or write bit only, so `top_hz_recon_axi_error` checks those for a member read in the buffer and the response only for the record read on the DRAM port. |
| What does a rebuild do when no superblock can hold data? | Not stated. Two parity failures on dies 0 and 2 excluded both from new superblocks, and with die 3 failed every new superblock had one member and no data position, so the rebuild of `top_hz_held_slot_rebuild` waited for good (checkpoint 0, walk at superblock 2). The test now clears each exclusion through `DIE_COMMAND` after checking that `DIE_STATUS` shows it, as firmware would, and the rebuild finishes. |
| When does a GC handle return to the pool? | The interface guide (Release port): once the relocated page has programmed and every release has arrived. The GC unit guide still waits for the stripe's commit. `top_hz_gc_wide_fill` follows the interface guide. |


These questions are now answered by the specification, and the bench follows
the answers.

| Question | Answer |
|---|---|
| With a failed die, what bound must every command complete within? | 150,000 cycles with NAND reads of 4,000 cycles or less and 256 commands of one to eight units in flight, and `150,000 * t_read / 4,000` for slower reads, taking the slowest read time in effect while the command is in flight (interface guide, Performance). The rebuild tests check it on every such command accepted after the first failure, whichever task sent it, and measure longer commands apart. |
| Does a victim whose erase failed on one die come back free? | Yes. The die's block is retired in the record, and the superblock opens later without it (interface guide, Garbage collection). |
| What does write amplification count? | Data units programmed, host and relocated, per host data unit. The bench counts units of host and GC data pages without pad units, per host unit written. |
| Does `STATUS.IDLE` wait for GC, and does a victim picked before quiesce finish? | Yes to both (interface guide, Garbage collection). The checkpoint still accepts `SB_RELOCATING` once GC has run, because a victim that stays non-empty is left relocating with error 15. |
| How does a test know that host writes wait for credits, and can it tell that from a wait for a superblock? | Yes. `STATUS.CREDIT_WAIT` and `STATUS.SB_WAIT` show the two waits, and `CREDIT_HELD` and `SB_HELD` tell whether a wait held in every cycle since the last read (registers guide). `gc_wear_credit` reads `STATUS` back to back and counts a victim outside the normal order as a fault only when the credit wait held through the whole window of its pick. At two free superblocks a wait for a superblock alone allows a wear-leveling victim (interface guide, Garbage collection). The other GC tests still take a write held for more than 10,000 cycles at `GC_THRESHOLD` or below as a credit wait. |
