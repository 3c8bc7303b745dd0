Scheduler
=========

The scheduler (``mdn_sched``) keeps a read queue and a program queue for
every die, dispatches commands to the channel ports with at most one command
outstanding per die, and turns channel completions into read, program and
erase completions. It also holds a pending-program record for every accepted
program, forwards host reads that hit one, counts consecutive failures per die
and drains the queues of a failed die. A channel completion never waits for
room in an output queue: an output that cannot leave at once is kept in the
pool entry of its read or program and sent later.

Every request, dispatch and completion is one operation in a three-stage
pipeline that owns the die state. One operation enters per cycle, and only
a dispatch may follow a dispatch.

======================= ======================================================
Module                  Job
======================= ======================================================
``mdn_sched``           Input queues (two entries per port), channel
                        completion queues and wiring
``mdn_sched_intake``    Program and parity-program intakes, which let a
                        program pass those of other dies that wait for a
                        record
``mdn_sched_issue``     Chooses the operation of the cycle and checks room
``mdn_sched_pick``      Round-robin die choice per channel, channel choice,
                        completing channel choice
``mdn_sched_core``      Die flags, die state, record and descriptor RAMs,
                        pipeline registers
``mdn_sched_state``     State stage: applies an operation to its die's state
                        word and chooses the pool and output changes
``mdn_sched_pools``     Pool bookkeeping, queue links, rewrite queue, parked
                        address reads, reads held for reconstruction
``mdn_sched_owed``      Owed reports and owed read completions, with their
                        heads
``mdn_sched_out``       Builds the outputs and holds the output queues
``mdn_sched_pend``      Pending-program lookups of the map cache
``mdn_sched_pkg``       Internal types
======================= ======================================================

Pipeline
--------

Issue
   One operation is chosen per cycle in this order: a new ``die_sel_i``,
   channel completion, dispatch, ``fail_clear``, owed program report, owed
   erase report, parked address read, held read, parity program,
   reconstruction read, host read, address read, program or rewrite, erase.
   In the cycle
   that ``die_sel_i`` changes to a die of the build, the stage reads that
   die's state word and nothing else. The issue stage takes the request from
   its input queue, allocates its pool entry and reads the die state word.
   Nothing is issued in the cycle after a rewrite, and only a dispatch in
   the cycle after a dispatch. A forwarded host read, a held read and an
   owed report are issued only when every output queue they push has room
   for them and for the operations already in the pipeline, so the later
   stages never stall. A channel completion and a drain wait for no output
   queue. They reserve room for their outputs like the others, and an
   output that finds no room in the output stage is kept (see Owed
   reports and Reads held for reconstruction).

State
   The die state word arrives, with a bypass of the word written in the
   previous cycle, because the register file returns the old word on a
   read of the address being written. The stage updates the queue heads and
   tails, the records and the failure count, writes the word back, writes
   the entry of a new read, and reads the descriptor that the output stage
   needs. A dispatch writes its word a cycle late, in the output stage, so
   that a read pop can first read the link of the popped head from its
   register file. A dispatch in the state stage writes nothing, so the late
   write always has the port. The die of the late write is busy and is not
   dispatched again before the write.

Output
   The output stage builds the channel command or completion from the
   descriptor words and pushes it into its output queue.

Every channel completion port feeds a two-entry queue, and the issue stage
takes completions from the queue heads. The port's ready is the queue's own
fill level, so nothing runs from a completion port to the completion choice,
and a channel can still pass one completion per cycle.

A die is chosen for dispatch in two registered steps. Each channel picks one
ready way round-robin, and one of the channels with a candidate is then picked
round-robin. A die is ready when it has work, is not busy and its channel
queue has room, or, for a failed die, when it has work.

A picked die keeps its turn until it issues. A channel's candidate stays the
same while it is ready, and the round-robin pointer moves past it only when
it issues. When the issue slot of a cycle goes to something else (a
completion, the cycle after a rewrite or a change of ``die_sel_i``), the
channel picked in that cycle is picked again in the next one if its
candidate is still ready. Without this, a die could be picked only in cycles
that lose the slot, for as long as completions and rewrites keep coming.
A die that stays ready is dispatched or drained within 14 cycles, and
within 24 cycles with rewrites that follow completions and selection changes
as often as APB allows (see the formal guide, Completion bound with a
failed die). The assertions
``mdn_sched_pick_keep_chan`` and ``mdn_sched_pick_keep_way`` check the kept
turn in every test, and ``mdn_sched_issue_pick_wait`` checks the 24-cycle
bound.

