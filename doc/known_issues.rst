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
top_rb_rebuild             The rebuild finishes (REBUILD_DONE at cycle 169,414 in
                           seed 1), but 9 of 217 host commands never complete
                           afterwards. A parity program to the failed die is logged
                           as a parity failure (error 11) and holds a slot. Not
                           reduced.
top_rb_slot_pressure       The run ends at the watchdog: degraded reads while slow
                           parity programs hold the slots do not finish. Not reduced.
top_rb_parity_held         The rebuild has not finished after 600,000 cycles
                           (checkpoint 3), and a command took 263,682 cycles with a
                           failed die, over the 150,000-cycle bound of the interface
                           guide. Not reduced.
top_rb_degraded_read_def   Long list only. Last seen failing on an assertion of the
                           GC unit that a later change to reconstruction results
                           removed; not run since.
top_rb_reloc_race          The rebuild has not finished after 600,000 cycles
                           (checkpoint 1, walk at superblock 8) and the run ends at
                           the watchdog. Not reduced.
top_rb_second_same         Neither rebuild has finished after 600,000 cycles
                           (checkpoint 3, walk at superblock 4, seed 1). Not reduced.
top_rb_reset_abrupt        The rebuild has not finished after 600,000 cycles
                           (checkpoint 3, walk at superblock 3). Not reduced.
top_rb_rebuild_def         Long list only, as ``top_rb_degraded_read_def``.
top_parity_edge_proof      With a buffer read latency of 4 to 8 cycles and a write
                           response of 120 to 124 (read plus write response within
                           the 128-cycle bound), a flush after one 16 KiB write
                           programs its parity 1,207 cycles after the flush in the
                           proof build, against 1,200.
top_random_read_iops       1,749,742 random 4 KiB reads per second with a 45 us read
                           time, against 2,000,000 (see below).
tr_pool_full               With program times of 90,000 to 100,000 cycles, 16 KiB
                           writes at 6 GB/s keep more data pages in flight than the
                           59 program-pool entries open to them, so pages wait at the
                           allocator. The parity program then comes up to 4,015
                           cycles after the stripe's last write was accepted, against
                           1,200. The write rate is past the pool bound in the
                           interface guide (Performance). While the front end held
                           writes of more than one unit to 32 in flight, the pool
                           never filled in this test.
top_gc_wear_credit         Seed 1 picks superblock 3 at cycle 707,850 outside the
                           normal order while a host write has waited more than
                           10,000 cycles with two superblocks free. At two free
                           superblocks the host stream may also wait for a
                           superblock, which the ports do not tell apart from a wait
                           for credits, so the case is not known to be a design
                           fault.
vl_top_smoke               Long list only. The Verilator build of the top-level bench
                           did not finish within the runner's 30-minute build limit
                           on a loaded machine, so the top-level bench has not been
                           seen to run under Verilator.
vl_top_rand_rw             Long list only, as ``vl_top_smoke``.
vl_top_flush_pad           Long list only, as ``vl_top_smoke``.
========================== ==========================================================

Targets not met
---------------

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
  1,749,742 per second with a 45 us read time
  (``make test TESTS=top_random_read_iops``), against 2,000,000. The
  scheduler's read pool holds at most 128 host reads, so at most 128 reads
  wait at the 128 dies. Spread at random they keep about 59 % of the dies
  busy, which allows about 1.7 million reads per second at 45 us. The figure
  needs about 200 reads queued at the dies (a larger read pool, which the SRAM
  budget does not leave room for) or a read time of about 37 us. Two designs
  were measured: 1,209,305 reads per second while the front end's read stamps
  spanned 256, which stopped intake whenever one read waited behind others on
  a busy die, and the figure above with a span of 1,024.

- The map cache proof of the formal proofs (``make formal
  FORMAL_PROOFS=mapc/mapc``) reaches no answer: bounded model checking
  stalls at 31 cycles, before the first miss can be answered. The rule runs
  only in simulation (``mdn_chk_map_order``).
- The valid-count proof is bounded at 10 cycles, and it did not catch a
  planted fault in the change buffer's combining path, which the simulation
  checker catches. Induction and PDR did not finish in ten minutes.

Surviving mutants
-----------------

These rows of the mutant table survive every test of their unit and have
neither a killing test nor a finished equivalence proof. The mutant run
reports them as known and does not fail on them.

====== ==================================================================
mutant reason
====== ==================================================================
16     Reset value of a front-end slot's remaining-unit count. The count is
       loaded at every allocation before it is read, so the mutant looks
       equivalent, but the equivalence run stayed undecided.
21     Reset value of the superblock table's scan pointer. The pointer is
       reset again when a table command ends, before any scan reads it, so
       the mutant looks equivalent, but no proof finished because the table
       RAMs could not be kept out of it soundly.
35     Reset value of the rebuild unit's registered scan-beat valid. The
       flag is written on every cycle after reset before it is read, so
       the mutant looks equivalent, but its equivalence run did not
       finish.
39     Reset value of the GC walk's group position. It is loaded when a
       walk starts, before it is read, so the mutant looks equivalent,
       but the equivalence run did not finish.
41     The rebuild walk's whole-word skip compare (>= against >). It only
       changes how many steps a skip of exactly one word takes, which no
       test distinguishes, and the equivalence run did not finish.
43     Reset value of a reconstruction context's source count, loaded
       when a context starts. The equivalence run on the whole unit did
       not finish.
44     Reset value of the rebuild walk's word pointer, loaded when a die
       starts. The equivalence run did not finish.
