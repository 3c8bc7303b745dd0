Front end
=========

The front end (``mdn_front``) takes host commands, checks them, splits them
into 4 KiB units and sends each unit on its way: reads to the map cache and
then the scheduler, writes and flush markers to the allocator, and trims to
the map cache as updates to unmapped. It keeps the write window, counts the
units of every command, orders the completion port and publishes the read
stamps that the erase and handle fences compare against.

The unit is built from these files, in compile order:

========================= =================================================
File                      Contents
========================= =================================================
``mdn_front_pkg``         Internal types, queue depths and limits
``mdn_front_stamps``      Read stamps, oldest open stamp
``mdn_front_intake``      Command port, checks, tags in flight, command queue
``mdn_front_splitter``    Units of one command (read and write splitters)
``mdn_front_window``      Write window CAM, age order, waits and pad request
``mdn_front_write_queue`` Write queue, its range compare and the write splitter
``mdn_front_slots``       Unit counters of multi-unit reads and trims
``mdn_front_lookups``     Lookups in flight, answers, host reads
``mdn_front_tagpipe``     Tag table, read unit completions, write counts
``mdn_front_cpl``         Write fence, completion queues and the port
``mdn_front_route``       Stage C routing, the hit, map and write queues, and
                          the stamps of reads not yet looked up
``mdn_front_done``        Write completions, one event for each tag of a page
``mdn_front``             Read splitter, window search, wiring and error log
========================= =================================================

Operation
---------

Intake
~~~~~~

The command port takes at most one command every second cycle. A command
spends one cycle in stage A, where ``lba + count`` is formed, and one cycle
in stage B, where it is checked. A command that passes is marked in flight
by its tag. A read enters a two-entry command queue, and a write or flush
enters the write queue (see below). A trim enters the write queue when its
range meets a write or trim in it (two 32-bit compares per entry, side by
side with the range check) and the command queue otherwise. A read or a write also
writes its tag table word in that cycle: the first handle and stamp of a
read, or the unit count of a write. A command that fails
completes at once with an error status and is logged. The checks run in this
order, and the first that fails sets the status:

================================= ==================== ====================
Check                             Status               Log code
================================= ==================== ====================
op code 4 to 7                    ``HST_BAD_OP``       ``ERR_HOST_OP``
tag in flight                     ``HST_TAG_BUSY``     ``ERR_HOST_TAG``
count zero (read, write, trim)    ``HST_ZERO_COUNT``   ``ERR_HOST_COUNT``
``lba + count`` above capacity    ``HST_RANGE``        ``ERR_HOST_RANGE``
taken without room (see below)    ``HST_NO_SPACE``     ``ERR_HOST_NO_SPACE``
================================= ==================== ====================

Flush skips the count and range checks. A rejected command does not mark its tag,
so it never disturbs a command that holds the tag. Every read command takes
the next read stamp in stage B, rejected ones included, and holds it until
the host takes its command completion.

A read or trim of more than one unit takes one of 32 unit counters in
stage B and holds it until its last unit is done, that is, until the last
unit of a read leaves the tag pipeline or the map cache takes the last
update of a trim. The counter is therefore free while the command's
completions still wait in the completion queues. The free count drops in
stage B, and the counter itself is written in the next cycle, before any unit
of the command can finish. At most 32 such commands
are in flight. The port holds a command that needs a counter unless a
counter will still be free when it reaches stage B, which means at least one
free counter, or two while the command in stage B also needs one. Writes,
commands of one unit, flushes and commands with an invalid op code need no
counter and are taken as usual while every counter is held. A write counts
its units in the tag table instead, so the number of writes in flight is
limited only by the tags and the write window.
Because of this, ``host_cmd_ready_o`` depends on the op and count of the
offered command. The free counters are kept in a register, so the path from
``host_cmd_i`` to ``host_cmd_ready_o`` is a short decode and an AND gate.

Splitters and the write queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two splitters feed the search stages, one unit per cycle in all (unit ``i``
has LBA ``lba + i`` and handle ``handle + i``). Both are instances of one
splitter module. The read splitter takes the reads and trims of the command
queue. The write splitter works on the head
of the write queue and emits its units, or a flush as a single marker. When
both have a unit, they take turns. A trim unit of either splitter takes a
window entry as it leaves, and waits while the window is full.

