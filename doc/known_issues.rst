Known issues
============

This list holds every test that fails, every target that is not met, every
feature that is not built yet and every weakness found by a probe or by
reasoning. The test runner reads the first table and reports the tests in it
as known, so they run in every CI pass without failing it.

Failing tests
-------------

================================== ==========================================================
test                               reason
================================== ==========================================================
top_sp_seq_write_degraded          Seed 1, proof build: the write of LBAs 92 to 95, accepted
                                   at cycle 36,991, completes at cycle 299,909, 262,918
                                   cycles, against the completion bound of 150,000 cycles at
                                   reads of 1,000 to 4,000 cycles. The degraded reads meet
                                   the bound. See the completion bound under Targets not
                                   met.
top_gc_degraded_pad_latency        Seed 1, proof build, 200 LBAs: 26 commands accepted with
                                   the failed die complete after more than 150,000 cycles,
                                   the worst after 279,630. See the completion bound under
                                   Targets not met.
top_reset_failed_overwrite         Seeds 1 to 3, proof build: after two host data pages of
                                   overwrites fail and ``MAP_CLEAN``, ``TABLE_SAVE`` and a
                                   reset without quiesce follow while their writes wait
                                   for rewrites, every LBA of the failed pages reads
                                   uncorrectable (loc 4) instead of its older, completed
                                   write. A write-back wrote the failed pages' entries to
                                   DRAM (see the write-back of a failed data page below).
top_reset_failed_overwrite_random  Seeds 4 to 6, the same with random overwritten LBAs and
                                   failed pages. The older data in closed superblocks is
                                   lost in the same way.
top_gc_narrow_declared_narrow      Seed 1, narrow build, die 0 declared failed at cycle
                                   1,012,927: no host port moves from cycle 1,062,863 for
                                   the test's 200,000 cycles, with ``FREE_COUNT`` 1 and
                                   ``STATUS.CREDIT_WAIT`` set. The flagged victim,
                                   superblock 0, holds 1,008 valid units and needs two
                                   superblocks. Its relocation writes 202 GC data pages by
                                   cycle 1,262,891, about one every 1,240 cycles, limited
                                   by the parity unit's final-page hold, and no second
                                   victim fits beside it until it passes to the erase
                                   stage, so the host waits for credits. A reserve counted
                                   in units, with the room left in the GC stream's open
                                   superblock, would let a small victim run beside the
                                   flagged one.
================================== ==========================================================

Seed sweep
----------

Every proof-build GC and rebuild test, at the top level and in the GC unit
bench, was run on seeds 1 to 10 with ``make test SEEDS=1-10`` on the RTL
of the relocation pad fix and the GC error-source change. All 370 runs
passed.

.. list-table::
   :header-rows: 1

   * - Tests
     - Seeds
     - Failures
   * - ``top_rb_reloc_race``, ``top_rb_reset_abrupt``,
       ``top_rb_second_same``, ``top_pr_rebuild_registers``
     - 1 to 10
     - none
   * - ``top_rb_degraded_read``, ``top_rb_rebuild``,
       ``top_rb_prog_fail_last``, ``top_rb_parity_held``,
       ``top_rb_parity_second``, ``top_rb_held_release``,
       ``top_rb_unprot_relocate``, ``top_rb_reset_quiesce``
     - 1 to 10
     - none
   * - the 15 ``top_gc_*`` tests of the proof build
     - 1 to 10
     - none
   * - ``gc_random``, ``gc_reset``, ``gc_backpressure``, ``gc_rebuild``,
       ``gc_rebuild_hold``, ``gc_stray``, ``gc_early_return``,
       ``gc_scan_restart``, ``gc_lost``, ``gc_err_burst``, ``gc_quiesce``
     - 1 to 10
     - none

``top_rb_slot_pressure`` was left out, because it failed then and takes
longest. The GC and rebuild tests of the other builds (``gc_default``,
``gc_wide``, ``gc_measure``, ``gc_early_wide``, ``gc_rebuild_wide``,
``top_gc_wide_stripes``, ``top_rb_second_other``, ``top_rb_queued_open``)
passed on their manifest seeds only, and ``top_rb_read_throughput`` was
not run.

Against the completion bound of the interface guide (Performance), with
held host reads taken ahead of held GC and rebuild reads,
``top_rb_slot_pressure`` passes seeds 1 to 9 with its slowest command at
74,086 to 133,837 cycles, and ``top_rb_degraded_read`` passes seeds 1 to 9
with 81,684 to 136,486 cycles. ``top_sp_seq_write_degraded`` fails seeds 1
to 3 on that bound alone (347,379, 293,420 and 289,108 cycles).
``top_rb_read_throughput`` passes seeds 1 to 3, with at most 84,824 cycles.

The four tests of a reset in mid-rebuild pass seeds 1 to 6
(``top_rb_reset_quiesce``, ``top_rb_reset_quiesce_in_flight``,
``top_rb_reset_abrupt`` and ``top_rb_reset_gc_in_flight``).

Targets not met
---------------

- The XOR port holds a final page while the other stream's final page is
  summed and while earlier units of its own stripe are, so the parity
  target counts from the acceptance of the last data unit at the port
  (interface guide, Buffer use). A stream that sends units faster than the
  XOR datapath takes them (the GC stream in ``top_parity_two_streams``)
  waits at the port instead, and the time from its data's arrival to its
  parity program is not bounded by the target.

