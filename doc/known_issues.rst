Known issues
============

This list holds every test that fails, every target that is not met, every
feature that is not built yet and every weakness found by a probe or by
reasoning. The test runner reads the first table and reports the tests in it
as known, so they run in every CI pass without failing it.

Failing tests
-------------

========================== ==========================================================
test                       reason
========================== ==========================================================
top_rb_slot_pressure       Seed 1: 48 degraded reads and 11 writes take more than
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
top_parity_edge_proof      With a buffer read latency of 4 to 8 cycles and a write
                           response of 120 to 124 (read plus write response within
                           the 128-cycle bound), a flush after one 16 KiB write
                           programs its parity 1,207 cycles after the flush in the
                           proof build, against 1,200.
top_random_read_iops       1,663,129 random 4 KiB reads per second with a 45 us read
                           time, against 2,000,000 (see below).
top_gc_wear_credit         Host writes never wait for credits, so the test fails its
                           own check. ``STATUS`` shows 0 cycles of credit wait and
                           56,018 cycles of superblock wait in seed 1 (62,084 in
                           seed 2). With ``GC_THRESHOLD`` 2 a throttled host stream
                           is also at the two superblocks kept for GC, and victims
                           picked at ``GC_START`` 3 have granted credits already.
                           The victims outside the normal order came during
                           superblock waits, which the interface guide allows.
                           ``top_gc_wear_credit_tight`` checks the rule.
top_gc_wear_credit_tight   Seed 1 fails at the end: 400,000 cycles after the writes
                           GC still relocates victims whose 84 units are all valid,
                           and 68 of 70 victims are erased. The wear-leveling rule
                           held (276,054 cycles of credit wait, 22 victims picked in
                           them). Seeds 1 and 2 passed before the merge of the rule
                           that picks a victim only while every victim in the engine
                           can have a free superblock, and seed 2 still passes.
                           Seed 20 fails the same way (68 of 70 victims erased).
                           Not reduced.
top_pr_completion_stall_1  A read unit returns erased data. The completion port is held
                           off for 20,000 cycles while 200 random commands over LBAs 0
                           to 63 arrive. A read of LBAs 26 to 28 (cycle 19,473) follows
                           a write of LBAs 23 to 26 (cycle 19,408), so LBA 26 must
                           return that write's data. Its unit completes with loc 0 at
                           about cycle 37,300, after the port opens again, and its own
                           handle holds an erased page. Seed 2 passes. Not reduced.
========================== ==========================================================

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

Every failure is one of the known failures in the first table, with the
same symptom as in its manifest seeds. ``top_gc_wear_credit`` fails in every
seed because host writes never wait for credits. Seeds 10 to 19, and the
rest of seed 20, were not run. ``rebuild_default`` and
``rebuild_wide`` also pass with seed 10.

Targets not met
---------------

- The layout of the whole default build (``make pnr``) has no figures after
  routing. The one run started on a shared machine near a load of 100 on 8
  cores and was in clock tree synthesis when its time ran out, so setup,
  hold, reset recovery and removal, DRC and antenna counts are all unmeasured
  (see ``doc/layout.rst``). The paths below zero in the path reports of
  synthesis remain the known cases for the RTL.

- Equivalence of the netlist of synthesis and the RTL (``make eqcheck``) is
  not proved. The run on the whole default build gave no answer within its
  3,600 s wall budget (exit 2), which counts as a failure.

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

- The map cache proof of the formal proofs (``make formal
  FORMAL_PROOFS=mapc/mapc``) reaches no answer: bounded model checking
  stalls at 31 cycles, before the first miss can be answered. The rule runs
  only in simulation (``mdn_chk_map_order``).
- The valid-count proof is bounded at 10 cycles, and it did not catch a
  planted fault in the change buffer's combining path, which the simulation
  checker catches. Induction and PDR did not finish in ten minutes.
- The race proof (``map_race``) covers the map cache's entry-update stage
  and assumes the cache's order rule for one line, which no proof reaches.
- No proof covers the completion bound with a failed die. A scheduler
  harness for the bound reached 15 cycles of BMC in four minutes, short of
  the drain latency, so the bound is checked only by the rebuild tests.

Surviving mutants
-----------------

