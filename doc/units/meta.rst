Metadata unit (mdn_meta)
========================

``mdn_meta`` keeps the superblock table, applies the valid-count changes of
the map cache, grants superblock claims, streams the table to GC, and moves
superblock records, P2L staging beats, summary pages and the table image
between DRAM, the buffer and the table. It is built from nine modules:

=================== ==========================================================
Module              Job
=================== ==========================================================
``mdn_meta``        Wiring, error collection and the error port
``mdn_meta_vc_buf`` Combining buffer for valid-count changes
``mdn_meta_table``  Table RAM, read-modify-write pipeline, scan pointer
``mdn_meta_image``  Table commands, image save and load, record marks of
                    superblocks left open, free count
``mdn_meta_sync``   Queue of table words written through to the image
``mdn_meta_count``  Valid counts of a load, read from the L2P table
``mdn_meta_scan``   Scan output and the minimum tree of the free candidate
``mdn_meta_dram``   DRAM port: P2L beats and queries, records, retired bits
                    and the table image
``mdn_meta_copy``   Summary copy from staging to the buffer
=================== ==========================================================

Superblock table
----------------

Each superblock has one 41-bit ``sb_entry_t``. Six entries share a 256-bit
word, with superblock ``6w + j`` in bits ``[41j+40:41j]`` of word ``w``. Bit
``246 + j`` holds the tag of entry ``j`` (see Table commands), and bits 255:252
are unused. Above 1 Kbit the table is split into two ``mdn_ram_sp``: a
bulk part of whole 256-word blocks and a tail with the remaining words,
which the wrapper builds from the macro that leaves the fewest bits unused.
A single wrapper of 683 words would be built from eleven 64-word macros at
about twice the area. Each word index selects one of the two parts.

=========== ====================== ========================================
Build       Superblocks, words     Storage
=========== ====================== ========================================
default     4,096, 683             2 x fakeram7_256x256 (512 words) and
                                   3 x fakeram7_64x256 (171 of 192 words),
                                   22 KiB
wide        4,096, 683             as the default build
proof       8, 2                   512 bits of flops
=========== ====================== ========================================

Every change to an entry is a read-modify-write of its word on the single
port. An operation passes four registered stages:

1. Accept: a round-robin arbiter picks one of claim 0, claim 1, erase result,
   flag 0, flag 1 and the head of the change buffer.
2. Locate: the word index is ``(sb x 2731) >> 14``, which equals ``sb / 6``
   for every index below 4,096, so no divider is built.
3. Read: the word is read. The slot (``sb - 6w``) is registered beside it.
4. Modify and write: the entry is updated and the whole word is written back
   in the same cycle.

The port gives priority to the write of stage 4. A free cycle then goes to an
operation read or to the scan, in turn. Because the scan always takes the
cycle after an operation read, two operations never overlap, and no forwarding
is needed. With operations waiting all the time, the port runs
read, scan, write, so an operation completes every three cycles and the scan
streams one word in three (two superblocks a cycle). With no operations the
scan streams one word, six superblocks, every cycle.

The operations change an entry as follows:

================ ===============================================================
Operation        Effect
================ ===============================================================
Valid count      ``valid_count`` += combined delta, modulo 2^20
Claim            Granted if ``state == from_state``, then ``state = to_state``
Flag             Sets ``refresh``, ``fail_flag`` or ``unprotected``
                 (flag value 3 changes nothing)
Erase ok         ``erase_count`` + 1 (it stops at 16,383), ``state`` free, the
                 three flags and ``left_open`` cleared. ``valid_count`` is left
                 as it is.