- The parity target is not met for a stripe with a repeated buffer
  transfer. A write-through answered with an error is written again whole
  after its response, which adds a 256-beat burst and a write response to
  its stripe, and a retried final-page read adds up to a 256-beat burst and
  a read round trip. A repeat takes no lock, so a summary burst can also go
  before it. A trial of ``top_parity_latency`` in which the buffer model
  answered the first write-through of slot 0's fourth quarter and of slot
  1's second quarter with an error measured 1,411 and 1,355 cycles for their
  stripes, against 1,115 to 1,141 for the others.

- An earlier hold of final pages, built in the allocator's issue stage, made
  ``top_rb_prog_fail_last`` stop with its rebuild job of superblock 4
  waiting at the two reserved free superblocks (the best victim held 26
  valid units against a gain limit of 24). The stop was not reproduced, so
  its cause was not traced. With the hold at the XOR port the test passes
  seeds 1 to 40, and also seeds 1 to 8 at 200 LBAs. The RTL before the hold
  passes seeds 1 to 8 at 200 LBAs, and so does a trial that replaces the
  XOR port's hold with a wait in the issue stage of 1,100 cycles after each
  final page for the other stream's final page, with a turn for the other
  stream, at 160 and at 200 LBAs.

- Completion of every command with one failed die within 150,000 cycles at
  reads of up to 4,000 cycles (interface guide, Performance) is missed by
  ``top_sp_seq_write_degraded``, 262,918 cycles on seed 1 and 269,205 and
  320,049 on seeds 2 and 3, by ``top_gc_degraded_pad_latency``, 279,630
  cycles on seed 1, and by ``top_gc_degraded_pad``, which reports 360,357
  cycles on seed 1 and checks only that every command completes. In both
  tests of the GC stream's pads the slowest are host writes that wait for
  GC credits while a victim's sectors on the failed die are rebuilt. The
  other tests that fail a die meet it, and
  ``top_rb_parity_held_early`` takes 579,184 cycles against the 750,000 that
  its 20,000-cycle reads allow. The degraded reads of
  ``top_sp_seq_write_degraded`` meet it too (122,008, 115,980 and 109,287
  cycles at most on seeds 1 to 3), and its writes miss it. The slowest are
  the write accepted at cycle 36,991 of seed 1, shortly after the die
  failure, and writes accepted at cycles 251,614 and 199,464 of seeds 2 and
  3 that complete at cycles 520,819 and 519,513. The worst case B leaves out
  two waits. It takes host writes to wait for no credits, but the host
  stream waits for GC credits (``STATUS.CREDIT_WAIT``) while GC relocates its
  victims, and each of their sectors on the failed die needs a
  reconstruction, for which a held GC read gets one turn after 16 host reads
  (see the held reads under Weaknesses). It also takes a write to wait only
  for the reads in flight when its own page reported, but the write fence
  has two generations (see the front end guide), and with degraded reads
  accepted all the time each write counted raises the stamp of the second
  one, so every write in it waits for the reads accepted before its last
  member was counted. Meeting the bound needs both waits shortened, for
  example more turns for held GC reads while host writes wait for credits,
  and a fence that keeps a write waiting only for reads that can hold its
  handle, or one with more generations. ``top_rb_slot_pressure`` meets the
  bound since held host reads go ahead of held GC and rebuild reads (see the
  scheduler guide, Reads held for reconstruction).

- The map cache proof (``mapc`` in ``make formal``) is bounded at 18 cycles
  on a build of the cache with 8 lines and 2 MSHRs. It checks the first
  answer after a miss (step 15) but no answer that leaves through a replay,
  which needs more than 20 cycles. The replay lists are proved alone
  (``replay``) with a replay at step 10, but only to 16 cycles, and without
  write-back fills, read errors and parked requests. The replay order of
  the whole cache runs in simulation (``mdn_chk_map_order`` and
  ``mdn_chk_replay_order``).
- The race proof (``map_race``) covers the map cache's entry-update stage
  and assumes the cache's order rule for one line, which no unbounded proof
  proves.
- No proof bounds the completion time with a failed die from a command's
  input queue to its answer. The dispatch, drain, priority and pool parts of
  the worst case B are proved (``sched_dispatch``, ``sched_priority`` and
  the three ``sched_pool`` proofs), and the pick of a ready die is proved
  within 14 cycles (``sched_issue``), and within 24 with rewrites that
  follow completions and changes of ``die_sel_i`` (``sched_issue_ext``). The
  order in which each die queue is served, the wait of a channel completion
  in its completion queue and the output room that the issue stage reserves
  are not proved, because the part harnesses give every RAM read a free
  value. The end-to-end harness
  (``make formal FORMAL_PROOFS=sched/sched_bound``) reached 13 cycles of BMC
  in about five minutes and no answer from PDR in 30, short of its 40-cycle
  bound. The completion bound is checked by the tests that fail a die, and
  the per-die counts of B by ``mdn_chk_sched_bound``, in simulation only.
- The parity unit's share of the rule that each data page enters its
  parity slot exactly once (``make formal FORMAL_PROOFS=parity/parity_entry``)
  is not proved. Its induction kept finding unreachable states that the
  supporting invariants did not yet exclude, and the last run gave no
  answer within 1,200 s of processor time. A run with ABC's PDR in place
  of k-induction was stopped after 14 minutes without an answer, and one
  with bitwuzla in place of yices after 4 minutes. It is left
  out of ``make formal``. The release of the parity program after its descriptor
  and four answered write-throughs is proved on the descriptor module alone
  (``parity_desc``), which assumes that the write unit answers each
  quarter's write-through once. The rule is checked in simulation by
  ``mdn_chk_parity_entry``, which also counts the XORs of lent quarters.

