Medan-FTL design
================

Medan-FTL is one synchronous block on one clock with one active-low
asynchronous reset, which is released inside through ``mdn_rst_sync``. The
units below pass every request as a valid/ready transfer of a packed struct
from ``mdn_pkg``. No unit relies on a same-cycle answer from another, so each
unit can be read, tested and timed on its own. The interface seen at the
ports is in the interface guide, and each unit has its own guide under
``doc/units``.

Units
-----

=============== ============================================================
Unit            Job
=============== ============================================================
``mdn_front``   Command intake, split into units, per-tag accounting, write
                window, read stamps, completions (``units/front.rst``)
``mdn_mapc``    L2P map cache with MSHR merging, replay and write-back, and
                the arbiter in front of it (``units/mapc.rst``)
``mdn_alloc``   Host and GC write streams, superblock open and close, page
                assembly, pads, summary row, rewrites and credits
                (``units/alloc.rst``)
``mdn_parity``  Five parity slots, XOR datapath, parity write-out, slot hold
                and quarter lending (``units/parity.rst``)
``mdn_sched``   Per-die queues, pending-program records, channel dispatch and
                completion, failure counting (``units/sched.rst``)
``mdn_meta``    Superblock table, valid counts, claims, free candidate,
                records, P2L staging and summary copy (``units/meta.rst``)
``mdn_gc``      Victim scan, wear leveling, credits, relocation engine,
                GC handle pool and erase fence (``units/gc.rst``)
``mdn_recon``   Degraded reads of one sector from the other members of its
                stripe (``units/recon.rst``)
``mdn_rebuild`` Failed-die queue, superblock walk and checkpoint
                (``units/rebuild.rst``)
``mdn_regs``    APB registers, error log, counters and interrupt
                (``units/regs.rst``)
=============== ============================================================

The GC and reconstruction units send their reads to two scheduler ports of
their own. The top level also holds ``mdn_rd_route``, which returns each
address-read completion and each reconstruction result to the unit that asked
for it.

Library
-------

The library in ``rtl/lib`` holds the FIFO, the single-port and two-port RAM
wrappers, the round-robin arbiter, the reset synchronizer, the AXI read and
write arbiters of the two masters, and the assertion macros. A port of the
write arbiter can lock the address channel, and it is then granted alone. A
port that waits goes next after the locking port's address that is marked as
the end of its group, or after ``LockGrants`` grants in a row to the locking
port. Only the parity unit locks the buffer's write channel, and it marks the
last write-through of each slot. A RAM of up to 1,024 bits is
kept in flops. A larger one is built from the ASAP7 platform macros
(fakeram7_256x256, fakeram7_64x256, fakeram7_128x64, fakeram7_256x32,
fakeram7_64x25, fakeram7_256x34, fakeregfile_128x64, fakeregfile_64x64,
fakeregfile_32x46), choosing the macro that leaves the fewest bits unused.
The two-port wrapper passes a write mask to the register files, so that
narrow fields can share a word. ``rtl/macro`` holds the project's own
simulation models of these macros.

SRAM
----

======================= ==================================== ===========
Array                   Macros                               KiB
======================= ==================================== ===========
Parity slots            10 x fakeram7_256x256                80
Map cache data          2 x fakeram7_256x256                 16
Map cache tags          8 x fakeram7_64x25                   1.56
Map cache replay        2 x fakeregfile_32x46                0.36
Superblock table        2 x fakeram7_256x256,                22
                        3 x fakeram7_64x256
Tag table               1 x fakeram7_256x32                  1
GC relocation LBAs      1 x fakeregfile_32x46                0.18
Die state               1 x fakeregfile_128x64               1
Record addresses        4 x fakeregfile_32x46                0.72
Host read entries       2 x fakeram7_256x34                  2.13
Address read entries    3 x fakeregfile_32x46                0.54
Read queue links        2 x fakeregfile_32x46                0.36
Program descriptors     12 x fakeregfile_32x46               2.16
Total                   53 macros                            128.00
======================= ==================================== ===========

The KiB are macro capacity, whatever part of each macro is used. The total is
measured by ``make test TESTS=top_sram_budget``, which counts the macros that
elaborate in the default build and fails above the limit of 128 KiB. It is
exactly the limit (1,048,576 bits), so a new array in the default build must
take its bits from an existing one.

Build configurations
--------------------

The geometry is set by defines, and ``rtl/cfg`` holds five builds: the
default build, the proof build (2 channels of 2 dies, group width 4,
8 superblocks of 8 pages, 64 cache lines), the wide build (16 channels of
16 dies, group width 32, 64 pages, 64 cache lines), the narrow build
(6 channels of 1 die, group width 4, 64 blocks of 64 pages, 64 cache lines)
and the deep build (8 channels of 8 dies, group width 32, 1,024 blocks of
1,024 pages, 512 cache lines). Lint, synthesis lint and tests run on all
five.
