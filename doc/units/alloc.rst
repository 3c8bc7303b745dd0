Allocator
=========

The allocator (``mdn_alloc``) runs the two write streams, host and GC. Each
stream owns one open superblock, one open stripe and one page being
assembled. The streams share one issue stage, which turns a placed page into
its program descriptor, XOR requests, P2L beat, map updates and, for the last
data page of a stripe, the parity descriptor. Completions from the scheduler
come back through one completion stage, and every claim and record access
goes through one record engine.

========================= ====================================================
Module                    Job
========================= ====================================================
``mdn_alloc``             Credits, shared stages, error entry holding
                          register
``mdn_alloc_streams``     The two streams, port mapping, pad requests, slot,
                          query and summary port sharing
``mdn_alloc_stream``      Stream state, page buffer, pad triggers, summary
                          row
``mdn_alloc_rewrite``     Rewrite queue of a stream with the staged LBAs of
                          its entries
``mdn_alloc_close``       Per-superblock program counts of a stream, its
                          closing entries and their closes
``mdn_alloc_walk``        Member scan at open and the walk over data positions
``mdn_alloc_rec``         Claims, record reads and writes, rotation counter
``mdn_alloc_issue``       Shared issue stage, XOR sequence numbers and the
                          map update queue
``mdn_alloc_cpl``         Program completions, slot release, flags, retired
                          blocks and rewrites
``mdn_alloc_done_queue``  Completion queue, one for ``wr_done`` and one for
                          the GC pages, each entry waiting for its XOR reads
                          and, in the ``wr_done`` queue, its map updates
``mdn_alloc_commit``      Pages owed per slot, slot release, stripe of each
                          slot, GC commit count
========================= ====================================================

The unit holds no RAM. All storage is in flops, and no array passes 1 Kbit.

Opening a superblock
--------------------

A stream opens a superblock when it has a unit in its page buffer or a
rewrite waiting, and it has none open. The record engine serves one
operation at a time, with closes first, then retired blocks, then opens (GC
before host). An open proceeds as follows:

#. Wait for ``free_cand_valid_i``. The host stream also needs
   ``free_count_i > 2``, the GC stream ``free_count_i > 0``.
#. Claim ``free_cand_i`` from ``SB_FREE`` to ``SB_OPEN``. A refused claim
   makes the engine skip that candidate until ``free_cand_i`` changes.
#. Read the record. The mask ``~retired & ~die_failed_mask_i`` is kept when
   the read response arrives.
#. In the next cycle the member mask becomes that mask with the dies of
   ``die_excl_mask_i`` also left out, if a group of two members remains.
   Otherwise the exclusions are not applied, because a superblock without
   such a group takes no page and the rewrites of the failures that caused
   the exclusions would wait for ever. Both masks are sampled in that cycle.
#. Write the record back with the member mask, the retired mask as read, the
   rotation, ``summary_row = 0`` and ``data_pages = 0``. The rotation counter
   starts at 0 after reset and advances by one, modulo ``GroupWidth``, at
   every open of either stream.
#. The stream's walk module scans the member mask at one die per cycle
   (``NumDies`` cycles) and stores per group the member count and the parity
   position: the first member at a group position at or above the rotation,
   else the lowest member of the group.

A record read that answers ``error=1`` is logged as ``ERR_AXI`` and treated
as an all-zero record.

Placement
---------

