Map cache
=========

The map cache (``mdn_mapc``) keeps recently used lines of the L2P table on
chip and serves lookups, updates and conditional updates for the front end,
the allocator, garbage collection and rebuild. The four requesters reach it
through ``mdn_map_arb``, which grants one request per cycle round robin,
writes the port index into ``req.src`` and routes each response back by
``rsp.src``. The order in which the arbiter grants requests is the order in
which the map cache applies them to a line. During a clean pass the arbiter
passes over a modifying request that must wait for a write-back entry (see
`Clean passes`_).

A line is 32 bytes and holds the entries of eight consecutive LBAs. The cache
has ``CacheLines`` lines in four ways, so ``CacheLines / 4`` sets. The set of
an LBA is ``lba[SetIdxW+2:3]`` and its tag is the rest of ``lba[31:3]``.
Replacement is a three-bit pseudo-LRU tree per set. The cache is write-back.
An update marks its line dirty, and a dirty line reaches DRAM only when it is
evicted or cleaned, and then only once none of its entries names a page
whose program is still pending (see `Pending programs`_).

==================== =========================================================
Module               Job
==================== =========================================================
``mdn_map_arb``      Round-robin arbiter of the four requesters, which holds
                     back a modifying request until it can copy its line
``mdn_mapc``         Pipeline registers, tag and data arrays, miss parking
                     and the DRAM read queue
``mdn_mapc_issue``   Chooses the operation of the cycle
``mdn_mapc_tag``     Tag compare, victim choice and the action of the tag
                     stage
``mdn_mapc_mshr``    Miss status registers
``mdn_mapc_replay``  Replay lists of the requests waiting on a miss
``mdn_mapc_wb``      Write-back buffer, pending-program check and DRAM
                     writes
``mdn_mapc_fill``    DRAM read data into fill lines
``mdn_mapc_out``     Entry update of the last stage, response and valid-count
                     queues
``mdn_mapc_copy``    Visited flags of a clean pass, and the sets in which a
                     change may need a copy
``mdn_mapc_status``  Clean passes and their walk, error log and lookup and
                     miss events
``mdn_mapc_pkg``     Internal types
==================== =========================================================

Operation
---------

Every request enters a seven-stage pipeline. Fills, replays and clean steps
use the same pipeline, so one array access schedule covers all of them.

===== ===================================================================
Stage Work
===== ===================================================================
S0    Choose one operation, read the tag word of its set, and for a fill or
      a replay read the head of its replay list.
S1    Register the tag word. Compare the line with the 16 MSHR lines and
      the two write-back lines. Add the line offset to ``L2P_BASE``.
S2    Compare the four tags. Decide hit, merge, new miss, fill victim,
      clean way or copy. Allocate an MSHR and push the DRAM read. Update the
      pseudo-LRU bits and the visited flags.
S3    Write the tag word (new line, dirty bit set or cleared). Read the data
      word of the hit way or of a dirty victim.
S4    Register the data word, or the fill data. Move a dirty victim, a
      cleaned line or a copied line into the write-back buffer.
S5    Select the entry, compare it with the expected value, build the new
      line, and push the response and the valid-count change.
S6    Write the data word.
===== ===================================================================

The issue stage takes, in this order of priority, a fill from DRAM, a fill
from the write-back buffer, a replay, a new request and a clean step.

A lookup or update whose line is in the cache (and has no MSHR) completes in
the pipeline. A request whose line has an MSHR is appended to that MSHR's
replay list, even when the line has already been installed, so that replays
always go before newer requests to the line. A request that finds neither
takes a free MSHR and one entry of the replay queue, and a two-beat read of
``L2P_BASE + line * 32`` is issued with the MSHR index as AXI ID. A miss to a
line that sits in the write-back buffer takes an MSHR as well, but its fill
copies the line from the buffer and no DRAM read is issued.

When the line arrives, the fill operation picks a victim way (an invalid way,
else the pseudo-LRU way, else any way not held by a line that still replays),
installs the line and applies the first request of the list in the same
pass. If that was the only request, the MSHR is released as the fill issues.
Otherwise the MSHR keeps the way locked and the remaining requests follow as
replay operations, one per issue, and the last one releases the MSHR.

