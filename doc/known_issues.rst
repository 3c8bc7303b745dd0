Known issues
============

This list holds every test that fails, every target that is not met, every
feature that is not built yet and every weakness found by a probe or by
reasoning. The test runner reads the first table and reports the tests in it
as known, so they run in every CI pass without failing it.

Failing tests
-------------

=============================== ==========================================================
test                            reason
=============================== ==========================================================
top_rb_slot_pressure            Seed 1: 48 degraded reads and 11 writes take more than
                                the 150,000-cycle bound (worst 417,716). The space is no
                                longer the cause (``GC_START`` 3, ``GC_THRESHOLD`` 2,
                                120 LBAs), and quarters are lent. The reads wait in the
                                scheduler for member reads on die 0, behind the parity
                                programs of GC superblock 4. A parity program goes
                                ahead of every read on its die, also of reads queued
                                before it, and the GC stream keeps up to five of them
                                queued there, so rows 1 to 7 program back to back
                                (cycles 287,776 to 427,834 at 20,000 cycles each) and
                                all four reconstruction contexts wait through them.
                                The writes wait for those reads through the front
                                end's write fence. Every command completes and every
                                read returns the right data. Seeds 6 to 9 fail the same
                                way (seeds 6 to 8: worst 397,692, 383,240 and 396,922
                                cycles).
top_parity_edge_proof           With a buffer read latency of 4 to 8 cycles and a write
                                response of 120 to 124 (read plus write response within
                                the 128-cycle bound), a flush after one 16 KiB write
                                programs its parity 1,207 cycles after the flush in the
                                proof build, against 1,200.
top_random_read_iops            1,663,129 random 4 KiB reads per second with a 45 us read
                                time, against 2,000,000 (see below).
top_rb_second_same              Seed 1: 10 of the 81 LBAs lost to the second die failure
                                have no error-log entry of code 10 (LBAs 68, 139, 148 to
                                151 and 160 to 163), although each reads uncorrectable as
                                it must. The test passed before the relocation engine kept
                                its LBAs in shared slots. Holding a lost unit until the GC
                                error slot has room did not change it, so the entries are
                                not dropped there. Not reduced.
top_pr_rebuild_registers        Seed 1: after ``CTRL.QUIESCE`` with a rebuild running,
                                ``STATUS.IDLE`` never rises and the run ends at the
                                2,000,000-cycle watchdog. The test passed before the
                                relocation engine kept its LBAs in shared slots, and fails
                                at that change. Not reduced.
top_rb_reloc_race               Seed 1: the rebuild is not done after 600,000 cycles
                                (walk at superblock 6) and the run ends at the watchdog.
                                It passed before the relocation LBA slot change. Not
                                reduced.
top_rb_reset_abrupt             Seed 1, wrong data: after the abrupt reset the L2P entry of
                                LBA 88 points to die 0 block 5 page 6 sector 0, which
                                holds nothing, so a read of LBA 88 returns an erased
                                page. It passed before the relocation LBA slot change.
                                Not reduced.
top_cv_fail_burst               Every program of row 0 of the first superblock fails (fixed
                                2,000-cycle channel latency, proof build). Six of the nine
                                commands (five writes of 8 units and the flush) never
                                complete, and the run ends at the 2,000,000-cycle watchdog
                                after 16 programs. Four failures are logged twice each and
                                no die is failed. Reduced: failing only the three data
                                pages of that stripe hangs the same way, while failing two
                                of them (``top_cv_fail_pair``) or the parity page alone
                                passes. Not analysed further.
top_sp_parity_priority          Seed 1, proof build, ``READ_BURST`` 2: die 2 is parity in the
                                host superblock 2 and data in the GC superblock 3, with host
                                reads and parity programs queued on it. The GC program of
                                superblock 3 row 2 on die 2, whose last unit the parity unit
                                read at cycle 71,245, is dispatched at cycle 81,542 after 3
                                reads and 2 parity programs on that die (the rule allows 2).
                                Also the parity program of superblock 2 row 4 on die 2, whose
                                write-out was answered by cycle 67,415, is dispatched at
                                cycle 71,995 after 2 reads. Waits for the new die priority.