====== ==================================================================

Weaknesses
----------

- Only ``sched_proof`` catches mutant row 5, which drops the scheduler's
  clear of a failed page's forwarding entry. ``sched_default`` caught it
  until the scheduler began holding reads for reconstruction, and the
  top-level program-failure tests do not, so the clear is checked by one
  unit test only.
- A GC handle returns to the pool only when the stripe holding its unit has
  committed. With a group width of 32 or a small ``GC_HANDLE_COUNT`` the GC
  stream runs out of handles before a stripe fills, pads the rest of it and
  frees less space than it uses. Set ``GC_HANDLE_COUNT`` to at least
  ``8 * (W - 1) + 8`` (128 in the default build, more than the 128 handles
  the pool holds when W is 32). A handle could return once its page has
  programmed, its XOR request has retired and its forwards are released.
- The rebuild walk still waits at a stream's placing superblock when the
  stream was opening it as the die failed, because its record may have been
  read before the failure. If the walk reaches it after the last job, the
  rebuild waits until traffic fills it (see the rebuild unit guide).
- The scheduler runs every intake, dispatch and completion through one
  pipeline that owns the die state's single read port, so it handles one
  operation per cycle in all (measured 0.33 dispatches per cycle under load
  by ``make test TESTS=sched_default``), not one dispatch and one completion
  per cycle as the plan set out. A host read needs three of these operations.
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
- A slot held after a parity program failure is never released, because no
  stripe-repair job is built. After GC has relocated and erased the
  superblock, the slot still shows the old stripe, so the block runs on four
  slots from then on and every later parity failure is logged unprotected.
  When the superblock opens again, the reconstruction unit can take the held
  slot as the parity of the new stripe in the same row and group, which
  rebuilds wrong data once a die of that stripe fails. Found by reasoning and
  seen in ``top_rb_parity_second``, whose held slot takes no later stripe. No
  test reads a reopened superblock through a held slot yet.
- A stripe whose parity transfer fails four times is marked unprotected but
  keeps its data. Nothing relocates it at once. It waits until GC picks it,
  which flagged superblocks are first for, and until then a second loss in
  that stripe cannot be reconstructed.
- At the top level only buffer read errors that succeed on retry are
  tested (``top_parity_buf_retry``). A transfer given up, with its stripe
  reported unprotected, is tested in the parity and allocator unit benches
  only (``parity_errors``, ``parity_proof_random``, ``alloc_unprot``,
  ``alloc_unprot_parfail``).
- The release of a held slot at its superblock's erase result is tested in
  the allocator bench only (``alloc_helderase``). No top-level test fails a
  parity program and then relocates and erases that superblock.
- The map cache's clean command writes back the lines that are dirty when
  its walk reaches them, so map traffic must be stopped first, as the
  quiesce sequence in the interface guide does. A DRAM that keeps failing
  stalls translation, because failed L2P reads and writes are issued again.
- The whole block meets the clock at the slow corner by the synthesis
  estimate of the layout (+25 ps, ``make synth``), but the path reports of
  the netlist before layout repair show 889 of 80,751 endpoints below zero.
  The worst of them have real depth and are not shortened yet:

  - the buffer read ID port to the parity unit's retire parts (``u_parity``):
    -210 ps, 18 cells, behind the input delay of 375 ps;
  - the scheduler's pipeline register to its erase count (``u_sched``):
    -139 ps, 34 cells;
  - the reconstruction unit's contexts to its XOR request (``u_recon``):
    -85 ps, 35 cells;
  - the metadata table's read-modify-write stage ``p2`` to the write data of
    its macros (``u_meta``): -66 ps, 30 cells;
  - the GC pool's release index to its free list (``u_gc``): -43 ps, 34
    cells;
  - the front end's map queue head, through a trim's acceptance, to the free
    count of the unit counters (``u_front``): -39 ps, 22 cells. The
    allocator's map queue reaches the window's dependency registers through
    a write's retirement at the same slack;
  - the front end's write queue to the allocator's credits (``u_alloc``):
    -21 ps, 34 cells;
  - the write-back buffer's state to its write address (``u_mapc``): -10 ps,
    32 cells.

  The map cache, the valid-count buffer and the front end have had three,
  three and one round of shortening. The map cache went from -155 ps
  (40 cells, fill queue to the MSHR states) to -10 ps, the metadata unit
  from -182 ps (38 cells, map cache change queue to the buffer's deltas) to
  -66 ps, and the front end from -111 ps (21 cells, command checks to the
  unit counters) to -39 ps. The front end's RTL was the same in the build
  before, whose path reports gave it +23 ps. A two-entry input stage in front
  of the valid-count buffer was tried earlier and removed, because the port's
  ready must follow the buffer's own fill level (the metadata unit test checks
  this). The one-entry stage now in use counts in that fill level. Leaving the
  held channel out of the scheduler's completion arbiter request whether or
  not it is taken raised the scheduler's worst path to -99 ps with its tests
  passing, but the whole netlist came out worse, so it was not kept. Slack in
  the path reports moves by 100 ps or more between builds of nearly the same
  text. No layout run has been made.
- ``make synth`` ends with an error because the GC unit holds two flop arrays
  of 4,096 bits (``u_gc.u_reloc.ctx_lba_q`` and ``u_gc.u_fetch.lba_q``),
  over the limit of 1,024 bits for a flop array outside macros. The SRAM
  budget has 2,688 bits left, so neither fits a macro as it is (see the
  timing guide, Area).
