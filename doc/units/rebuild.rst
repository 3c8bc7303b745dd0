Rebuild unit
============

The rebuild unit (``mdn_rebuild``) moves the data of a failed die onto the
live dies while the drive stays online. It does not read or write data
itself: it walks the superblocks and gives the GC unit's relocation engine
one rebuild job for each superblock that holds the die. The engine reads
each valid sector of the die, which the scheduler sends to reconstruction
because the die is failed, and relocates the rebuilt sector through the GC
stream with a conditional map update.

Ports
-----

============================ ====== ============================ ===================================
Port                         Dir    Type                         Connects to
============================ ====== ============================ ===================================
``clk_i``, ``rst_ni``        in     ``logic``                    clock, reset
``cfg_i``                    in     ``cfg_t``                    registers (``enable``, ``quiesce``)
``die_failed_mask_i``        in     ``logic [NumDies-1:0]``      scheduler ``die_failed_mask_o``
``close_req_valid_o``        out    ``logic``                    allocator ``close_req_valid_i``
``close_req_ready_i``        in     ``logic``                    allocator ``close_req_ready_o``
``close_req_die_o``          out    ``logic [DieW-1:0]``         allocator ``close_req_die_i``
``open_valid_i``             in     ``logic [1:0]``              allocator ``open_valid_o``
``open_sb_i``                in     ``logic [1:0][BlockW-1:0]``  allocator ``open_sb_o``
``open_failed_i``            in     ``logic [1:0]``              allocator ``open_failed_o``
``scan_valid_i``             in     ``logic``                    metadata ``scan_valid_o``
``scan_i``                   in     ``sb_scan_beat_t``           metadata ``scan_o``
``job_valid_o``              out    ``logic``                    GC ``job_valid_i``
``job_ready_i``              in     ``logic``                    GC ``job_ready_o``
``job_o``                    out    ``reloc_job_t``              GC ``job_i``
``job_done_valid_i``         in     ``logic``                    GC ``job_done_valid_o``
``job_done_ready_o``         out    ``logic``                    GC ``job_done_ready_i``
``job_done_i``               in     ``reloc_done_t``             GC ``job_done_o``
``ckpt_wr_valid_i``          in     ``logic``                    registers ``rebuild_ckpt_wr_valid_o``
``ckpt_wr_i``                in     ``logic [BlockW:0]``         registers ``rebuild_ckpt_wr_o``
``ckpt_o``                   out    ``logic [BlockW:0]``         registers ``rebuild_ckpt_i``
``progress_o``               out    ``logic [BlockW:0]``         registers ``rebuild_progress_i``
``status_o``                 out    ``rebuild_status_t``         registers ``rebuild_status_i``
``idle_o``                   out    ``logic``                    block status
``evt_done_o``               out    ``logic``                    registers ``rebuild_done_evt_i``
``evt_second_o``             out    ``logic``                    registers ``rebuild_second_evt_i``
============================ ====== ============================ ===================================

``job_valid_o`` and ``close_req_valid_o`` come from registers and hold their
payload until accepted. ``idle_o`` is high while no job is in flight or
offered on ``job_o`` and no close request is pending. A die can still be
under way (``status_o.busy``) while ``idle_o`` is high, so a quiesce in
mid-rebuild reaches ``STATUS.IDLE`` once the jobs in flight have finished. ``job_done_ready_o`` is low in reset and in the first
cycle after it, and high at every other time. The unit logs no errors of its
own: the sectors that a rebuild loses are logged by the GC unit.

========================= ====================================================
Module                    Job
========================= ====================================================
``mdn_rebuild``           Start of each die, close request, walk, jobs,
                          checkpoint and status
``mdn_rebuild_queue``     Rising failed-die bits, the queue of four dies and
                          the second-failure event
========================= ====================================================

Operation
---------