top_sp_two_streams_close        Seed 1: the parity unit reads the last unit of host stripe
                                superblock 2 row 4 at cycle 79,395 and that of GC stripe
                                superblock 3 row 5 at cycle 80,437. The GC parity program
                                follows 594 cycles after its read, but the host one only at
                                cycle 82,047, 2,404 cycles with its die idle, against 1,200.
                                Host rows 3, 5 and 6 miss the same way (1,817 to 2,375), and
                                every other stripe takes 52 to 563 cycles with its die idle.
                                Waits for the
                                XOR port that takes one final page at a time.
top_sp_seq_write_degraded       Seed 1, proof build, die 2 failed, reads of 1,000 to 4,000
                                cycles and programs of 6,000, 16 writes and 16 degraded
                                reads in flight: the one-unit read of LBA 89, accepted at
                                cycle 36,452, completes at cycle 242,868 (206,416 cycles),
                                and the write of LBAs 68 to 71, accepted at cycle 63,139 and
                                programmed at 129,462, completes at 306,972 (243,833 cycles),
                                against the 150,000 of the completion bound. The member reads
                                of the reconstructions run all the time, four contexts at
                                once. Every read returns its data. Not reduced.
=============================== ==========================================================

Seed sweep
----------

The proof-build GC and rebuild tests of the top level were run on seeds
beyond their manifest lines with ``make test SEEDS=...``. The tests were
``top_gc_fill``, ``top_gc_race``, ``top_gc_erase_fence``,
``top_gc_early_close``, ``top_gc_late_release``, ``top_gc_lone_sector``,
``top_gc_quiesce``, ``top_gc_wear_credit``, ``top_gc_wear_credit_tight``,
``top_gc_prog_fail``, ``top_gc_erase_fail``, ``top_gc_uncorr_source``,
``top_gc_uncorr_many``, ``top_rb_degraded_read``, ``top_rb_slot_pressure``,
``top_rb_rebuild``, ``top_rb_prog_fail_last``, ``top_rb_parity_held``,
``top_rb_parity_second``, ``top_rb_held_release``,
``top_rb_unprot_relocate``, ``top_rb_reloc_race``, ``top_rb_second_same``,
``top_rb_reset_quiesce`` and ``top_rb_reset_abrupt``, in that order.

======== ============================================ =====================
Seeds    Tests run                                    Failures
======== ============================================ =====================
4, 5     all but ``top_rb_slot_pressure``, before the ``top_gc_wear_credit``
         read turn of the parity slots was added
6 to 9   all                                          ``top_gc_wear_credit``,
                                                      ``top_rb_slot_pressure``
20       ``top_gc_fill`` to ``top_rb_degraded_read``  ``top_gc_wear_credit``,
                                                      ``top_gc_wear_credit_tight``
======== ============================================ =====================

Every failure was on the known-issues list when the sweep ran, with the
same symptom as in its manifest seeds. ``top_gc_wear_credit`` failed in
every seed because host writes never waited for credits, and
``top_gc_wear_credit_tight`` failed in seed 20 with GC still relocating
400,000 cycles after the writes (68 of 70 victims erased). The GC changes
merged since the sweep took both tests off the list, and the sweep was not
run again after them. Seeds 10 to 19, and the
rest of seed 20, were not run. ``rebuild_default`` and
``rebuild_wide`` also pass with seed 10.

Targets not met
---------------

- The scheduler (``mdn_sched``) laid out alone keeps 18 router DRC
  violations after two attempts (``make pnr-mdn_sched``, 21 violations, and
  the same with ``OR_SEED=2``, 18). Its timing is met at both corners and
  every net is routed. Every violation is a metal or end-of-line spacing
  fault on M4 at the left edge of the die state register file
  (``u_core.u_state_ram``), between signal wires, the power straps and the
  macro. Moving that macro against the power grid has not been tried (see
  ``doc/layout.rst``).