When every MSHR is busy, a new miss waits in a one-entry park register with
its decision and its replay entry already made, and it takes the first MSHR
that is released, in the cycle after the release. The request input stalls
while the park register is full and the MSHRs are all in use. A parked miss
holds no write-back entry. When it takes its MSHR, it copies its line from
an entry that has not been written yet, and reads DRAM otherwise.

Write-back buffer
-----------------

Two entries hold evicted or cleaned lines until DRAM has acknowledged their
write. All writes use AXI ID 0 and the block sends one burst (address and
two data beats, full strobes) at a time. A line has at most one entry. When a
line that was refilled from its entry is evicted again before the write
response, the new data replaces the entry's data and the line is written
once more after the response, so two writes of one line are never
outstanding together. An entry is released on a good write response unless a
miss is still being filled from it.

Pending programs
----------------

The L2P table in DRAM may name only pages whose program the scheduler has
completed, because a reset ends the programs in flight and the table is
loaded again after it. A page's map updates are made as soon as the
scheduler holds its program, so a dirty line can name a page that is still
being programmed. Every write-back therefore passes a check before its
burst.

When a line enters a write-back entry, the entry looks up each of the
line's eight entries that is mapped (not unmapped, not lost, die within the
build) on ``pend_req`` and counts the answers on ``pend_rsp``. The
scheduler answers pending for a page that holds one of its die's two
records or waits in a program intake (see the scheduler guide,
Pending-program lookups). A failed data page is answered not pending once
the scheduler has processed its failure, so a line written before the
rewrite's map update names the failed page, and no entry waits for a
rewrite. One entry is checked at a time, one lookup a
cycle. An entry whose lookups all missed is cleared and may send its burst.
An entry that met a pending page waits and is checked again after 64
cycles. A merge into an entry starts its check again, and a burst carries
both beats as they were when it started, because a merge may rewrite the
entry under the burst.

A write-back entry that waits is freed only by a program report, so while
one waits these rules keep the cache from waiting on it:

* The clean walk is not urgent while every entry waits so or is held for a
  copy (see `Clean passes`_), so new requests still go ahead of its steps.
* A fill from DRAM or from another entry that finds no free entry takes a
  way of its set that needs no write-back (invalid or clean, and not locked
  by a replay). A flag per way beside the tag array, written with every tag
  word, tells the issue stage which ways these are.
* A fill from DRAM whose set has no such way is sent back to DRAM and its
  line is read again, as after a read error but with no log entry, so that
  no fill waits at the head of the fill queue, which would stop the DRAM
  read channel that the map cache shares with other units.
* A miss whose line sits in an entry that waits is not filled from it, so
  no newer entry joins the line and the entry waits only for the programs
  it names, also under steady overwrites of the line. While a lookup heads
  the miss's replay list it is answered from the entry's copy of the line
  (``ACT_PEEK`` in S2, the line taken from the entry in S4), and the next
  request moves up. An update at the head waits until the entry has been
  written, with the requests behind it. Host reads of a held line
  therefore keep no lookup of the front end waiting for a program.

The hold is safe only because every pending answer comes from a program in
flight. Were a failed page that waits for its rewrite answered pending, the
rewrite's conditional update could queue behind a lookup of the held line,
and the lookup, answered from the entry after the scheduler had dropped the
failed page, would send a host read to it. The scheduler marks the answers
that a program gives with ``pend_rsp_program``, and the map cache only
checks with an assertion that the flag equals ``pend_rsp_pending``.

Clean passes
------------

A clean pass writes to DRAM every line that is dirty when the pass starts,
with the entries it held then or newer ones, while map traffic goes on.
Firmware asks for a pass with ``clean_i`` (``MAP_CLEAN``), and the GC unit
asks with ``clean_pass_req_i`` before each erase (see the GC unit guide,
Erase). One pass runs at a time. While none runs, the map cache takes up the
asks that wait, and the pass starts once every modifying request that the
arbiter granted until then has reached its line. One pass serves every ask
taken up before it started. ``clean_pass_start_o`` pulses in the cycle in
which a pass starts, and ``clean_pass_end_o`` in the cycle in which it ends,
never in the same cycle. A ``clean_i`` taken after the asks were taken up
waits for the next pass. ``clean_busy_o`` is high from the cycle after
``clean_i`` until the end of that pass, and stays low through passes that
only GC asked for.

