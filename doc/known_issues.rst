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
                           (checkpoint 3, walk at superblock 4), and the bench counts
                           no command that ran with a failed die. Not reduced.
top_rb_second_other        The bench counts no command that ran with a failed die in
                           the narrow build. Not reduced, and the bench's part is not
                           ruled out.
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
========================== ==========================================================

Targets not met
---------------

- Parity program after a flush that follows a single data page, at the edge
  of the stated buffer latency bound, in the proof build: 1,207 cycles after
  the flush at the ports (``make test TESTS=top_parity_edge_proof``), against
  1,200. The allocator now seals a padded stripe at its last page with real
  units, so the pad pages after it send no XOR requests, and the default
  build meets the target (1,183 cycles, ``make test TESTS=top_parity_edge``).
  In the proof build the data page has already gone to the parity unit as
  ordinary members when the flush arrives, and the stripe is sealed by the
  first pad page. The four write-throughs (16 KiB at 16 bytes a cycle) can
  start only then, so the figure is the flush path plus 1,024 cycles of write
  data plus the write response. One design was tried in this round, after
  two earlier ones.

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
- The scheduler holds reads that wait for reconstruction, but a held GC or
  rebuild read still counts toward the 32 address reads until it is held. If
  more than 32 GC and rebuild reads wait for reconstruction at once, the
  reconstruction's member reads find no address-read entry and the block can
  stop (see the scheduler guide).
- The rebuild walk still waits at a stream's placing superblock when the
  stream was opening it as the die failed, because its record may have been
  read before the failure. If the walk reaches it after the last job, the
  rebuild waits until traffic fills it (see the rebuild unit guide).
- GC seeds outside the manifest fail in two ways not yet found: the claim
  differs from the testbench's wear-leveling or normal pick (``gc_random``
  seed 12, ``gc_default`` seed 29, ``gc_wide`` seed 6, ``gc_rebuild_wide``
  seeds 22 and 29), and a unit is not marked lost after a failed
  reconstruction (``gc_reset`` seed 25).

- The scheduler runs every intake, dispatch and completion through one
  pipeline that owns the die state's single read port, so it handles one
  operation per cycle in all (measured 0.33 dispatches per cycle under load
  by ``make test TESTS=sched_default``), not one dispatch and one completion
  per cycle as the plan set out. A host read needs three of these operations.
- The scheduler keeps a read that waits for reconstruction in its read pool.
  Host reads leave 32 entries free while such reads are held, but if more
  than 32 GC and rebuild reads wait for reconstruction at once, the
  reconstruction's own member reads can find no free entry and the block
  stops (see the scheduler unit guide, Reads held for reconstruction).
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
  estimate of the layout (+39 ps, ``make synth``), but the path reports of
  the netlist before layout repair show 963 endpoints below zero. The worst
  of them have real depth and are not shortened yet:

  - the map cache's fill queue to the replay counts (``u_mapc``, control in
    ``mdn_mapc.sv``): -159 ps, 38 cells deep;
  - the channel completion port to the completion arbiter's mask
    (``u_sched``, the take decision in ``mdn_sched_core.sv``): -155 ps, 29
    cells;
  - the map cache's change queue to the valid-count buffer (``u_meta``):
    -78 ps, 29 cells;
  - the front end's window valid bits to its wait bits (``u_front``): -50 ps,
    17 cells.

  A two-entry input stage in front of the valid-count buffer was tried and
  removed, because the port's ready must follow the buffer's own fill level
  (the metadata unit test checks this). Leaving the held channel out of the
  completion arbiter's request whether or not it is taken, so that the take
  only enables the update, raised the scheduler's worst path to -99 ps with
  its tests passing, but the whole netlist came out worse (+19 ps by the
  estimate, -324 ps in the map cache), so it was not kept. Slack in the path
  reports moves by 100 ps or more between builds of nearly the same text. No
  layout run has been made.