- Parity program after a flush that follows a single data page, at the edge
  of the stated buffer latency bound, in the proof build: 1,207 cycles after
  the flush at the ports (``make test TESTS=top_parity_edge_proof``), against
  1,200. The default build meets the target (1,183 cycles, ``make test
  TESTS=top_parity_edge``). In the proof build the flushed 16 KiB write fills
  the first data page of its stripe. That page waits two cycles for the
  stripe's parity slot, so it is placed after the flush has been taken and
  seals the stripe itself, and the pad pages after it send no XOR requests.
  The allocator now also seals a stripe with a page placed in the cycle in
  which the flush is taken, which helps a flushed page that is not the first
  of its stripe but leaves this figure unchanged. From the first write
  address of the parity unit to its parity descriptor this stripe takes
  1,173 cycles, against 1,146 to 1,151 for the other stripes of the run: the
  write data of the four quarters runs about 25 cycles longer when the only
  data page is both the first and the final member of every quarter. Closing the gap needs a change in the parity unit's write-through.
  Four designs have been tried.

- Random 4 KiB reads at queue depth 256 with every lookup missing reach
  1,663,129 per second with a 45 us read time
  (``make test TESTS=top_random_read_iops``), against 2,000,000. The
  scheduler's read pool holds 128 entries, of which 2 are kept for
  reconstruction reads, so at most 126 host reads wait at the 128 dies.
  Spread at random they keep fewer than 59 % of the dies busy. With N reads
  spread uniformly over the 128 dies, the expected number of busy dies is
  128 x (1 - (127/128)^N), so the figure needs at least 155 host reads queued
  at the dies (70 % of them busy), or a read time of about 37 us. A pool of
  160 host entries was not sized in detail.
  The scheduler itself is not the limit (see Weaknesses). Three designs were
  measured: 1,209,305 reads per second while the front end's read stamps
  spanned 256, which stopped intake whenever one read waited behind others
  on a busy die, 1,749,742 with a span of 1,024 and all 128 entries open to
  host reads, and the figure above since reconstruction reads have entries
  of their own (1,584,730 with 8 kept). A read pool of 256 host entries and
  32 entries for GC, rebuild and reconstruction reads was sized but not
  built, because it does not fit the SRAM budget. With one handle in every
  entry and the other three only in the 32 address entries, its
  descriptors (18 register files of 32 x 46), extra handles (2), queue links
  packed four to a word (3, with a write mask the RAM wrapper does not have
  yet) and held-read marks and links (5) come to about 41,000 bits, against
  the 19,968 bits of the read pool now and the 2,688 bits left under 128 KiB
  after the 96-entry program pool. The map cache and parity slots are fixed
  by the specification, and no other array has that much room to give.

- The map cache proof (``mapc`` in ``make formal``) is bounded at 18 cycles
  on a build of the cache with 8 lines and 2 MSHRs. It checks
  the first answer after a miss (step 15) but no answer that leaves through
  a replay, which needs more than 20 cycles, so the replay order runs only
  in simulation (``mdn_chk_map_order``).
- The race proof (``map_race``) covers the map cache's entry-update stage
  and assumes the cache's order rule for one line, which no proof proves.
- No proof covers the completion bound with a failed die from a command's
  input queue to its answer. The proof of the scheduler's issue stage
  (``sched_issue``) shows that a ready die, failed or not, is dispatched or
  drained within 14 cycles, but it leaves out rewrites and changes of
  ``die_sel_i``, and the end-to-end harness (``make formal
  FORMAL_PROOFS=sched/sched_bound``) reached 13 cycles of BMC in about five
  minutes and no answer from PDR in 30, short of its 40-cycle bound. The
  bound is checked by the rebuild tests and by ``mdn_chk_sched_bound`` in
  simulation.

Surviving mutants
-----------------

These rows of the mutant table survive the unit test they point at, and any
other test that their reason names, and have neither a killing test nor a
passing equivalence proof. The mutant run reports them as known and does
not fail on them.