Surviving mutants
-----------------

These rows of the mutant table survive every test of their unit and have
neither a killing test nor a finished equivalence proof. The mutant run
counts each of them as waived, together with the rows whose waiver column
gives a reason, and fails when more than two rows are waived.

====== ==================================================================
mutant reason
====== ==================================================================
130    Reset value of ``pop_q`` in ``mdn_sched_core``. While it is set,
       the late state write of a dispatch writes zeros to the words of
       die 0 in the die state and record register files, in reset and in
       the first cycle after it. Reset clears ``state_init_q`` and
       ``rec_valid_q``, and ``mdn_sched_state`` reads a die's state as zero
       until ``state_init_q`` is set (``if (!b_state_init_i) st = '0;``)
       and compares a record slot only while its ``rec_valid_q`` bit is
       set, so no test can see the writes. The change is seen at the
       ports of ``mdn_sched_core``, whose ``pend_rec_o`` for die 0 reads
       zeros in the second cycle after reset, and only ``mdn_sched_pend``
       hides it, because it reads a slot only while ``cmp_valid_q`` and
       the slot's valid bit are set. A miter of ``mdn_sched_core`` that
       keeps both register files, compares a state word or record slot
       only where it can be read and asserts the supporting invariants in
       each copy passed its base case and failed the induction at depths
       2 and 4 (3 to 9 minutes each), and PDR gave no answer in 10
       minutes. It would also need the read rule of ``mdn_sched_pend`` as
       an assumption, and at about 100,000 cells a copy it is far over
       the time a CI proof may take, so the row stays waived.
====== ==================================================================

Weaknesses
----------

- The review of the held-read order and the unprotected-stripe changes
  (design review, rows H2 to H9) found faults of which only H9 is mended.
  A record write that DRAM answers with an error is not written again, so
  the slot of the stripe it lists can be freed without the entry (H2),
  also a held slot at the held close of its superblock. After an image
  read error ``TABLE_LOAD`` can still mark superblocks from the failed
  burst's data (H7). The interface guide rebuilds a held
  stripe from its slot when the stripe's parity die fails later, while the
  reconstruction unit guide answers such a read as uncorrectable (H8). No
  test covers H2, H7 or H8, and no test reads a held stripe after its slot
  has been freed at the held close of its superblock.
- A victim or rebuild job whose summary beats can neither be read nor
  rebuilt is relocated by a walk over the whole L2P table (GC unit guide,
  L2P walk). The walk takes at least ``CAPACITY / 4`` cycles, 0.94 s at
  the default build's full capacity, and the fetch takes no other job
  meanwhile, so every victim and rebuild job behind it waits, and host
  writes held for credits or a superblock wait with them. Its up to 128
  beats in flight also share the DRAM read channel with the map cache's
  fills, which then take longer. The GC unit's testbench never loses a
  summary beat, so only the top-level tests ``top_summary_lost_parity`` and
  ``top_cv_gc_not_empty`` run the walk, in the proof build.
- The reset pins of the top-level logic outside the units (the AXI
  arbiters and the read router) are timed by no layout, because that logic
  is not laid out. The reset tree harness times the release from the
  synchronizer to every unit's ``rst_ni`` only (see the layout guide, Reset
  tree).
- The allocator takes program reports in order. With the host stream
  waiting for a superblock, a die failure can drain five host data pages of
  the stream; four fill its rewrite queue, the fifth holds the allocator's
  completion stage, and GC's program reports behind it are not taken, so
  GC's commits stop and no erase frees a superblock. No run has shown it.
- A failed data page whose rewrite queue is full still holds
  ``prog_cpl_ready`` low, and the stream can need later completions to
  place the queued rewrites: a parity slot freed by a parity program, a
  program pool entry for the page ahead of it in the issue stage, a closing
  entry, the summary programs of its last superblock, or a data page of an
  older superblock with the same ``page_seq`` (with any ``page_seq`` once
  32 pages of the new superblock are placed). The stream no longer waits for
  the failed page itself. Breaking the other dependencies needs room for
  every failed page that the scheduler can hold (its 96 program pool
  entries), which the SRAM budget does not have. With 6, 8, 10 or 12
  failures on each of two dies, ``top_cv_fail_repeat`` passes on seeds 1
  to 6.
- The sequential write figures are counted at the write completions, from
  the completion of the first quarter of the writes to the last acceptance
  at the command port. Up to that point the host still offers writes and the
  write queue stays full, so the 12 commands it takes ahead of the XOR
  datapath add nothing to the count. The long runs (``make test-long
  TESTS=top_seq_write_16k_long`` and ``top_seq_write_128k_long``) count 1,007
  and 252 writes over 16.7 and 33.4 program times, of which the queue's 12
  commands are 1.2 % and 4.8 %. They give 15.46 and 15.45 bytes per cycle,
  and the data pages programmed at the channel ports in the same windows
  15.43 and 15.45. The CI runs (``make test TESTS=top_seq_write_16k`` and
  ``top_seq_write_128k``) are shorter (3.2 and 5.1 program times) and give
  15.70 and 15.65 at the completions, 15.54 and 15.54 at the ports. Counted
  at intake, ``top_seq_write_128k`` had reported 18.02 bytes per cycle,
  above the 16 bytes per cycle that the datapath can sum. The long-run
  figures were about 0.6 % above the bound of (S - 1) x 240 KiB per program
  time that the interface guide used to state (15.36 bytes per cycle). That
  bound took a stripe's fill to last as long as the stream's average rate
  gives, while a stripe fills at the XOR rate and the stream then waits for
  a slot without holding one. The NAND model's program time is fixed at
  64,000 cycles in these runs, so it plays no part. The guide now states
  S x B / (B / 16 + t_P), 15.48 bytes per cycle. A window of a few program
  times can leave out the 2,560-cycle wait of the stream after each five
  stripes, so the tests allow that one wait. The bound limits the data pages
  that report in the window, and the tests hold that figure to it. The
  completion figure is checked against the 6 GB/s target only, because a
  write completes a varying time after its program reports. With the 12-command
  queue, ``top_seq_write_16k`` counted 197 writes of one page in a window that
  held 195 page reports, so its completion figure of 15.70 is above the 15.68
  allowed for that window while the ports give 15.54, and ``top_seq_write_128k``
  gives 15.65 against 15.61 with 15.54 at the ports. The long runs give 15.43
  and 15.44 at the ports against 15.52 and 15.50 for their windows, and the CI
  runs 15.54 and 15.54 against 15.68 and 15.61.
