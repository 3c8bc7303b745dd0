Medan-FTL interface
===================

Medan-FTL is a flash translation layer for an NVMe SSD controller. It takes
host commands on 4 KiB units, translates them through an L2P table held in
DRAM, places writes into superblock stripes protected by die-level XOR parity
and drives up to sixteen NAND channel sequencers. This document describes what
you see at the ports and registers. It is written so that you can build a
transaction-level model of the block and a testbench from it without reading
the RTL.

The block runs on one clock (``clk_i``, 533 MHz target) and has one active-low
asynchronous reset (``rst_ni``). All handshakes are valid/ready: a transfer
happens on a rising edge where both are high. A sender keeps valid high and
the payload stable until the transfer. The block's own valid outputs never
depend combinationally on the matching ready input.

Build parameters
----------------

The geometry is fixed when the design is built. The package ``mdn_pkg``
holds the values, and the file lists under ``rtl/cfg`` select them.

==================== ======= ===== ===== ====== ===== ==============
Parameter            Default Proof Wide  Narrow Deep  Range
==================== ======= ===== ===== ====== ===== ==============
Channels             16      2     16    6      8     2 to 16
Dies per channel     8       2     16    1      8     1 to 16
Group width W        16      4     32    4      32    4 to 32
Superblocks          4,096   8     4,096 64     1,024 8 to 4,096
Pages per block      1,024   8     64    64     1,024 8, 64 to 1,024
Map cache lines      512     64    64    64     512   64 to 512
==================== ======= ===== ===== ====== ===== ==============

Each column is a file list under ``rtl/cfg``. The narrow build has a channel
count that is not a power of two and a last group of two dies, and the deep
build has two groups of 32 dies.

Die ``d`` sits on channel ``d mod channels`` at way ``d div channels``. A
superblock ``b`` is block ``b`` of every die, and a row is one page index of a
superblock. Groups are ``W`` consecutive die numbers, and the last group
takes what remains.

The L2P entry is 32 bits: ``{die[7:0], block[11:0], page[9:0], sector[1:0]}``.
The value ``0xFFFF_FFFF`` means unmapped and ``0xFFFF_FFFE`` means lost. A
16 KiB NAND page holds four 4 KiB sectors.

Ports
-----

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

========= ====== =================================================
Port      Dir    Meaning
========= ====== =================================================
clk_i     in     Clock
rst_ni    in     Asynchronous reset, active low, released inside
                 through a two-flop synchronizer
irq_o     out    Level interrupt, ``|(INT_STATUS & INT_ENABLE)``
========= ====== =================================================

Host command port
~~~~~~~~~~~~~~~~~

``host_cmd_valid_i``, ``host_cmd_ready_o`` and ``host_cmd_i`` of type
``host_cmd_t``:

======= ====== =========================================================
Field   Bits   Meaning
======= ====== =========================================================
op      3      0 read, 1 write, 2 trim, 3 flush; other codes are errors
tag     8      Host tag, 256 in flight at most
lba     32     First 4 KiB unit
count   16     Number of units (ignored for flush)
handle  20     Buffer handle of the first unit; unit ``i`` uses
               ``handle + i``
======= ====== =========================================================

The port accepts at most one command every second cycle. It is not ready
while reset is asserted, while ``CTRL.ENABLE`` is clear or ``CTRL.QUIESCE``
is set, or before the superblock table has been initialized or loaded. At
most 32 reads and trims of more than one unit are in flight. While 32 are in
flight, the port holds a further read or trim of more than one unit until
one of them stops counting, and still accepts writes of any size, commands
of one unit and flushes, so ``host_cmd_ready_o`` depends on the op and count
of the offered command. A read stops counting once its last unit has been
answered, and a trim once the map cache has taken its last update. Both
happen before the command's completions leave the completion port. While
``host_cpl_ready_i`` stays high, the last of them leaves at most 33 cycles
later for a read and 17 cycles later for a trim, because up to three unit
completions or trims can wait ahead of it and the port serves its four
completion queues (read units, writes and flushes, trims, rejected
commands) round-robin. A held completion port delays them further.

Writes and flushes pass through a write queue of 12 commands, in the order
in which they were accepted. A trim joins the queue when a write or trim
already in it covers one of its LBAs, and otherwise goes with the reads. A
command leaves the queue when each of its units has an entry in the write
window (32 entries) and has been passed on, and at most four write units and
flush markers wait between the queue and the allocator. A write therefore
stays in the queue while the allocator takes no units (no credit, no free
superblock, no parity slot) or while the window is full. Reads, and trims
that do not join the queue, go on past the commands in it. Each trim unit
takes a window entry, so while the window is full a trim waits, and the reads
accepted after it wait with it.

Writes take at most 10 of the queue's entries, and the other two are kept
for flushes and for trims that join the queue. A write finds no room while
10 writes are in the queue, and a write or a flush finds none while all 12
entries are taken. The port is then not ready for it until an entry frees,
which GC brings about on its own by granting credits and freeing
superblocks. The port takes reads and trims whatever the queue holds, so
while writes wait for credits or a superblock you can still read and trim
to make space.

When GC has no victim that gains space (``STATUS.GC_NO_SPACE``) while host
writes wait for credits or a superblock (``STATUS.CREDIT_WAIT`` or
``STATUS.SB_WAIT``), the queue frees no entry until you make space. The port
then takes a write or flush that finds no room and completes it at once
with status no space (see `Rejected commands`_), so the commands you send
after it, the trims that make space among them, are taken as usual. The
port does so only once both conditions have held for 64 cycles in a row,
so that a superblock that an erase frees at that moment is not missed. The
writes already in the queue stay there and complete once space is made.
Send a rejected write or flush again once space has been made, for example
once ``STATUS.GC_NO_SPACE`` has cleared.

A trim that joins a full queue is taken but waits until an entry frees, and
the commands accepted after it wait with it, so keep at most two flushes
and trims of LBAs that an outstanding write covers waiting behind your
writes. Within this limit every command completes.

Host completion port
~~~~~~~~~~~~~~~~~~~~

``host_cpl_valid_o``, ``host_cpl_ready_i`` and ``host_cpl_o`` of type
``host_cpl_t``:

======= ====== ==========================================================
Field   Bits   Meaning
======= ====== ==========================================================
kind    1      0 unit completion (reads only), 1 command completion
tag     8      Command tag
status  3      Command status (command completions): 0 ok,
               1 uncorrectable, 2 range, 3 zero count, 4 tag busy,
               5 bad op, 6 no space
unit    16     Unit index within the command (unit completions)
loc     3      Where the unit's data is (unit completions): 0 own handle,
               1 forwarded write handle, 2 forwarded GC handle,
               3 unmapped, 4 uncorrectable
handle  20     The handle that holds the data for loc 0, 1 and 2
======= ====== ==========================================================

A read of ``n`` units produces ``n`` unit completions, in any order, and
then one command completion. Its status is uncorrectable if any unit was
uncorrectable and ok otherwise. Writes, trims, flushes and rejected commands
produce one command completion only. Completions of different commands can
interleave.

For loc 0 the data has been written into the read's own handle
(``handle + unit``). For loc 1 it is in the write handle named in the
completion, whose content you must keep until that write completes. For
loc 2 it is in a GC buffer handle, which you must release on the release
port once you have fetched it. For loc 3 the unit has never been written or
was trimmed, and for loc 4 it cannot be read.

Release port
~~~~~~~~~~~~

``host_rel_valid_i``, ``host_rel_ready_o`` and ``host_rel_i.handle`` return
a GC handle that a unit completion with loc 2 named. Send exactly one
release for each such completion, after you have fetched the data. The GC
unit keeps the handle out of its pool until the relocated page has been
programmed and every release has arrived, however late. At most 255
releases of one handle may be outstanding. Past that the handle is kept out
of the pool for good and error 14 is logged, which never corrupts data.
A release of a handle with no loc 2 completion outstanding, inside or
outside the GC handle range, is ignored and logged as error 14 with that
handle. The port is not ready during reset and
in the first cycle after it, and it stays not ready after such a release
until the GC unit has passed its error entry on.

DRAM and buffer AXI4 masters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both masters are AXI4 with 128-bit data, 40-bit addresses and 6-bit IDs.
Every burst is INCR with 16-byte beats (``size`` 4). Signals are named
``dram_`` or ``buf_`` followed by the AXI name (``dram_arvalid_o``,
``buf_bresp_i`` and so on). There are no lock, cache, protection, QoS or user
signals. IDs carry the requesting unit in bits [5:4]. Responses with
different IDs can return in any order. Responses with the same ID must return
in request order, and writes with the same ID must take effect in order.
The beats of one read burst must not be interleaved with beats of another
burst. The DRAM master holds ``dram_rready_o`` low only while ``TABLE_LOAD``
counts the L2P table and the count's beat buffer is full, and the count
empties that buffer without waiting for any other response.
``SLVERR`` and ``DECERR`` are logged and never used as data. The map
cache issues a failed L2P read or write again until it succeeds, because an
update it has already accepted must not be lost, so a DRAM that keeps failing
stalls translation.

On the buffer master, the parity unit sends a failed parity read or write
again up to three times. A read is repeated from its first failed 32-byte
word to the end of its burst, a write as the whole burst or write-out. A
stripe whose transfer fails four times is still programmed, but its
superblock is flagged ``SF_UNPROTECTED``, the stripe is added to the list of
unprotected stripes in the superblock record, bit 0 of the record's
``flags`` is set, and ``ERR_UNPROTECTED`` (code 9) is logged by the
allocator. A read of that stripe that needs reconstruction completes as
uncorrectable, and GC loses such a sector with error 10. A slot whose sum
lacks a unit is never held or used for reconstruction, also when the
stripe's parity program fails afterwards (see Same parity slot under
`Ordering`_). The other stripes of the superblock keep their parity and
are rebuilt as usual, unless the record lists more than 23 stripes, in
which case every stripe of the superblock is taken as unprotected (see
`DRAM layout`_). A reconstruction whose transfer fails four times completes
as uncorrectable.