The write queue holds 12 writes, flushes and trims in acceptance order, of
which at most 10 are writes. Each
entry keeps the first LBA, the end LBA (``lba + count`` from stage A), the
first handle less the low 20 bits of the first LBA (the base), the tag and
the kind. The unit count is not kept, because the splitter takes it as the
low 16 bits of the end LBA less the first LBA. A command stays in the queue
until its last unit has left the write splitter, so a read can find every
unit that is not yet in the window. The write splitter holds a unit back in three cases:

- A write or trim unit needs a free window entry.
- A write unit or flush marker needs room in the allocator queue for itself
  and for the write units and markers in stages S and C. Stage C therefore
  never waits on the allocator, and at most four units wait between the
  queue and the allocator.
- A command waits until every read and trim accepted before it has left the
  read splitter. Each entry counts them when it is pushed, and the count
  drops as the last unit of each leaves. Because of this, the window never
  holds a unit of a write accepted after a read or trim that is still being
  split.

A trim goes with the reads only when no queued command meets its range, and
every write or trim older than it is then in the window or past it, where
the window search finds it. Trims that do not wait therefore never hold back
reads, and a trim of LBAs that a waiting write covers waits in the queue
behind it, as acceptance order requires.

The command port decides by op. It holds a write while the queue's writes
and a write in stage B add up to 10, and a write or flush while the queue's
entries and a write, trim or flush in stage B add up to 12. It takes reads
and trims whatever the queue holds, because whether a trim joins the queue
is known only in stage B.