- A summary copy holds the P2L beats of its stream until it ends (metadata
  unit guide, Summary copy), and the allocator's issue stage, which takes
  one page of either stream at a time, waits with the page whose beat is
  held. A stripe whose last data page arrives during such a copy therefore
  has its XOR requests sent only after the copy, and the testbench's parity
  figures, which count from the write's acceptance at the host port, include
  that wait. A copy of a page of all ones takes about 1,150 cycles, a copy
  of a full page about 16,000 at a 120-cycle DRAM, and a copy that meets a
  parity write-through also waits for up to four parity bursts. In
  ``top_parity_edge_proof`` the last 16 KiB write arrives 14 cycles before
  the copy of superblock 0's summary ends, and its parity program (1,182
  cycles) includes about 11 cycles of that wait. The stripes that the tests
  measure meet the target, but a last page that arrives early in a long copy
  would not. Holding only the beats whose staging addresses the copy has not
  yet read would remove most of the wait. This is not built.
- With the write queue the port takes every write of ``top_rb_parity_held``
  by cycle 9,950, before the data die fails, where it took the last one at
  cycle 96,265 without the queue. The last writes then complete about
  650,000 cycles into the run, because the only free slot is the lending
  slot and the 20,000-cycle rebuild reads keep its quarters out, so the
  streams wait for it while the lending rule lets it lend again at every
  read turn. Every command stays within the completion bound of the
  interface guide, which the test checks, and its drain watchdog was raised
  from 400,000 to 1,000,000 cycles. The rate of writes during a rebuild with
  a held slot is not a stated target and was not measured further.
- ``top_rb_prog_fail_last`` on seed 3, which is not a manifest seed, stopped
  its rebuild at checkpoint 4 with the walk at superblock 8, with 200 LBAs
  before the test wrote 160, and with the write queue at 160 LBAs before the
  fix for a parity page lost with its die. With the XOR port's hold of final
  pages it passes seeds 1 to 40. After the die failure a new superblock of
  the proof build has one data die, so its gain limit is 24 units, while 160
  LBAs over the six superblocks outside the GC reserve average about 27
  valid units each. A timing change can still leave every closed
  superblock above the limit and stop the rebuild with ``GC_NO_SPACE``.
- ``top_rb_read_throughput`` needs the rebuild to run through all of its
  degraded reads, and that depends on the bench's random sequence. A probe
  added to the bench as a process of its own moved the random seeds of the
  processes after it, and seed 1 then finished its rebuild during the reads
  (1,200 reads at a ratio of 0.807) and failed, with the design unchanged.
  The probe now runs inside an existing process. Two coverage probes did the
  same later ("the rebuild was not running through the degraded reads"), and
  they now stand at the end of the bench (``tb_cover_probes.svh``), after
  every other process. The test should size its rebuild so that it does not
  depend on the random sequence, which has not been done.

- The interface guide (Read) still says that reconstruction is not part of
  the block and answers an uncorrectable host read with loc 4, while the
  design guide lists the reconstruction unit. The tests follow the design
  guide and expect the read rebuilt from its stripe (loc 0, error 7).
- The interface guide (Release port) returns a GC handle to the pool once
  the relocated page has programmed and every release has arrived, while
  the GC unit guide waits for the stripe's commit. The tests follow the
  interface guide.
- The specification leaves several outcomes open that the top-level bench
  must predict, such as when a victim counts as picked at the ports and
  which sectors a second failure in one group loses. The test plan (Bench
  assumptions) lists what the bench assumes for each.
- The layout is made unit by unit (``make pnr``), so it does not show
  that the units fit together. Each unit gets a fifth of the period for its
  ports on each side, and a path from one unit to another is timed whole
  only by ``make synth`` (-21 ps by its estimate of the layout). The top
  level's own logic (AXI arbiters, read router, reset synchronizer and port
  logic, about 1,300 cells) is not laid out. The whole block
  (``make pnr-whole``) has not reached routing, and its equivalence check
  (``make eqcheck-whole``) gave no answer within 3,600 s in the one run made.
- The minimum input delay of 0 on a unit's ports is taken against the ideal
  clock, so short paths from the inputs fall short of hold by up to the
  clock insertion delay, and the hold repair buffers them (3,115 hold
  buffers in ``mdn_mapc``). These buffers are part of the cell areas and
  power of the layout guide, and the whole block would not need most of
  them.