Erase failed     ``state`` unchanged, so the victim stays relocating until the
                 result that ends its erase. The die's bit of the record's
                 retired mask is set in DRAM and ``ERR_ERASE_FAIL`` is logged
                 with info ``{12'b0, die, block}``.
================ ===============================================================

GC sends one failed result for each die whose erase failed, and then one
ok result for the superblock once every member's erase has reported. The unit does not check that the
valid count is zero.

A claim port takes its next claim only after its response has been taken, so
each port has at most one claim in flight. Claims are applied in the order of
the accept stage, and each response appears the cycle after its claim is
applied, except that a granted claim from free to open is answered only once
its word has been written through to the image (see Image write-through). When both ports claim the same superblock from the same state, the
one accepted first is granted and the other is refused.

Valid-count changes
-------------------

A change from the map cache holds the superblock of the old and of the new
L2P entry, and a mapped flag for each, which is clear for an unmapped or
lost entry. It becomes a decrement of the old superblock when the old entry
was mapped and an increment of the new superblock when the new entry is
mapped, and a change within one superblock is dropped. The buffer has eight entries, each a
superblock and a signed 21-bit delta, and a change that hits an entry is added
to it. A change is registered in a one-entry input stage first and moves
into the buffer in a later cycle, while at least two entries are free. The
buffer drains one entry at a time, round-robin, into the accept stage. A
change that hits the entry drained in the same cycle stays in that entry as
its new delta, and the entry drains again later.
``vc_ready_o`` is low only while the buffer and its input stage hold seven or
more changes between them (and in the first cycle after reset), so a staged
change always finds room for two new superblocks. The deltas of one
superblock are applied in order, so the table count always equals a running
sum of the accepted changes.

Changes are accepted before the table is ready, and they wait in the buffer
until an initialization or load has finished. They are then applied to the
new table.

Free superblocks and the scan
-----------------------------

``free_count_o`` counts the free entries. An initialization sets it to the
number of superblocks, a load counts the free entries of the image, and every
operation that moves an entry into or out of the free state adjusts it in the
cycle its word is written.

The scan reads words 0 to ``SbWords - 1`` in order and wraps. It runs only
while the table is ready and no table command is running, and restarts at
word 0 after every table command. Each word read appears on ``scan_o`` two
cycles after its read, with ``scan_valid_o`` high for one cycle. Entries past
the last superblock of the build appear retired with zero counts.

A three-stage minimum tree finds, in each scanned word, the free entry with
the lowest erase count (lowest index on ties). A fourth stage keeps the
minimum over the pass, and at the end of each pass ``free_cand_o`` takes the
result. ``free_cand_valid_o`` is low when the pass saw no free entry. The
candidate is therefore at most one pass old. It is dropped as soon as an
operation moves that superblock out of the free state, and it is dropped at
the start of every table command. The allocator must claim the candidate from
free, so a stale candidate is simply refused.

Table commands
--------------

``table_busy_o`` rises in the cycle after the command pulse and falls in the
cycle in which ``table_done_o`` pulses. A command that arrives while
``table_busy_o`` is high is ignored. The command first waits for the
operations and scan reads in flight to finish. Operations that arrive
meanwhile wait in the accept stages.

============ ==================================================================
Command      Action
============ ==================================================================
TBL_INIT     Writes zero (free, zero counts, no flags) to every word, one word a
             cycle, then sets ``table_ready_o``
TBL_LOAD     Reads the image at ``table_base + 32w`` in bursts of eight beats,
             settles each word (see below), writes it, counts the free
             entries, counts the valid sectors of every superblock from the
             L2P table, marks the records of the tagged superblocks, then
             sets ``table_ready_o`` unless an image or L2P read returned an
             error or a mark failed four times
TBL_SAVE     Reads each word, tags its open entries (see below) and writes it
             to the image in bursts of eight beats. Done follows the last
             image write response, once no record or retired-bit write waits
             for its response either
============ ==================================================================

Beat 0 of an image word holds bits 127:0. The last burst is shorter when
``2 x SbWords`` is not a multiple of eight. ``TBL_INIT`` and ``TBL_LOAD`` clear
``table_ready_o`` when they start. A command with value 3 only pulses
``table_done_o``. Reset clears ``table_ready_o``, and the RAM contents are
never trusted after a reset.

An image saved without quiesce can hold entries of work that a reset then
lost. A load settles them as it writes each word:

* A relocating entry becomes closed, or open if ``left_open`` is set. Its
  victim or rebuild job is gone, so GC and the rebuild walk take the
  superblock again from the start.
* An open entry stays open and gets ``left_open`` and ``unprotected`` set.
  No stream places into it after the reset and it has no summary row, so it
  is never closed. GC takes it as a flagged victim, claims it from open to
  relocating and finds its LBAs in the L2P table (see the GC unit guide,
  L2P walk), and the erase makes it free. The rebuild walk passes it (see
  the rebuild unit guide).
* Every valid count is set to zero and counted again (see Valid counts of a
  load).

Every other field is written as it was saved.

A stripe that was open at the reset has no parity on NAND, and the image
cannot say which stripe that is. The save therefore tags every open entry
that is not left open, whatever the parity slots hold. A stream can place a
page in the superblock after its word is read, and the reset can come
before that stripe's parity program. The quiesce sequence of the interface
guide closes the superblock of each stream, so its save tags nothing. An
entry left open by an earlier load is never tagged, because it gets no new
pages. The load keeps the tags of the open entries in the spare bits of
their words, and when it has kept any it reads the table once more after
its last word and queues a mark of each tagged superblock behind the erase
failures (see Records). The mark sets ``unprot_count`` of the record to 24,
one above the list size, so that the reconstruction unit takes every stripe
of the superblock as unprotected and answers its failed reads as
uncorrectable. The pass takes three cycles a word, a mark waits for room in
the two-entry queue, and an erase result waits while a mark is pending.
``table_ready_o`` rises once every mark has ended, and stays low if a mark
failed (see Records).

Image write-through
-------------------

Once a save, or a load that ends with ``table_ready_o`` high, has made an
image, the unit keeps the state of every entry in that image current. An
initialization stops it, and so does the start of a load. Each operation
that changes an entry's state (a granted claim whose two states differ, or
an erase result with ``ok = 1``) or sets one of its flags queues its new
table word, with the open entries that are not left open tagged as a save
tags them. The queue holds two words, and the operation pipeline stops
issuing while it is full. The oldest word is written to ``table_base + 32w``
(two beats, write id 4), and the next only once that write has its
response. A write answered with an error is sent again until DRAM answers
``OKAY``, and each failed attempt is logged as ``ERR_AXI``. A DRAM that keeps
failing therefore stalls the claims and erase results behind the word, as a
failed L2P write stalls the map cache, but the image is never left behind
the table. Valid-count changes alone are not written through.

