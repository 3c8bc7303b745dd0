Known issues
============

This list holds every test that fails, every target that is not met, every
feature that is not built yet and every weakness found by a probe or by
reasoning. The test runner reads the first table and reports the tests in it
as known, so they run in every CI pass without failing it.

Failing tests
-------------

====================== ==========================================================
test                   reason
====================== ==========================================================
top_parity_edge        With a buffer read latency of 4 to 8 cycles and a write
                       response of 120 to 124 (read plus write response within
                       the 128-cycle bound), a flush after one 16 KiB write
                       programs its parity 1,252 cycles after the flush in the
                       default build, against 1,200.
top_parity_edge_proof  The same case in the proof build: 1,207 cycles.
====================== ==========================================================

Targets not met
---------------

- Parity program after a flush that follows a single data page, at the edge
  of the stated buffer latency bound: with a read latency under 10 cycles and
  read plus write-response latency at 128 cycles, the parity program comes
  1,202 to 1,208 cycles after the last unit at the parity unit, and 1,252
  cycles after the flush at the ports (``make test TESTS=top_parity_edge``),
  against 1,200. The allocator
  sends the flush's pad units one per cycle, so the last pad unit reaches the
  parity unit 56 cycles after the data. At 64 plus 64 cycles the same case
  takes 1,159 cycles (``make test TESTS=parity_latency_flush``). Two designs
  were tried for this target.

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
====== ==================================================================

Features not built
------------------

- Garbage collection (``mdn_gc``), reconstruction (``mdn_recon``) and rebuild
  (``mdn_rebuild``). A host read that needs reconstruction completes as
  uncorrectable, the release port for forwarded GC handles accepts and
  discards releases, and no superblock is ever erased or relocated.

Weaknesses
----------

- The scheduler runs every intake, dispatch and completion through one
  pipeline that owns the die state's single read port, so it handles one
  operation per cycle in all (measured 0.33 dispatches per cycle under load
  by ``make test TESTS=sched_default``), not one dispatch and one completion
  per cycle as the plan set out. A host read needs three of these operations.
- The front end holds at most 32 commands of more than one unit in flight,
  and a write keeps its counter until its pages have programmed. With 16 KiB
  writes and a 160 us page program time this caps sequential write near
  3.3 GB/s, below the 6 GB/s figure. Larger commands are not limited this way.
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
  That stripe's parity is then wrong.
- The map cache's clean command writes back the lines that are dirty when
  its walk reaches them, so map traffic must be stopped first, as the
  quiesce sequence in the interface guide does. A DRAM that keeps failing
  stalls translation, because failed L2P reads and writes are issued again.
- Timing has not been checked on the whole block. Some units were
  synthesized on their own at the slow corner, and their estimates before
  layout met the clock. No layout run has been made.