The arbiter stamps every request with a generation bit, which the map cache
flips in the cycle in which it takes up the asks, and the request keeps the
bit in the pipeline and on its replay list. The map cache counts the
modifying requests of each generation from their grant, which it registers
first, until the tag stage applies them to their line, as a hit, a replay
or the first request of a fill. The pass starts when the count of the
generation before is zero and no grant of it waits to be counted, in the
same cycle if that holds already. Every modifying request granted up to the
cycle in which the asks were taken up has then changed its line in the
cache, also one whose miss was waiting for a line read, an MSHR or the park
register, and the walk, a copy or an eviction of the rules below writes
that line. The wait lasts as long as the slowest of those requests takes to
reach its line: one line read, or several while write-back entries wait for
programs and its fill finds no way (see `Pending programs`_). It holds no
request back and is not part of the bound below. The count of the
generation before only drains, and the asks are taken up again only after
the pass has started, so one bit tells the generations apart.

Each way has a visited flag, and every flag is cleared in the cycle in
which a pass starts. The walk goes through the sets in order and copies
each way that is dirty and not visited into the write-back buffer, leaving
the line in its way, now clean and visited. While the walk is on, from the
start of the pass until its last step has left S4, the tag stage marks the
ways that the operations change or install:

* A modifying request (an update, or a conditional update whatever its
  compare gives) that hits a dirty way not yet visited first moves the line
  as it was into a write-back entry, exactly as a walk step does, and then
  changes it. The way stays dirty and is visited.
* A modifying request that hits a clean way marks it visited, because DRAM,
  or a write-back entry that the pass waits for, holds its entries of the
  start.
* A line installed from DRAM or from a write-back entry is visited,
  because no request from before the start is left to change it.
* A dirty way not yet visited that a fill evicts goes into a write-back
  entry as before.

A request carries a flag that is set when the walk was on as the arbiter
granted it. A request granted before the walk began, which can only be one
granted while the pass waited to start, changes a dirty way without a copy
and leaves it to the walk, because its pages were accepted before the pass
started. A request granted during the walk of an earlier pass reached its
line before this pass started, so the flag needs no pass number, and a
modifying request with the flag set that reaches its line during a walk
belongs to that walk's pass. Every line that the pass writes therefore
holds only entries of before the start, and it waits only for programs
accepted before then.

A copy needs a write-back entry. The map cache tells the arbiter the sets
that hold a dirty way not yet visited (every set for two cycles after the
start, while the dirty bits of earlier operations settle), and the arbiter
passes over a modifying request to such a set until the map cache offers
it an entry. One entry is offered at a time, ahead of fills and walk steps,
and the request that takes it carries it to the tag stage, which gives it
back if no copy was needed. Lookups, requests to other sets and the other
requesters go ahead meanwhile, and the requests of one requester keep their
order. A modifying replay of a line installed before the pass started takes
an entry when it issues, and its MSHR holds back no other replays while no
entry can be had.

While the walk is on, the pass also keeps the entries free of lines that
could make it wait for later programs:

* At most one entry takes a dirty line that the walk has visited, whose
  entries can name pages accepted after the start. While one does, or such
  a fill is in flight, other fills take a way that needs no such write-back,
  a fill from DRAM with no such way reads its line again, a fill from an
  entry not yet written waits, and a fill from a written entry reads its
  line from DRAM instead, which frees the entry.
* A fill does not evict a dirty line whose entry still holds the line as the
  pass needs it, so that no newer entries join that entry.

An entry that took a visited line is not owed to the pass. When the last
step has left S4, each other write-back entry that holds a line not yet
acknowledged is marked as owed. An owed entry is paid by the first good
write response to a burst that carried its data at that moment, and the
pass ends when no entry is owed. Until an owed entry's burst has started, no
fill evicts a dirty line into it. Lines that leave the cache later do not
hold the pass.