====== ==================================================================
mutant reason
====== ==================================================================
75     Reset value of a parity retire entry's part count. An entry is
       loaded when it is pushed, and the head reads its count only while
       the ring is not empty, so only entries pushed since the reset are
       read. The module's own assertions allow marks and holds only of
       outstanding entries, so no legal stimulus can kill the row. A
       miter of mdn_parity_retire alone, with those assertions as
       assumptions, must keep the whole ring (64 counts and two 8-bit
       pointers), because PDR needs the invariant that every entry
       between the pointers was pushed since reset. It had no answer
       after 300 s of processor time.
76     Reset value of the parity write stage's given-up mark of a lent
       quarter. The mark is read only for the write-out of a
       reconstruction quarter, and taking that quarter's first XOR
       clears it, so no stimulus that keeps the reconstruction port's
       order (the XORs of a quarter begin with a first one) can kill the
       row. A proof needs that order as an assumption, and no assertion
       of mdn_parity or its submodules checks it, so the miter rules do
       not allow it. With such an assertion, a cut-down miter could keep
       the marks and the reconstruction write-out queue.
====== ==================================================================

Weaknesses
----------

- The write queue takes writes sooner than the port did before it, and two
  rebuild tests now reach hangs that the RTL without the queue also shows
  when their timing is changed by hand. Both fail at seed 1 with the queue:

  * ``top_rb_parity_held`` declares the data die failed as soon as its
    writes are taken and the parity program of row 0 has failed, now at
    cycle 9,945. Slot 0 stays held, slots 1 to 4 stay taken, both streams
    wait for a slot, and the host stream, closing its superblock early,
    holds a full page. The RTL without the queue hangs the same way with
    the die declared failed at cycle 30,547.
  * ``top_rb_prog_fail_last`` stops its rebuild at checkpoint 4 with the
    walk at superblock 8, and the run ends at the watchdog although every
    host command completes. The RTL without the queue fails the same way
    on seed 3.

- The layout is made unit by unit (``make pnr``), so it does not show
  that the units fit together. Each unit gets a fifth of the period for its
  ports on each side, and a path from one unit to another is timed whole
  only by ``make synth`` (+15 ps by its estimate of the layout). The top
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
- ``bash .ci/run`` is over the fifteen minutes it aims at. In the last
  rehearsal on a clean clone on this eight-core machine, lint, synthesis lint
  and the mutants took 4 minutes (25 minutes of processor time), and the 406
  test runs and the proofs 22.5 minutes (153 minutes of processor time), so
  about 27 minutes and 180 processor-minutes in all. On two cores it is
  expected to take about an hour and a half. The unit benches' Verilator runs were
  moved to ``make test-long`` to save about 20 processor-minutes, but the
  tests added since then took more than that back.
- The completion bound with a failed die (interface guide, Performance)
  names a read time but no program time. A parity program goes ahead of
  every read on its die, also of reads queued before it, so a member read of
  a reconstruction waits for every parity program that reaches its die
  meanwhile. With 20,000-cycle parity programs the GC stream kept die 0 busy
  for 140,000 cycles in ``top_rb_slot_pressure``, and at the 64,000-cycle
  program time of the throughput figures two such programs already fill
  most of the bound. A limit on the parity programs that may pass a waiting
  read would bound the wait, at the cost of longer slot holds.
- Each victim in the engine now reserves the GC superblocks that its valid
  units fill, counted up to three, and a pick waits while the free count
  cannot take them all. The gain limit already keeps every normal victim
  within one GC superblock, so only flagged and wear-leveling victims picked
  after dies have failed can need more, and no test picks one (the rule was
  not seen to act). ``top_gc_failed_die`` runs the rebuild of a failed die
  with ``GC_START`` at 2, the setting of the trial that stopped at a free
  count of 0, and passes on seed 1 with and without the rule, and also
  with the RTL before the gain limit, so it does not reproduce that trial.
  A pick with no victim in the engine is always allowed, so one victim that
  needs more superblocks than are free can still stop the GC stream, and
  the room left in the GC stream's open superblock is not counted.