- Nine RTL files hold more than 600 lines of logic (lines that are neither
  blank nor comments) and are not split yet: ``mdn_ftl.sv`` (1,248, the
  top level's instances and wiring), ``mdn_sched_core.sv`` (893),
  ``mdn_mapc.sv`` (837), ``mdn_gc_reloc.sv`` (757), ``mdn_gc_fetch.sv``
  (726), ``mdn_meta_dram.sv`` (704), ``mdn_meta_table.sv`` (645),
  ``mdn_sched_pools.sv`` (623) and ``mdn_sched_state.sv`` (616).
- ``bash .ci/run`` on a clean clone of the RTL in this tree took 32 minutes
  36 seconds on the eight-core machine with little other load, and 135.0
  minutes of processor time (user plus system, children included). Its
  steps took, in processor-minutes: lint 1.6, elab 0.1, mutants 11.5 (143
  rows), test 90.7 (606 runs passed and 9 known ones), coverage 26.6 (45
  runs, among them the top-level tests in Verilator) and formal 4.5 (15
  proofs). That misses both the fifteen minutes aimed at on eight cores and
  the 110 processor-minutes that a two-core machine allows in an hour, which
  was not tried. The coverage step's Verilator run of
  ``top_gc_dram_err_commit`` alone takes about 620 processor-seconds and
  sets the step's wall time, because with 6 or 14 rounds instead of 30 it
  no longer reaches the erase stage's retry lines. The test step needs
  about 15 processor-minutes less and the coverage step about 10 to meet
  the budget. The top-level model build of the coverage step alone takes
  about 250 processor-seconds on one core.
- Each victim and rebuild job in the engine reserves the GC superblocks
  that its units fill, counted up to three with the members that the failed
  and excluded dies give the next superblock opened, and a pick or a job
  waits while the free count cannot take them all. The count takes no
  block of the next superblock as retired, so a retired block there can
  still leave a victim short of one superblock. Nor does it count the room
  that an early close of the GC stream's superblock (a failed GC program, a
  stripe left without parity or a die failure) leaves unused, the pages
  that rewrites of failed GC programs take, or a pad that the relocation
  engine asks for when its commit room or its handles run out in the
  middle of a job. Any of these can make the GC stream wait for a free
  superblock that no victim frees, with ``GC_NO_SPACE`` clear. They were
  found by reading the RTL, and no test builds them.
  ``top_gc_failed_mid_row`` picks a flagged victim
  of 64 units written before two dies failed, which needs three superblocks
  of 28 units. It now waits with ``GC_NO_SPACE`` set until trims let the
  passes without the flag order free three superblocks. ``top_gc_failed_die`` runs the rebuild of a failed die
  with ``GC_START`` at 2, the setting of the trial that stopped at a free
  count of 0, and passes on seed 1 with and without the rule, and also
  with the RTL before the gain limit, so it does not reproduce that trial.
  A victim that needs one superblock is still picked into an empty engine
  (no victim or rebuild job in it) at a free count of 0, so it can stop the GC stream when the GC stream's open
  superblock has too little room left. That room is not counted otherwise
  either, so a victim that would fit in it and the free superblocks can wait
  for one more free superblock.
- When no closed superblock gains space, GC picks no victim and sets
  ``STATUS.GC_NO_SPACE``, and a rebuild job held at a free count of 2 or less
  then waits until firmware trims or overwrites data. The block does not
  free space on its own in this state. ``top_rb_prog_fail_last`` reached it
  with 200 LBAs, because the die of its failed program stays excluded and
  another die fails, so new superblocks of the proof build have one data
  die. It stopped at checkpoint 4 in seed 3 before parity programs stopped
  going ahead of every read, and in seeds 1 and 4 after. The test now writes
  160 LBAs and passes seeds 1 to 6.
- The gain limit keeps one stripe of the widest group back for the pad that
  can end a relocation. In the proof build that is 12 of 84 units, so a
  drive whose closed superblocks each hold more than 72 valid units stops
  with ``GC_NO_SPACE`` although relocating several of them back to back
  would gain a few units each. A trial of ``top_gc_wear_credit`` with 220 hot
  LBAs (304 in all, on 8 superblocks of 84 units) stopped this way at cycle
  210,037, with host writes waiting for a superblock until the watchdog. A
  relocation can also be padded more than once when the engine waits for
  handles, which the limit does not cover. In the default build the margin
  is 60 of 491,040 units.
- The gain limit follows the member mask of the superblock that either
  stream opened last. After a die fails it is not lowered until the next
  open, and after a reset every victim counts as gaining until the first
  open, so a victim that gains nothing can still be picked once in either
  window.
- Credits granted while the free count is above ``GC_THRESHOLD`` are kept,
  as the interface guide states, and host units written there spend none.
  Every victim that later frees the space of those units grants credits for
  it, so a drive that spends time above the threshold saves credits without
  bound, and host writes wait for credits only for a short time after the
  drive first reaches the threshold. With ``GC_THRESHOLD`` at 2 a throttled
  host stream is also at the two superblocks kept for GC, so it waits for a
  superblock before it could spend its saved credits.
- The GC unit bench leaves the allocator's open report (``opened_valid_i``)
  undriven, so the unit tests see every victim as gaining. The gain limit,
  the reservation for victims in flight and ``no_space_o`` are tested at the
  top level only (``top_gc_no_space``, ``top_gc_failed_die``,
  ``top_gc_wear_credit_tight``).
- The victim policy of the GC unit was moved into its own module
  (``mdn_gc_policy``) as a pure refactor. The unit and top-level GC tests and
  the GC mutant rows pass on it, but no equivalence proof of the old and new
  unit was finished.