Storage
-------

=========================== ========== ====================================
Array                       Size       Implementation (default build)
=========================== ========== ====================================
Die state                   128 x 64   1 ``fakeregfile_128x64``
Record addresses            128 x 44   4 ``fakeregfile_32x46``
Host read entries           256 x 68   2 ``fakeram7_256x34``
Address read entries        32 x 132   3 ``fakeregfile_32x46``
Read queue links            288 x 9    2 ``fakeregfile_32x46`` (64 words of
                                       five links, written under a mask)
Program and erase pool      96 x 180   12 ``fakeregfile_32x46``
Read pool flags             288 x 5    flops (in use, held, drained,
                                       completion owed, refresh owed), one
                                       array each
Held address read flags     32 x 5     flops (sector mask, and requests
                                       owed after the completion)
Program report flags        96 x 3     flops (owed, failed, drained), one
                                       array each
Held-read and report picks  2 x 19,    flops (valid, index and pointer of
                            2 x 15     the two completion heads and the two
                                       report heads)
Program queue links         96 x 7     flops (672 bits)
Read-burst counters         128 x 8    flops (1,024 bits)
Per-die flags               11 bits    flops (busy, failed, excluded, read
                            per die    and program queue non-empty, two
                                       record valid bits, state written, two
                                       parity waiting bits, the older parity
                                       record, read since the last parity)
Rewrite queue               8 x 36     flops
Program intake              4 x 180    flops, with the age order
Parity-program intake       5 x 180    flops, with the age order
Parked address reads        4 x 22     flops
Completion queues           2 x 11     flops, one queue per channel
Pending-program lookups     2 x 30     flops, the lookup queue, and one
                                       page in the compare stage
=========================== ========== ====================================

The die state and record arrays have one entry per die rounded up to a power
of two (256 with more than 128 dies, 4 in the proof build, where the RAM
wrapper keeps them in flops). The die state word holds the read and program
queue heads and tails, the consecutive-failure count, the pool indices of the
two records and the pool index of the outstanding command, which fill its 64
bits with nine-bit read pool indices. The read-burst counters are kept in
flops beside the register file, because the word has no room for them. A
word not written since reset reads as zero, because the RAM keeps no reset.

The read pool has 256 host entries (indices 0 to 255) and 32 address
entries (256 to 287). A host entry holds the context, one handle and the
block, page and sector of a one-sector read. It holds no die, because the
die queue that the entry sits on gives it. An address entry holds the
source, context, block, page, sector mask and four handles. Both are written
in the state stage, and the host entries are a single-port RAM, because the
state stage reads or writes one entry per cycle. The link of entry ``i`` is
lane ``i / 64`` of word ``i mod 64``. When a read leaves its die queue, its
own link is no longer needed and takes its die, which is where the die of a
held read is found. The program pool takes one access per cycle, so both
ports of its register files use the same address. The unit holds 56,512 bits
(6.9 KiB) of SRAM.

Pool limits
-----------

======================================= =====================================
Limit                                   Value
======================================= =====================================
Host read entries                       256, for host reads only
Address read entries                    32
Address entries for GC and rebuild      30 (parked and held ones
reads                                   included), so 2 are kept for
                                        reconstruction reads
Program pool                            96 entries
Program pool entries kept for parity    5, so other programs, erases and held
                                        entries use at most 91
Erases in the program pool              16
Entries committed to programs and       91 in all. The intake takes a
erases                                  program other than a rewrite while
                                        at most 88 were committed in the
                                        cycle before, an erase leaves its
                                        input queue while at most 87 were,
                                        and ``prog_room_o`` shows room
                                        while at most 87 were, or 85 while
                                        an erase waits
Records per die                         2
Parked address reads                    4
Rewrite queue                           8
======================================= =====================================

A read, erase or ``fail_clear`` that finds its limit reached waits at the
head of its input queue, and the requests behind it on the same port wait
too. Programs and parity programs do not wait that way.