The walk visits each way of a set once. A step copies the lowest dirty way
not yet visited at or above the walk's way cursor, found in S2, and the walk
moves to the next set when no such way is left above it. A set therefore
takes at most four steps, and a pass at most ``CacheLines``, however often
the traffic dirties lines behind the walk. A step has the lowest issue
priority. When the walk has waited 15 cycles without issuing a step it
becomes urgent, and new requests wait until its step issues. Fills and
replays still go ahead of the step, but no new miss is made while it waits.
The walk is urgent only while some write-back entry neither waits for a
program nor is offered to a copy or held for one. A held entry frees only
once its request issues, which may wait behind the new requests, so the
step takes the other entry.

While the walk is urgent, a fill that needs a write-back entry (a fill from
DRAM, or a fill from the buffer that does not reuse its own entry) issues
only when a second entry stays free. The step therefore takes the first
entry that frees, and it does not wait for the write-backs of the fills
already admitted, which under misses that each evict a dirty line would
cost several write responses a step. The fills wait for the step in turn,
but the step needs nothing from them. An entry frees on a write response,
and an entry held for a miss is released by that miss's fill, which reuses
the entry once its write has been answered and needs no other. The two
cannot wait on each other.

With no DRAM error, with ``rsp`` and ``vc`` taken within a few cycles and
no entry waiting for a program, a pass ends within

``T = CacheLines * (216 + T_R + 2 * T_W) + 2 * T_W``

cycles of its start. ``T_R`` is the longest DRAM read response time, from the address
handshake to the last beat. ``T_W`` is the longest write response time,
from the cycle in which the map cache raises ``aw_valid_o`` to the
response, so a wait for ``awready`` or for the block's DRAM write arbiter
counts in it. Each step waits at most 15 cycles before it becomes urgent,
then for the fills and replays already admitted that need no new write-back
entry (at most 16 fills and 32 replays, four cycles apart when they share a
set, and the slowest line read still outstanding), for its set to leave S1
to S3, and for a free write-back entry (two write responses, each after a
check of at most 16 cycles, which is taken to be shorter than a write
response). The owed entries then take at most two more write responses.
With 120-cycle reads and writes ``T`` is 295,152 cycles in the default build
and 37,104 in the proof build.

With each pending-program lookup answered within four cycles, a pass ends
within

``T_pass = T + T_P + 128``

cycles of its start, whatever the map traffic. ``T_P`` is the longest time
from the scheduler's acceptance of a program to its report (the program
time plus the time the program waits in its die queue). Every line that the
pass writes names only pages of programs accepted before the start, so all
its program waits end by ``T_P`` after the start, together. An entry that
met such a page is checked again 64 cycles after its check, and a check
takes at most 16 cycles, so 128 cycles after the last of those reports
every entry of the pass has been checked clear, also when a check in
progress at the report and the other entry's check come first. From then on
no entry that the pass relies on waits for a program. At most one entry
holds a visited line, which may wait for a later program, and the other
entry serves the steps, copies and evictions owed to the pass. These are at
most four a set, and each holds the entry for one check and one write
response, as a step of ``T`` does, so the rest of the pass takes at most
``T``.

Note that a pass reads no DRAM and holds no way, MSHR or fill. Its progress
depends only on the issue slots, the write-back entries, the program reports
and the DRAM write responses, none of which waits for an erase. The wait
before its start depends on the line reads of the requests it covers as
well, which wait for no erase either. A failed write is written again, so
write errors lengthen a pass without limit.

Storage
-------

=============== ============ ===============================
Array           Bits         Default build
=============== ============ ===============================
Data            lines x 256  2 x ``fakeram7_256x256``
Tags            sets x 96    8 x ``fakeram7_64x25``
Replay records  32 x 90      2 x ``fakeregfile_32x46``
=============== ============ ===============================

A tag word holds ``{valid, dirty, tag}`` for each of the four ways, way 0 in
the low bits. The RAM wrapper builds the 128 x 96 tag array from two rows of
four ``fakeram7_64x25``, which leave fewer bits unused than two
``fakeram7_128x64``. The default build uses twelve macros (17.92 KiB). The
proof build (64 lines) uses one ``fakeram7_64x256`` for the data, five
``fakeram7_64x25`` for the 16 x 108 tag words and the same two register
files.