#. A die enters the rebuild queue when its bit rises in the failed-die mask
   (declared by firmware through ``DIE_COMMAND.DECLARE_FAILED`` or by the
   scheduler's failure threshold). Rising bits are held in a pending mask
   and moved into the queue one die a cycle, visiting the dies in groups of
   32, so dies that fail within a few cycles of each other can enter in
   either order. The queue holds four dies and serves them in order. A fifth
   die stays pending until there is room.
#. A die starts when no die is under way, ``cfg.enable`` is high and
   ``cfg.quiesce`` is low. The unit then sends a close request with the
   die, so the allocator closes early each stream superblock that holds the
   die or any other failed die, and starts its walk when the request has
   been accepted.
#. The walk starts at ``REBUILD_CHECKPOINT`` and follows the table scan word
   by word, taking each superblock's state from the scan beat. A word
   without a closed or open superblock at or past the walk position is
   passed in the cycle its beat arrives. Superblocks below the start are
   passed in the same way, so no divide is needed to find the start word.
   For each closed superblock the unit issues a job
   ``{JOB_REBUILD, sb, rows 0 to PagesPerBlock - 1, die filter = die}``.
   The GC unit first claims the superblock from closed to relocating, so no
   victim pick can erase it under the job, and claims it back to closed
   before it reports the job's end. It then reads the superblock record and
   ends the job at once when the member mask does not hold the die. A
   refused claim also ends the job at once: the superblock was picked as a
   victim after the walk read it as closed, and the victim's relocation
   reads the die's sectors through reconstruction, so the walk counts it as
   handled and does not come back to it. Superblocks in the
   free, relocating, erasing and retired states are skipped: free and
   erasing ones hold no data, and a relocating one is already being emptied
   by GC, whose reads of the die are reconstructed in the same way. A
   superblock that is open when the walk reaches it is waited for, and the
   next beat of its word is read again, one scan pass later, unless it was
   opened after the die failed (see below) or was left open by a reset.
   When the superblock waited for is a stream's placing superblock with a
   failed die in its member mask, the unit sends the close request once more.
#. Jobs finish in order. ``REBUILD_CHECKPOINT`` holds the first superblock
   whose job has not finished, or the walk position when no job is in
   flight, so every relocation below it has committed. When the walk has
   passed the last superblock and every job has finished, the die is done:
   the done event pulses, the done count rises, the checkpoint returns to 0
   and the next queued die starts.

Open superblocks without a failed die
-------------------------------------

The allocator flags, per stream, whether the member mask of the superblock
it is placing into holds any die of the failed-die mask
(``open_failed_i``, bit 0 host, bit 1 GC). The walk passes without a job an
open superblock that was the placing superblock of a stream with its flag
low (``open_valid_i``, ``open_sb_i``) in the cycle before its word is
taken. Such a superblock cannot hold the die, whenever it was opened,
because a member mask never gains a die while the superblock is open.
Without this, the GC stream's superblock that takes the last rebuild units,
or a host superblock opened after the die was excluded but before it
failed, could hold the walk until other traffic fills it.

The flag is taken from the failed-die mask as it is now, so every die that
has failed counts, not only the one being rebuilt. A stream that is still
opening a superblock is not placing, so the walk waits at that superblock
until its member mask is known. The walk also waits at every closing
superblock, which closes on its own once its programs complete.

A placing superblock with its flag high is one that the close request at
the start of the die did not reach. Either the stream was opening it then,
with a member mask read before the die failed, or it holds a die that
failed later and waits in the queue, whose own close request comes only
when that die starts. Nothing else closes such a superblock while the host
is idle, so the first wait at it sends the close request once more, and the
allocator closes a placing superblock that holds any failed die. The walk
then finds it closed one scan pass later, or passes it once it is closed.

Up to ``RebuildJobs`` (two) jobs are in flight, counted from the cycle a job
is placed on ``job_o``. No new job is issued while ``cfg.quiesce`` is high,
so a quiesce lets the checkpoint settle. Pacing comes from the GC unit,
which takes one job at a time and whose address reads are limited by the
scheduler to 32 of the 128 read descriptors, so host reads keep the rest.

``evt_second_o`` pulses in the cycle after a failed-die bit rises while a
die is being rebuilt, waits in the queue or is pending. Dies whose bits rise
in the same cycle while the unit has nothing else under way raise no event.

When two failed dies share a parity group, the sectors that lost two members
of their stripe come back uncorrectable from reconstruction, and the GC unit
maps them to lost with a conditional update and logs error 10. Every other
sector is rebuilt.

Reset and resume
----------------

A reset loses the rebuild state, the queue and the failed-die mask. To
resume, firmware declares the die failed again and writes the checkpoint it
saved before the reset to ``REBUILD_CHECKPOINT`` before it sets
``CTRL.ENABLE``. A checkpoint write is taken only while no die is being
rebuilt, and a write in the cycle a die starts is the one its walk uses.
The walk then starts there. Superblocks below the checkpoint were rebuilt
before the reset, and their relocations had all committed. A checkpoint is
valid only together with a map-cache clean and a table save made after it,
because the relocations below it are on NAND but their L2P updates may still
be dirty in the map cache. Read ``REBUILD_CHECKPOINT`` first, then clean the
map cache and save the table. A planned reset sets ``CTRL.QUIESCE`` and waits
for ``STATUS.IDLE`` (which rises with a die still under way once no job is
in flight) before these steps, so the image is consistent.

The same order is used for a reset without quiesce. Jobs that were in
flight at the read, or finished after it, can lose map updates at the reset,
but their superblocks are at or past the checkpoint. The load of the table
image turns their relocating entries back into closed ones (see the metadata
unit guide), so the resumed walk takes each of them again and relocates
every sector whose L2P entry still holds its address on the failed die.
Superblocks that the reset left open are passed (see Limitations). Note that
this does not cover a relocated page whose program was still running at the
reset. The clean can already have written its new L2P entries, so the walk
passes its sectors, and they then read as an erased page (see Known issues,
section Weaknesses).

After the reset, declare the checkpointed die first and wait until
``REBUILD_STATUS`` shows it under way before you declare any other failed
die, because dies declared a few cycles apart can enter the queue in either
order and the checkpoint must apply to the die it was read for. A checkpoint
read after the map-cache clean, or with no clean at all, can name
relocations whose map updates were lost, so the rebuild must then start from
zero.

Limitations
-----------

A superblock that a reset without quiesce left open (``left_open`` in its
table entry) is passed without a job, because it has no summary row to
relocate from. GC relocates it from the L2P table instead (GC unit guide).
Until then its sectors on the failed die stay mapped there, and a read of
them completes uncorrectable, because the load marks every stripe of such a
superblock unprotected (see the metadata unit guide). When GC relocates it,
those sectors cannot be read or rebuilt, so they become lost and error 10 is
logged, and the rebuild still ends.

Verification
------------

The testbench (``dv/tests/rebuild/tb_rebuild.sv``) streams the scan with
gaps from a table model whose superblocks move through their states ahead of
the walk, closes the open superblock the walk waits at after a random time,
models the two allocator streams (opening, placing, idle, early close at the
close request of every placing superblock that holds a failed die, and
filling up, with some superblocks whose members hold no failed die kept open
for good), accepts close requests and jobs under backpressure, ends jobs in order after random delays, toggles quiesce until
``idle_o`` rises and raises failed-die bits. It checks against its own walk
that every closed superblock from the start on gets exactly one job per die,
in order, with the die filter, that no closed superblock and no open
superblock that may hold the die is passed, that the checkpoint never passes
an unfinished job and only rises, that the dies are served in the order they
failed with one close request each at the start, the done and
second-failure events, ``idle_o`` in every cycle against its own count of jobs and close requests,
and the outputs in and after reset. The reset tests reset the unit in
mid-rebuild, check that every closed superblock below the checkpoint read
then had its job finished, and resume from that checkpoint written before
enable. A run that keeps a superblock open for good would end at the
watchdog if the walk waited at it. The excluded runs must pass at least one
such superblock opened before the failure. The proof-build random runs must
reach ``idle_o`` under quiesce with a die under way at least once, and must
wait at least once at a superblock that held the die at the close request,
and the default and wide runs must pass at least one open superblock that
cannot hold the die. With ``+sticky`` the streams also keep superblocks that
hold a failed die open for good, as with an idle host, every repeated close
request must come while the walk is at a placing superblock that held a
failed die, and the run must see at least one.

The bench prints the walk, the checkpoint and the dies done every 250,000
cycles. Its watchdog grows with the work of the run: every walk over the
table (three a round, two with a reset, one when excluded) gets four scan
passes a word and four job times a superblock, because a walk waits for the
scan to bring each word round again. A walk over 4,096 superblocks takes
about 1,000,000 cycles and gets 3,691,088, so three dies in one round get
11,073,264. ``+limit=N`` sets the watchdog by hand.

========================= ======= ========================================
Test                      Build   Case
========================= ======= ========================================
``rebuild_random``        proof   Three dies from a written checkpoint,
                                  30 rounds, random start state
``rebuild_reset``         proof   Reset in mid-rebuild and resume,
                                  30 rounds, random start state
``rebuild_backpressure``  proof   80 % backpressure, long jobs
``rebuild_excluded``      proof   Die left out of new superblocks before
                                  it fails, 30 rounds
``rebuild_sticky``        proof   Three dies with idle streams that keep
                                  superblocks with a failed die open,
                                  30 rounds, random start state
``rebuild_default``       default Three dies over 4,096 superblocks
``rebuild_reset_default`` default Reset and resume over 4,096 superblocks
``rebuild_wide``          wide    Three dies over 256 dies
========================= ======= ========================================

The GC test ``gc_rebuild`` (see the GC unit guide) checks that a job for a
die outside the member mask ends without a summary, source or map read.