The walk steps one die per cycle through the current group and stops at the
next data member (a member that is not the group's parity die). Groups with
fewer than two members are passed over, and after the last group the walk
moves to the next row. Every superblock has the same data positions in every
row, so ``page_seq`` (the running count of data positions placed in the
superblock) equals ``row * D + k``.

Each cycle a stream whose placement register is empty and whose walk has a
position ready chooses what goes there, in this order:

#. In the summary row, the next summary page or a pad page.
#. A failed page whose staged LBAs have arrived (a rewrite).
#. The page buffer, when it holds four units or has been marked for a page
   pad.
#. A ``PK_PAD`` page, while a stripe pad is active, the stripe is open and
   the page buffer is empty.

The first data position of a stripe needs a parity slot. The stream raises
``slot_want_o`` and takes the offered slot with ``slot_take_o``. When both
streams want a slot, the grant alternates. The stripe keeps that slot until
its last data page has been placed.

The issue stage holds one page at a time and alternates between the streams
when both offer one. It takes a page only while the scheduler shows the
page's die in ``die_room_i``, so a page whose die cannot take its program at
once waits in its stream before its units reach the XOR port. For a page it sends, in parallel:

* the program descriptor (``PK_DATA``, ``PK_PAD`` or ``PK_SUMMARY``),
* four XOR requests in sector order, numbered per stream,
* the P2L beat (data pages and ``PK_PAD`` pages of data rows).

After the descriptor is accepted it queues one map update per unit (eight
entries of queue). The XOR requests and, for the last data page of a stripe,
``par_desc`` wait in an XOR register of the page's stream, which is loaded
with the page. The page leaves the stage once its descriptor, P2L beat and
map updates are out, and a stream's next page is taken only when that
stream's XOR register is empty. ``par_desc`` leaves after the descriptor
and all four XOR requests were accepted. When both streams have one, the
host stream goes first.

The parity unit holds the XOR requests of a stripe's last page while the
other stream's last page is being summed, and holds its data units while
earlier units of the same stripe are (see the parity unit guide). Such a
page waits in its stream's XOR register, so only its own stream waits. The
XOR port is offered the two registers in turn, and a request that is not
taken gives way to the other stream's request in the next cycle. Each
stream's request stays as offered until it is taken. Once one unit of a
final-member page has been taken, its stream keeps the port until the
fourth, so the parity unit sees the four units of a final page together.

================ ============================================================
Field            Value
================ ============================================================
``first``        The page is the first data page of its stripe
``final_member`` The page is the last data page of its stripe, or the page
                 that seals a padded stripe (see Pads)
``pad``          Pad unit of a ``PK_DATA`` page, or any unit of a ``PK_PAD``
                 page. Summary units have ``pad = 0``
``handle``       Unit handle, ``cfg.pad_handle`` for pad units,
                 ``summary_handle_base + stream*8 + (j mod 2)*4 + sector``
                 for summary page ``j``
``unit_mask``    Real units of a ``PK_DATA`` page, always filled from sector 0.
                 Zero for pad and summary pages
``tag``          Host tags of the real units, zero elsewhere
``page_seq``     Data position count for data and pad pages of data rows,
                 ``j`` for pages of the summary row
``seq``          XOR request number within the stream, counting from 0 after
                 reset in the order the requests are accepted and wrapping at
                 256. Pad units are numbered too
================ ============================================================

Map updates are ``MAP_UPDATE`` with ``ctx`` = window index for host units and
``MAP_COND_UPDATE`` with ``expect_entry = gc_unit.source`` for GC units. A GC
unit with ``lost`` set is placed like any unit, but its map update writes
0xFFFF_FFFE and its P2L sector is all ones. ``win_retire_valid_o`` pulses in
the cycle the arbiter accepts a host unit's update. Every update of the GC
stream, those of rewrites included, has bit ``MapCtxW - 1`` of ``ctx`` set
and the commit tag of its stripe in the low ``CommitTagW`` bits (see Stripe
commits and slot release). ``map_rsp_ready_o`` is high outside reset, so a map
response is never held back. Responses with that ``ctx`` bit set are counted
for the GC commit, and the others are dropped.

With no backpressure, ``par_desc`` is accepted 13 cycles after the fourth
unit of a stripe's last page is accepted, and the issue stage places one page
every six cycles (``MEASURE alloc_last_unit_to_par_desc`` and
``MEASURE alloc_cycles_per_page`` in the latency test). A stream buffers one
page of units, so unit intake stalls while that page waits for the issue
stage.

Pads
----

A page pad fills the rest of the page buffer with pad units. In the host
stream it starts when the page has held a unit for ``cfg.pad_idle`` cycles
(counted from the first unit of the page), when ``pad_req_i`` is high with a
unit in the page, or when a stripe pad starts. The GC stream has no idle
timer, and its page is padded only by a stripe pad. GC units come as source
reads and reconstructions complete, which under host reads is often further
apart than ``cfg.pad_idle``, and the GC unit asks for the pad when it has no
more units to give (``gc_pad_req_i``). ``evt_pad_page_o`` pulses when such a
page is placed.

A stripe pad pads the page, then places ``PK_PAD`` pages until the stripe's
last data page has been placed, so the parity follows. It starts on a flush
marker (host), on a rising edge of ``gc_pad_req_i`` (GC), on an early close,
and on ``cfg.quiesce`` (for the GC stream only once the GC unit shows that
it has nothing more to place, ``gc_feed_idle_i``). While a stripe pad, flush or early close is active
the stream accepts no units.

A stripe pad ends at a stripe boundary, in the summary row or with the stream
idle, but only once the page buffer holds no unit and no rewrite is queued.
Units that wait for the next superblock therefore keep the pad, and the
first stripe of that superblock is padded after them. A rewrite that enters
the queue while a flush holds the stream starts the stripe pad again.

A stripe pad seals the stripe at the first page it places with no rewrite
queued, which is the page of pad-filled units or else the first ``PK_PAD``
page. The four XOR requests of that page carry ``final_member``, so the
parity unit closes every quarter and starts the write-throughs at once. The
``PK_PAD`` pages after it send no XOR requests and take no ``seq``, and
``par_desc`` still follows the stripe's last data position. A rewrite queued
after the seal waits for the next stripe.

A flush marker is accepted at once and holds the host stream until its
``wr_done`` has been accepted. The flush is queued behind the ``wr_done`` of
earlier units (see Completions) when the stripe pad is over, every host
program placed so far (data, pad, summary and parity) has completed and no
rewrite is pending. A parity program that fails still counts as completed
here. ``wr_done`` of kind ``WD_FLUSH`` carries the flush tag in ``tag[0]``.

While ``cfg.quiesce`` is high, a stream with an open superblock and no unit
at its input closes the superblock early. Units that arrive afterwards open a
new superblock.

Summary row and close
---------------------

A stream enters its summary row at the stripe boundary where the walk reaches
row ``PagesPerBlock - 1``, or after an early close at the next stripe
boundary once the stripe pad, the page buffer and the rewrite queue are
empty. After an early close the summary row is the current row if nothing of
it was placed yet, else the next row. Entry records ``data_pages`` (the
current ``page_seq``). The summary row has ``ceil(data_pages / 1024)``
summary pages at its first data positions and ``PK_PAD`` pages at the rest,
and its stripes get parity like any other.

Summary page ``j`` is copied by ``sum_req`` (handle base
``summary_handle_base + stream*8 + (j mod 2)*4``) and programmed after
``sum_done``. Only one ``sum_req`` is in flight over both streams. The copy
for page ``j`` waits until the summary program that last used the same handle
set has completed.

Once the summary row is placed, the superblock moves to one of two closing
entries of its stream, and the stream is free to open the next one.
Staging is one area per stream indexed by ``page_seq``, so the pages of the
new superblock would overwrite the staged beats of the old one. Only a data
page that fails reads its beat back (for its rewrite), so the stream places
no data, pad or rewrite page at the ``page_seq`` of an outstanding
``PK_DATA`` program of a closing superblock, and none at all while a queued
rewrite has not read back its beat. The stream tracks the outstanding data
pages at ``page_seq`` 0 to 31 one by one, so a page placed there waits only
for a page of a closing superblock with the same ``page_seq``. A page at a
higher ``page_seq`` waits until no data page of a closing superblock is
outstanding. A failed page leaves the count when its rewrite is queued, and
while it waits for room in the queue the stream places no page at its
``page_seq``. The summary, pad and parity programs of the summary row are
not waited for, and the first stripe of the next superblock fills while
they program. Summary pages are never held back, because they write no
beat. A closing superblock closes when all its programs have completed and
none of its failed pages still waits for its ``fail_clear``. The close
writes the
record (read, then write with ``summary_row`` and ``data_pages``) and then
claims ``SB_OPEN`` to ``SB_CLOSED``. ``open_valid_o`` and ``open_sb_o`` show
the superblock a stream places into, from the open until it moves to a
closing entry. ``open_failed_o`` is high for a stream whose placing
superblock has a member in ``die_failed_mask_i``, and the rebuild unit
passes an open superblock only while that bit is low.

A superblock whose member mask has no group of two members has no data
position. It is closed at once with ``data_pages = 0`` and no summary row.

Failures
--------

A ``PK_DATA`` completion with ``PS_FAIL`` or ``PS_DIE_FAIL``:

#. The failed descriptor enters its stream's rewrite queue (four entries).
   A full queue holds ``prog_cpl_ready_o`` low. The waiting page no longer
   counts as a data program that may fail (see Summary row and close), and
   only its own ``page_seq`` is kept from the pages the stream places, so
   the stream still places the queued rewrites.
#. The block is retired by a record read and write that sets the die's
   retired bit. ``SF_FAIL`` is flagged and ``ERR_PROG_FAIL`` logged with the
   page address in ``info``.
#. If the page belongs to the superblock the stream is placing into (and the
   summary row has not started), the superblock is closed early.