A granted claim from free to open is answered only once its word has an
``OKAY`` response. The allocator hands the superblock to a stream only after
that answer, so the image in DRAM names a superblock open before any of its
pages can be programmed, and a load after a reset without quiesce leaves it
open and marked instead of offering it as free. An erase writes the word of
the now free superblock, and a later open writes the same word again, so the
image never holds an erased superblock closed with the counts of its old
data once the superblock has been opened again. Every table command first
waits until the queue is empty, so a save or load never meets a word write.

Valid counts of a load
----------------------

After the last image word, the load reads the L2P table at ``l2p_base``,
``ceil(capacity / 4)`` beats of four entries, in bursts of up to eight beats
(read id 3) with up to sixteen bursts in flight. Each entry below
``capacity`` that is neither unmapped (``0xFFFF_FFFF``) nor lost
(``0xFFFF_FFFE``) adds one to the count of the superblock it names. A beat
is reduced to its four superblock numbers as it arrives and placed in an
eight-beat buffer. While that buffer is full the unit holds
``dram_r_ready_o`` low, which only the count's reads can meet. The entries
that name the superblock being summed are added in one step, up to four a
cycle, and an entry that names another superblock hands the sum on to the
operation pipeline as one delta, ahead of the change buffer, and starts the
next sum.

The rate therefore depends on how the L2P table is laid out. The metadata
unit test measures it at a fixed DRAM latency of 120 cycles with 32,768
entries (``make test TESTS=meta_default``, default build):

=========================================== =====================
L2P table                                   Cycles per entry
=========================================== =====================
Runs of 1 to 512 entries per superblock     0.258
Every entry names a random superblock       2.972
=========================================== =====================

For the default build's capacity of 2,011,299,840 units this is about
5.2 x 10^8 cycles (about 1.0 s at 533 MHz) for a table written in runs, and
up to about 6.0 x 10^9 cycles (11 s) when every entry names another
superblock than the one before it. The counts then equal what the
L2P table in DRAM names, also where the reset took map updates that the
image counted, so a victim's count reaches zero once GC has relocated what
the L2P table names in it. A read
that returns an error fails the load, as an image read error does. The map
cache sends no changes before the block is enabled, and its input stays not
ready during the pass.

DRAM traffic
------------

The unit uses these read and write ids on its DRAM port. Reads of different
ids may complete in any order. Beats of one id must return in order.

==== ===================================== ======================================
Id   Read                                  Write
==== ===================================== ======================================
0    P2L query (one beat)                  P2L beat of the host stream (one beat)
1    Record (eight beats), retired-mask    P2L beat of the GC stream (one beat)
     or count beat (one beat)