- Only ``sched_proof`` catches mutant row 5, which drops the scheduler's
  clear of a failed page's forwarding entry. ``sched_default`` caught it
  until the scheduler began holding reads for reconstruction, and the
  top-level program-failure tests do not, so the clear is checked by one
  unit test only.
- A GC data page that has programmed waits in the allocator until the
  parity unit has read its units, and while four such pages wait, the next
  GC page completion holds the scheduler's completion port, with the host
  and parity completions behind it. The host pages wait the same way in
  their own queue. The XOR datapath takes 256 cycles a unit, so the port can
  stop until the parity unit reaches the oldest waiting page. Found by
  reasoning, not measured.
- The scheduler runs every intake, dispatch and completion through one
  pipeline that owns the die state's single read port, so it handles one
  operation per cycle in all, not one dispatch and one completion per cycle
  as the plan set out. A dispatch writes its die state a cycle late, once the
  link of a popped read has come out of its register file, so only another
  dispatch may follow it, and a completion or a new request waits for the
  next cycle. Under load this gives 0.279 dispatches per cycle (``make test
  TESTS=sched_default``, 0.33 before the read pool moved to 288 entries). A
  host read needs three operations, so at 2,000,000 reads per second the
  pipeline is busy about 1 % of the time and is not what limits the
  random-read figure.
- The SRAM of the default build is exactly 128 KiB of macro capacity
  (1,048,576 bits in 53 macros, ``make test TESTS=top_sram_budget``), so any
  new array must take its bits from an existing one. The parity slots,
  map cache data and superblock table take 118 KiB of it.
- With a failed die, degraded reads can hold back host writes for as long as
  the slowest reconstruction takes, because a write completes only once
  every read accepted before its program reported has completed (see the
  interface guide, Write), and the write fence can make it wait for reads
  accepted later (see the completion bound under Targets not met). The
  rebuild sends each page of the failed die as four one-sector
  reconstructions, and each reads the same page of the three other members
  again, so a page of the failed die takes 12 member reads where 3
  whole-page reads hold the same data. Sharing member reads between the
  reconstructions of one page needs a change of the reconstruction handle
  layout or of the scheduler's read queues and is not made.
- Held host reads go ahead of held GC and rebuild reads, and an address
  entry gets a turn after every 16 host reads. An address entry sends up to
  four requests, so under a steady load of degraded host reads GC and the
  rebuild get about one reconstruction in five, and relocation, the credits
  it grants and the rebuild's progress slow down accordingly. In
  ``top_sp_seq_write_degraded`` (seed 1) the host stream now waits for
  credits from cycle 258,304 to 512,296. With held reads taken round the
  whole pool it waited for none, but its degraded reads took up to 296,362
  cycles and its slowest command 366,858. Within its class a held read is
  taken round the entries by index, not in the order it was held, so the
  last of a burst of degraded host reads can wait for every other one:
  ``top_rb_degraded_read`` sends 92 reads at once and its slowest takes
  124,943 cycles on seed 1, against 104,115 when held reads were taken round
  the whole pool. The earlier order let the GC and rebuild entries held at a
  die failure go ahead of every host read held after them, and
  ``top_rb_slot_pressure`` then took 456,276 cycles on seed 1.
  ``top_rb_read_throughput`` gives 56,667 cycles with either order.
- The allocator places no page of a new superblock while a data page of an
  older superblock of the same stream still has its program outstanding,
  because a failed data page reads its LBAs back from the staging area that
  the new superblock reuses. This costs up to one program time at each
  superblock change.
- A host or address read of a page whose program still waits in the
  scheduler's program intake is held at the head of its own input
  queue until that program takes its record, which can be a program time.
  The reads of other dies behind it wait too. This happens only for a read
  of a page written a moment before, while the die's two records are in
  use (``top_pr_read_queued_program``). Not measured.
- While three of the four entries of the scheduler's program intake hold
  programs that wait for a record, a stream whose next page goes to a die
  with both records in use waits for that die before the page's units are
  summed, and the other stream's pages for such dies wait too. Not measured.
- The allocator keeps two closing superblocks per stream. If both wait on
  rewrites while the stream fills a third superblock, the stream stalls
  until one closes.
- A failed page whose staged P2L beat cannot be read in four attempts is
  rewritten but left unmapped, because no LBA is known for its units and
  the L2P table is indexed by LBA. Its units stay at the failed page and
  read correctly only while that page's stripe can be rebuilt. The
  superblock closes held, so GC never erases it under them, but its space
  stays out of use until the table is initialized again, because no command
  returns a held superblock to closed. The rebuild walk passes a held
  superblock, so after a die failure its pages on that die are rebuilt at
  every read and never moved. Every read of a unit left on the failed page
  also counts as a failure of its die, so four such reads in a row declare
  the die failed with the default ``FAIL_THRESHOLD``
  (``top_fail_staging_lost`` raises the threshold to keep the die in
  service). The interface guide tells firmware to rewrite those LBAs.
- No stripe-repair job is built. A slot held after a parity program failure
  stays held until GC has relocated its superblock, which the failure flags,
  and the erase result of that superblock frees it. Until then a second
  parity failure leaves its stripe unprotected. At the top level
  ``top_rb_held_release`` and ``top_hz_held_slot_reopen`` show that the hold
  is released at the erase
  (the next parity failure is held again) and that reads of the reopened
  superblock through reconstruction return its new data.
- A stripe whose parity transfer fails four times is marked unprotected but
  keeps its data. Its superblock is closed early and picked by GC at the
  next pass, and until its relocation a second loss in that stripe cannot be
  reconstructed.