- When no closed superblock gains space, GC picks no victim and sets
  ``STATUS.GC_NO_SPACE``, and a rebuild job held at a free count of 2 or less
  then waits until firmware trims or overwrites data. The block does not
  free space on its own in this state.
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
- The cycle after a rewrite issues nothing, and a die picked in that cycle
  waits for the next pick. With a rewrite in every other cycle, and a failed
  die on the same channel that loses its drain room in the cycles between,
  the issue-stage harness kept a ready die waiting past its bound, which is
  why ``sched_issue`` leaves rewrites out. Each rewrite takes one of its
  die's two records, which only completions free, so such a stream cannot
  last, but its effect on the completion bound is not measured.
- The GC unit holds one error entry per source on the way to the error log.
  An entry that arrives while its source's slot is still full is dropped and
  counted in an internal counter that no register shows. The relocation
  engine's lost units and the stray releases wait for room instead, but the
  fetch, erase and pinned-handle sources can still lose an entry this way.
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
  operation per cycle in all (measured 0.33 dispatches per cycle under load
  by ``make test TESTS=sched_default``), not one dispatch and one completion
  per cycle as the plan set out. A host read needs three of these operations,
  so at 2,000,000 reads per second the pipeline is busy about 1 % of the time
  and is not what limits the random-read figure.
- The allocator places no page of a new superblock while a data page of an
  older superblock of the same stream still has its program outstanding,
  because a failed data page reads its LBAs back from the staging area that
  the new superblock reuses. This costs up to one program time at each
  superblock change.
- A host or address read of a page whose program still waits in the
  scheduler's program input queue is held at the head of its own input
  queue until that program takes its record, which can be a program time.
  The reads of other dies behind it wait too. This happens only for a read
  of a page written a moment before, while the die's two records are in
  use (``top_pr_read_queued_program``). Not measured.
- A program for a die whose two pending-program records are both in use
  waits at the scheduler's program input, and the programs behind it on that
  input wait too.
- The allocator keeps two closing superblocks per stream. If both wait on
  rewrites while the stream fills a third superblock, the stream stalls
  until one closes.
- A failed page whose staged P2L beat cannot be read in four attempts is
  rewritten but left unmapped, because no LBA is known for its units and
  the L2P table is indexed by LBA. Its units are not mapped to lost. They
  stay at the failed page and read correctly only while that page's stripe
  can be rebuilt, and when GC relocates the superblock it finds them only if
  the summary copy read the beat. No top-level test covers this case yet
  (the allocator bench ``alloc_p2lerr`` does).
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
- At the top level a parity transfer given up is tested on a member read
  whose first beat fails four times (``top_hz_flag_prompt``) and with every
  buffer read failing while the first stripe is summed
  (``top_rb_unprot_relocate``). A write-through given up is tested in the
  parity and allocator unit benches only (``parity_errors``,
  ``parity_proof_random``, ``alloc_unprot``, ``alloc_unprot_parfail``).
- After a reset without quiesce, a superblock that was open stays open for
  good, because it has no summary row to close or relocate it from, and its
  space is lost until the table is initialized again. The valid counts of
  the saved table can also disagree with the L2P table, because map updates
  made after the map-cache clean are counted in the table but lost from the
  L2P table. A superblock whose relocation is then taken again can have its
  count taken below its true value, so a victim can be left relocating with
  error 15. ``top_rb_reset_abrupt`` leaves one superblock open this way,
  which holds no data of the failed die, and does not check the valid
  counts.
- The map cache's clean command writes back the lines that are dirty when
  its walk reaches them, so map traffic must be stopped first, as the
  quiesce sequence in the interface guide does. A DRAM that keeps failing
  stalls translation, because failed L2P reads and writes are issued again.