The writes in a full queue can wait for space that only the host's trims
make, and the port is in order, so a held write would then hold those
trims for good. The top level drives ``no_space_i`` with
``STATUS.GC_NO_SPACE`` (GC's ``no_space_o``, a register) and the
allocator's ``credit_wait_o`` or ``sb_wait_o``. The intake sets its
register once ``no_space_i`` has been high for 64 cycles in a row and
clears it in the cycle after ``no_space_i`` falls. GC can set
``no_space_o`` one cycle before an erase raises the free count, and the
hold keeps such a pulse from rejecting a write that would have found room.
While the register is set, the port takes a write or flush that finds no
room, and stage A marks it. Stage B rejects a marked command with
``HST_NO_SPACE`` unless an earlier check fails, so it never enters the
queue and changes nothing. A marked command in stage B does not count
against the room of the command at the port. The port path gains only the
register and an OR gate. The two entries kept from writes let a flush or a
trim that joins the queue in while the writes wait for credits or a
superblock. Only a trim that joins a queue already holding two such
commands behind 10 writes waits in stage B, and the reads behind it wait
with it. A free slot that a read in stage S still refers to is not reused
until that read has picked, one or two cycles later.

Window and queue search
~~~~~~~~~~~~~~~~~~~~~~~

The window has 32 entries in flops, each with LBA, kind (write or trim),
handle and a wait state. A trim keeps its tag in place of the handle,
because a read that hits a trim uses no handle. The window keeps one age bit
for each pair of entries (496 bits), which tells which of the two was taken
first. The write queue needs no age bits, because its entries are pushed in
ring order. A unit is searched as it leaves the splitter and in the two
stages after it:

======== ==================================================================
Stage    Work
======== ==================================================================
Split    Compare the unit's LBA with every live entry and register the
         match vector. The unit's own entry is taken in this cycle, so it
         is not among them. A read unit is also compared with the range of
         every write and trim in the write queue whose older reads have all
         been split, as two 32-bit compares per entry side by side, and that
         match vector is registered too.
S        Pick the youngest match of each. The window picks through its
         age bits. The write queue picks the last match counted from the
         head at the time of the search, which it registers with the match
         vector, because a matched command can leave the head before the
         pick. The write queue's pick (hit, trim, base) is copied into
         stage C.
C        Route the unit by the picked entries. A write queue hit comes
         before a window hit, because every command in the queue is younger
         than every entry in the window. Its handle is the base plus the low
         20 bits of the unit's LBA.
======== ==================================================================

Matches and the picked entry are dropped in every cycle in which their
entry retires. Entries of one LBA retire in the order in which they were
taken, so no older match is needed once the youngest has been picked.

Write queue matches are not dropped when their entry leaves the queue. The
write's units are then in the window, but the read was compared before they
got there, so only the queue match finds them.

In stage C a read that hits a write completes with ``LOC_WRITE`` and the
write's handle, and a read that hits a trim completes with ``LOC_UNMAPPED``.
A read that misses takes a lookup entry and sends ``MAP_LOOKUP``. A write
goes to the allocator queue. It waits at the head of that queue while it
follows an older trim of its LBA. A trim that hits any older entry waits in
the window, and otherwise goes to the map queue at once. A waiting trim is
released when the entry it waits on retires, and then enters the map queue
ahead of new units from stage C. A write entry retires on ``win_retire``, a
trim entry when the map cache accepts its update. ``pad_req_o`` is high, one
cycle after the fact, while any trim waits on a write.

Reads and completions
~~~~~~~~~~~~~~~~~~~~~

Up to 20 lookups are in flight. Each holds an entry with its tag, unit and
own handle from stage C until its answer is used, so every answer finds
room and ``map_rsp_ready_o`` is high whenever the unit is out of reset. An
answer is matched to its entry by tag and unit in the cycle it arrives. The
entry stores the L2P entry and the error flag, and its index joins the ready
queue, so answers are used in the order in which they arrived. A mapped
answer becomes a host read to the scheduler with ``sector_mask`` set for the
entry's sector, the own handle in that sector's handle field and zero in the
others. An unmapped answer completes the unit with ``LOC_UNMAPPED``, and a
lost or failed one with ``LOC_UNCORR``. A failed lookup is logged with
``ERR_AXI``.

The map cache keeps 16 misses in flight, but a lookup holds its entry here
for longer than its miss holds an MSHR there. With a 120-cycle DRAM the map
cache holds an MSHR for about 124 cycles, and a lookup holds its entry for
about 135 cycles. With 16 entries the front end
would then issue one lookup per 8.5 cycles. With 20 it can issue one per
6.75 cycles, which keeps every MSHR busy, so the map cache alone sets the
rate of missing reads.

Every unit answer (window hit, lookup, scheduler, reconstruction) goes
through the tag pipeline, which reads the tag table for the first handle and
the stamp, adds the unit index for ``LOC_OWN``, counts the unit against its
command and queues the unit completion. The last unit of a command carries
the command status. The port then sends the unit completion and, for the
last unit, the command completion of the read after it.

Writes, trims and flushes
~~~~~~~~~~~~~~~~~~~~~~~~~

``wr_done`` is taken into a one-entry register. The sectors of the page that
share a tag are counted together, as one write event in the tag pipeline,
starting from the lowest sector, so a page of one write takes one event and
a page of four writes takes four. The event reads the write's remaining
count from the tag table, subtracts its units two cycles later and writes
the count back in that cycle. A count write-back owns the table port, so the
tag pipeline issues nothing and a read or write in stage B waits for that
cycle. An event whose tag matches the event one cycle ahead of it waits one
cycle, so that it reads the count after the write-back.

When the count of a write reaches zero, the write enters the fence with a
fence stamp: the next stamp plus the reads in stages A and B. A flush passes
through the tag pipeline as an event without a table access and enters the
fence the same way. A trim completes when the map cache has taken the update
of its last unit.

The fence (``mdn_front_fence``) has two generations, each a flag for every
tag and a stamp. A write or flush joins the open generation when its stamp
equals the generation's stamp. A different stamp opens the other generation
if that one is empty, and otherwise becomes the open generation's stamp.
Stamps only grow, so a generation's stamp is never below the fence stamp of
any of its members. The head generation completes its members once
``stamp_oldest`` is no longer below its stamp, writes before flushes, one
per cycle through a registered pick, and then hands over to the other
generation. The compare is registered, so the first completion leaves one
cycle after the fence has passed. A write can thus wait also for reads
accepted after its own last unit was counted, up to the time the generation
ahead of it drains. Because every tag has a flag, the fence is never full
and the tag pipeline issues write events without checking it.

Pipeline and queues
-------------------

========================= ======== ===========================================
Queue                     Depth    Between
========================= ======== ===========================================
Command queue             2        Stage B and the read splitter
Write queue               12       Stage B and the window
Map queue                 4        Stage C and ``map_req``
Lookup entries            20       Stage C and the lookup head
Ready queue               20       ``map_rsp`` and the lookup head
Host read queue           2        Lookup head and ``rd_req``
Unanswered lookups        4        Lookup head and the tag pipeline
Window hit queue          4        Stage C and the tag pipeline
Allocator queue           4        Stage C and ``wr_unit``
Read completion queue     4        Tag pipeline and the port
Trim completion queue     4        Map port and the port
Rejected command queue    2        Stage B and the port
========================= ======== ===========================================

The tag pipeline reads the table in the cycle it takes a unit and registers
the word in the next, so the first-handle add starts from a flop. It takes a
unit only while the read completion queue has room for it and everything
already in the pipeline, so it never stalls inside.

Storage
-------

The tag table is one ``mdn_ram_sp`` of 256 words of 32 bits, which maps to
one ``fakeram7_256x32``. The word of a read holds its first handle (20 bits)
and the low 10 bits of its stamp. The word of a write holds the number of its
units that ``wr_done`` has not yet reported (16 bits). A single-unit read uses
the port twice, once at intake and once for its completion. A write uses it
once at intake and twice for every write event.

Everything else is in flops. No array is larger than 1 Kbit:

============================== ============== ==========
Array                          Size           Bits
============================== ============== ==========
Window LBAs                    32 x 32        1,024
Window age bits                496 pairs      496
Window handles and trim tags   32 x 20        640
Tags in flight                 256 x 1        256
Open read stamps               1,024 x 1      1,024
Unit counters                  32 x 27        864
Write queue first LBAs         12 x 32        384
Write queue end LBAs           12 x 32        384
Write queue bases              12 x 20        240
Lookup tags and units          20 x 24        480
Lookup handles                 20 x 20        400
Lookup answers                 20 x 33        660
Ready queue                    20 x 5         100
Host read queue                2 x 76         152
Fence generations              2 x 256        512
Fence flush flags              256 x 1        256
============================== ============== ==========

Synthesis of the unit alone in the default build (``make synth-mdn_front``)
with the slow-corner cells and a 1,876 ps clock gives 45,463 cells, of which
10,535 are registers, and 7,183.5 square microns including the macro. By the
synthesis estimate of the layout the clock is met with 18 ps to spare. Before
the storage above was cut, the same run gave 57,885 cells, 13,075 registers
and 8,940.7 square microns, and before the write queue was added 46,380 cells
and 7,340 square microns. The unit has not been placed and routed on its own
since these changes.

Rates
-----

The unit test measures the rates in clock cycles with no backpressure:

======================================== ============ ==========
Measurement                              Result       Target
======================================== ============ ==========
Intake of single-unit reads              2.00 cycles  2 cycles
Split of a 32-unit write                 1.00 cycle   1 cycle
Split of a 32-unit read                  1.00 cycle   1 cycle
Single-unit reads whose lookups all miss 7.75 cycles  8 cycles
======================================== ============ ==========

The tag table is the front end's own limit for sustained reads. A
single-unit read uses it twice, so completions keep up with intake at one
read every two cycles and no faster. Window hits complete at up to one unit
per cycle between intake writes.

For reads whose lookups all miss, the testbench models the map cache with 16
MSHRs. A lookup waits 4 cycles, holds an MSHR for 124 cycles and is answered
5 cycles after that, which allows one lookup per 7.75 cycles. The test fails
if the reads are slower than 8 cycles each or more than 3% slower than the
model allows. At the top level, with a 120-cycle DRAM, uniform random reads
run at 7.79 cycles each (``top_read_rate``), and the map cache then has all
16 MSHRs busy.

Rules for verification
----------------------

These rules fill in what the interface description leaves to the unit.

- Units of one read may complete in any order. A read's command completion
  comes after all of its unit completions. Completions of different commands
  interleave freely, also between a read's last unit completion and its
  command completion. Backpressure on the port never drops or reorders the
  completions of one command.
- A tag is free again, and a read's stamp is released, in the cycle the host
  takes the command completion. A rejected read releases its stamp the same
  way.
- ``stamp_lookup_o`` is the stamp of the oldest read that has been accepted
  but whose first unit has not yet left stage C, or the next stamp when there
  is none, one cycle late. The GC unit notes it for its erase fence, so a read
  that waits in stage C for a lookup entry does not hold an erase that would
  free space. A queue of eight stamps covers the reads
  between stage B and stage C (two in the command queue, one splitting, one
  each in stages S and C).
- ``stamp_oldest_o`` moves forward by at most one stamp per cycle, so after a
  slow read completes it can take up to 1,018 cycles to catch up. It never
  passes an open read. ``idle_o`` waits until it has caught up.
- A read waits in stage B once the stamps in flight span 1,018, so the span
  never reaches 1,024. The span is far wider than the 256 tags because a read
  queued behind others on a busy die holds the oldest stamp while hundreds of
  reads on other dies complete.
- At most 32 reads and trims of more than one unit are in flight. A 33rd
  waits at the port, not ready, until a counter is free, and a write of any
  size, a command of one unit or a flush offered while all 32 are held is
  accepted. A command accepted at the port never waits for a counter. The
  port decides by op and count alone, so a multi-unit read or trim that its
  checks will reject also waits.
- A write completes after all its units were reported by ``wr_done`` and
  every read accepted before the cycle in which its last unit was counted has
  completed.
- ``wr_done`` with ``WD_FLUSH`` must carry the flush's tag in ``tag[0]``. Its
  mask is not used.
- Every write and flush can wait for the fence at once, so ``wr_done_ready_o``
  never waits for a read to complete.
- A trim update is sent with ``ctx = {tag, 11'b0, window index}`` and
  ``new_entry`` all ones. The answers to trim updates are taken and dropped.
- A trim accepted after a read never changes what the read returns, because
  the trim's update follows the read's lookup through the map queue or waits
  in the window. A write accepted after a read can still be seen by it when
  the allocator's map update reaches the map cache before the read's lookup,
  which the front end cannot prevent.
- A write or flush offered while the queue has no room for it is taken
  only once ``no_space_i`` has been high in each of the 64 cycles before,
  and then completes
  with ``HST_NO_SPACE`` and log code ``ERR_HOST_NO_SPACE`` (or an earlier
  check's status). Otherwise it waits at the port, not ready.
- Log entries carry ``info = {dropped, 4'b0, op, tag, count}`` for rejected
  commands and ``info = {dropped, tag, 7'b0, unit}`` for failed lookups.
  The unit keeps one entry. When the log port is busy, a new entry is dropped
  and ``dropped`` is set in the next entry that is logged.
- ``idle_o`` is high, one cycle late, when no tag is in flight and every
  queue, stage and counter of the unit is empty.

Tests
-----

The testbench ``dv/tests/front/tb_front.sv`` drives models of the map cache
(an L2P table with random answer latency and failed lookups, or with 16
MSHRs held for a fixed time when the rate of missing reads is measured), the
allocator (pages of up to four units, idle and requested pads, retire and
report after random delays, flush after all earlier pages), the scheduler and
reconstruction (random latency and answers). Its reference model keeps the
history of every LBA and checks each completion against the newest write or
trim accepted before the read, the order of map updates per LBA, that no trim
accepted after a read reaches the map cache before the read's lookup, the
order of units at the allocator, the write fence, the log and ``idle_o``. The test manifest runs it as follows:

================== ==========================================================
Test               Content
================== ==========================================================
``front_directed`` Basic commands, errors, tag reuse, a busy tag, a trim
                   waiting on a lone write, a write waiting on a trim, the
                   fence, a full window, and 32 slow reads holding every
                   unit counter while multi-unit writes and single-unit
                   commands pass and a multi-unit read waits at the port
``front_random``   Random traffic with backpressure on every output, from a
                   random start state
``front_stress``   Commands longer than the window, full unit counters, a
                   full stamp span and a busy log port
``front_reset``    Resets in mid-traffic, then traffic again
``front_queue``    With the allocator taking no units: reads inside waiting
                   writes (handle plus offset), the youngest older write or
                   trim winning, a write and a trim accepted after a read
                   that never answer it, trims that pass waiting writes of
                   other LBAs while a trim of a waiting write's LBAs waits,
                   the port stopping with 12 single-unit writes taken (8
                   queued and 4 units on their way), the held writes, and
                   a flush at a full queue, rejected with ``HST_NO_SPACE``
                   once ``no_space_i`` rises while the read and trim behind
                   them are taken, a reset with the queue full, and random
                   traffic while the allocator stops and starts
``front_measure``  The rates above
``front_proof``    All of these in the proof build
``front_wide``     All of these in the wide build
================== ==========================================================