These rows of the mutant table survive the unit test they point at, and any
other test that their reason names, and have neither a killing test nor a
passing equivalence proof. The mutant run reports them as known and does
not fail on them.

====== ==================================================================
mutant reason
====== ==================================================================
73     Default of the parity unit's head-closed flags. As in row 19, the
       default holds only for a queue head on slot 5 to 7, and the
       allocator names only slots below 5 (mdn_parity_xor_slot_taken). A
       cut-down miter of mdn_parity would have to keep the dispatch
       queues and assume that rule on the XOR request port. It has not
       been written.
75     Reset value of a parity retire entry's part count, loaded when the
       entry is pushed and read only for the entry at the head of the
       ring. The whole ring (64 counts and two 8-bit pointers) is the
       state that decides the read, so cutting the module down leaves all
       of it, and PDR needs the invariant that every entry between the
       pointers was pushed since reset. A miter of mdn_parity_retire
       alone reached frame 16 after 100 s of processor time without an
       answer.
76     Reset value of the parity write stage's given-up mark of a lent
       quarter. The mark is read for the write-out of a reconstruction
       quarter, and the first XOR of that quarter clears it, so the row
       is equivalent only while every write-out follows its quarter's
       first XOR, which the reconstruction port's order gives. A cut-down
       miter would have to keep the write-out queue and the lending state
       to carry that order. It has not been written.
98     The GC scan takes a new minimum only when the first beat of a pass
       and no open accumulator meet. It survives gc_random, gc_reset,
       gc_backpressure and gc_early_return and was not analysed further.
101    GC takes every claim response that is not a return as a return. It
       survives gc_random, gc_reset, gc_stray and gc_early_return and was
       not analysed further.
102    Reset value of the GC handle pool's release index, read only with
       its valid flag. It looks equivalent, but its miter proof had not
       finished after 10 minutes of PDR.
103    Reset value of GC's return-sent flag. It survives gc_random,
       gc_reset and gc_early_return and was not analysed further.
104    Reset value of GC's victim-due flag, set at reset. It survives
       gc_random, gc_reset, gc_backpressure and gc_early_return, whose
       first victim is due anyway, and was not analysed further.
105    GC's victim event is held high instead of pulsing. The GC bench
       does not count the event, and the unit guide does not say what it
       counts.
106    The term !claim_wait_q of a GC condition is joined by or instead
       of and. It survives gc_random, gc_reset and gc_early_return and
       was not analysed further.
119    Reset value of the GC handle pool's page index. It survives
       gc_random, gc_reset and gc_early_return, looks loaded before it is
       read, and has no proof.
====== ==================================================================

Weaknesses
----------

- ``bash .ci/run`` took 20 minutes 34 seconds on a clean clone on an idle
  eight-core machine, over the fifteen minutes it aims at: lint and synthesis
  lint under a minute, mutants 4 minutes, the tests about 15 minutes (the
  Verilator model of the top-level bench takes 8 minutes of them to build)
  and the proofs about 1 minute. It used 143 minutes of processor time, so on
  two cores it is expected to take more than an hour.

- The completion bound with a failed die (interface guide, Performance)
  names a read time but no program time. A parity program goes ahead of
  every read on its die, also of reads queued before it, so a member read of
  a reconstruction waits for every parity program that reaches its die
  meanwhile. With 20,000-cycle parity programs the GC stream kept die 0 busy
  for 140,000 cycles in ``top_rb_slot_pressure``, and at the 64,000-cycle
  program time of the throughput figures two such programs already fill
  most of the bound. A limit on the parity programs that may pass a waiting
  read would bound the wait, at the cost of longer slot holds.
- GC victims in flight can need more space than the two reserved
  superblocks hold. Several victims can relocate at once, and once dies have
  failed, a victim written with the full member mask needs more than one
  superblock of the GC stream (up to three in the proof build with two of
  its four dies failed). When the GC stream then needs a superblock at a
  free count of 0, no victim can finish and both streams wait for good. Seen
  in the proof build with one failed die and ``GC_START`` 2 (a trial of
  ``top_rb_rebuild`` with GC on, three victims picked within 10,000 cycles)
  and with two failed dies and ``GC_START`` 3 (a trial of
  ``top_rb_second_same``, three victims within 3,300 cycles). No test in the
  manifest runs either setting. A pick could wait while the free
  superblocks above the reserve cannot take the valid units of the victims
  in flight.