DRAM holds the L2P table, the superblock records, the P2L staging areas and
the superblock table image (see `DRAM layout`_). The buffer is addressed by
handle: handle ``h`` is the 4 KiB at ``BUFFER_BASE + h * 4096``.

NAND channel ports
~~~~~~~~~~~~~~~~~~

Each channel ``c`` has ``chan_cmd_valid_o[c]``, ``chan_cmd_ready_i[c]`` and
``chan_cmd_o[c]`` of type ``chan_cmd_t``, and ``chan_cpl_valid_i[c]``,
``chan_cpl_ready_o[c]`` and ``chan_cpl_i[c]`` of type ``chan_cpl_t``.

============ ====== ======================================================
Field        Bits   Meaning
============ ====== ======================================================
op           2      0 read, 1 program, 2 erase
way          4      Die on this channel
block        12     Block
page         10     Page (read and program)
sector_mask  4      Sectors to read; all ones for a program
handle       4x20   Handle of each sector: a read writes sector ``s`` into
                    ``handle[s]``, a program takes sector ``s`` from it
============ ====== ======================================================

The completion carries ``way``, ``status`` (0 ok, 1 corrected with a high
error count, 2 uncorrectable, 3 program fail, 4 erase fail) and
``uncorr_mask``, the sectors of a read that could not be corrected. The block
has at most one command outstanding per die, so a completion is matched by
its way. The sequencer must complete every command it accepts, also on a dead
die (with a failure status). A read completes only after its sectors are in
the buffer.

APB
~~~

``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i[11:0]``,
``apb_pwdata_i[31:0]``, ``apb_prdata_o[31:0]``, ``apb_pready_o`` and
``apb_pslverr_o``. Every access completes without wait states, except that
``apb_pready_o`` stays low until the internal reset has been released, two
cycles after ``rst_ni`` rises, so an access in the first cycle after reset
waits up to two cycles. The register
map is in `Registers`_.

Host commands
-------------

Read
~~~~

Each unit of a read is answered from the newest of these, in this order:

