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
parity_latency_flush   A flush after one data page programs the parity 1,439
                       cycles after the last unit instead of 1,200. Every quarter
                       must be read back out of the slot and written through once
                       the data page has been XORed in.
====================== ==========================================================

Targets not met
---------------

- Parity program after a flush that follows a single data page: 1,439 cycles
  against the target of 1,200 (``make test TESTS=parity_latency_flush``).

Features not built
------------------

- Garbage collection (``mdn_gc``), reconstruction (``mdn_recon``) and rebuild
  (``mdn_rebuild``). A host read that needs reconstruction completes as
  uncorrectable, the release port for forwarded GC handles accepts and
  discards releases, and no superblock is ever erased or relocated.

Weaknesses
----------

- Parity reads of units that are not on a stripe's final page are issued as
  16-beat bursts with five in flight. The XOR datapath keeps its full rate only
  while the buffer's read latency stays under about 60 cycles.