Programs and rewrites enter a four-entry intake, and parity programs a
five-entry intake, one entry for each parity slot. The issue stage is offered
the oldest entry whose die has a free record and has no older entry of its
own die, so the programs of one die keep their order, and a program whose die
has both records in use waits in its entry while programs of other dies pass
it. The choice is registered, and the issue stage checks the record room
again, so a program leaves the intake two cycles after it arrives at the
earliest. Because at most five parity programs are outstanding, the
parity-program intake never fills, and a parity program waits only for a
record of its own die.

Every program in the intake, a rewrite excepted, has a program pool entry
committed to it: the committed count is the pool's entries in use by
programs and erases, owed reports and entries held for a rewrite included,
plus the intake's programs that are not rewrites. The limits of the table
above are checked a cycle late, in which the count grows by at most two, so
an intake program always finds an entry when its record is free. Its page
may already be named by a dirty L2P line, and its map updates may already be
queued behind a report, so it must never wait for a report to free an
entry. A rewrite reuses the entry of its failed page and is taken whatever
the count, because the allocator may have to place it before it takes
reports again.

``prog_room_o`` shows, a cycle late, the dies whose next program the intake
can take without filling with waiting programs. It shows no die while the
committed count is above its limit. Otherwise, while two or more entries of
the program intake are free it shows every die, and else only the dies
with a free record and no program or parity program in an intake. The
allocator sends a loaded page in the cycle after it loads it, and the limit
leaves room for that page and for an erase in the same cycles. The
allocator loads a page into its issue stage only while its die is shown, so
the last entry is kept for a program that leaves at once, and a page whose
die has no record to give waits in its stream before its units are summed.
A page loaded before a data unit of its stripe reaches the XOR port thus
always finds an entry, and the stripe's parity program waits behind no
program of another die. A full program intake would hold the program port
until one of its programs takes a record.

Dispatch rules
--------------

A parity program does not join the die's program queue. It stays in the
pending-program record that it took, and a per-die flag marks each record that
holds a waiting parity program, with the older of two kept in a third flag.
When a die is dispatched, its state stage takes the first of these that
applies:

1. The head of the program queue, if the burst counter has reached
   ``cfg.read_burst``.
2. The oldest waiting parity program, if no read is queued or a read has been
   dispatched since the die's last parity program while a parity program
   waited.
3. The head of the read queue.
4. The head of the program queue.

The burst counter counts read and parity dispatches while the program queue
holds a command. A dispatch from the program queue clears it, and so does a
read or parity dispatch while the program queue is empty. Parity programs
therefore never restart the count of a waiting program or erase. With
``read_burst = 0`` the program queue goes ahead of reads and parity
programs.

A read with k reads queued ahead of it on its die is passed by at most
k + 1 parity programs and 1 + floor((2k + 1) / ``read_burst``) other programs
and erases, for ``read_burst`` of 1 or more. Each parity program needs a read
dispatched since the previous one, and one may already have it when the read
arrives. One program or erase may be due at once, and each further one needs
``read_burst`` read and parity dispatches, of which the read's wait has at
most 2k + 1. A program or erase that is not parity waits, once it is at the
head of the program queue, for at most ``read_burst`` read and parity
dispatches. A parity program waits for at most one read more than the parity
programs of its die ahead of it, and for the programs and erases that fall due
meanwhile. The interface guide builds its worst case of the completion time
with a failed die from these counts.

* Each queue is served in order. Erases share the program queue.
* A program command carries ``sector_mask = 4'b1111`` and the four handles of
  its descriptor. An erase command carries the block, page 0, an empty mask
  and zero handles.
* ``evt_read_o``, ``evt_program_o`` and ``evt_erase_o`` pulse when the
  command enters its channel queue.

Records and forwarding
----------------------

Every program (data, parity, pad, summary and rewrite) takes one of its die's
two records when its descriptor leaves its intake, and frees it when its
completion is processed, whatever the status. The record holds the block and
page. Host and address reads compare their page against the die's records in
the state stage, so a read sees a record from the cycle after the program's
own state stage.

* A host read that matches a record completes on ``host_cpl_o`` with
  ``RD_FORWARD``, ``fwd_handle`` = the program's handle for the read's sector
  and ``fwd_gc`` = the program's stream is GC. A GC forward also pulses
  ``gc_fwd_valid_o`` with the same handle.
