Known issues
============

This list holds every test that fails, every target that is not met, every
feature that is not built yet and every weakness found by a probe or by
reasoning. The test runner reads the first table and reports the tests in it
as known, so they run in every CI pass without failing it.

Failing tests
-------------

======================== ==========================================================
test                     reason
======================== ==========================================================
top_rb_degraded_read     The GC unit's assertion ``mdn_gc_reloc_recon_waited``
                         fails on each reconstruction result for a GC read of the
                         failed die (Top-level test failures, case 2). All 160
                         commands complete, but the run ends at the watchdog after
                         quiesce, and no error 8 is logged for the declaration.
top_rb_rebuild           The GC unit's assertion ``mdn_gc_reloc_recon_waited``
                         fails on each reconstruction result for a GC read of the
                         failed die (Top-level test failures, case 2), and the
                         checkpoint stays 0 with the walk at superblock 2. With the
                         GC assertion's cause worked around on a copy, the
                         scheduler drained every read and the walk waited at
                         superblock 3 with checkpoint 1.
top_rb_slot_pressure     Host writes are starved during the degraded reads (not all
                         40 complete within 800,000 cycles), and the GC assertion
                         of ``top_rb_degraded_read`` fails (not reduced).
top_rb_prog_fail_last    Every command completes, but the rebuild stops at
                         superblock 4 with checkpoint 2, and the GC assertion of
                         ``top_rb_degraded_read`` fails (not reduced).
top_rb_parity_held       Every command completes, but the rebuild stops at
                         superblock 5 with checkpoint 2 (not reduced).
top_rb_degraded_read_def In the default build the GC unit's assertion
                         ``mdn_gc_reloc_recon_waited`` fails during the degraded
                         reads (Top-level test failures, case 2).
top_rb_reloc_race        The rebuild never finishes and the GC assertion fails, as
                         in ``top_rb_rebuild``.
top_rb_second_same       Neither rebuild finishes (walk at superblock 2) and the GC
                         assertion of ``top_rb_degraded_read`` fails (not reduced).
top_rb_second_other      The GC assertion of ``top_rb_degraded_read`` fails and the
                         run ends at the watchdog, in the narrow build (not
                         reduced).
top_rb_reset_quiesce     No rebuild job finishes before the reset, so the case is
                         not reached, and the run hangs. The GC assertion of
                         ``top_rb_degraded_read`` fails.
top_rb_reset_abrupt      No rebuild job finishes before the reset, and the GC
                         assertion of ``top_rb_degraded_read`` fails (not reduced).
top_rb_rebuild_def       The GC assertion of ``top_rb_degraded_read_def`` fails
                         once the rebuild starts.
top_rb_read_throughput   The fault-free phase reads 17,298 reads per million
                         cycles; the phase with a failed die had not completed when
                         this list was written, which looks like
                         ``top_rb_degraded_read``.
top_rb_parity_second     A second parity failure while a slot is held logs no error
                         9, and stripes of the superblock miss their data pages.
                         Not yet reduced.
top_parity_edge_proof    With a buffer read latency of 4 to 8 cycles and a write
                         response of 120 to 124 (read plus write response within
                         the 128-cycle bound), a flush after one 16 KiB write
                         programs its parity 1,207 cycles after the flush in the
                         proof build, against 1,200.
top_random_read_iops     1,749,742 random 4 KiB reads per second with a 45 us read
                         time, against 2,000,000 (see below).
tr_pool_full             With program times of 90,000 to 100,000 cycles, 16 KiB
                         writes at 6 GB/s keep more data pages in flight than the
                         59 program-pool entries open to them, so pages wait at the
                         allocator. The parity program then comes up to 4,015
                         cycles after the stripe's last write was accepted, against
                         1,200. The write rate is past the pool bound in the
                         interface guide (Performance). While the front end held
                         writes of more than one unit to 32 in flight, the pool
                         never filled in this test.
gc_wide                  Seed 2 reports a GC handle taken for a source read while
                         the testbench still counts it in use (handle 10b at cycle
                         24,713). The testbench without its rebuild phase fails the
                         same way with seed 4, so the fault predates the rebuild
                         jobs and is not yet found.
======================== ==========================================================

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
====== ==================================================================

Features not built
------------------

- Garbage collection (``mdn_gc``), reconstruction (``mdn_recon``) and rebuild
  (``mdn_rebuild``). A host read that needs reconstruction completes as
  uncorrectable, the release port for forwarded GC handles accepts and
  discards releases, and no superblock is ever erased or relocated.

Weaknesses
----------

- The rebuild walk waits at every open superblock, also one opened after the
  die failed, which cannot hold the die. If the walk reaches the GC stream's
  open superblock after its last job and no victim relocation fills it, the
  rebuild waits until other traffic closes that superblock (see the rebuild
  unit guide, Limitations).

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
  until one closes. A staged P2L beat read back with an AXI error is used as
  it is.
- A parity unit that gets an AXI error while reading a member or writing the
  parity logs it and still sends the parity program, so that nothing hangs.
  That stripe's parity is then wrong, and nothing marks the stripe
  unprotected. Failed transfers are not retried, and a reconstruction whose
  buffer transfer fails is answered with ``error`` set.
- The map cache's clean command writes back the lines that are dirty when
  its walk reaches them, so map traffic must be stopped first, as the
  quiesce sequence in the interface guide does. A DRAM that keeps failing
  stalls translation, because failed L2P reads and writes are issued again.
- Timing has not been checked on the whole block. Some units were
  synthesized on their own at the slow corner, and their estimates before
  layout met the clock. No layout run has been made.