#. Each queue entry reads its staged beat with ``p2l_query`` as soon as it
   arrives, in queue order, and keeps the four LBAs. The query waits until no
   P2L beat is pending in the issue stage, so the failed page's own beat has
   been accepted first.
#. The head of the queue is placed ahead of new units as a data page with
   ``rewrite = 1``, the pool index of the completion, the failed page's
   handles, tags and unit mask, a new ``page_seq``, XOR requests and a P2L
   beat. Its map updates are ``MAP_COND_UPDATE`` with ``expect_entry`` = the
   failed address and sector. When the last of them is accepted,
   ``fail_clear_o`` carries the failed address.
#. Its units complete (``wr_done``) when the rewrite reports ``PS_OK``.

The LBAs of a failed page are known only from its staged beat. When the
answer to the query has ``error`` set, or a real unit of the beat reads as
all ones, the queue entry is marked unmapped and its LBAs are dropped. The
metadata unit has already tried the read four times. An unmapped rewrite is
still placed and programmed, so its host units complete, but:

* its P2L beat is all ones, like a pad page, and no summary names an LBA
  for it,
* it sends no map update, and ``fail_clear_o`` follows as soon as its one
  internal entry leaves the map update queue,
* ``ERR_LOST`` is logged with the failed page's address in ``info``
  (the format of ``ERR_PROG_FAIL``), because no LBA is known.