* A host read that matches no record but a rewrite queue entry completes the
  same way with the handles of that entry's pool word.
* An address read that matches a record is parked until that program's
  completion is processed, and then joins the tail of the die's read queue.
  Address reads ignore the rewrite queue.

The allocator sends a page's map updates as soon as the program intake has
taken its descriptor, but the program takes its record only when it leaves
the intake, which can be a whole program time later while both of the die's
records are in use. An intake entry therefore serves as the page's record
until then. A host or address read at the head of its input queue whose page
matches a program in the intake is not issued until that program has left
it. Its record is then in place, so the read is forwarded or parked as above
instead of reading the erased page. The reads behind it on the same input
queue wait too (``top_pr_read_queued_program``).

Pending-program lookups
-----------------------

The map cache writes an L2P line to DRAM only when none of its entries
names a page whose program is still pending. It asks on ``pend_req``
(a page address) and gets one answer a lookup on ``pend_rsp``, in order and
with no backpressure. A lookup waits in a two-entry queue and reads its
die's record word through the record array's read port in a cycle in which
the issue stage issues nothing. In the next cycle it takes the word written
in its read cycle, as the state stage does, and compares the page with the
die's valid records and the programs waiting in the program and
parity-program intakes (through the intakes' lookup compares). The answer
follows a cycle later, so a lookup that finds the port free is answered two
cycles after it leaves the queue. Every pending answer comes from a record
or an intake, so ``pend_rsp_program`` is set with every one of them.

A page is pending from the cycle its descriptor enters an intake until the
state stage of its completion or drain, whatever the status and whether or
not its report has left. It holds a record from its state stage, and the
intake entry is dropped only when the program leaves the intake, so the
read of a lookup never falls between the two. The completion frees the
record. A failed data page enters the rewrite queue in the same state stage
and waits there until its ``fail_clear``, and host reads of it are still
forwarded from there, but it is not pending. A write-back therefore never
waits for a rewrite, which may need a free superblock, and it writes the
failed page to DRAM when the line is written before the rewrite's map
update.

Failed pages and rewrites
-------------------------

A ``PK_DATA`` program that completes with ``PS_FAIL``, or is drained from a
failed die with ``PS_DIE_FAIL``, keeps its pool entry and enters the rewrite
queue with its address. If the queue is full the entry is still kept, the
error ``13`` is logged and reads of the page are not forwarded. Other kinds
free their entry once their report has left.

A rewrite descriptor (``rewrite = 1``) re-queues its pool entry at the new
address with a new record. It takes ``kind``, ``stream``, ``addr``, ``slot``
and ``page_seq`` from the descriptor and keeps the handles, tags and unit mask
of the pool word. A ``fail_clear`` removes every rewrite queue entry with its
address. The pool entry is freed when its rewrite has completed ``PS_OK``, its
report has left and no rewrite queue entry refers to it, in any order, so a
``fail_clear`` may overtake its rewrite in the input queues.

Every ``prog_cpl_o`` carries the stored descriptor: ``pool_idx`` is the
entry's index, ``rewrite`` is 1 for a rewrite and 0 otherwise.

Completions
-----------

The channel completion of a die is matched to its outstanding command.

=================== ========================= =================================
Command             Status                    Outputs
=================== ========================= =================================
Host read           ok                        ``host_cpl_o`` ``RD_OK``
Host read           corrected high            ``host_cpl_o`` ``RD_OK`` and
                                              ``refresh_o`` (``SF_REFRESH``,
                                              ``sb`` = block)
Host read           uncorrectable             one ``recon_o`` for its sector,
                                              no ``host_cpl_o``, error 7
Address read        ok or corrected high      ``addr_cpl_o`` ``RD_OK``, mask 0,
                                              ``refresh_o`` if corrected high
Address read        uncorrectable             ``addr_cpl_o`` ``RD_UNCORR`` with
                                              ``uncorr_mask`` = failed sectors,
                                              one ``recon_o`` per failed
                                              sector unless the source is
                                              ``RSRC_RECON``, error 7
Program             ok                        ``prog_cpl_o`` ``PS_OK``
Program             program fail              ``prog_cpl_o`` ``PS_FAIL``,
                                              error 5
Erase               ok or erase fail          ``erase_cpl_o``, ``ok`` = status
                                              ok, error 6 on failure
=================== ========================= =================================

Owed reports
~~~~~~~~~~~~

A program or erase completion, and a drained program or erase, is processed
in full in its state stage: the record is freed, parked reads wake, the
failed page enters the rewrite queue, the die is excluded and the error
entry is written. Its report (``prog_cpl_o`` or ``erase_cpl_o``) leaves at
once only when the report's queue has room behind the operation in the
output stage and no report of the same kind is owed. Otherwise the report is
owed: the pool entry stays in use, marked owed, with flags for a failed
status and a drain. The allocator takes reports only while its map updates
move, and the map cache's write-backs wait for the pending pages that the
records and intakes hold, so a completion that waited for the report queue
would keep its record and close the loop.

The owed program reports and the owed erase reports are each taken round the
pool, starting after the one taken last, by an operation of their own that
waits for room in its queue. A head is picked again a cycle after it leaves,
so each kind leaves at most every second cycle, and the two kinds never wait
for each other. The operation reads the pool word and sends the report that
the completion would have sent, with no second error entry, and frees the
entry as the completion would have. While any report of a kind is owed, new
reports of that kind are owed too, so an owed report waits for at most 95
others.

The failed sectors of a read are ``uncorr_mask`` and the read's sector mask.
An uncorrectable status whose mask covers none of the read's sectors gives
the ok outputs. A program or erase failure status on a read counts as all its
sectors uncorrectable. On a program or erase, corrected high counts as ok and
uncorrectable as a failure. Reconstruction requests carry the read's source
and context, the sector's address and handle, and ``die_failed = 0``.

A completion on a way with no command outstanding (or a way past the build)
is taken, logged as error 12 with ``{channel, way}`` in ``info``, and dropped.
The assertion ``mdn_sched_issue_no_spurious_cpl`` fires for it.

Failure counting and failed dies
--------------------------------

A completion with an uncorrectable, program-failure or erase-failure status
adds one to the die's failure count, which saturates at 255, whatever the
sectors in its mask. Any other completion clears it.
Drained commands do not count. When the count reaches ``cfg.fail_threshold``
the die becomes failed: ``die_failed_mask_o`` sets, ``die_fail_evt_o``
pulses once with ``die_fail_evt_die_o``, and error 8 is logged. A threshold of
0 never fails a die. ``die_declare_valid_i`` fails a die at once without an
event. A failed die stays failed until reset.

``die_excl_mask_o`` is the failed mask together with the excluded dies. A
failed program of any kind excludes its die from the cycle after its state
stage, before its ``prog_cpl_o`` leaves. Only ``die_clear_valid_i`` and
``die_declare_valid_i`` lift the exclusion, and a failure in the same cycle as
a clear wins. Programs that complete ok leave it set, because the rewrite, pad
and summary pages of the superblock that saw the failure often land on the
same die before the next superblock opens. Erases do not touch it, and
``die_clear_valid_i`` does not clear a failed die.

A failed die gets no new commands. A dispatch chosen before the die failed
still goes to the channel, and its completion is processed as usual. Queued
and later commands are drained one per operation:

=================== ===========================================================
Command             Drain output
=================== ===========================================================
Host read           one ``recon_o`` with ``die_failed = 1``
Address read        ``addr_cpl_o`` ``RD_UNCORR`` with ``uncorr_mask`` = its
                    sectors, and one ``recon_o`` per sector with
                    ``die_failed = 1`` unless the source is ``RSRC_RECON``
Program             ``prog_cpl_o`` ``PS_DIE_FAIL``, record freed
Erase               ``erase_cpl_o`` with ``ok = 0``
=================== ===========================================================

A host read of a failed die that matches a record or rewrite entry is still
forwarded.

Reads held for reconstruction
-----------------------------

The reconstruction unit takes a request only while one of its contexts is
free, and a context is freed only when the member reads it sent through this
unit complete. A completion or drain that waited for room in the two-entry
reconstruction queue would therefore block those member reads. The front
end and GC take read completions only while their map traffic moves, and a
completion that waited for them would keep its die busy, with the programs
queued behind the read and the records they hold. No completion or drain
waits for any of these queues.

The output stage sends a read's completion (``host_cpl_o`` or
``addr_cpl_o``, with ``refresh_o`` for a corrected-high read) and then its
reconstruction requests. Each goes at once only when its queue has room and
no held read owes the same queue (host completions, address completions or
reconstruction requests). What cannot go is kept: the read keeps its
read-pool entry and is marked held, with flags for an owed completion, an
owed refresh and a drained read. An address entry also keeps its failed
sectors and whether requests remain after its completion. A host entry reads
one sector, which is the failed one, and owes either its completion or its
request. The error entry always leaves at once.