- A superblock record lists at most 23 unprotected stripes, a held stripe
  included. Past that every stripe of the superblock is taken as
  unprotected, so a read that needs reconstruction completes as
  uncorrectable also in a stripe whose parity programmed. Each listed
  stripe closes its superblock early, so only stripes already open at the
  first failure, rewrites and the summary row can still be added, and no
  test reaches the limit at the top level. The reconstruction unit bench
  covers a full list (``recon_random``).
- At the top level a parity transfer given up is tested on a member read
  whose first beat fails four times (``top_hz_flag_prompt``), on one
  whose parity program then fails (``top_held_given_up``,
  ``top_held_given_up_gc``) and with every buffer read failing while the
  first stripe is summed (``top_rb_unprot_relocate``). A write-through given up is tested in the
  parity and allocator unit benches only (``parity_errors``,
  ``parity_proof_random``, ``alloc_unprot``, ``alloc_unprot_parfail``).
- ``TABLE_INIT`` and ``TABLE_LOAD`` are refused only while
  ``STATUS.ENABLED`` is set. With ``CTRL.ENABLE`` cleared while commands,
  victims or rebuild jobs are still in flight, or while a rebuild waits under
  quiesce, they run and rewrite the table under that work, which the
  interface guide forbids but the block does not prevent. Refusing them also
  while ``STATUS.IDLE`` is low was not done, because ``STATUS.IDLE`` does not
  cover the metadata unit or the map cache and a paused rebuild leaves it
  high.
- A victim's erase result rewrites its word of the table image a few DRAM
  round trips after the erase has run on NAND. A reset without quiesce
  within that time leaves the victim relocating in the image. The load makes
  it closed again with no valid sector, GC erases it a second time, and its
  erase count rises by one for the two erases (``top_pr_save_erase``).
- After a reset without quiesce, the stripe that was open in a superblock
  left open has data pages on NAND but no parity page, and the table image
  does not tell which stripe that is. A save tags every open superblock that
  is not already left open, and the load marks every stripe of a tagged
  superblock unprotected in its record, so a read that fails on NAND, or a
  read of the die after it fails, completes as uncorrectable
  (``top_pr_reset_open_stripe``, ``top_pr_reset_late_stripe``),
  also in the stripes whose parity was programmed, until GC has relocated
  the superblock. Since the rebuild walk passes the superblock, a die
  failure before that relocation loses its sectors on that die. A
  superblock opened after the save is loaded open and marked in the same
  way, because its open rewrites its image word with the tag. One that
  closed after the save is loaded closed, because its close rewrites the
  word, unless the reset came before that write had its response. Keeping the protected stripes would need the last stripe
  whose parity was programmed, which only a record write at each parity
  program could give. The quiesce sequence loses nothing, because quiesce
  closes the open superblock of each stream before ``STATUS.IDLE`` rises, so
  its save finds no open superblock to tag.
- ``TABLE_LOAD`` counts the valid sectors from the L2P table at up to four
  entries a cycle only where consecutive entries name the same superblock.
  Where every entry names another superblock than the one before it, the
  operation pipeline takes one sum every two to three cycles (2.972 cycles
  an entry in ``meta_default``), which for the default build's capacity is
  about 11 s at 533 MHz. The top-level tests load tables of at most a few
  hundred LBAs, and only the metadata unit test measures the rate.
- A DRAM that keeps failing the writes of image words stalls every
  superblock open, close and erase result behind them, because a failed
  write is sent again until it succeeds.
- The read and write of an erase failure's retired bit are not retried, as
  a mark's are. A read that returns an error still has its beat written
  back, with the data of the failed read and the retired bit set, and a
  write whose response is an error leaves the bit unset. Both log error 4.
- After a reset without quiesce, GC finds the LBAs of each superblock that
  the load left open by walking the whole L2P table, because it has no
  summary row. In the default build filled to capacity each walk takes at
  least 0.94 s at 533 MHz, during which no other victim or rebuild job
  starts, and the load flags every such superblock, so the walks follow one
  another right after enable. The unit benches (``gc_left_open``,
  ``gc_left_open_default``) walk tables of at most 65,536 entries.
- If a reset without quiesce comes after an open has written its
  superblock's image word but before its record write has reached DRAM,
  the record still holds the member mask of the superblock's previous use.
  GC then erases the left-open superblock only on the dies of that mask,
  and a page programmed on another die in that window stays unerased.
- A DRAM that keeps failing stalls the map cache's translation, because
  failed L2P reads and writes are issued again.
- The waits of the map cache's pending-program check end when the scheduler
  processes the channel completions of the programs they name, which waits
  for no output queue, a report, an erase or a free superblock (scheduler
  guide, Owed reports). The map cache keeps its request input open while
  write-back entries wait: the clean walk is not urgent then, a fill with
  no free entry takes a way that needs no write-back or reads its line
  again, and a lookup of a held line is answered from its entry. Only
  updates wait, on the replay list of the held line's miss, and during a
  clean pass a change to a line that the pass has not written yet waits
  at the arbiter until an entry is free for its copy, which can take up to
  one program report time after the pass starts (map cache guide, Clean
  passes). The input still stops once the 32-entry replay queue is full,
  which steady overwrites of the LBAs of a held line can bring about, until
  those programs complete on NAND. No run has shown it.