The units keep their L2P entries at the failed page. Reads of them fail on
NAND and are rebuilt from the failed page's stripe. GC must never relocate
or erase that superblock, because it would not find these units (the
summary names them only if the copy read the beat) and its valid count
could not reach zero. The stream therefore marks the superblock held when an
answer with ``error`` set arrives for a failed page in it, whether it is
the placing superblock or a closing one, and its close claims ``SB_OPEN`` to
``SB_HELD`` instead of ``SB_CLOSED``. The victim scan and the rebuild walk
take only closed superblocks, so a held one is passed and keeps its data
where it is. The issue stage holds the ``ERR_LOST`` entry until the error
log has room, so it is never dropped. A rewrite of an unmapped rewrite that
fails in turn reads all ones back, so it is unmapped too, but its units are
mapped to the first failed page, so its own superblock is not held.

A ``PK_PARITY`` completion for a failed die (``PS_DIE_FAIL``, or
``PS_FAIL`` with the die in ``die_failed_mask_i``) frees its slot with
``hold = 0`` and logs nothing, because the parity page is lost with the rest
of the die. The superblock is still closed early if the stream places into
it.

Any other ``PK_PARITY`` completion that is not ``PS_OK`` retires the block,
flags ``SF_FAIL`` and closes the superblock early if the stream still places
into it. What happens to the slot depends on the slot's ``unprotected`` flag
in ``slot_stripe_o`` and on ``held_valid_i`` in the cycle the completion is
accepted:

* Flag set (the parity unit gave the stripe up): the slot is freed with
  ``hold = 0`` and ``ERR_PARITY_FAIL`` is logged. The slot's sum lacks a
  unit, so it must never stand for the parity page, and the stripe is
  listed in its record already, so no entry is added.
* Flag clear and ``held_valid_i`` low (no slot is held in the parity unit):
  the slot is freed with ``hold = 1`` and ``ERR_PARITY_FAIL`` is logged.
* Flag clear and ``held_valid_i`` high: the slot is freed with
  ``hold = 0``, ``SF_UNPROTECTED`` is flagged after ``SF_FAIL`` and
  ``ERR_UNPROTECTED`` is logged with the parity page's address in ``info``.