The issue stage takes a held read as an operation of its own, from one of
three heads, which take turns: the next held host completion, taken round
the host entries, the next held address completion, taken round the address
entries, and the next held read whose completion has left and whose
requests remain. Each head is taken only when its queues have room for the
operations in flight, and is picked again a cycle after it leaves. A
completion operation reads the entry and sends the completion that the read
would have sent at once, and frees the entry unless requests remain. A
request operation reads the entry and the die kept in its link, sends one
request per failed sector with the same fields the read would have sent at
once (``die_failed`` = 1 for a drained read), and frees the entry. Held host
reads go first among the requests, taken round the host entries starting
after the one taken last. A held GC or rebuild read is taken round the
address entries in the same way, once no host read waits for its request or
16 host reads have been taken since the last address entry. A held host read
therefore waits for at most 255 other host reads and 16 address entries, and
a held address entry for at most 31 others and 16 host reads before each of
them. Host reads go first because the interface guide bounds their
completion time, while an address entry can send four requests, each of
which takes a reconstruction. A new read is held whenever a held read owes
the same queue, so it never goes ahead of a held one.

A held read stays in the read pool, so the pool limits the held reads. The
member reads of a reconstruction must always find an entry, or the held reads
would never leave:

* Member reads arrive on a port of their own (``recon_rd_valid_i``), so no GC
  or rebuild read waiting at the address port stands in front of them.