2    Summary staging (up to eight beats)   Record (eight beats), retired-mask
                                           or count beat (one beat)
3    Table image (eight beats), L2P table  Table image (eight beats)
     of a load (up to eight beats)
4    None                                  Table word written through (two
                                           beats)
==== ===================================== ======================================

Every read other than the count of a load has room reserved for its data
before its address is sent, so ``dram_r_ready_o`` stays high outside that
count and ``dram_b_ready_o`` always stays high. Every write carries full
strobes and sends its data only after its address has been accepted.

P2L staging
~~~~~~~~~~~

A P2L beat of stream ``s`` and sequence ``q`` is written to
``staging_base + s x 2^22 + q x 16`` with the four LBAs (``lba[0]`` in bits
31:0). ``q`` must be below 2^18. The unit counts, per stream, the beats that
have been accepted but whose write response has not arrived.

A query is accepted only when no beat is offered in the same cycle, or when
that beat is accepted with it, so such a beat is ordered ahead of the query.
The query's read is sent only after every accepted beat of its stream has its
write response, and new beats of that stream wait until the read is sent. The
answer is therefore the newest beat accepted before the query. One query is
handled at a time.

A query read that returns an error response is sent again, up to three more
times, so a query makes at most four attempts. New beats of the stream keep
waiting until the last attempt has been sent. The answer carries the data of
the first attempt that succeeds. When all four fail, the answer has
``error = 1`` and all LBAs zero, because the data of a failed read is never
passed on. Each failed attempt is logged as ``ERR_AXI``.

Records
~~~~~~~

The record of superblock ``b`` is the eight beats at ``record_base + b x 128``,
beat 0 holding bits 127:0. Record requests are handled one at a time, in
order. A write is accepted (``rec_req_ready_o``) with its last data beat. A read
is accepted when its address is sent, which waits until every record write has
its response, and is answered with ``rec_rsp_o`` (``error = 1`` if any beat
returned an error). An erase failure reads the one beat holding the die's
retired bit (bit ``512 + die`` of the record), sets the bit and writes the beat
back. A mark of a superblock left open reads beat 0 and writes it back with
``unprot_count`` (bits 15:0) set to 24, leaving the list entries in it as
they were. These read-modify-writes go ahead of waiting record requests.

A mark's read that returns an error is sent again, and so is its write when
its response is an error, each up to four attempts. The data of a failed
read is never written back. The mark leaves the queue only once its write
has a good response or its fourth read or write has failed, so the load
waits for it. No other record write is outstanding during a mark, because
its read waits for every earlier response, so the next record response is
the mark's own. A mark that fails four times raises the image error, so the
load ends with ``table_ready_o`` low, as for an image read error. Each
failed attempt is logged as ``ERR_AXI``. An erase failure's read and write
are not retried.

``rec_write_busy_o`` is high from the cycle a record or retired-bit write is
picked until every record write has its response. The reconstruction unit
and the GC unit read records over their own DRAM ports and send no record
read while it is high, because the DRAM port does not order a read behind a
write that has not been answered. A close writes the record before its
claim to closed, so the output is already high when GC can claim the
superblock.

A close does not wait for the response of its record write, so
``STATUS.IDLE`` can rise while the write is still on its way. ``TBL_SAVE``
therefore ends only once every record write has its response, and the
records in DRAM then agree with the saved image.

Summary copy
~~~~~~~~~~~~

A summary request copies page ``j`` of stream ``s``: staging beats
``1024j + i`` for ``i`` in 0 to 1023 go to buffer address
``buffer_base + (handle_base + i / 256) x 4096 + (i mod 256) x 16``. Beats at or
past ``data_pages`` are written as all ones without being read. ``j`` must be
below 256.

A request is not accepted while a P2L beat of either stream is offered and not
accepted, so a beat offered before or with the request is always in the copy.
Without this rule the last beat of a page, held back behind a staging write,
would be blocked by the copy and staged only after the copy had read its old
contents. The copy waits until every accepted P2L beat of stream ``s`` has its
write response, and holds new beats of that stream until ``sum_done_valid_o``.
The copy reads staging in bursts of up to eight beats into an eight-beat
buffer, and writes the buffer in 128 bursts of eight beats, each sent only
when its data beats are already buffered. A burst of all ones has no data
beats, so its address goes with the last beat of the burst before it.
``sum_done_valid_o`` follows the last write response. One copy runs at a
time.