In the last two cases the record is also read and written back with bit
``RecFlagUnprotected`` of ``flags`` set and the stripe added to its list of
unprotected stripes, in the same operation that retires the block
(``retire_o.unprotect``). A held slot is lost at a reset, and the list then
tells reconstruction that the stripe has no parity, while before it the held
slot takes precedence over the list. In the third case the record engine
then reads the record once more. The metadata unit answers a read only
after every earlier record write has its response, so this answer tells the
allocator that the flag is in DRAM. A held stripe (``retire_o.held``, the
second case) gets no such read, because no slot waits for its record, and
its answer would be matched to another slot. In the first case the retire
carries the failed block alone.

The parity unit reports a stripe whose parity it could not make on
``unprot_slot_i``, before that stripe's parity program. The completion stage
takes the report when it is free and no completion is offered. It flags
``SF_UNPROTECTED`` for the superblock that owns the slot (``slot_stripe_o``),
logs ``ERR_UNPROTECTED`` with the superblock in ``block`` and the stripe's
row in ``page`` of ``info`` (``die`` is 0), and sets ``RecFlagUnprotected``
and lists the stripe in the record by a read, a write and the same read
back. The slot is freed
after its parity program reports, as usual, but not before that read back
has been answered. If the stream still places into that superblock, it is
closed early, as after a parity program failure, so GC picks it by its flag
at once and the stripe does not wait unprotected until the stream fills the
superblock. An open clears ``RecFlagUnprotected`` and writes
``unprot_count`` as 0 in the record it writes.

The stripe is named by its row and its group, which the record engine finds
by comparing a die of the stripe (the parity die, or the slot's group base
for a report) against the build's group bases. The write puts it in entry
``unprot_count`` of ``unprot_list`` if that is below 23, and raises the count
by one while it is 23 or less, so that a full list leaves the count at 24
(see the interface guide, DRAM layout). Every other record write keeps the
list and the count as read. The reconstruction unit reads the list, so only
the stripes named there are taken as unprotected.

The parity unit raises ``held_valid_i`` in the cycle after it accepts a
``slot_free`` with ``hold = 1``, and the completion stage takes its next
completion two cycles after that ``slot_free`` at the earliest, so it never
sends a second hold. The held slot is freed, with ``hold = 0``, when the
metadata unit takes an erase result of the held stripe's superblock
(``erased_valid_i``). Every sector of that superblock has been relocated by
then, so nothing reads the held parity again. A superblock that closes held
is never erased, so its held slot is freed at the close instead (see Stripe
commits and slot release). The next parity failure then holds its slot
again. A failed ``PK_PAD`` program needs nothing
more. A failed ``PK_SUMMARY`` program is not placed again either. GC reads
the summary page back through reconstruction of its stripe, and where that
stripe has lost its parity too, it finds the superblock's LBAs by walking
the L2P table (GC unit guide, L2P walk).

Completions
-----------

One completion is handled at a time. A host data page with ``PS_OK`` and a
nonzero unit mask enters the ``wr_done`` queue (four entries) in the cycle
its completion is accepted, with ``WD_UNITS`` and the mask and tags of the
descriptor. While the queue is full, ``prog_cpl_ready_o`` is low for such a
completion only. Other completions go on meanwhile. ``slot_free`` with
``hold = 0`` follows each ``PS_OK`` of a parity program.

The host frees a unit's buffer handle when its write completes, and the
parity unit may still be reading that handle for an XOR request. The head of
the queue therefore leaves as ``wr_done`` only when both of these hold:

* Every map update owed by descriptors accepted before the completion has
  been accepted, so the page's window retires go first.
* Every host XOR request that the issue stage owed when the entry was queued
  has retired. This covers all four requests of the page, also when the
  program completes before they have been sent.

The parity unit reports retirement on ``xor_retired_i``:

=========================== ===================================================
Input                       Meaning
=========================== ===================================================
``xor_retired_i[stream]``   ``seq`` of the oldest XOR request of the stream
                            that the parity unit has not finished reading, or
                            the next ``seq`` it expects when none is pending.
                            At most 64 requests of a stream are outstanding
``held_valid_i``            A slot is held as the parity of a failed stripe
=========================== ===================================================