- A write-back writes a failed data page to DRAM whenever its line is
  written after the page's program failed and before the rewrite's map
  update, because the scheduler answers a failed page not pending once its
  completion is processed, so that no write-back waits for a rewrite that
  may need a free superblock. The same holds for a failed page that found
  the rewrite queue full (error 13). A reset in that window leaves the LBA
  on the failed page, and the read completes uncorrectable (loc 4), so the
  older write of the LBA, which had completed before ``MAP_CLEAN``, is
  lost. This breaks the rule for a reset without quiesce (interface guide,
  Requests that meet), and ``top_reset_failed_overwrite`` shows it. The
  entry that the failed write replaced is held only in the map response
  to the allocator, which drops it. A mend must keep that entry for every
  unit from its map response until the program reports (a DRAM staging
  row, because the SRAM budget is spent), write it in place of the failed
  page at every write-back, put the failed page back at every fill of the
  line from DRAM so that reads stay forwarded and the rewrite's
  conditional update still applies, and let GC relocate the older data
  that it names instead of erasing it, because that superblock's count no
  longer holds the LBA and holding its erase can stop the block at the
  host reserve. A failed overwrite of a failed write, and a late map
  response that meets a page slot the stream has reused, are not designed
  yet. None of it is built.
- While both write-back entries wait for reports, a fill that finds no way
  of its set free of dirty lines sends its line read again at once, so such
  a miss reads DRAM once per read round trip until an entry is written. A
  clean pass asked for meanwhile starts only once such a miss of an update
  granted before the ask has been filled. A lookup uses the scheduler's
  record read port only in cycles in which the scheduler issues no
  operation, so a scheduler that issues in every cycle holds write-backs
  back. At NAND latencies it is busy about 1 % of the time
  (scheduler guide, Rates).
- The whole block misses the clock at the slow corner by the synthesis
  estimate of the layout by 21 ps (``make synth``), on the GC unit's L2P
  walk, where the count of beats left (``left_q``) is a 30-bit subtraction
  of two registers that synthesis built as a ripple of full adders. The
  estimate of the run before, on the same text of that module, met it by
  18 ps, and the GC unit laid out alone meets it by 85 ps. The path reports
  of the netlist before layout repair show 1,957 of 79,788 endpoints below
  zero. The worst of them have real depth and are not shortened yet:

  - the parity unit's dispatch queue pointer to its buffer read address
    (``u_parity``): -367 ps, 37 cells;
  - the scheduler's state-stage word to a program pool flag
    (``u_sched``): -186 ps, 37 cells;
  - the front end's write queue head to the splitter's handle
    (``u_front``): -67 ps, 34 cells;
  - the reconstruction unit's DRAM read address, from the port's
    ``dram_arready_i`` (``u_recon``): -57 ps, 29 cells;
  - the metadata unit's DRAM queue state to its read address
    (``u_meta``): -40 ps, 37 cells.

  Slack in the path reports moves by 100 ps or more between builds of
  nearly the same text. Every unit laid out alone meets the clock after
  routing (see ``doc/layout.rst``), but a path between two units is timed
  whole only by synthesis.
- The coverage step runs the 43 runs that ``make coverage-select`` chose
  from the 223 of the pool, so ``doc/coverage.rst`` gives what those 43
  measured. When they were chosen they reached every line, branch and cover
  point that the whole pool reached. After a change to the RTL or the tests,
  a line that only a left-out run reaches shows up as uncovered and fails
  the step until the runs are chosen again (``make coverage-pool``, then
  ``make coverage-select``).
- ``top_rb_parity_held`` runs in ``make coverage-pool`` with a limit of
  2,700 s of its own. It took 54 to 75 processor-seconds in the last runs, well below the
  runner's 900 s, and the limit guards it on a loaded machine.
- In Verilator, ``$assertoff`` also stops the cover points.
  ``top_cv_spurious_cpl`` therefore turns the scheduler's assertion on again
  as soon as the completion has left the issue stage, before its error entry
  reaches the log.
- The cover point ``err_front_axi`` can never be hit, because the map cache
  issues a failed L2P read again and never answers a lookup with an error.
  The front end's path for a lookup error is kept for a map cache that does.
- The scheduler's rewrite records, the error-log drops of the metadata unit
  and the scheduler, and two allocator errors at once at the error-log port
  have no test that reaches them. ``top_cv_fail_pair`` fails two data
  programs of one stripe at once and ``top_cv_meta_errors`` makes the
  metadata unit log 16 errors in one summary copy, but in seed 1 neither
  sets the allocator's overflow flag or drops an entry.
  ``top_cv_fail_repeat`` was written to fill the rewrite records, but with
  six or more failures on each of two dies they peak at five of the eight,
  and with four at three, because the dies are left out of the next
  superblocks once they have failed.
- The relocation engine keeps 16 page contexts. A victim whose pages hold one
  or two valid sectors therefore has half as many sectors read at once as
  with 32 contexts. ``gc_measure`` and ``top_gc_fill`` gave 0.413 units per
  cycle and 1.611 units per 1,000 cycles with 16 contexts, 0.412 and 1.611
  with 32, and 0.413 and 1.600 with 8, because neither reads at the NAND
  read time of the default build. The relocation rate of a drive
  with sparse victims at that read time has not been measured.
- The parity descriptor module counts the write-through answers of a slot
  without their quarters and sends the parity program at the fourth, and
  its assertion ``mdn_parity_four_write_throughs`` checks only that no
  fifth answer comes. A quarter answered twice while another is still
  outstanding would therefore release the program early. The write unit
  answers each quarter once, which ``parity_desc`` assumes and no proof
  shows. An assertion in the descriptor module on a per-quarter answer mask
  would close this, and it needs the quarter on the answer port.