- The whole block meets the clock at the slow corner by the synthesis
  estimate of the layout (+5 ps, ``make synth``), but the path reports of
  the netlist before layout repair show 886 of 75,961 endpoints below zero.
  The worst of them have real depth and are not shortened yet:

  - the scheduler's pipeline register to the write data of its die state
    register file (``u_sched``): -141 ps, 33 cells;
  - the allocator's completion queue head to the GC pool's page mask
    (``u_gc``): -84 ps, 35 cells;
  - the buffer read id to the parity unit's retire part counts
    (``u_parity``): -66 ps, 21 cells;
  - the allocator's map queue pointer to the front end's map queue
    (``u_front``): -54 ps, 21 cells;
  - a reconstruction context's sent count to its XOR request (``u_recon``):
    -46 ps, 34 cells;
  - the map cache's write-back state to its write address (``u_mapc``):
    -36 ps, 31 cells;
  - the valid-count buffer's valid flags to its deltas (``u_meta``): -22 ps,
    28 cells.

  In the build before the relocation LBAs moved to shared slots, the worst
  paths of the scheduler, reconstruction unit, parity unit and map cache were
  -162, -145, -133 and -123 ps. The map cache's then ran from its tag stage
  token to the L2P line address of stage 2, an add of ``AxiAddrW`` bits,
  which is wider than the 32-bit budget of a stage.
  The map cache, the valid-count buffer and the front end have had three,
  three and one round of shortening. The map cache went from -155 ps
  (40 cells, fill queue to the MSHR states) to -10 ps in the last build
  before the merge of the scheduler, GC and rebuild changes, and its issue
  stage has no endpoint below zero now. The metadata unit went from -182 ps
  (38 cells, map cache change queue to the buffer's deltas) to -32 ps, and the
  front end from -111 ps (21 cells, command checks to the unit counters) to
  +14 ps. In the build before the merge the metadata unit's worst path ran
  from the table's read-modify-write stage ``p2`` to the write data of its
  macros (-66 ps, 30 cells). A two-entry input stage in front
  of the valid-count buffer was tried earlier and removed, because the port's
  ready must follow the buffer's own fill level (the metadata unit test checks
  this). The one-entry stage now in use counts in that fill level. Leaving the
  held channel out of the completion arbiter's request whether or not it is
  taken was tried once before the completion queues, when it raised the
  scheduler's worst path to -99 ps while the whole netlist came out worse
  (+19 ps by the estimate, -324 ps in the map cache). It is in the RTL again
  now, with the queue head registered, because the choices it makes are the
  same. Slack in the path reports moves by 100 ps or more between builds of
  nearly the same text. The units laid out alone meet the clock after
  routing (see ``doc/layout.rst``), but a path between two units is timed
  whole only by synthesis.
- ``make coverage`` is not part of the CI. Its 16 Verilator models and 94
  runs took about an hour on three cores of the shared machine under a load
  average of 65 to 95, and the top-level model alone took 22 minutes to
  build on one core there. That does not fit beside the rest of the CI in its
  fifteen minutes, so the target is run by hand.
- The coverage runs leave out ``top_rb_parity_held``, which runs into the
  runner's 900-second limit in Verilator with coverage counted, and so writes
  no coverage file.
- The coverage table was measured before the latest changes to the GC,
  scheduler and metadata units were merged, and before ``credit_zero`` was
  limited to an enabled host stream. Until ``make coverage`` runs again, its
  line numbers for those units and the count of that point (which then
  included the cycles before the table was initialized) are out of date.
- The cover point ``err_front_axi`` can never be hit, because the map cache
  issues a failed L2P read again and never answers a lookup with an error.
  The front end's path for a lookup error is kept for a map cache that does.
- The scheduler's rewrite records, the error-log drops of the metadata unit
  and the scheduler, and two allocator errors at once at the error-log port
  have no test that reaches them. ``top_cv_fail_pair`` fails two data
  programs of one stripe at once and ``top_cv_meta_errors`` makes the
  metadata unit log 16 errors in one summary copy, but in seed 1 neither
  sets the allocator's overflow flag or drops an entry.