A request with sequence number ``s`` has retired when ``s`` comes before
``xor_retired_i`` in modular order. The queue keeps for each entry the
sequence number that follows the last request owed, ``e``, and marks the
entry retired in the first cycle in which ``xor_retired_i - e`` (8 bits)
has its top bit clear. Because at most 64 requests are outstanding and the
issue stage owes at most four more, ``e`` is never more than 68 ahead of
``xor_retired_i``, and the pointer moves at most 64 past it in one cycle.
The mark is kept from then on, so a long wait at ``wr_done_ready_i`` cannot
wrap the compare.

A GC data page with ``PS_OK`` and a nonzero unit mask enters a second queue
of four entries in the same way, with the four handles and the unit mask of
its descriptor. It leaves on ``gc_done_o`` (``gc_page_done_t``) once every
GC XOR request owed when it was queued has retired, so that the GC unit can
return the page's handles to its pool before the stripe commits. While that
queue is full, ``prog_cpl_ready_o`` is low for such a completion. A failed
GC page keeps its handles for the rewrite and is reported when the rewrite
programs. ``gc_pages_out_o`` is high from the acceptance of a GC data page's
descriptor until its report has been taken or its failure completion has
been accepted, and the GC unit asks for no pad while it is high.

A finished flush enters the same queue as ``WD_FLUSH`` and leaves after the
host XOR requests owed when it was queued have retired. It needs no map
wait, because the units ahead of it waited already. ``wr_done`` therefore
leaves in queue order and ``WD_FLUSH`` never overtakes an earlier unit.

Stripe commits and slot release
-------------------------------

``mdn_alloc_commit`` counts, for each parity slot, the pages of its stripe
(data, pad and summary pages) that have gone to the scheduler and not yet
reported. When the parity program of a stripe reports, the completion stage
owes the slot's release, and the release goes to the parity unit only once
every page of the stripe has reported too. A released slot is therefore a
stripe that is fully on NAND. A hold owed but not yet shown by the parity
unit counts as held, so at most one slot is held.

``slot_stripe_o[s]`` shows the stripe that owns slot ``s`` (its stream,
superblock, row and group base) from its first page until the release, and
the held flag after a release with hold. The reconstruction unit uses it to
tell a stripe whose parity is not on NAND yet.

``alloc_parsecond`` holds back a data page of the first failing stripe, so
that the second parity failure is accepted while the hold is owed and not
yet sent, and fails a third parity program once the parity unit shows the
hold. Both must be logged unprotected. ``alloc_unprot_parfail`` fails the
parity program of the first stripe given up, whose slot must then be freed
with ``hold = 0`` and no second list entry.
The ``unprotected`` flag of ``slot_stripe_o[s]`` is set in the cycle after
an unprotected report of slot ``s`` is taken, or after a failed parity
program of the slot is taken while a slot is held. It stays set until the
slot's release. A parity program whose die has failed (see Failures) does
not set it, because no record flag is written for that stripe and the slot
would wait for one forever. A slot with the flag set is never held, which
an assertion checks at each release, and it is released only after
the read back of the record update that lists its own stripe has been
answered. The record engine serves the retires in the order the completion
stage took them, and that stage takes no report before it has handed over
its last retire, so the commit tracker matches each read back to the oldest
slot still waiting for one. A slot marked while a read back is pending waits
for the next one (``alloc_unprot_pair``, ``top_parity_unprot_pair``). The
reconstruction unit reads records on its own DRAM port, so this order
makes sure that once the slot is gone, every record read it sends lists
the stripe.

A held slot stays taken, with the held flag, until the metadata unit takes
an erase result (``erased_valid_i``, ``erased_i``) whose ``block`` is the
held stripe's superblock. The slot is then released with ``hold = 0``,
whatever the result's die and status. A hold counts as the stripe's release
for ``gc_committed_o``.

The slot is also released with ``hold = 0`` when the record engine ends the
close of the held stripe's superblock to ``SB_HELD`` (``held_close``, in the
cycle the claim is answered). The held stripe's retire went to the record
engine before the completion that lets the superblock close, and the
close's record read is answered only after that retire's write, so the list
entry is in DRAM when the slot goes. The stripe is then decided by the list
alone, as after a reset, and nothing is logged. A close that finds the hold
still owed marks the slot, which is released in the cycle after the parity
unit has taken the hold. Reconstructions that were rebuilding from the slot
see it stop matching and complete uncorrectable (reconstruction unit guide,
Second erasure).