A replay record holds the source, context, new entry and expected entry
(90 bits). The operation code, the entry index within the line and the
generation bit stay in flops beside the list links, which is what lets the
record fit two
``fakeregfile_32x46``. Everything else is flops: the MSHR table, the list
heads, tails and links, the pseudo-LRU bits (3 bits per set), the write-back
buffer (2 x 256 bits) with its owed flags, the pass state (set and way
cursor, a 4-bit wait count and six flags), the fill queue (2 lines, each
with its MSHR's set and the key of its first request), and the response
(8 x 62 bits), valid-count (8 x 26 bits) and read-address (4 x 52 bits)
queues, the flags of the ways that need no write-back (``CacheLines``
bits), the second beat of the burst in flight (128 bits) and the
pending-program check (the entry, its position, the answers owed, one
lookup register and a 6-bit wait count per entry). For the pass there are
the visited flags (``CacheLines`` bits), a flag and the way of its line for
each write-back entry, a flag for each MSHR whose line was installed before
the pass, the generation bit with a 6-bit count of modifying requests for
each generation and the registered grant, and the copy offer. No flop array exceeds 1 Kbit.

A trial synthesis of the map cache alone in the default build at the slow
corner, before layout, gives about 33,400 cells, 7,000 of them flops, and
meets the 1,876 ps clock with 19 ps to spare by the synthesis estimate of
the layout. The arbiter alone gives 1,900 cells and meets it with 10 ps to
spare. The macros are not counted.

Rates
-----

============================================== =============================
Traffic                                        Rate
============================================== =============================
Lookups hitting different sets                 one per cycle
Updates hitting different sets                 one per two cycles
Requests to one set                            one per four cycles
Lookups missing, 120-cycle DRAM, no stalls     one per 7.75 cycles (measured)
The same with a clean pass asked for every     one per 7.75 cycles (measured)
400 cycles on average
============================================== =============================

An operation that writes the tag or data array blocks the issue slot three
cycles after its own, because its tag write and data write fall on the tag
read and data read of the operation in that slot. An operation of the same
set issues at the earliest four cycles after the one before it, which lets it
see that operation's tag write, data write, visited flags and list changes
without a bypass.

The miss rate is bounded by the MSHR loop, shared by 16 MSHRs. It takes
124 cycles from one read address handshake of an MSHR to the next: 120 to the
first beat, one for the second beat, one in the fill queue, one for the
release of the MSHR by the fill issue, and one for the read address that the
parked miss pushes when it takes the MSHR.

Stalls
------

Nothing is lost when a resource runs out. These are the cases in which the
request input stalls, from the most to the least common.

* All 16 MSHRs are busy and a miss is already parked.
* A clean pass has waited 15 cycles for an issue slot, and its step has not
  issued yet.
* During a pass the arbiter passes over a modifying request to a set that
  may need a copy until an entry is offered to it. The request input does
  not stall for it.
* The 32-entry replay queue cannot take every request that might still miss
  in S1 and S2.
* The response queue or, for an update, the valid-count queue cannot take
  the answers of the operations already in flight. Fills and replays stop as
  well, so backpressure on ``rsp`` or ``vc`` backs up the DRAM read data.
* Another operation of the same set is in S1 to S3, or the operation in S3
  writes an array.
* The four-entry read-address queue cannot take the addresses that the
  misses in S1 and S2 and the parked miss might push, which happens only
  while DRAM holds ``arready`` low.
* A fill cannot issue while both write-back entries are busy (it might evict
  a dirty line), while only one is free and the clean walk is urgent, or
  while all four ways of its set are locked by lines that still replay.
  While an entry waits for a program, a fill takes a way that needs no
  write-back instead, or its line is read again (see `Pending programs`_).
* A fill from a write-back entry that waits for a program waits with it,
  unless a lookup heads its list, which is answered from the entry.

After reset the tag array is cleared one set per cycle, so ``req_ready_o``
stays low for ``CacheLines / 4`` cycles (128 in the default build).

Rules for verification
----------------------

These rules complete the interface specification for this unit.

* Requests to one line are applied, and answered, in acceptance order.
  Answers to different lines can pass each other, and a hit can pass an
  older miss.
* A valid-count change is pushed in the same order as the response of its
  update. An update that writes the value already held sends none.
* A change carries only the block number (the superblock) of the old and of
  the new entry, each with a flag that is set unless that entry is unmapped
  (``0xFFFF_FFFF``) or lost (``0xFFFF_FFFE``).
* When a line read returns ``SLVERR`` or ``DECERR`` on either beat, the data
  is dropped, the error is logged and the same MSHR reads the line again.
  The requests on its replay list keep waiting and are answered from the
  data of the first good read, so ``rsp.error`` is never set. A DRAM that
  keeps failing therefore stalls the requests of that line, and later the
  whole map cache. *Map cache ordering protocol*, section Design rules
  (``RULE_READ_ERROR_RETRY``), gives the reason: an update has been retired
  by its requester when it is accepted, so answering it with an error would
  lose it.
* A failed write is logged and written again until DRAM accepts it. The
  entry keeps serving misses to its line meanwhile, and ``clean_busy_o``
  stays high.
* Each failed read or write burst produces one error log entry with
  source 1 (map cache), code 4 (AXI) and ``info[28:0]`` set to the line
  number (``lba[31:3]``). ``info[31]`` is 1 for a write and 0 for a read. If
  the port is still busy with the previous entry, the new one is dropped
  and a sticky drop flag is set.
* DRAM must not interleave the beats of two read bursts. The block checks
  this with an assertion.
* ``clean_i`` is a one-cycle pulse and is ignored while ``clean_busy_o`` is
  high. It runs a clean pass (see Clean passes). When ``clean_busy_o`` falls,
  every entry that a modifying request granted by the arbiter no later than
  the cycle of ``clean_i`` left, or that an update answered before the pass
  started left, is in DRAM, with that value or a later one, and its write
  has been acknowledged. Map traffic may go on meanwhile. Lines that it
  makes dirty during the pass may stay dirty, so stop map traffic first for
  a table in DRAM that is current at the end.
* During a pass a modifying request can wait at its arbiter port for a
  write-back entry until an entry of the pass has been written, which can
  take until the programs accepted before the pass have reported. The
  arbiter still takes the requests of the other ports.
* ``clean_pass_req_i`` stays high from the request until a pass starts
  (``clean_pass_start_o``). Every entry that an update answered before the
  request rose left is in DRAM, with that value or a later one, when that
  pass ends (``clean_pass_end_o``). If no other ask was waiting for a pass
  to start when it rose, the same holds for every modifying request
  granted no later than the cycle in which it rose.
* ``evt_lookup_o`` pulses once for every accepted request (of any kind) and
  ``evt_miss_o`` once for every accepted request that did not find its line
  in the cache.
* A reset drops everything in flight. The DRAM must drop its outstanding
  responses with it.
* No write burst carries an entry whose lookup on ``pend_req`` was last
  answered pending, and every burst carries the line as it was when its
  lookups were answered. ``pend_rsp`` answers the lookups in order, one
  answer for each, with no backpressure.

Testbench
---------

The unit testbench (``dv/tests/mapc``) drives the arbiter and the map cache
together. Four requesters send random lookups, updates and conditional
updates on a few hot sets (same-line and same-set collisions, evictions) and
on a wide range, with random idle cycles. The DRAM model answers reads out of
order across IDs with random latency, delays write responses, applies random
backpressure on every channel and injects read and write errors. It flags a
read of a line whose write is outstanding and two outstanding writes of one
line.

The reference is a flat L2P model. Requests are recorded at acceptance, and
each answer is checked when every older request to its line has been
answered, against the model value in acceptance order. Any error answer is a
failure, and every failed line read must be followed by a good one.
Valid-count changes are reduced to their superblocks and mapped flags and
matched as a multiset. After every phase the test
stops traffic, pulses ``clean_i`` and compares the DRAM image with the
model.

Two short tests check timing rules that the model does not see.
``mapc_plru`` updates six lines of one set in random order, one request at a
time, so that every eviction writes back a dirty line. A three-bit
pseudo-LRU tree over four ways never evicts either of the two lines used
last, whatever ways the lines occupy, so the test fails an eviction of one of
them. ``mapc_clean_load`` dirties 64 lines and cleans while a hit arrives
every other cycle. Half of the issue slots are free, so the walk must take
them and finish within one step a set of at most five cycles (a free slot
and its set leaving S1 to S3) plus the 64 write-backs through the two
entries at 30 cycles each, 1,600 cycles in the default build. A walk that
passes up free slots takes longer.

The testbench answers the pending-program lookups two cycles after they
are taken. With ``+pend_pct=N`` each answer is pending N times in a
hundred, which holds write-backs back, fills lines that keep their dirty
ways and reads lines again, and the DRAM image must still equal the model
after each clean. Without it every page has reported. The manifest runs
leave it at 0, because a held write-back has no bound. With
``+prog_time=N`` the tests that name new pages give each of them a program
that reports between N/2 and N cycles after the request that names it was
made, and the lookups are answered pending until then. Every write burst is
checked against this model, and one that carries a page whose program has
not reported fails the test. ``+fresh_pct=N`` lets N in a hundred of the
random updates name new pages. ``mapc_random``
passed seeds 1 to 3 with ``+pend_pct=10`` and seeds 1 and 2 with
``+pend_pct=40``, and ``mapc_proof_random`` seeds 1 to 3 with
``+pend_pct=30``, with most line reads of the wide-range phase sent again.

With ``+pass_gap=N`` the testbench asks for clean passes as GC does, on
average every N cycles, with up to four asks waiting. Each ask keeps a copy
of the model, and when the first pass that started after the ask has ended,
every entry in the DRAM image must hold its value of the copy or a value it
took after the ask. An ask made while a pass runs, or while no other ask
waits, keeps the model in grant order, with every update granted before it
applied, and a value it took after the ask is one granted after it. An ask
made while another waits keeps the answered values. Without DRAM errors
and random pending answers each pass must also end within ``T_pass``, with
each DRAM latency doubled for the random backpressure and ``T_P`` equal to
the program time of the model. The run prints the number of asks checked,
how many of them in grant order, the longest pass and the longest wait of
a start after its ask or after the pass before.

Two modes build the case that a pass exists for, map traffic that keeps
changing the lines the pass must write. ``pass_copy`` dirties 32 lines with
pages being programmed, asks for a pass a quarter of a program time later
and, while its walk runs, keeps updating the same lines with new pages and
looking them up. ``pass_steady`` sends updates of new pages (70 %) and
lookups over LBAs 0 to 399 from all four requesters while passes are asked
for one after another. Both check each pass as above and against
``T_pass``, taken with the model's read latency, the longest write response
time seen and the program time, and ``pass_copy`` also fails if no line was
copied or no write-back met a page being programmed.

============================= ======= ========= ======== ======== ==========
Test, seed 1                  Lines   Program   Bound    Longest  Longest
                                                         pass     start wait
============================= ======= ========= ======== ======== ==========
``mapc_proof_pass_copy``      64      4,000     26,036   3,614    2
``mapc_pass_copy``            512     4,000     178,804  5,697    2
``mapc_proof_pass_steady``    64      4,000     31,196   5,596    9
``mapc_pass_steady``          512     4,000     219,804  7,125    8
============================= ======= ========= ======== ======== ==========

The ``pass_trim`` mode builds the worst case of the write-back entries. The
four requesters send single-entry updates to unmapped, each to a line not
used before, and the DRAM has fixed latencies and no backpressure. Once the
cache is full of dirty lines, the test checks that the MSHRs overflow into
the park register and that at least 90 % of the fills evict a dirty line.
It then asks for passes as GC does and runs three of them back to back. The
bound is taken with the model's read latency and the longest write response
time seen, each pass must end within it, and no step may stay urgent longer
than one step's share of it (``216 + T_R + 2 * T_W``). The DRAM image is
compared with the model at the end.

================================ ========= ========= ========= ==========
Test, seeds 1 and 2              Bound     Longest   Longest   Longest
                                           pass      urgent    start wait
                                                     wait
================================ ========= ========= ========= ==========
``mapc_pass_trim``               297,716   69,486    127       3,977
``mapc_pass_trim_slow_write``    431,196   143,478   307       8,381
================================ ========= ========= ========= ==========

The start waits of this mode are those of misses that each wait for an MSHR
and a write-back entry. A pass of this mode can run with one write-back
entry for most of its walk: an update waiting at the arbiter holds the
offered entry while the request input is stopped by full MSHRs, and the
fills that would free them find no second entry.

The ``pass_granted`` mode builds the case of a pass asked for while
modifying requests granted before the ask still wait for their lines. It
dirties 32 lines in odd sets and holds write responses for 300 cycles, so a
walk that started at once would take about 5,000 cycles. It then sends an
update to a line of an even set whose read takes 1,500 cycles, and asks for
the pass once the update has been granted. In the second of every four
rounds a lookup of the line goes first and the update replays behind it. In
the third, 16 lookups of lines with 1,200-cycle reads hold every MSHR, so
the update's miss waits in the park register and its read takes 600
cycles. The fourth round asks as GC does, the others with ``clean_i``. When
the clean ends, every entry in DRAM must hold its value in grant order at
the ask, and the run fails if the line was read before the ask or not by
the end of the pass. A pass that started at once would install the line
during its walk, and DRAM would keep the entry of before the update in
every round.

The directed test contains each counterexample of *Map cache ordering
protocol*, section Directed tests, that concerns this unit. T11 and T12 need
the front end and are top-level tests.

===== ===================================================================
Case  How the testbench builds it
===== ===================================================================
T1    Lookup and update of an entry sent 0 to 7 cycles after the DRAM
      returned the line that a single update missed on
T2    Two misses into a full set, one with three requests on its list
T3    A lookup and an update of two lines of one set, filled back to back
T4    Lookups sent 0 to 9 cycles after the DRAM returned a line with two
      updates waiting
T5    18 misses in a row with 300-cycle reads
T6    Four dirty lines of one set evicted with write responses held for
      600 cycles
T7    A line cleaned, updated again and evicted while its first write waits
      400 cycles for its response
T8    A lookup of an evicted dirty line sent at 24 different delays around
      its write response
T9    Four requests on a line whose first read fails
T10   An evicted dirty line whose first write fails
===== ===================================================================

============================= ===================================================
Test                          Content
============================= ===================================================
``mapc_directed``             Protocol cases T1 to T10, miss then hit,
                              back-to-back updates of one entry and one line,
                              merged misses, a thrashed set with dirty victims,
                              every way held by replays, full MSHRs and replay
                              queue, replays ahead of a newer request, a line
                              evicted again while its write is in flight, clean,
                              reset with an access right after it
``mapc_random``               Three phases of random traffic with 2 % read and
                              write errors (hot sets, a reset in mid-traffic,
                              then a wide range), started from random flop and
                              RAM contents
``mapc_measure``              Uniform random lookups over the 32-bit LBA range
                              with fixed 120-cycle reads and no backpressure. It
                              prints ``MEASURE translation_cycles_per_lookup``
                              over 4,096 lookups after a warm-up of 256 and fails
                              above 8. A read of 120 cycles means that the first
                              beat is taken 120 clock edges after the address.
``mapc_pass_random``          Random traffic on hot sets and a wide range with
                              clean passes asked for every 3,000 cycles, each
                              checked and bounded. The longest pass of seeds 1
                              to 3 took 15,049 cycles, and the longest start
                              wait 2,137 cycles.
``mapc_pass_errors``          The same with 2 % read and write errors, checked
                              but not bounded
``mapc_pass_measure``         ``mapc_measure`` with clean passes asked for every
                              400 cycles
``mapc_pass_trim``            Misses that each evict a dirty line while passes
                              run back to back, with 120-cycle reads and
                              writes (see below)
``mapc_pass_trim_slow_write`` The same with 20-cycle reads and 300-cycle
                              writes
``mapc_pass_programs``        ``mapc_pass_random`` with half of the updates
                              naming pages that are programmed for up to
                              2,000 cycles
``mapc_pass_copy``            Passes beside changes of the lines they write
                              (see above)
``mapc_pass_steady``          Passes one after another beside steady updates
                              (see above)
``mapc_pass_granted``         Passes asked for while updates granted before
                              them wait for their lines (see above)
``mapc_proof_*``              The directed and random tests in the proof build,
                              and the pass tests (``mapc_proof_pass``,
                              ``mapc_proof_pass_programs``,
                              ``mapc_proof_pass_copy``,
                              ``mapc_proof_pass_steady`` and
                              ``mapc_proof_pass_granted``)
============================= ===================================================