The eight-beat buffer limits a copy to one eight-beat read per DRAM round
trip, so with a 120-cycle DRAM a full page needs 128 round trips (about
16,000 cycles). A page that is all ones needs no reads and is written in
about 1,150 cycles, nine a burst, plus the last write response. While the
parity unit writes a slot through, the buffer's write arbiter holds the
copy's bursts back until the slot's last quarter has its address, for up to
four parity bursts (see the parity unit guide, Write-through).

Timing and area
---------------

A synthesis run of the default build at the slow corner with a 1,876 ps clock
met the period by its own estimate of the layout, with 18,100 cells (4,760 of
them flops) and 10,900 um2 including the three table macros. The longest path
runs from the pipeline valid through the source arbiter into a delta of the
change buffer. The largest flop groups are the record response (1,037 bits),
the eight-beat copy buffer (1,024 bits) and the registered table words.

Errors
------

Errors go through a four-entry queue to ``err_o``. When two errors arise in one
cycle, or the queue is full, the extra entries are dropped and counted in an
internal 16-bit counter.

================ ========================================================
Code             Info
================ ========================================================
ERR_ERASE_FAIL   ``{12'b0, die[7:0], block[11:0]}``
ERR_AXI          bits 1:0 response, bit 2 set for a write, bits 7:4 id,
                 bit 8 set for the buffer port
================ ========================================================

A read burst that returns an error is logged once, on its last beat. Each
write response with an error is logged. Only P2L query reads are retried (see
P2L staging). A write that failed is not retried.

Reset
-----

Reset clears every control register, drops all work in flight and closes every
ready output until the cycle after reset ends. The buffer port never reads, so
``buf_ar_valid_o`` is always low.

Verification
------------

The unit test (``dv/tests/meta``) runs the unit against two AXI slave models
(sparse memory, random latency, ids completing out of order, random
backpressure, injected error responses). A slave applies a write to its
memory only when it sends the write response and takes read data when it
accepts the address, so a read sent ahead of a write's response returns the
old data. The testbench keeps its own table, records and staging contents and
checks claims as they are answered, every record read, every query answer and
every summary page. After each phase of random traffic it compares a whole
scan pass, the free count and candidate, the records in DRAM and the error
log, and at times a saved image with its tags. It also runs the directed
cases, a load of a random image with tagged and untagged open entries and a
random L2P table, after which it checks the records and that every count
equals the L2P entries naming the superblock, a reset in the middle of
traffic and error responses on every path. After each phase of random
traffic it also compares every entry of the image in DRAM, all fields but
the valid count, and its tag with the model's table. Claims are checked in
the cycle they are applied, because an open's answer waits for its word.
The random image also holds relocating entries with ``left_open`` set,
which must load open, left open and unprotected, with their records
unmarked.
Another fails the read of a query one to four times and checks that
the answer carries the staged beat until the fourth failure, and zeros with
``error = 1`` after it. One directed case stalls the DRAM, so that the last beat of a page waits
behind the staging write before it, and offers the summary request of that
page in the same cycle. The testbench orders every beat offered when a request
is accepted ahead of the copy, whether or not the beat is taken in that
cycle. Another holds back the response of a record write and then saves the
table, and checks that the save does not end before that response and that
the record is in DRAM when it does. The last one opens three superblocks,
saves the table and checks that each is tagged, then loads the image while
the mark reads of one superblock fail three times with wrong data and the
mark writes of another fail three times, and checks that every record is
marked and that the table is ready. Loads in which the read or the write of
one mark fails four times must leave the record as it was and the table not
ready, and a load without errors then marks it. One of the three is then
claimed from open to relocating on the second port, as GC claims a
superblock left open, and its image word must hold it relocating, left open
and unprotected without a tag. A load of that image must make it open again
and leave its record unmarked.

Three more directed cases follow the save tests. In one, the write-through of
an open fails six times, and the testbench checks that the claim is answered
only after the good response, with the image word showing the superblock
open, and that six ``ERR_AXI`` entries are logged. The other times two loads
as described in Valid counts of a load, prints each rate as a ``MEASURE``
line and fails if a table written in runs takes more than 0.3 cycles an
entry. A third fails the first image write of a save and checks that a
claim from free to open after that save writes nothing to DRAM.