The GC stream's stripes are kept in the order they took their slots, each
with the number of GC units placed up to its last data page, a commit tag
and the number of its map updates still unanswered. GC units are counted
from reset in the order the port accepts them. The tag counts the GC
stream's slot takes modulo ``2^CommitTagW``, at least ``NumSlots``, so the
stripes kept have different tags. When a GC data page's descriptor is
accepted, its map updates are added to its stripe's count, before the page
can complete and so before the stripe can be released. A response whose
``ctx`` names the tag takes one off the count in the cycle after it. The map
cache answers updates to different lines in any order, so the responses
are counted per stripe and not matched by order.

When the oldest stripe has been released and its count is zero,
``gc_committed_o`` takes its end count, so the output is the number of GC
units whose stripes are all on NAND and whose conditional map updates have
all been answered. A stripe released ahead of the oldest keeps its place
until the oldest leaves, so the GC stream takes no slot while five GC
stripes are kept. A failed GC data page moves its units to a later stripe,
so after one the count stops until the GC stream has drained (idle with no
stripe kept, so with every map update of the stream answered), and then
jumps to the number of units accepted.

No map response waits for a commit. The map cache answers an update once
it has reached its line, which waits at most for the line's read, and the
arbiter holds a modifying request back only during a clean pass, until a
write-back entry is offered to it. Line reads, passes and write-back
entries wait for DRAM and program reports, never for an erase (map cache
guide, Clean passes), so a commit can be late by a whole pass but always
follows.

``stripe_pad_req_i[stream]`` starts a stripe pad of that stream on its rising
edge, like ``gc_pad_req_i`` for the GC stream. ``credit_wait_o`` is high while
a host data unit waits at the port for want of credits. ``sb_wait_o`` is high
while the host stream has units to place and asks for a superblock with the
free count at 2 or less, which it may not take. It stays low while an open
of the host stream is under way, whose claim has already lowered the free
count.

Credits, close requests and status
----------------------------------

While ``free_count_i <= cfg.gc_threshold``, each accepted host data unit
consumes one credit, and with no credit left ``wr_unit_ready_o`` is low.
Credits (``credit_i`` on ``credit_valid_i``) add up in a 24-bit counter at
any time. Flush markers need no credit.

``close_req_ready_o`` is high outside reset. A request closes early each
stream whose placing superblock has the die, or any die of
``die_failed_mask_i``, in its member mask and has neither reached its summary
row nor started an early close already. The rebuild unit repeats the
request while its walk waits at such a superblock.

``host_idle_o`` and ``gc_idle_o`` are high when all of these hold for the
stream:

* The page buffer is empty, no page waits for the issue stage and no rewrite
  is queued.
* No program is outstanding in its open or closing superblocks, and no
  closing superblock waits for its close.
* No flush, stripe pad, early close or summary row is in progress.
* Every XOR request of the stream has retired (``xor_retired_i`` equals the
  number of requests owed).
* The shared issue stage and both XOR registers are empty with no map
  update owed. This covers both streams, so one stream's traffic keeps the
  other from reporting idle.

``host_idle_o`` also needs the completion stage to be free with an empty
``wr_done`` queue and the record engine to be ready for a retire
(``retire_ready``), so that every record update has reached the metadata
unit, whose table save waits for the responses of the record writes.
``evt_stripe_close_o`` pulses with each accepted ``par_desc``. ``evt_pad_page_o`` pulses once per page pad. When both streams
place a page pad in the same cycle, the second pulse follows in the next
cycle.

Error entries go through a one-entry holding register. An entry that arrives
while the register is full and not being taken is dropped, and a sticky
overflow bit is set (covered by an assertion cover point, not visible at the
ports).

Reset
-----

Every ready output, ``prog_cpl_ready_o`` included, is gated by a flop that
reset clears and the first clock edge after reset sets. A transfer presented
through reset is therefore accepted at the second clock edge after reset
ends. Work in flight at a reset is lost. The record engine, streams and
queues restart empty, and the rotation counter and both XOR sequence numbers
restart at 0, so the parity unit must be reset with the allocator.

Storage
-------