* Host reads have entries of their own, so they never take an entry that a
  member read needs.
* GC and rebuild reads hold at most 30 of the 32 address entries, so the
  last 2 are only ever taken by member reads. A failed member read sends no
  reconstruction request, so a member read is held only for its address
  completion, which waits for the address completion queue alone.

``die_fail_count_o`` shows the failure count of the die that ``die_sel_i``
named in the previous cycle, so a register read in the access phase after a
``DIE_SELECT`` write sees the new die. A change of ``die_sel_i`` takes the issue
slot of its cycle, and the output comes from the state stage in the next
cycle and from a register after that. The register follows every operation on
the selected die, two cycles after the issue stage takes its channel
completion from the completion queue. A
selection past the build's dies is not read.

Error log
---------

Errors go to a four-entry queue in front of ``err_o``. A completion that needs
two entries (a failure that also fails the die) keeps the second in a holding
register. When the queue is full an entry is dropped and counted in an
internal counter. Codes 12 (completion with no command outstanding) and 13
(rewrite queue full) are not yet in the package's ``err_code_e``.

Rates
-----

The pipeline runs one operation per cycle, and a read costs three: its
intake, its dispatch and its completion. The unit test loads four host reads
on every die with a 40-cycle channel latency, no backpressure and no other
traffic, and measures 0.279 dispatches per cycle across all channels in the
default build. The architecture's figure of one dispatch and one completion
per cycle is not reached, because the die state has one read port and one
write port. At NAND latencies of tens of microseconds the queues need far
less than this. At 2,000,000 host reads per second over 128 dies a read
arrives every 266.5 cycles and takes three operations, so the pipeline is
busy about 1 % of the time, and dispatch and completion need no paths of
their own.

``idle_o`` is high when the input queues, intakes, pools, parked and held reads,
owed reports, outputs and channel queues are empty and no die has a command
outstanding. Entries held for a rewrite do not keep it low.

Reset
-----

Every control flop is reset. Queued and outstanding work is lost, and the
RAM contents are ignored until written. The input queues and intakes are not ready
during reset or in the first cycle after it.

Verification
------------