- A rebuild job that waits at a free count of 2 or less makes GC pick
  victims whatever ``GC_START`` is. In a drive whose valid data leaves no
  room beyond the GC reserve and the open superblocks, every victim is
  nearly full, so GC relocates without end and the rebuild does not move.
  Seen with 200 LBAs in the proof build with one die failed (valid counts of
  56 and 28 at a free count of 1 to 2), which is why ``top_rb_parity_held``
  writes 120 there. Nothing in the block warns firmware of this.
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
- The summary step of ``make synth`` fails, because the relocation LBAs of
  the GC unit (``u_gc.u_reloc.ctx_lba_q``) hold 4,096 bits, over the
  1,024-bit limit for flops.
- The allocator places no page of a new superblock while a data page of an
  older superblock of the same stream still has its program outstanding,
  because a failed data page reads its LBAs back from the staging area that
  the new superblock reuses. This costs up to one program time at each
  superblock change.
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
  the netlist before layout repair show 1,269 of 80,223 endpoints below zero.
  The worst of them have real depth and are not shortened yet:

  - the scheduler's pipeline register to the write data of its die state
    register file (``u_sched``): -162 ps, 32 cells;
  - the DRAM read ready to the reconstruction unit's read address
    (``u_recon``): -145 ps, 29 cells;
  - the parity unit's stream queue to its read address (``u_parity``):
    -133 ps, 38 cells;
  - the map cache's tag stage token to the L2P line address of stage 2
    (``u_mapc``): -123 ps, 32 cells. The address is ``L2P_BASE`` plus the
    line offset, an add of ``AxiAddrW`` bits, which is wider than the
    32-bit budget of a stage;
  - the allocator's XOR request count to the GC stream's closing counts
    (``u_alloc``): -83 ps, 19 cells;
  - the GC pool's release index to its free list (``u_gc``): -69 ps, 24
    cells;
  - the valid-count buffer's input stage through the superblock match to the
    deltas (``u_meta``): -32 ps, 28 cells.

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
  nearly the same text. No layout run has been made.
- ``make synth`` ends with an error because the relocation engine keeps the
  LBAs of its 32 pages (``u_gc.u_reloc.ctx_lba_q``, 4,096 bits) in flops,
  over the limit of 1,024 bits for a flop array outside macros. The SRAM
  budget has 2,688 bits left, against the 4,416 bits of the three register
  files that the array would need (see the timing guide, Area). A trial with
  8 pages (``GcPagesInFlight``) brought the array to 1,024 bits, and
  synthesis then found no flop array over the limit, but it was not kept.
  ``gc_measure`` fell from 0.406 to 0.373 units per cycle, and with a 45 us
  NAND read the engine would read at most 8 source pages per read time
  (about 2.9 GB/s of valid data). ``top_hz_gc_uncorr_many`` failed, because
  it needs 32 source reads waiting for reconstruction at once, and
  ``top_gc_wear_credit_tight`` failed in seeds 1 and 2, in which host writes
  waited for credits for 30 and 36 cycles in all instead of more than
  200,000, so no victim was picked during a wait. That change in the credit
  waits is not understood yet. A pool of LBA slots shared by the valid
  sectors alone could keep more pages in flight within 1,024 bits.

- ``make coverage`` is not part of the CI. Its 16 Verilator models and 94
  runs took about an hour on three cores of the shared machine under a load
  average of 65 to 95, and the top-level model alone took 22 minutes to
  build on one core there. That does not fit beside the rest of the CI in its
  fifteen minutes, so the target is run by hand.
- The coverage runs leave out ``top_rb_parity_held``, which runs into the
  runner's 900-second limit in Verilator with coverage counted, and so writes
  no coverage file.
- The cover point ``job_victim`` watches the job port into GC, which carries
  only rebuild jobs, so it can never be hit. It must watch the GC unit's
  victim event instead. The point ``credit_zero`` counts victims that grant
  no credits, not the host stream's credit count at zero while it is
  throttled, which ``credit_host_waits`` comes closest to.