1. A write or trim of the same LBA accepted earlier whose map update has not
   yet been applied, in the write window or still in the write queue. A
   write answers with loc 1 and the handle of that unit of the write (its
   first handle plus the LBA's offset in it), also while the write waits for
   the allocator. A trim answers unmapped. Of several such writes and trims,
   the one accepted last before the read decides. A write or trim accepted
   after the read is never used here, even when it reaches the window first.
2. A data page whose program has been issued but has not reported. The read
   completes with loc 1 (host data) or loc 2 (GC data) and that program's
   handle for the sector, without a NAND read.
3. A page whose program failed and whose rewrite has not yet been mapped.
   The read is forwarded to the rewrite's handle in the same way.
4. The L2P entry. Unmapped answers loc 3, lost answers loc 4, and a mapped
   entry is read from NAND into the unit's own handle (loc 0). A read that
   fails on NAND (uncorrectable sector, or a die that has been declared
   failed) is passed to reconstruction, which rebuilds the sector from the
   other members of its stripe into the unit's own handle (loc 0). When
   the stripe cannot rebuild it (a second failed or uncorrectable member, a
   stripe without parity), the unit completes with loc 4. A read never
   returns wrong data.

A corrected read with a high error count completes normally and flags its
superblock for refresh.

Write
~~~~~

The block reads the write's data from its handles (for parity) and the
channel sequencer reads it again to program the page, so you must keep a
write handle's content until the write's command completion. A write
completes when every unit's page has reported a successful program and every
read accepted before that moment has completed. The second condition makes
sure that no read that was forwarded to the write's handle is still
outstanding when you free the handle.

A write whose page fails to program is placed again on another page and
completes when that program succeeds. The failed block is retired. The
rewrite takes the units' LBAs from the P2L staging area, and the metadata
unit reads a failed staging beat up to four times. When every attempt fails,
the rewrite is still programmed but its units are not mapped to it. They
stay mapped to the failed page, whose reads are rebuilt from its stripe, and
error 10 is logged with the failed page's address (see `Unmapped
rewrites`_).

Trim
~~~~

Each unit's L2P entry becomes unmapped. The trim completes once the map
cache has accepted every unit's update. Later reads of those units return
unmapped.

Flush
~~~~~

A flush completes when every write accepted before it has completed and the
stripe that holds the last of them has been padded and its parity page
programmed. The host stream's open page and stripe are filled with pad units
(the pad handle, which the block zeroes when it is enabled). When the last
writes do not fit into the open superblock, they are placed in the next one
after the summary row, and the flush waits for the stripe there. A write
before the flush whose page fails to program is placed again, and its new
stripe is padded and its parity programmed before the flush completes.

A lone write with nothing behind it still completes: the host stream pads
its open page after ``PAD_IDLE`` cycles without a new unit.

Rejected commands
~~~~~~~~~~~~~~~~~

========================================= ============ ====================
Condition                                 Status       Logged code
========================================= ============ ====================
``lba + count`` past ``CAPACITY``         range        ``HOST_RANGE``
``count`` zero (read, write, trim)        zero count   ``HOST_COUNT``
tag already in flight                     tag busy     ``HOST_TAG``
op code 4 to 7                            bad op       ``HOST_OP``
write or flush without room in the write  no space     ``HOST_NO_SPACE``
queue while GC has no space to give
========================================= ============ ====================

When several conditions apply, the status is the first of bad op, tag busy,
zero count, range and no space. A rejected command changes nothing. A rejected command whose tag is in
flight does not disturb the command already holding the tag.

Ordering
--------

This section gives the outcome wherever requests meet on one resource.

Same LBA
  Writes and trims take effect in acceptance order, so two writes to one LBA
  leave the data of the later one. A read returns the data of the newest
  write or trim of that LBA accepted before it, or the data of a write
  accepted after it while the read was still in flight. The order of a read
  and a later write that overlap in time is free, as it is between
  outstanding NVMe commands. A trim accepted after a read never changes what
  the read returns.

Same command
  The units of one command complete in any order. The command completion
  comes after all of them.

Different commands
  Commands to different LBAs complete in any order. Only a flush orders
  itself behind the writes accepted before it.

Same map-cache line
  Requests to one line are applied in the order the map cache accepted them.
  This is not visible at the ports except through the rule for the same
  LBA.

Same superblock
  A superblock is open in at most one stream. It is closed only after its
  summary row has programmed, and is never closed while a rewrite of one of
  its pages is pending.

Same die
  At most one command is outstanding on a die. Reads go first. A waiting
  parity program goes after at most one read, that is, a parity program is
  dispatched next whenever a read has been dispatched since the die's last
  parity program while a parity program waited. A die has two records, and
  every program holds one from the time the die takes it until its completion.
  A program, parity programs included, is taken only while a record is free,
  and it waits from then on. A parity program that arrives while two programs
  of its die are pending is taken when one of them completes, and reads
  dispatched before that do not count against it. A program or parity
  program that waits for a record of its die holds back no program of
  another die. The scheduler keeps up to four programs and five parity
  programs (one for each parity slot) waiting for records, and takes them in
  arrival order on each die. While three of the four program places are in
  use, a stream places its next page only on a die with a free record, so
  that page waits in its stream before its units reach the XOR port. Parity programs of one die
  go in the order they were taken. Any other program or erase goes after at
  most ``READ_BURST`` dispatches of reads and parity programs, counted since
  the die's last program or erase that is not parity (or since the first one
  queued, if the die had none queued), so parity programs never hold it back.
  When both a parity program and another program are due, the other program
  goes first. With ``READ_BURST`` at 0 programs and erases go ahead of reads
  and parity programs.

  A read with k reads queued ahead of it on its die is therefore passed by at
  most N(k) = k + 2 + floor((2k + 1) / ``READ_BURST``) programs and erases
  (k + 1 parity programs and the rest other programs and erases), for
  ``READ_BURST`` of 1 or more.

Same parity slot
  A slot belongs to one open stripe. It is held until the stripe's parity
  program reports success. After a parity program failure, one slot stays
  held as that stripe's parity. If one is already held, the stripe is
  marked unprotected as for a buffer transfer given up (see `DRAM and buffer
  AXI4 masters`_) and its slot is freed. The allocator then logs error 9 for
  that stripe in place of error 11. The slot of an unprotected stripe
  is freed only after the record that lists it is in DRAM. A held slot
  is freed when GC's erase result for its superblock is taken, because
  every sector of that superblock has been relocated by then. It is also
  freed when its superblock closes held (see `Unmapped rewrites`_), because
  GC never erases such a superblock. The close ends only after the record
  that lists the held stripe is in DRAM, and the stripe is then unprotected
  as after a reset (see below). Nothing more is logged for it, because
  error 11 and the list entry already name it.

  A slot whose sum lacks a unit is never held or used for reconstruction.
  When the parity program of a stripe whose buffer transfer was given up
  fails, its slot is freed, error 11 is logged, and the stripe keeps the
  one list entry it already has. Reads and relocations of that stripe that
  need reconstruction then complete with loc 4 or lose the sector with
  error 10, as for any stripe given up. Every held slot therefore holds a
  complete sum.

  A held stripe is also entered in its superblock record's list of
  unprotected stripes (see `DRAM layout`_), as for error 9, because the
  slot is lost at a reset. While the slot is held, it stands for the parity
  page and takes precedence over the list, so reads and relocations of the
  stripe are rebuilt from it. After a reset, or once the slot is freed at
  a held close, only the list is left, so a read of the stripe that fails
  on NAND completes with loc 4 and GC loses such a sector with error 10.

  No parity program is dispatched to a failed die. A stripe that is still open
  when its parity die fails is padded and closed with its superblock, and
  its parity page is lost with the rest of that die. Its slot is freed
  without a hold and nothing is logged for it. The parity is not moved to
  another member, because reconstruction counts the failed die as an
  erasure in every stripe of the superblock's group, so a moved parity page
  would not let the stripe survive a second failure either.

Requests that meet
------------------

The table lists each pair of requests that can meet on one LBA, register,
port or shared resource, with the outcome you see at the ports and the
top-level tests that check it. Where the outcome says the order is free,
either order can be seen and both are correct. Every test named here runs in
``make test``, and the tests that fail now are on the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Requests
     - Outcome
     - Tests
   * - Read of an LBA and an earlier write of it whose map update or program
       is still pending
     - The read completes with loc 1 and the write's handle for that LBA,
       without a NAND read. This holds also while the write waits in the
       write queue for the allocator, and the read is not held behind it.
       The newest write or trim accepted before the read decides.
     - ``top_forward``, ``tr_fwd_handle``, ``top_pr_two_reads``,
       ``top_pr_read_queued_program``, ``top_sp_read_in_waiting_write``,
       ``front_queue``
   * - Read of an LBA and a later write of it, in flight together
     - Order free. The read returns the data from before the write or the
       data of the write.
     - ``top_overwrite``, ``top_rand_rw``, ``top_pr_overwrite_spread``
   * - Two writes of one LBA
     - The later one's data stays, also while both are in the write window
       or wait in the write queue. A read accepted after both is answered
       with the later one's handle.
     - ``top_overwrite``, ``top_pr_queue_same_lba``,
       ``top_pr_overwrite_spread``
   * - Read of an LBA and a later trim of it
     - The read returns the data from before the trim, also when it is
       still on NAND as the trim is taken. Later reads return unmapped.
     - ``top_pr_read_trim``, ``top_trim``
   * - Write and trim of one LBA, in either order
     - Acceptance order. A trim of an LBA that a write in the write queue
       covers waits behind that write in the queue, also while the write
       waits for the allocator. A trim that meets an older write or trim in
       the window waits at the front end until that entry leaves the
       window. A write's entry leaves when the map cache takes its update,
       which the allocator sends once the scheduler has accepted the page's
       program, and a trim's entry when the map cache takes the trim. The
       host stream pads its open page at once so that the wait ends, so
       neither the trim nor the write waits for ``PAD_IDLE``.
     - ``top_trim``, ``top_pr_read_trim``, ``tr_trims_behind_write``,
       ``top_pr_queue_same_lba``, ``top_pr_trim_pad``,
       ``top_pr_trim_pending_program``
   * - Read of an LBA and an earlier trim of it that waits in the write
       queue behind a write
     - The read completes unmapped (loc 3) without waiting for the write,
       because the trim is the newest request of the LBA accepted before
       it.
     - ``top_pr_queue_same_lba``
   * - Writes, trims and flushes at the port while the write window is full
       or the allocator takes no units
     - Writes and flushes, and trims of LBAs that a queued write covers, are
       accepted into the write queue and wait there in acceptance order.
       Reads and other trims accepted behind them go on, but a trim waits
       for a window entry while the window is full. The port holds a write
       while 10 writes are queued and a write or flush while the queue's 12
       entries are taken, and takes reads and trims throughout. While
       ``STATUS.GC_NO_SPACE`` is set and host writes wait for credits or a
       superblock, it takes such a write or flush instead and completes it
       with status no space, and the queued writes complete once space is
       made.
     - ``tr_trims_behind_write``, ``top_sp_reads_past_credit_wait``,
       ``top_sp_wait_superblock``, ``top_port_no_space_trims``,
       ``front_queue``
   * - Two reads of one LBA, on NAND, in a sector that needs reconstruction,
       in the window or with the program pending
     - Each read returns the data on its own. The order of their
       completions is free.
     - ``top_pr_two_reads``
   * - Completion of a write and a read forwarded to its handle
     - The write completes only after every read accepted before its last
       unit's program reported has completed. It can also wait for reads
       accepted later, up to the completion of the reads that the writes
       reported before it wait for, but it never holds a read's completion,
       so every command completes with 256 tags in flight.
     - ``tr_fwd_handle``, ``top_pr_completion_stall``,
       ``top_pr_write_waits_read``
   * - Flush and the writes accepted before it
     - The flush completes after all of them and after the parity of the
       stripe that holds the last of them. Writes accepted after the flush
       complete in any order with it.
     - ``top_flush_pad``
   * - Flush and writes that wait in the write queue for credits or a free
       superblock
     - The flush is accepted into the queue behind them and completes after
       every one of them, once GC has granted credits or freed a superblock.
     - ``top_pr_queue_same_lba``, ``top_pr_flush_credit_wait``
   * - Command whose tag is in flight
     - Rejected with status tag busy. The command holding the tag is not
       disturbed.
     - ``top_rejects``
   * - Host write or trim of an LBA and its GC relocation
     - The host wins in either order, because the relocation's map update
       is conditional on the old address.
     - ``top_gc_race``
   * - Host write or trim of an LBA and its rebuild relocation
     - The host wins in either order.
     - ``top_rb_reloc_race``
   * - Host write or trim of an LBA and the rewrite of its failed page
     - The host wins. Reads before the rewrite is mapped return the
       newest data (the host's, or the rewrite's handle with loc 1).
     - ``top_pr_rewrite_race``, ``top_prog_fail``
   * - Read of an LBA on a failed die and the relocation of that LBA by the
       rebuild
     - The read returns the data, rebuilt from the stripe (loc 0), from
       the relocated page's GC handle while its program is pending (loc 2),
       or from the new page.
     - ``top_pr_degraded_relocation``, ``top_rb_degraded_read``
   * - Failure declaration of a die and commands queued on it
     - Its reads are rebuilt from their stripes, and its programs fail and
       are placed again on other dies. Every command completes.
     - ``top_die_fail``, ``top_rb_degraded_read``, ``top_pr_declare_queued``
   * - Parity program failure while a slot is already held
     - The first stripe keeps its slot and logs error 11. The second is
       marked unprotected and logs error 9, and its slot is freed.
     - ``top_rb_parity_second``, ``top_rb_held_release``
   * - Parity program failure of a stripe whose buffer transfer was given
       up
     - The slot is freed, not held, and error 11 is logged with no second
       list entry. A read of the stripe that fails on NAND completes with
       loc 4, and GC loses such a sector with error 10.
     - ``top_held_given_up``, ``top_held_given_up_gc``
   * - Held slot and the close of its superblock in the held state
     - The slot returns to the pool when the close ends, and the next
       parity failure holds a slot again with error 11. A read of the held
       stripe that fails on NAND then completes with loc 4.
     - ``top_held_superblock_slot``
   * - Failure declaration of a die while a slot is held and parity programs
       to that die are queued
     - The held slot stays held. Each stripe whose parity program was queued
       on the die has its slot freed without a hold, and nothing is logged
       for it, as for any open stripe whose parity die fails. Every command
       completes.
     - ``top_rb_parity_held_early``, ``top_pr_held_declare_logs``
   * - Read looked up at a victim and the erase of the victim
     - The erase waits until the read has completed.
     - ``top_gc_erase_fence``
   * - Read answered from a GC handle and the handle's return to the pool
     - The handle is kept out of the pool until its release arrives.
     - ``top_gc_late_release``
   * - Release of a handle that no loc 2 completion named
     - Ignored, and logged as error 14 with the handle.
     - ``top_pr_reset_first_cycle``, ``top_pr_stray_release``, ``gc_stray``
   * - Two streams and one free superblock
     - The superblock opens in one stream only.
     - ``top_gc_fill``
   * - Configuration register write while ``CTRL.ENABLE`` is set and
       commands run
     - Refused with ``pslverr``. The register keeps its value and the
       commands are not affected.
     - ``top_pr_config_live``, ``top_registers``
   * - ``CTRL.ENABLE`` cleared with commands in flight
     - The command port closes at once. Commands already accepted, GC and
       rebuild go on and complete. Setting ``ENABLE`` again opens the port.
     - ``top_pr_config_live``, ``top_pr_disable_gc``,
       ``top_pr_disable_rebuild``
   * - Table command while ``STATUS.TABLE_BUSY`` is set
     - Ignored. ``TABLE_READY`` is kept.
     - ``top_pr_table_commands``, ``top_pr_table_busy_disabled``
   * - Several table bits in one write
     - Only the lowest one runs (load before save).
     - ``top_pr_table_commands``
   * - ``MAP_CLEAN`` in the same write as a table command, or while one runs
     - Both run. The end of each sets its own interrupt status bit.
     - ``top_pr_table_commands``, ``top_pr_clean_busy``
   * - ``MAP_CLEAN`` while ``STATUS.CLEAN_BUSY`` is set
     - Ignored.
     - ``top_pr_clean_busy``, ``regs_default``
   * - ``TABLE_SAVE`` or ``MAP_CLEAN`` while commands run
     - The commands are not affected. The image and the L2P table in DRAM
       are consistent only after the stop sequence of `Start-up sequence`_.
     - ``top_pr_table_commands``
   * - ``TABLE_INIT`` or ``TABLE_LOAD`` while ``STATUS.ENABLED`` is set
     - Refused with ``pslverr``. No table command starts, also none written
       in the same write, and ``TABLE_READY`` is kept. A ``MAP_CLEAN`` in
       the same write runs. Commands, GC, the rebuild and the map cache go
       on unaffected.
     - ``top_pr_table_live``, ``top_pr_table_commands``,
       ``top_pr_disable_rebuild``, ``regs_default``
   * - ``TABLE_INIT`` or ``TABLE_LOAD`` with ``CTRL.ENABLE`` clear while
       commands, victims or rebuild jobs are still in flight
     - Forbidden. The command runs and rewrites the superblock table under
       the work in flight, which can then lose data. Write it after a reset,
       or once ``STATUS.IDLE`` is set and ``REBUILD_STATUS.BUSY`` is clear.
       The map cache keeps its lines across a table command, so without a
       reset the L2P table in DRAM must be the one that the cache was last
       cleaned to. Without a reset, write ``TABLE_LOAD`` only after the stop
       sequence of `Start-up sequence`_, because the load takes every
       superblock that the image holds open as left open by a reset, and GC
       would relocate and erase one that a stream still places into.
     - Not tested, because it is forbidden
   * - ``TABLE_SAVE`` and the erase of a victim
     - A victim stays relocating in the table until its erase result is
       taken. The save reads the whole table while no table update runs, so
       the image holds the victim relocating, with valid count 0 and its
       erase count unchanged, while its erase is queued or running, also
       after a member's erase has failed, and free with its erase count
       raised by one once every member's erase has reported. After the save
       the erase result rewrites the victim's image word as free.
       ``TABLE_LOAD`` makes a relocating victim closed, keeps its erase count
       and flags and counts its valid sectors from the L2P table, and GC
       takes it again like any closed superblock. A victim whose relocation
       was written back before the reset has no L2P entry left, so GC erases
       it, raising the erase count by one. If the erase had already run on
       NAND when the reset came, before its word was rewritten, the block is
       erased twice and counted once.
     - ``top_pr_save_erase``, ``top_pr_save_erase_fail``,
       ``top_reset_after_erase``, ``top_reset_after_reopen``
   * - ``DIE_COMMAND.CLEAR_EXCLUSION`` or ``DECLARE_FAILED`` of a die while a
       stream opens a superblock
     - Order free. The member mask holds the die if the clear took effect
       (or the declaration had not) by the cycle in which the open takes
       its masks, and leaves it out otherwise. Both are safe. A die that is
       left out by a late clear is used again from the next open. A failed
       die that is in the mask has its programs completed as failures and
       placed again and its reads rebuilt, and the rebuild closes the
       superblock early when its walk reaches it.
     - ``top_pr_open_die_mask``, ``top_rb_queued_open``,
       ``top_pr_late_clear``
   * - Read of a page in a stripe whose parity was not programmed before a
       reset without quiesce
     - The read goes to NAND as usual and returns the data (loc 0) while
       its NAND read succeeds. A read whose NAND read fails completes with
       loc 4, because ``TABLE_LOAD`` marks every stripe of the superblock
       unprotected (see `Reset`_), also for a stripe that the superblock
       opened after the save. The stop sequence of `Start-up sequence`_ avoids the loss, because
       quiesce pads every open stripe, programs its parity and closes the
       superblock.
     - ``top_pr_reset_open_stripe``,
       ``top_pr_reset_late_stripe``
   * - Read of a page in a stripe whose slot was held before a reset
     - A read whose NAND read fails completes with loc 4, and GC logs error
       10 for such a sector when it relocates the superblock, because the
       record lists the stripe (see Same parity slot under `Ordering`_).
       The other stripes of the superblock are rebuilt as usual.
     - ``top_rb_held_reset``, ``top_rb_held_reset_uncorr``
   * - ``CTRL.QUIESCE`` and GC victims in flight
     - The victims already picked are finished before ``STATUS.IDLE``
       rises. A new victim is picked only while host writes accepted before
       the quiesce wait for credits or a free superblock, or a rebuild job
       waits at a free count of 2 or less.
     - ``top_gc_quiesce``, ``top_pr_quiesce_victim``, ``gc_quiesce``
   * - ``CTRL.QUIESCE`` and a running rebuild
     - ``STATUS.IDLE`` rises with ``REBUILD_STATUS.BUSY`` still set. No
       rebuild job starts and the checkpoint stays. The rebuild resumes when
       ``QUIESCE`` is cleared.
     - ``top_pr_rebuild_registers``, ``top_rb_reset_quiesce``
   * - ``REBUILD_CHECKPOINT`` write while ``REBUILD_STATUS.BUSY`` is set
     - Ignored, without an error.
     - ``top_pr_rebuild_registers``
   * - ``DECLARE_FAILED`` of the die being rebuilt
     - Nothing changes. The die is not queued again and
       ``SECOND_FAILURE`` stays clear.
     - ``top_pr_rebuild_registers``
   * - ``DECLARE_FAILED`` of another die during a rebuild
     - The die is queued and ``SECOND_FAILURE`` is set. Sectors that lose
       two members of their stripe become lost.
     - ``top_rb_second_same``, ``top_rb_second_other``
   * - Reset and commands in flight
     - The work is lost. No completion, AXI transfer or channel command
       from before the reset appears after it.
     - ``top_reset_traffic``, ``top_pr_reset_first_cycle``,
       ``top_rb_reset_abrupt``
   * - Reset without quiesce, after ``MAP_CLEAN`` and ``TABLE_SAVE``, and
       host writes, trims and GC relocations in flight
     - After ``TABLE_LOAD`` each LBA reads as the newest write or trim left
       it that completed before ``MAP_CLEAN`` was written, or as a write or
       trim accepted after that one left it (the write's data, or unmapped
       for a trim). A relocation in flight leaves the data where it was or
       at its new page. No LBA reads an erased page or another LBA's data,
       because a read never returns wrong data. A superblock that a stream
       opened after the save is loaded as one open at the save is: marked
       unprotected, then relocated from the L2P table and erased by GC (see
       `Reset`_). One that GC erased after the save is free, also where the
       L2P table in DRAM names its new pages. GC logs no error 15
       for a superblock whose count the image holds from before the reset.
       No map-cache write-back
       (``MAP_CLEAN``, an eviction or GC's pass before an erase) puts an
       L2P entry into DRAM that names a page whose program is still in
       flight, so ``STATUS.CLEAN_BUSY`` stays set until the programs of the
       pages that the lines dirty at the start of the pass name have
       completed. No write-back puts an entry into DRAM that names a
       failed data page whose rewrite is not yet mapped. The block breaks
       this rule today (see Known issues).
     - ``top_reset_reload``, ``top_l2p_evict_pending``,
       ``top_l2p_victim_erased``, ``top_reset_clean_traffic``,
       ``top_reset_after_open``, ``top_reset_after_erase``,
       ``top_reset_after_reopen``, ``top_rb_reset_gc_in_flight``,
       ``top_reset_open_reclaim``, ``top_clean_snapshot``,
       ``top_reset_failed_overwrite``
   * - Reset and an access in the first cycle after it
     - An APB access waits at most two cycles. The release port is not
       ready in that cycle. The command port stays closed until enable.
     - ``top_reset_alone``, ``top_pr_reset_first_cycle``,
       ``top_port_held_off``
   * - Completion port held off while commands arrive
     - No completion is lost or repeated, and each waits with its payload
       held. The command port may stop taking commands while completions
       wait.
     - ``top_pr_completion_stall``, ``top_backpressure``
   * - L2P line write-back and a miss fill of the same line in DRAM
     - The fill never returns the line from before the write-back, however
       late the write response comes.
     - ``top_pr_l2p_writeback``
   * - P2L staging write and the summary copy's read of the same beat
     - The copy reads the beat only after its write has been answered.
     - ``top_staging_order``
   * - Superblock record write at open and a read of that record by a
       reconstruction
     - The read returns the record as written at open, however late the
       write response comes, so the sector is rebuilt.
     - ``top_pr_record_order``, ``top_pr_record_open_late``
   * - Superblock record write at close and ``TABLE_SAVE``
     - ``STATUS.TABLE_BUSY`` clears only once every record write has its
       response, however late it comes, so the records in DRAM agree with
       the saved image.
     - ``meta_default``, ``meta_proof``, ``meta_wide``
   * - Superblock record write at close and the read of that record for a
       GC victim or a rebuild job
     - The read returns the record as written at close, however late the
       write response comes, so every valid sector of the superblock is
       relocated.
     - ``top_gc_record_race``, ``top_pr_record_close_late``, ``gc_random``,
       ``gc_rebuild``
   * - Parity slots lent to degraded reads and needed by a stream
     - The stream waits for at most one reconstruction. A slot freed while
       reconstructions wait for quarters becomes the lending slot when the
       slot freed before it went to a stream, so reconstructions wait for at
       most one slot hold while both streams write.
     - ``top_rb_slot_pressure``, ``parity_read_turn``
   * - Reads and a program or erase queued on one die
     - A waiting program or erase goes after at most ``READ_BURST`` reads
       and parity programs. The die has at most one command outstanding.
     - ``top_pr_read_burst``, ``top_gc_erase_fence``, ``sched_parity_stream``
   * - Reads and a parity program queued on one die
     - The parity program goes after at most one read.
     - ``top_pr_parity_first``
   * - Interrupt cause and a write that clears its bit, in one cycle
     - The bit stays set.
     - ``top_pr_irq_same_cycle``
   * - Error-log entry arriving while the log holds 16
     - Dropped, counted in ``ERR_LOG_COUNT[31:16]``, and
       ``INT_STATUS.LOG_OVERFLOW`` is set. The 16 oldest entries stay in
       order.
     - ``top_pr_error_log``
   * - ``ERR_LOG_POP`` and an entry arriving at a full log, in one cycle
     - Order free. The entry is kept, or dropped and counted. Entries held
       and entries dropped add up either way.
     - ``top_pr_error_log``
   * - ``ERR_LOG_POP`` of an empty log
     - Nothing changes.
     - ``top_pr_error_log``

Placement
---------

You need these rules only to check the NAND contents and summary rows.

A stream opens the free superblock with the lowest erase count (lowest index
on a tie). The host stream never takes one of the last two free superblocks.
At open, the superblock's member mask is set to every die whose block is not
retired in the superblock record and whose die is neither failed nor
excluded. A program failure of any kind excludes its die from superblocks
opened afterwards, until firmware writes ``DIE_COMMAND.CLEAR_EXCLUSION`` for
the die, declares it failed, or resets the block. Programs that later succeed
on the die do not lift the exclusion. When the exclusions would leave a
superblock without a group of two members, they are not applied to it, and
its member mask holds every die whose block is not retired and which is not
failed. This keeps the drive writing after failures on most of its dies (for
example every die of one stripe). The member mask is fixed at open, so a
failure reported after a superblock has opened leaves that superblock
unchanged. The open takes the failed and excluded dies of a single cycle,
after it has read the superblock record, so a ``DIE_COMMAND`` written while
a stream opens a superblock may or may not reach its mask (see `Requests that
meet`_). Its rotation ``r`` is a counter advanced by
one at each open, modulo ``W``.

A stream fills its superblock row by row and each row group by group. A
group with fewer than two members is skipped. In each remaining group, the
parity page goes to group position ``r``, or to the next member above it
cyclically if that position is a hole. The data members are written in
ascending die order, then the parity page. Every die keeps its role for the
whole superblock, so the row holds ``D`` data pages in all.

When ``W`` does not divide the die count, the last group is shorter than
``W``. Its positions past the last die count as holes, so the search for the
parity position still runs over all ``W`` positions and wraps to the lowest
member. The same rules then apply to its members. For example, with six dies
and ``W`` of 4, the last group holds dies 4 and 5. For every rotation other
than 1, die 4 holds the parity and die 5 the data. A retired block or an
excluded die on either die leaves one member, so the group is skipped.

A data page holds four units in sector order. The parity page's sector ``q``
is the XOR of sector ``q`` of every data page of its stripe. Pad units are
zeros.

The summary row is the last row of the superblock, or the row after the
last written row when the superblock is closed early (after a program
failure, a flush at the end of the superblock, or quiesce). Its data pages
hold the P2L summary. Summary page ``j`` holds 1,024 beats of 16 bytes; beat
``i`` describes data page ``page_seq = j * 1024 + i`` of the superblock, in
placement order, as four 32-bit LBAs (sector 0 in bits [31:0]). A pad sector
and a beat past the last data page inside a summary page read as all ones.
Only the first ``ceil(data pages / 1024)`` data pages of the summary row hold
summary pages. The data pages after them are pad pages of zeros, and the
superblock record's data page count tells how many beats are valid.

Reset
-----

While ``rst_ni`` is low, no port accepts a transfer and no valid or ready
output is high. In silicon the outputs fall as soon as ``rst_ni`` falls. In
a simulation that starts every flop from a random value, a flop whose reset
net is already low takes its reset value only at the first rising clock edge
of the reset, so check the outputs from that edge on. Reset clears all control state. The contents of the on-chip SRAMs
(map cache, superblock table, parity slots) are not kept.

After reset the block is disabled. An APB access can start in the first
cycle after ``rst_ni`` rises and completes once the internal reset is
released (see `APB`_). The command port stays not ready until firmware has
configured the block, initialized or loaded the superblock table, and set
``CTRL.ENABLE``.

A reset voids every handle named in a loc 1 or loc 2 completion before it.
Do not fetch from such a handle after the reset, and send no release for
it, because after the reset the block can write that handle again (a GC
read into a GC handle, for example) while you would still be reading it.

Work in flight at a reset is lost. From ``TABLE_SAVE`` on, and after a
``TABLE_LOAD`` that sets ``TABLE_READY``, the block keeps the state of every
superblock in the table image current: each open, close, erase result, GC
claim and flag rewrites the image word of that superblock (see `DRAM
layout`_). A stream gets a superblock only once DRAM has answered the write of
its open with ``OKAY``. A failed write is sent again until it succeeds (code 4,
source 5), so the image names every superblock that a stream can have
programmed. After a ``TABLE_SAVE`` that ends with an image write error the
block keeps no image current, so save again before you rely on a later
``TABLE_LOAD``. A table
image can therefore hold superblocks that were relocating or open at the
reset. ``TABLE_LOAD`` turns a relocating superblock back into a closed one,
so that GC and a resumed rebuild take it again from the start. An open
superblock has no stream after the reset and no summary row, so
``TABLE_LOAD`` keeps it open and marks it as left open by the reset, with
its ``unprotected`` flag set. GC then picks it as a flagged victim,
whatever the free count, finds its LBAs in the L2P table in DRAM instead of
a summary row (see `Garbage collection`_), relocates them and erases it, and
a resumed rebuild passes it. Its valid count is counted from the L2P table
as for every superblock (see below), and until the erase its data is read
from NAND as usual. One that was relocating at the reset is loaded open and
left open again. A stripe that was open at the reset has no parity on NAND, and the image cannot say which stripe that is, so
``TABLE_SAVE`` tags every superblock that is open in the image, except one
that an earlier load left open, whatever the parity slots hold at the save.
``TABLE_LOAD`` marks every stripe of a tagged superblock unprotected in its
record (see `DRAM layout`_) before ``TABLE_READY`` rises. A superblock opened
after the save is tagged in the same way, because its word is rewritten with
the tag. A read of that
superblock that fails on NAND, or that meets a die declared failed, then
completes with loc 4, also where the stripe's parity was programmed. The
stop sequence of `Start-up sequence`_ closes the open superblock of each
stream before ``STATUS.IDLE`` rises, so its save tags nothing and no
protection is lost. A mark reads and writes beat 0 of the record, and each
of the two is tried up to four times when DRAM answers with an error. Each
failed attempt is logged as error 4. When a mark fails four times the load
ends with ``TABLE_READY`` low, as after an image read error, and you can
write ``TABLE_LOAD`` again. A stripe whose parity stands only in a held slot
is entered in its record's list a few DRAM round trips after its parity
program failed (see Same parity slot under `Ordering`_). ``STATUS.IDLE``
rises only after that record write has been issued, and ``TABLE_SAVE`` ends
only after it has its response, so after the stop sequence and a reset the
stripe is taken as unprotected. Only a reset without quiesce within those
round trips loses the entry with the slot.

``TABLE_LOAD`` takes no valid count from the image. It reads the L2P table
(``CAPACITY`` entries at ``L2P_BASE``) after the image and counts, for every
superblock, the entries that name it, so write ``CAPACITY`` and
``L2P_BASE`` before the load. The counts then agree with the L2P table in
DRAM, also after map updates that the reset took away, so GC logs no error
15 for a victim whose count the image held too high. The count keeps up to
sixteen 8-beat reads in flight and adds up to four entries a cycle that name
the same superblock. At a DRAM latency of 120 cycles the metadata unit test
(``make test TESTS=meta_default``) measures 0.258 cycles an entry for an L2P
table written in runs and 2.972 for one whose every entry names a random
superblock, which for the default build's 2,011,299,840 units is about
1.0 s and at most about 11 s at 533 MHz. While the count runs, the block may
hold ``dram_rready_o`` low. An error response on one of its reads ends the load with
``TABLE_READY`` low, as an image read error does.
The channel
sequencers, the DRAM and the buffer must be reset together with the block, and none of them may return a
response after the reset to a request issued before it. A late completion on
a way with no command outstanding is logged and dropped, and the block's
assertions report it. A late AXI response would be taken as the answer to a
new request, so the interconnect must drop it.

Start-up sequence
-----------------

1. Write the DRAM and buffer base addresses, the handle ranges, ``CAPACITY``
   and the thresholds.
2. Fill the L2P table in DRAM with ``0xFFFF_FFFF`` (or keep a saved one) and
   clear the retired masks in the superblock records of a new drive.
3. Write ``COMMAND.TABLE_INIT`` (or ``TABLE_LOAD``) and wait for
   ``STATUS.TABLE_READY``.
4. Set ``CTRL.ENABLE``. The block zeroes the pad handle and then
   ``STATUS.PAD_READY`` rises. The command port opens.

To stop cleanly, set ``CTRL.QUIESCE``, stop sending commands, wait for
``STATUS.IDLE``, write ``COMMAND.MAP_CLEAN`` and wait for
``STATUS.CLEAN_BUSY`` to clear, then ``COMMAND.TABLE_SAVE``. Every command
accepted before the quiesce completes before ``STATUS.IDLE`` rises. GC
finishes the victims it has picked and picks new ones only while writes
accepted before the quiesce wait for credits or a free superblock
(``STATUS.CREDIT_WAIT`` or ``STATUS.SB_WAIT``), so the wait can include
relocations (see `Garbage collection`_).

DRAM layout
-----------

================= ======================================= ==================
Region            Address                                 Content
================= ======================================= ==================
L2P table         ``L2P_BASE + lba * 4``                  32-bit entry,
                                                          little endian
Superblock record ``RECORD_BASE + sb * 128``              ``sb_record_t``
P2L staging       ``STAGING_BASE + stream * 2^22 +        four LBAs per data
                  page_seq * 16``                         page
Table image       ``TABLE_BASE + word * 32``              six 41-bit table
                                                          entries per word
================= ======================================= ==================

Stream 0 is the host stream and stream 1 the GC stream.

A superblock record is the packed ``sb_record_t`` of 1,024 bits. Bit ``n``
of the struct is bit ``n mod 8`` of byte ``n div 8`` of the record, so bits
[127:0] are at the lowest address. The layout is the same in every build,
because each mask has a bit for each of 256 dies.

========== ============ ======================================================
Bits       Field        Meaning
========== ============ ======================================================
1023:768   member       Bit ``768 + d`` set when die ``d`` holds pages of the
                        superblock, written at open
767:512    retired      Bit ``512 + d`` set when block ``sb`` of die ``d`` is
                        retired
511:507    rotation     Rotation ``r`` of the superblock, written at open
506:497    summary_row  Summary row, written at close
496:477    data_pages   Data pages placed, which is the number of valid
                        summary beats, written at close
476:469    flags        Bit 469 (flags bit 0) set when a stripe of the
                        superblock was left without parity
468:384    spare        Zero
383:16     unprot_list  Stripes left without parity, 23 entries of 16 bits
15:0       unprot_count Number of stripes listed
========== ============ ======================================================

The list names each stripe that was left without parity since the
superblock's open, and a stripe whose parity stands in a held slot, in the
order they were marked. Its count
(``unprot_count``) is bits [15:0] of the record, and entry ``i`` of 23
(``unprot_list[i]``) is bits [16 * i + 31:16 * i + 16], with the row in the
low 10 bits and the group (die divided by ``W``, rounded down) in the high 6
bits. Entries at or above the count are not used. A stripe marked when the
list is full is not listed, and the count rises to 24 and stays there, so
that a count above 23 marks every stripe of the superblock unprotected. An
open writes the count as 0, and ``TABLE_LOAD`` writes it as 24 for an open
superblock that the image tags (see `Reset`_).

Only the bits of the build's own dies are used (die ``d`` below channels times
dies per channel). The block writes the member bits of other dies as zero and
keeps their retired bits as it found them. To keep factory bad blocks out of
use, set their retired bits where step 2 of `Start-up sequence`_ clears the
masks.

The table image is written by ``TABLE_SAVE`` and read back by
``TABLE_LOAD``. After a save, and after a load that sets ``TABLE_READY``, the
block also writes the 32-byte word of a superblock whose state or flags
change, until ``TABLE_INIT`` or the next ``TABLE_LOAD``. Firmware keeps the
image in place between the commands and need not read or change it.

Buffer use
----------

=============== ==================== ======================================
Range           Handles              Use
=============== ==================== ======================================
PARITY_HANDLE   20                   Parity of each slot, four per slot
PAD_HANDLE      1                    Zeros, written by the block at enable
SUMMARY_HANDLE  16                   Summary pages, eight per stream
GC_HANDLE       ``GC_HANDLE_COUNT``  Relocation, summary pages
RECON_HANDLE    128                  Reconstruction, 32 for each of four
                                     reconstructions in flight
=============== ==================== ======================================

The parity unit's XOR port takes the units of one final page at a time. A
final page is held at the port while a final page of the other stream has
been taken and is not yet summed into its slot, and the data units of a
final page are also held while earlier units of their own stripe are not yet
summed. Pad units of a final page are not held for their own stripe. The
units of a stripe's final page go ahead of all other XOR work once taken.

The parity-program target below counts from the cycle in which the XOR port
takes the last data unit of the stripe to the cycle in which the parity
program is issued to its die, less the cycles in which that die is busy with
other commands. The wait of a final page at the XOR port is not part of it.
The target holds while the buffer's read latency plus its write-response
latency stays within 128 cycles. A final page waits at the port for at most
the units summed ahead of it, each of which takes 256 cycles of the XOR
datapath (16 bytes a cycle) plus the read latency. Writes that arrive faster
than the datapath takes them, one unit every 256 cycles (about 8.5 GB/s at
533 MHz, above the 6 GB/s sequential-write figure), queue in front of the
port, so the time from a write's acceptance at the host port to its parity
program grows with that queue although the figure holds. Writes must also
stay within the program-pool bound under Performance, because a data page
that waits for a pool entry waits at the allocator. Once the XOR port has
taken a stripe's last data unit, the stripe's parity program waits for no
die but its own, because neither its last data page nor the parity program
waits behind the programs of other dies.

Unmapped rewrites
-----------------

A rewrite left unmapped for want of its staged LBAs leaves up to four units
mapped to the failed page. The block cannot find these LBAs again, so the
superblock of the failed page closes in the held state (``SB_HELD``, 6)
instead of closed. GC never picks, relocates or erases a held superblock,
and the rebuild walk passes it, so its data stays where it is and is read
as usual. After a die failure its pages on that die are rebuilt from their
stripes at every read rather than moved. A held superblock is saved and
loaded as held, and its space stays out of use until the table is
initialized again.

Each read of a unit left on the failed page fails on NAND and is rebuilt
from its stripe, so it returns the written data while the stripe has no
other erasure, and is reported uncorrectable (loc 4) otherwise. Such a read
also counts as a failure of the die in its consecutive-failure count, so
reads of these units alone can reach ``FAIL_THRESHOLD`` and declare the die
failed.

Error 10 from the allocator, with the die, block and page of the failed page
in its information word, tells you of the event, and it sets
``INT_STATUS.ERROR_LOGGED`` like every log entry. Then:

1. Stop map traffic and write ``COMMAND.MAP_CLEAN`` as in the stop
   sequence under `Start-up sequence`_, so that the L2P table in DRAM is
   current.
2. Search the L2P table for entries whose die, block and page are those of
   the failed page. At most four LBAs match.
3. Read each of them through the command port and write the data back with
   a new write. The write maps the LBA to a new page, so it no longer
   depends on the failed page's stripe.

Until step 3 is done the units depend on one stripe with an erasure already
in it, so a second loss in that stripe makes them uncorrectable.

Garbage collection
------------------

The block collects garbage on its own. Firmware sets ``GC_START``,
``GC_THRESHOLD``, ``WL_THRESHOLD``, ``WL_RATIO``, ``GC_HANDLE`` and
``GC_HANDLE_COUNT`` (16 to 128 handles) before enable.

A victim is a closed superblock, or an open one that ``TABLE_LOAD`` left
open (see `Reset`_), which is flagged and counts as closed in all that
follows. The block looks at the superblock table in passes and picks at
most one victim per pass, claimed only if it is still closed, or still open
for one left open. Among closed superblocks the victim is the first in this
order: flagged ones first (refresh after a read with a high error count, a failed
program, a stripe without parity), then the lowest valid count, then the
lowest erase count, then the lowest index. A flagged superblock is picked
whatever the free count, once the free superblocks can take it (see below).
A program failure or a stripe left without parity
also closes the stream's superblock early, so that it can be picked at once. Otherwise a victim is picked only while the free
count is at or below ``GC_START``. When the spread between the highest and
lowest erase counts of superblocks that are not retired is greater than
``WL_THRESHOLD``, every ``WL_RATIO + 1``-th victim is instead the closed
superblock with the lowest erase count (wear leveling), except while host
writes wait for credits. Because the table may change between a pass and
the pick, a prediction of the victim holds within the window of one pass.

GC does not stop while the free count cannot rise above ``GC_START`` and a
closed superblock is flagged, within the gain limit (see below) or due for
wear leveling. The free count is at most the number of superblocks less the
two that the streams keep open and less every closed or held superblock.
While it cannot pass ``GC_START``, GC picks, relocates and erases without
any host command, because each relocation ends with a pad and the
superblocks that GC fills become victims in turn. ``STATUS.IDLE`` then rises
only once ``CTRL.QUIESCE`` is set, or once no closed superblock can be
picked, which sets ``STATUS.GC_NO_SPACE``. An ``IDLE`` that a quiesce let
rise stays set after ``QUIESCE`` is cleared until the next pass picks a
victim. Once data is stored, GC can therefore stop only
with ``GC_START`` at most the superblock count less 4, and less still the
more superblocks the data fills. Keep ``GC_START`` at 2 or more too, because
the host stream never takes one of the last two free superblocks, and with
a lower value no victim is picked while it waits for them. In the proof
build the reset value of ``GC_START`` equals the superblock count, so write
a lower one there.

A victim that is neither flagged nor picked for wear leveling must gain
space. Its relocation fills part of a GC superblock, and the pad that ends a
relocation can waste up to one stripe less one unit, so the victim is picked
only if its valid count is at most the gain limit:

``gain limit = 4 * D * (PAGES - 1) - 4 * G``

Here ``D`` is the number of data pages in a row and ``G`` the largest number
of data pages in one group of a row, both of the superblock that either
stream opened last (each group with at least two members holds one parity
page, and a group with fewer is skipped), and ``PAGES`` is the number of
pages per block. A negative limit counts as 0. The default build with every
die a member has a limit of 491,040 - 60 = 490,980 units, and the proof build
one of 84 - 12 = 72. Until the first open after a reset every victim counts as
gaining. When the victim in the normal order does not gain space, no victim
is picked that pass, and the count of normal victims between two
wear-leveling victims does not advance.

A pick of any kind also waits while the free count is below the superblocks
that the victims and rebuild jobs being relocated and the new one need. A
victim needs 1 superblock if its valid count is at most
``4 * D' * (PAGES - 1)``, 2 if it is at most twice that, and 3 otherwise. A
rebuild job needs as many as a victim of ``4 * (PAGES - 1)`` units, four for
each data row of its die. Here ``D'`` is the number of data pages
in a row of a superblock opened now, whose members follow the failed and
excluded dies as `Placement`_ states, with no block counted as retired. A
victim written before dies failed can therefore need more superblocks than
it filled. A victim that needs 1 superblock is also picked while no victim
or rebuild job is being relocated, whatever the free count.

A flagged superblock that the free superblocks cannot take while no victim
is being relocated is passed over. GC then orders every other pass without
flags, as if no superblock were flagged, so that victims that gain space
can free the superblocks it needs, for example ones whose data you have
trimmed. It is picked at the first pass with the flag order at which it
fits. A wear-leveling victim that the free superblocks cannot take is passed
over in the same way, and the normal victim is picked instead.

``STATUS.GC_NO_SPACE`` tells you that GC wants a victim but none can give
space. It is set at the end of a table pass when all of these hold, and they
also held at the end of the pass before:

* the free count is at or below ``GC_START`` (or 2 or less while a rebuild
  job waits, see below), and ``CTRL.QUIESCE`` does not stop the pick,
* no victim is being claimed, relocated or erased, and no rebuild job is
  being relocated,
* at least one superblock is closed, and no victim can be picked: the
  victim of the pass's order is neither flagged nor within the gain limit,
  or the free superblocks cannot take it, and no wear-leveling victim is due
  that they can take.

It is cleared at the end of a pass at which one of these does not hold, when
a victim is granted, and while ``CTRL.ENABLE`` is 0. Each rise of the bit
sets ``INT_STATUS.GC_NO_SPACE``. The block then makes no more space on its
own. Host writes go on while the credits and free superblocks last, and a
rebuild job that waits at a free count of 2 or less stays held. Once host
writes wait for credits or a superblock, the command port completes each
write or flush that finds no room in the write queue with status no space,
and takes the commands behind it (see `Host command port`_). The writes in
the queue wait until space is made. To make space, trim data, or overwrite
it once the queue has room, or lower ``GC_START`` while the block is
disabled. Once a trim lets a closed superblock gain space, GC picks it and
clears ``STATUS.GC_NO_SPACE`` as stated above, and the victim's credits let
the queued writes go on. Then send the rejected writes and flushes again.

The relocation engine also runs the rebuild's jobs, one job at a time with
the victims. While the free count is at or below ``GC_START`` a victim pick
goes ahead of a waiting rebuild job, and at a free count of 2 or less no
rebuild job starts, so the rebuild slows down until victims have freed
space. A rebuild job also starts only once the free count covers its need
and the needs of the victims and jobs being relocated.

A rebuild must make progress whatever ``GC_START`` is set to, because it is
the block's own recovery and not a firmware policy. While a rebuild job
waits at a free count of 2 or less, victims are therefore picked as they
would be with ``GC_START`` at 2, also when ``GC_START`` is lower, and under
the same gain limit. If no victim gains space there, the rebuild stops and
``STATUS.GC_NO_SPACE`` is set. Once a
victim has been granted while a rebuild job waits, that job goes into the
engine before the next victim that is not flagged, as soon as the free
count is above 2. A stream of victims picked at ``GC_START`` cannot starve
the rebuild in this way. Note that a victim picked while a rebuild job
waits can be the superblock of that job. The job's claim is then refused,
and the victim's relocation rebuilds the failed die's sectors.

When the rebuild of a die starts, each stream closes early the superblock
it places into if that superblock's member mask holds any failed die. A
stream superblock whose member mask holds a failed die but which was not
closed then (it was being opened, or its die failed while another die was
being rebuilt) is closed in the same way when the rebuild walk reaches it.
A rebuild therefore never waits for host writes to fill an open superblock.

Every still-valid sector of a victim is read and written again through the
GC stream, which fills its own superblock (the host stream never takes one
of the last two free superblocks). Its new L2P entry is written only if the
entry still holds the old address, so a host write or trim of the same LBA
always wins, in whichever order the two meet. A sector that cannot be read
or reconstructed becomes lost (reads return uncorrectable) and error 10 is
logged.

The GC stream waits for its sectors however far apart they come, also while
held GC reads get their turns only between host reads. It pads its open page
and stripe at the end of each relocation job, once no sector of the job has
been in flight for 32 cycles, where a relocation cannot go on until the open
page commits, and on a close or quiesce. A slow read in the middle of a
relocation never pads it. ``PAD_IDLE`` applies to the host stream only.

GC finds the LBAs of a victim in its summary pages. A summary page whose
program fails is not placed again, so GC reads it back through
reconstruction of its stripe, and a summary read that fails on NAND logs
error 7 as any read does. If that stripe has lost its parity as well
(error 9), the summary page cannot be rebuilt, and GC
finds the victim's LBAs in the L2P table instead. It waits until the units
it has already relocated have their map updates, waits for a write-back
pass of the map cache, and then reads the L2P table in DRAM from
``L2P_BASE`` over ``[0, CAPACITY)``, four entries a beat in bursts of up to
16 beats, and relocates every LBA whose entry names the victim. Every
readable sector of the victim is therefore relocated and the victim is
erased as usual. A superblock that ``TABLE_LOAD`` left open has no
summary row, so GC reads none of its summary pages and finds all its LBAs
in the same way. Because the L2P table in DRAM names only pages whose
program reported ok, or failed pages that read as failed, GC reads no page
of it that was not programmed. The walk takes at least ``CAPACITY / 4``
cycles, 0.94 s at 533 MHz for the 2,011,299,840 data units of the default
build, and longer while the DRAM read latency is above 128 cycles, once for
each such victim. No other victim or rebuild job starts during it. A host
write or trim that meets the walk wins as above.

A victim is erased once its data is on NAND in stripes whose parity
is programmed, its valid count is zero, every host read that had been
looked up by that point has completed, and a write-back pass of the map
cache that started after the count was seen at zero has ended. A read
accepted but not yet looked up finds the new addresses, so it does not hold
the erase. The pass writes to DRAM every map-cache line that was dirty when
it started, so the L2P table in DRAM names no page of a superblock by the
time the superblock is erased, and a reset without quiesce cannot leave an
LBA mapped to an erased page. A pass that runs when a victim asks does not
count for it, and victims that ask before a pass starts share it.
``MAP_CLEAN`` uses the same walk (see `Registers`_).

A line is written to DRAM only when none of its entries names a page whose
program the scheduler has not completed yet. A failed data page counts as
completed once the scheduler has processed its failure, so that no pass
waits for a rewrite that may need a free superblock. A pass starts only once every map update
granted before the map cache took up its asks has reached its line in the
map cache, also one whose miss still waited for its line read. The map
cache takes up the asks that wait whenever no pass runs, so the pass of a
``MAP_CLEAN`` covers every map update granted before the write. The pass
then writes each line that was dirty when it started with the entries it
held then, or newer ones, because a map update of a line that the pass has
not reached yet first moves the line as it was to a write-back entry. The
pass therefore waits only for programs accepted before it started, and
these waits overlap, so together they add at most the
longest time from the acceptance of a program to its report (the program
time plus the time the program waits in its die queue). Host reads are not
held by these waits, because a lookup of a held line is answered from its
write-back entry. A map update that must move its line first can wait at
the map cache's arbiter for a write-back entry, at most until those programs
have reported, while lookups and the other requesters go on.

A pass ends within the bound given in the map cache's unit guide (Clean
passes), which includes that program wait, whatever the map traffic,
provided that no DRAM read or write of the map cache fails and that its
responses and valid-count changes are taken within a few cycles. The bound
counts from the start of the pass. The wait before the start lasts as long
as the slowest of the map updates that the pass covers takes to reach its
line, one line read or several while write-back entries wait for programs,
and it never waits for an erase. A failed write is
written again until DRAM accepts it, so DRAM errors lengthen a pass without
limit. The requesters
take their responses at once, and the metadata unit takes valid-count
changes at once except while a table command (``TABLE_INIT``,
``TABLE_LOAD`` or ``TABLE_SAVE``) runs. During a command it applies no
change, so the map cache's valid-count queue can fill, and a fill served
from a write-back entry then holds that entry until the command ends. Add
the time of every table command that runs during a pass to the bound. The
write response time in the bound counts from the cycle in which the map
cache offers the address, so the wait for the DRAM write port, which the
map cache shares with other units, is part of it.

A failed erase retires that die's block in the
superblock record. The superblock still becomes free with its erase count
raised by one, and it is opened later without that die.

While ``CTRL.QUIESCE`` is set the victims already picked are finished, and
a new victim is picked only for work accepted before the quiesce that
cannot end without the space a victim frees. This is the case while host
writes wait for credits or for a free superblock (``STATUS.CREDIT_WAIT`` or
``STATUS.SB_WAIT``), and while a rebuild job offered before the quiesce
waits at a free count of 2 or less. Such work holds ``STATUS.IDLE`` low
until it ends. The picks follow the rules above (``GC_START``, the gain
limit and the free superblocks the victims need), and a wait for credits
still holds back wear leveling. Once nothing waits, no victim is picked
until ``CTRL.QUIESCE`` is cleared. ``STATUS.IDLE`` waits for the GC,
reconstruction and rebuild units as well as the host path, and for every GC
handle named in a loc 2 completion to be released. A die being rebuilt does not
hold ``STATUS.IDLE`` low. The rebuild unit counts as idle once it has no
relocation job in flight or offered and no early-close request pending, and
it issues no job while ``CTRL.QUIESCE`` is set, so ``STATUS.IDLE`` rises in
mid-rebuild and ``REBUILD_STATUS.BUSY`` stays high. The rebuild resumes when
``CTRL.QUIESCE`` is cleared.

While the free count is at or below ``GC_THRESHOLD``, each host write unit
spends one credit, and a write waits at the port while no credit is left.
Each victim grants ``4 * data_pages - valid_count`` credits, the units it
frees. A superblock left open by ``TABLE_LOAD`` has no data page count in
its record and frees a whole superblock, so it grants
``4 * D * (PAGES - 1) - valid_count``, with ``D`` as for the gain limit, or
with ``D`` of a superblock of every die until the first open after reset
(491,040 units in the default build, 84 in the proof build), and none when
its count is the larger. The credit count starts at zero after reset and adds up every grant,
also while the free count is above ``GC_THRESHOLD``. Set ``GC_START`` above
``GC_THRESHOLD`` so collection runs before writes are throttled. With
``GC_THRESHOLD`` above ``GC_START``, host writes can wait for good for credits
that no victim grants. Note that
with ``GC_THRESHOLD`` at 2 or less a throttled host stream is also at the two
superblocks kept for GC, so it waits for a free superblock before it can use
up the credits granted above the threshold, and writes hardly ever wait for
credits. Set ``GC_THRESHOLD`` to 3 or more for credits to pace host writes.

``STATUS.CREDIT_WAIT`` shows host writes waiting for credits, and
``STATUS.SB_WAIT`` shows the host stream waiting for a free superblock,
because it never takes one of the last two. Only a wait for credits holds
back wear leveling. While the host stream waits for a superblock alone, a
wear-leveling victim may be picked.

Write amplification is the number of data units programmed, host and
relocated, per host data unit.

Performance
-----------

==================================================== =====================
Figure                                               Target
==================================================== =====================
Translation rate, every lookup missing, 120-cycle    one per 8 cycles
DRAM
Command intake                                       one command per two
                                                     cycles, one unit per
                                                     cycle
Parity program issued after the XOR port takes the   within 1,200 cycles
last data unit of its stripe (see `Buffer use`_)
Sequential write, 16 KiB and 128 KiB commands,       6 GB/s (11.26 bytes
queue depth 256                                      per cycle)
Random 4 KiB reads, queue depth 256, every lookup    2,000,000 per second
missing the map cache                                (one per 266.5 cycles)
Host random-read throughput during the rebuild of a  at least half the
failed die                                           fault-free figure
Completion of any command with one failed die, with  within 150,000 cycles
NAND reads of 4,000 cycles or less and 256 commands
of 1 to 8 units in flight
==================================================== =====================

The completion bound scales with slower NAND reads, because a read of the
failed die waits for its stripe's member reads, and each of them can queue
behind other reads on its die. When the slowest read time in effect while a
command is in flight is ``t_read`` cycles and more than 4,000, the bound is
``150,000 * t_read / 4,000`` cycles (750,000 cycles for 20,000-cycle reads).

Worst case of the completion time with a failed die
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatch counts of a die (see Same die under `Ordering`_), the pool
limits, the slot lending rule and the NAND times give a worst case B of the
completion time. It is an analysis of how long the rules let a command wait,
not a target. At the pool limits B is far above the completion bound of the
table, so it does not show that the bound is met. B holds for every command
of 1 to 8 units while ``READ_BURST`` is 1 or more and host writes do not wait
for credits or for a free superblock (``STATUS.CREDIT_WAIT`` and
``STATUS.SB_WAIT`` low). These are its terms:

=========== ===================================================================
Term        Meaning
=========== ===================================================================
t_R         Slowest NAND read, in cycles from the channel command to its
            completion
t_O         Slowest NAND program or erase, parity programs included
b           ``READ_BURST``
G           Group width W
H           Host read units in flight, at most 2,048
A           GC and rebuild reads in the scheduler's read pool, 30, each of
            which can need four reconstructions. The pool has 32 address
            entries, and 2 of them are kept for the member reads of
            reconstructions, which never need a reconstruction themselves.
K           Reads that can queue on one die: min(R - 1, H + A + 3), where R is
            the scheduler's read pool (288 entries) and A + 3 covers the GC
            and rebuild reads and one member read of each of 4
            reconstructions, less the read itself
N(k)        Programs and erases that can pass a read with k reads ahead of it
            on its die: k + 2 + floor((2k + 1) / b)
W_R(k)      Die wait of such a read, including a command in flight when it
            arrives: (k + 2) t_R + (N(k) + 1) t_O
W_P         Die time of one parity program once it holds its record: one read
            ahead of it, the program itself and the programs and erases that
            fall due meanwhile, t_R + (1 + ceil(2 / b)) t_O
J           Programs and erases ahead of a data program on its die: 16 erases
            and one program
W_N         Die wait of a data program: (J + 1) (b max(t_R, t_O) + t_O) +
            t_R + t_O
T_F         Time until a slot in its parity phase is free: the 1,200-cycle
            parity target, the wait of its parity program for a record, and
            three parity programs on one die, because two of the five slots
            can be filling and one can be held, 1,200 + W_N + 3 W_P
T_C         One reconstruction once it holds a quarter: member reads in
            parallel, then G 4 KiB units through the XOR datapath,
            W_R(K) + 256 G
=========== ===================================================================

A degraded read waits for a quarter and then for its reconstruction.
Reconstruction requests are served in the order the scheduler sends them,
so up to H host sectors and 4 A GC and rebuild sectors can be ahead of it.
Under the lending rule at most one of two slots that free in a row goes to
a stream, and a lending slot with every quarter out lends again as each
reconstruction ends. Four reconstructions run at once, so a degraded read
completes within

   B_D = 2 T_F + ceil((H + 4 A + 1) / 4) T_C

A read of a live die completes within W_R(K). A write unit waits for a slot
(at most T_F, or one reconstruction T_C while the lending slot drains), for
its page to fill or to be padded after ``PAD_IDLE`` cycles, for its program,
and then for the reads that were in flight when its program reported, which
may be degraded reads. Every command therefore completes within

   B = max(T_F, T_C) + PAD_IDLE + W_N + B_D

For example, in the proof build with b = 8, G = 4, t_R = 60, t_O = 300,
``PAD_IDLE`` = 1,024 and 16 host reads in flight, K = 49, N(49) = 63,
W_R(49) = 22,260, T_C = 23,284, W_P = 660, W_N = 48,960, T_F = 52,140 and
B = 1,021,344 cycles. B is loose at the pool limits, but the per-die
counts are reached: a die that keeps parity programs back to back
serves one read per parity program, so a member read with k reads ahead of
it waits for about k parity programs.

Both throughput figures depend on the NAND timing, and they hold only under
the bounds below. The figures are measured with the channel sequencers
completing every program 64,000 cycles (120 us) and every read 24,000 cycles
(45 us) after the command is taken, with no channel backpressure.

A parity slot is held from the open of its stripe until its parity program
reports. A stripe fills no faster than the XOR datapath sums it, 16 bytes per
cycle, so each stripe holds its slot for at least B / 16 + t_P cycles, where
B is the data of one stripe in bytes (240 KiB in the default build) and t_P
is the program time in cycles. A stream opens a stripe only when a slot is
free, so with S slots sequential write is bounded by

   S x B / (B / 16 + t_P) bytes per cycle

while t_P is at least (S - 1) x B / 16 cycles (61,440 in the default build).
Below that the 16 bytes per cycle of the XOR datapath is the limit. With
S = 5 and a program time of 64,000 cycles (120 us) the bound is 15.48 bytes
per cycle, and 6 GB/s needs a program time of at most about 93,800 cycles
(176 us). At the bound the stream fills S stripes back to back at the XOR
rate and then waits t_P - (S - 1) x B / 16 cycles (2,560 in the default
build at 120 us) for the first slot to free. A window of T cycles can leave
that wait out, so the data whose programs report in it can reach the bound
times (T + wait) / T. A count of write completions over the same window is
not held to the bound, because a write completes a varying time after its
program reports, and the window can take in writes whose pages reported
before it.

The scheduler's program pool gives a looser limit: it holds
every data page from its descriptor until its program reports, and the
allocator is shown room for a page while at most 87 of its 96 entries are
committed, so 88 hold data pages at most, which at 6 GB/s allows a program
time of at most about 128,000 cycles (240 us).

A die serves one read at a time, so random reads are bounded by the dies kept
busy divided by the read time. With reads spread at random, some dies queue
several reads while others are idle. With 128 dies and 256 reads queued at
the dies, about 77 % of the dies are busy, and 2,000,000 reads per second
needs a read time of about 49 us or less. The scheduler has 256 read pool
entries for host reads, one for every host read unit that can be
outstanding, and 32 more for GC, rebuild and reconstruction reads, of which
2 are kept for reconstruction reads. At queue depth 256 every host read that
has been translated can therefore wait at its die. The scheduler itself is
not the limit: at 2,000,000 reads per second a read arrives every 266.5
cycles and costs three of the scheduler's one operation per cycle.

The measured figures and the make targets that measured them are in the
README.

Registers
---------

.. include:: registers.rst

Error log
---------

Each entry has a source, a code and 32 bits of information. A program
failure is logged twice, once by the scheduler, which saw the channel
status, and once by the allocator, which rewrites the page or holds or
frees the parity slot. An erase failure is also logged twice, by the scheduler and by
the metadata unit (source 5), which retires the block. An erase of a failed
die's block that the scheduler drains without a channel command is logged
by the metadata unit alone.

A page address in an information word holds the die in bits [29:22], the
block in bits [21:10] and the page in bits [9:0], which is the L2P entry
without its sector. Bits that the table does not name are zero.

===== ================================================ ==================================
Code  Meaning                                          Information word
===== ================================================ ==================================
0     Host command past capacity                       Host command (see below)
1     Host command with zero count                     Host command
2     Host tag already in flight                       Host command
3     Unknown host op                                  Host command
4     AXI error response                               By source (see below)
5     Program failure                                  Page address of the failed page
6     Erase failure                                    Die in [19:12], block in [11:0]
7     Uncorrectable read                               Page address of the read. From
                                                       reconstruction, bit 30 is set
                                                       when an earlier AXI error entry
                                                       was dropped
8     Die failed by its consecutive-failure threshold. Die in [7:0]
      A die that firmware declares failed logs nothing
9     Stripe left without parity                       Superblock in [21:10] and row in
                                                       [9:0], the parity page's address.
                                                       Bits [29:22] hold the parity die
                                                       after a parity program failure
                                                       and zero after a buffer transfer
                                                       given up
10    Unit mapped to lost (GC, source 6), or a rewrite LBA (source 6), or page address
      left unmapped (allocator, source 2, see          of the failed page (source 2)
      `Unmapped rewrites`_)
11    Parity program failure                           Page address of the parity page
12    Channel completion with no command outstanding   Way in [3:0], channel from bit 4 up
13    Rewrite queue full                               Page address of the failed page
14    GC handle kept out of the pool                   Handle in [19:0] and bit 31 clear
                                                       after a release with no loc 2
                                                       completion outstanding. Index of
                                                       the handle above ``GC_HANDLE`` in
                                                       [6:0] and bit 31 set when it is
                                                       kept out for good
15    Victim not empty after its relocation            Superblock in [11:0]
16    Host write or flush without space (status no     Host command
      space)
===== ================================================ ==================================

For the host codes 0 to 3 and 16 the information word holds the op in bits
[26:24], the tag in bits [23:16] and the count in bits [15:0], and bit 31
is set when the front end had to drop an earlier entry because the log was
busy.

The information word of an AXI error (code 4) depends on its source. The ID
is the unit's own ID, bits [3:0] of the ID at the port.

====== ====================================================================
Source Information word of code 4
====== ====================================================================
0      Failed lookup: tag in [30:23], unit in [15:0], and bit 31 set when
       an earlier entry of the front end was dropped
1      L2P line number (``lba[31:3]``) in [28:0], bit 31 set for a write
2      Superblock of the failed record read in [11:0]
3      Handle of the burst in [19:0], bit 31 set for a write, bit 30 set
       when an earlier entry of the parity unit was dropped
5      Response in [1:0], bit 2 set for a write, ID in [7:4], bit 8 set for
       the buffer master
6      Response in [1:0], ID in [7:4], bit 8 set for the buffer master
       (read bursts only)
7      Response in [1:0], ID in [7:4], bit 30 set when an earlier AXI error
       entry was dropped
====== ====================================================================

Sources are 0 front end, 1 map cache, 2 allocator, 3 parity, 4 scheduler,
5 metadata, 6 GC, 7 reconstruction and 8 rebuild.

A failed write of a table word to the image (source 5, write ID 4) is sent
again until DRAM answers ``OKAY``, and each failed attempt is logged. The
open, close, erase result or flag behind it waits meanwhile, and a stream
gets a newly opened superblock only after the good response, so a DRAM that
keeps failing these writes stalls the allocation of superblocks but never
leaves the image behind the table (see `Reset`_).