The unit testbench (``dv/tests/sched``) drives every port with random gaps,
applies random backpressure to every output and to the channel command ports,
and models the channel sequencers with random latency, one command per die
and injected uncorrectable, corrected-high, program-failure, erase-failure and
whole-die faults. Its reference model checks that every request is
dispatched or answered exactly once, the dispatch order rules above per die,
forwarding and parking against the records' lifetimes, completion routing,
failure counting, the masks, ``idle_o`` and, in every cycle, the failure count
of the die selected in the cycle before. It sends pending-program lookups in
a fifth of the cycles, mostly of recently programmed pages, and checks each
answer against the model: a page whose program was taken at its port by the
cycle of the lookup and whose completion was not yet taken from its channel
queue when the answer came must be pending, and a page whose every program
completed by the cycle of the lookup must not be, whatever the status and
whether or not the report has left. ``pend_rsp_program`` must equal
``pend_rsp_pending``. The run has directed cases, random
traffic, a reset in mid-traffic with requests waiting in the first cycle
after it, a phase with long NAND latency that fills every pool limit, and the
dispatch-rate measurement. One directed case fails a pad program, checks that
a good program on the same die leaves the die excluded, fails two more and
then switches ``die_sel_i`` between that die and another 40 times while reads
keep the other dies busy, reading the count in the cycle after each switch.
Another directed case holds ``recon_ready_i`` low while uncorrectable reads
fill the reconstruction queue, then declares a die failed with host and
rebuild reads queued on it, and sends reconstruction reads, host reads and
programs. It checks that every request finishes except those whose only
output left is a reconstruction request, and that reconstruction reads and
good reads completed meanwhile. After ``recon_ready_i`` is released every
request must come out exactly once with its fields. In the default build
with seed 1, 41 reads waited for reconstruction at the end of the held phase
(``make test TESTS=sched_default``). A separate run (``sched_held_many``) fills
the read pool with failing host reads, sends 48 failing GC and rebuild reads
with ``recon_ready_i`` low, and checks that 16 reconstruction reads sent after
them complete while the port stays low.
The bench watches the pops of the input queues
and intakes inside the unit, because the queue rules apply from the cycle a
request leaves them. A popped program or parity program must be the oldest
one the bench sent for its die. The test manifest lists the runs in the
default, proof and wide builds, some from a random start state.
``sched_parity_stream`` keeps two host reads and one parity program waiting
on one die and queues a GC data program there 8 times for each
``read_burst`` of 1, 2, 4 and 8. Apart from the order checks above, it counts
the reads and parity programs that reach the channel between the GC program's
entry and its dispatch, and fails a count above ``read_burst``. In seeds 1
and 2 of the default build each count reached ``read_burst`` exactly. The
scheduler before parity programs left the program queue fails it, with the GC
program still waiting after 98 read and parity dispatches.
``sched_rewrite_full`` fails one data page more than the rewrite queue holds
while the rewrites are held, and checks that exactly one error 13 is logged,
that the reads of the queued pages are forwarded and that the read of the
last page is not. ``sched_prog_queue_full`` keeps the program completion port
ready in one cycle of ten while 96 programs complete close together.
``sched_pend`` fails four data pages while the allocator model holds their
rewrites, and looks each up three times while two other programs stay on
NAND. Every lookup of a failed page must be answered not pending, every
lookup of the two programs pending, and host reads of the failed pages must
still be forwarded from the rewrite queue. It then holds the program
report, host completion, address completion and erase completion ports
while a read, then two programs, completes on each of up to 24 dies, and
four erases complete. A die's programs reach NAND only after its read's
completion has been processed, so every program completes only if no
completion waits for a held port. Every completion must be taken from its
channel queue within 5,000 cycles with the ports held, no report may leave,
and a lookup of every program's page must be answered not pending. After the
release every report and completion must come out exactly once with its
fields. In the default build with seed 1, 48 programs completed with the
ports held and 50 lookups of completed programs were answered not pending
before their reports. ``sched_chan_turns`` fills the command queues of two
channels while they take no command, the second channel last, and queues a
read on a third die of each. Both dies become ready in the cycle that both
channels take a command again, after cycles with no die ready, and the read
of the channel that was not dispatched last must reach its channel first.
The bench fails a run in which requests are open and
no output transfer has been made for 20,000 cycles, well before its
2,000,000-cycle limit.