=================================== ========================================
Storage                             Size in the default build
=================================== ========================================
Page buffer, per stream             4 units of 93 bits
Placement register, per stream      one page of 480 bits
Rewrite queue, per stream           4 entries of 173 bits (692 bits)
Outstanding data pages at the       32 bits and 32 counts of 2 bits
lowest ``page_seq``, per stream     (96 bits)
Staged LBAs of the rewrite queue,   4 entries of 128 bits (512 bits)
per stream
``wr_done`` queue                   4 entries of 52 bits (208 bits)
XOR sequence counters               4 x 8 bits
Member mask and group table, per    ``NumDies`` + ``NumGroups`` x 11 bits
stream                              (216 bits)
Issue page register                 480 bits
Map update queue                    8 entries of 127 bits (1,016 bits)
Record engine                       member and retired masks, 2 x 256 bits,
                                    unprotected list and count (384 bits)
=================================== ========================================

Rules for verification
----------------------

* Data positions, parity positions and ``page_seq`` follow the walk above.
  ``PK_PAD`` pages of data rows take a ``page_seq`` and write a P2L beat of
  all ones.
* XOR requests of a page go out in sector order, and the pages of a stream
  in the order the issue stage took them. The two streams' requests may
  interleave, except within a final-member page. The four XOR requests, the
  descriptor and the P2L beat of a page may be accepted in any order among
  themselves. Parity descriptors of one stream leave in stripe order, and
  the two streams' descriptors in either order.
* ``seq`` counts the accepted XOR requests of each stream from 0 after reset,
  modulo 256, with no gap.
* A GC data page holds four units unless ``gc_pad_req_i``, a close or
  quiesce padded it, however far apart its units come (``alloc_gcslow``
  feeds them three idle times apart). The testbench raises ``gc_pad_req_i``
  as the GC unit does, once GC units wait for their commit, none is offered
  and no GC page is owed for 32 cycles.
* When ``wr_done`` (``WD_UNITS``) is accepted, every XOR request of the
  page's units has retired. When ``WD_FLUSH`` is accepted, every host XOR
  request of the data rows placed before the flush has retired.
* ``slot_free`` has ``hold = 1`` only for a failed parity program whose
  completion was accepted while ``held_valid_i`` was low.
* ``slot_free`` of a slot that shows ``unprotected`` comes after a record
  read response of its superblock with ``RecFlagUnprotected`` set that
  lists the slot's stripe, or whose list has overflowed.
* Each record write lists only stripes marked unprotected since the
  superblock's open, every marked stripe is listed by the end of the run,
  and ``unprot_count`` never falls except at an open.
* ``slot_free`` of a held slot has ``hold = 0`` and follows an erase result
  of its superblock taken by the metadata unit, or the close of its
  superblock to ``SB_HELD``.
* ``gc_committed_o`` counts no GC unit before every conditional map update
  sent for it, those of its rewrites included, has been answered on
  ``map_rsp``, and none that a failed page still owes a rewrite.
* A rewrite carries the LBAs with which the failed page was written,
  unless it is unmapped (see Failures).
* An unmapped rewrite sends no map update, stages all ones, clears its
  failure and logs ``ERR_LOST`` with the failed page's address.
* A superblock closes to ``SB_HELD`` exactly when a query answer with
  ``error`` set arrived for one of its failed pages.
* No P2L beat of a stream is sent with the ``page_seq`` of a ``PK_DATA``
  program of an older superblock of that stream that is still outstanding.
* The summary, pad and parity programs of a superblock's summary row never
  hold back the pages of the next superblock of the stream.
* ``par_desc`` comes after the descriptor and the XOR requests of the
  stripe's last data page.
* A stripe sealed by a stripe pad gets only ``PK_PAD`` pages after the
  sealing page, and none of them sends an XOR request.
* ``wr_done`` goes out in completion order. ``WD_FLUSH`` never overtakes a
  ``wr_done`` of an earlier unit.
* Only one ``p2l_query`` and one ``sum_req`` are in flight at a time.
  ``p2l_answer`` and ``sum_done`` are matched to them by order.
* A record write has no response. ``rec_rsp`` answers reads only.

Limitations
-----------

* A stream has two closing entries. If both wait for rewrites while the
  stream finishes a third superblock, the stream stalls until one of them
  closes.
* An unmapped rewrite cannot map its units to lost, because the L2P table is
  indexed by LBA. Its units stay readable only while the failed page's
  stripe can be rebuilt.
