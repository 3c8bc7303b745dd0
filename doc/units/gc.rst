GC unit
=======

The GC unit (``mdn_gc``) picks victim superblocks, relocates their valid
sectors through the GC stream of the allocator, and erases a victim once
nothing can still read it. It also takes relocation jobs from the rebuild
unit. It owns the GC handle pool and the host credits granted by victims.

============================ ===================================================
Module                       Job
============================ ===================================================
``mdn_gc``                   Port mapping, read and handle merges, error log
                             and status
``mdn_gc_policy``            Victim policy, claims, space reserve and rebuild
                             jobs
``mdn_gc_scan``              Minimum trees over the table scan
``mdn_gc_space``             Data units and gain limit of a superblock from its
                             members (two instances, last open and next open)
``mdn_gc_next_member``       Members that the excluded and failed dies give the
                             next superblock opened
``mdn_gc_fetch``             Record read, summary page reads, buffer bursts and
                             the pairing of summary beats with data positions
``mdn_gc_walk``              Walk over data positions, one die a cycle (two
                             instances, summary row and data rows)
``mdn_gc_l2p_walk``          Walk over the L2P table in DRAM for a job whose
                             summary beats are lost or that has no summary row
``mdn_gc_reloc``             Relocation engine: page contexts, lookups, source
                             reads, hand-over, commit order and jobs
``mdn_gc_pool``              GC handle pool and forward counts
``mdn_gc_free_map``          Map of free handles, lowest first
``mdn_gc_erase``             Erase fence, erases and erase results
============================ ===================================================

Ports
-----

Every transfer is valid/ready unless the table says otherwise.

============================================ ======================================
Port group                                   Connects to
============================================ ======================================
``scan_valid_i``, ``scan_i``,                metadata scan (valid only) and free
``free_count_i``                             count
``claim_*`` (``sb_claim_t``,                 second claim port of the metadata
``sb_claim_rsp_t``)                          unit
``credit_valid_o``, ``credit_o``             allocator credits (valid only)
``credit_wait_i``                            allocator: host units wait for credits
``sb_wait_i``                                allocator: the host stream waits for a
                                             free superblock
``opened_valid_i``, ``opened_member_i``      allocator: members of each superblock
                                             opened (valid only)
``die_excl_mask_i``, ``die_failed_mask_i``   scheduler: dies left out of new
                                             superblocks, and failed dies
``job_*`` (``reloc_job_t``),                 rebuild unit
``job_done_*`` (``reloc_done_t``)
``map_req_*``, ``map_rsp_*``                 map arbiter, source ``MSRC_GC``
``rd_*`` (``rd_req_t``),                     scheduler address reads, source
``rd_cpl_*`` (``rd_cpl_t``)                  ``RSRC_GC``
``recon_cpl_*`` (``rd_cpl_t``)               reconstruction results for GC reads
``gc_unit_*`` (``gc_unit_t``),               allocator GC stream
``gc_pad_req_o``, ``gc_committed_i``,
``gc_done_*`` (``gc_page_done_t``),
``gc_pages_out_i``
``erase_*`` (``erase_req_t``),               scheduler erases
``erase_cpl_*`` (``erase_cpl_t``)
``erased_*`` (``erase_cpl_t``)               metadata erase results
``gc_fwd_valid_i``, ``gc_fwd_handle_i``      scheduler forwards (valid only)
``rel_*`` (``host_release_t``)               host release port of the block
``stamp_next_i``, ``stamp_oldest_i``         front end read stamps
``clean_pass_req_o``,                        map cache clean passes (level and
``clean_pass_start_i``, ``clean_pass_end_i`` pulses)
``dram_ar_*``, ``dram_r_*``                  DRAM read port ``DRAM_PORT_GC``
``rec_write_busy_i``                         metadata unit: a record write has no
                                             response yet
``buf_ar_*``, ``buf_r_*``                    buffer read port ``BUF_PORT_GC``
``idle_o``, ``no_space_o``,                  status and event counters
``evt_victim_o``, ``evt_reloc_o``,
``evt_erase_o``
``err_*``                                    error log
============================================ ======================================

Victim selection
----------------

The metadata unit streams the superblock table on its scan output, one word
of six entries per cycle, so a pass over the default build's 4,096
superblocks takes 683 cycles. The scan module reads each entry once, as it
passes, and keeps over the pass:

* the normal victim, the candidate that is lowest in the order (flagged
  first, then lowest valid count, then lowest erase count, then lowest
  index), where flagged means ``refresh``, ``fail_flag`` or ``unprotected``
  is set;
* the wear-leveling victim, the candidate with the lowest erase count
  (lowest index on ties);
* the highest and the lowest erase count over every superblock that is not
  retired.

A candidate is a closed superblock, or an open one with ``left_open`` set.
A table load sets ``left_open`` on every superblock that it finds open,
because no stream places into it after the reset, and also sets its
``unprotected`` flag (see the metadata unit guide), so such a superblock is
picked as a flagged victim. Each candidate of the pass result carries its
``left_open`` bit, which decides its claim and its relocation. In the rest
of this guide a closed superblock includes such a candidate.

A six-input minimum tree of three stages reduces each word, and a fourth
stage folds the word's result into the pass result. Each stage holds one
compare of at most 32 bits. At the end of a pass the results move to the
policy, and the next pass starts from empty. Word 0 arriving before the last
word of a pass, as after a table load, drops the open pass and starts a new
one. The free superblock with the lowest erase count for the next open is
kept by the same scan inside the metadata unit (see the metadata unit guide).

The policy picks at most one victim per pass. While ``cfg.quiesce`` is set
it picks only for work accepted before the quiesce that cannot end without
a victim: host writes that wait for credits or for a free superblock
(``credit_wait_i`` or ``sb_wait_i``, registered as ``host_wait_q``), and a
rebuild job that waits at a free count of 2 or less (see Victims and
rebuild jobs). Such work holds the unit's idle and ``STATUS.IDLE`` low, so
without a pick the stop sequence would never end. It picks only while the
relocation
engine can take a job, the erase stage has room for the victim, and the
free superblocks can take the victims already in the engine and the new one.
A victim is erased only once all its units are placed, so victims that
together need more space than is free would stop the GC stream for good.

Each victim needs one GC superblock if its valid count is at most the data
units of the next superblock opened, two if it is at most twice that, and
three otherwise, and one while no size is known. The next superblock is
sized from the member mask that the allocator would give a superblock opened
now, and not from the last open, because a failure since then can have left
dies out of every new superblock. ``mdn_gc_next_member`` registers
``die_excl_mask_i`` and ``die_failed_mask_i``, leaves the excluded dies out
while a group of two members remains and otherwise the failed dies only, as
the allocator does, and shows the mask again at every change. A second
``mdn_gc_space`` counts it one die a cycle into ``next_capacity_i`` of the
policy. Retired blocks of the superblock that will be opened are not
known, so they are not counted. In the proof build a superblock that leaves
two failed dies out holds 28 units, so a victim of 64 units written before
the failures needs three.

A rebuild job in the engine reserves superblocks too, because its units go
through the GC stream and it frees none. Its need is counted in the same way
from four units on each of its rows (one die, as the die filter gives), less
the summary row for a job of every row, so such a job needs one superblock. A job whose claim was refused
relocates nothing and needs none. The job's units are counted in the cycle
it is taken into the buffer, its need in the next cycle and again whenever
the next superblock changes, and its fit against the free count in the
cycle after that.

The needs of the candidates are found in the first policy stage and checked
against the free count, less the reserve of the engine (``reserve_q``, the
needs of its victims and rebuild jobs), in the second, so the rule acts one
cycle late. A victim that needs one superblock is also picked into an empty
engine whatever the free count, because the GC stream's open superblock can
still hold it. The victims' needs leave in grant order when the victims pass
to the erase stage, which an assertion checks against the superblock, and
the rebuild jobs' needs leave in job order when the jobs are reported. The
picks are then:

#. A flagged closed superblock is picked whatever the free count, once the
   free superblocks can take it.
#. Otherwise, while ``free_count <= cfg.gc_start``, or ``free_count <= 2``
   while a rebuild job waits, a victim is picked, except while the
   rebuild's turn is set above a free count of 2 (see Victims and rebuild
   jobs).
   It is the wear-leveling victim when the spread (highest minus lowest
   erase count) is greater than ``cfg.wl_threshold``, at least
   ``cfg.wl_ratio`` normal victims have been granted since the last
   wear-leveling victim, the allocator is not holding host units for
   want of credits (``credit_wait_i`` low), and the free superblocks can
   take the wear-leveling victim. In every other case it is the normal
   victim, and only if its valid count is at most the gain limit.

A flagged superblock is first in the order of every pass, so one that the
free superblocks cannot take would keep every other victim out while
nothing else frees space. When the flagged normal victim of a pass does not
fit and the engine holds no victim, the policy sets ``flag_skip_q``, and the
scan orders the next pass without flags (``flags_first_i`` low, taken at
word 0 and kept for the pass). That pass treats every candidate as plain,
so its normal victim is the one with the lowest valid count, picked under
the rules for a victim that is not flagged. A pass without the flag order
clears ``flag_skip_q``, so the two orders alternate until the flagged victim
fits. The victims picked meanwhile free superblocks, for example ones whose
data firmware has trimmed.

Gain limit
~~~~~~~~~~

A normal victim whose valid units fill a destination superblock frees
nothing, and relocating it without end at ``GC_START`` only burns erase
cycles. ``mdn_gc_space`` therefore sizes a destination from the member mask
that the allocator reports at every open of either stream
(``opened_valid_i``, ``opened_member_i``). It counts the members of each
group one die a cycle, adds one less than the count of every group with two
or more members into ``D``, keeps the largest such group as ``G``, and then
sets in two more cycles

``gain_limit = 4 * D * (PagesPerBlock - 1) - 4 * G``

or 0 when that is negative. The term ``4 * G`` keeps one stripe back for the
pad that can end a relocation. An open during the count starts it again,
and until the first count after reset (``known_o`` low) every victim counts
as gaining. The policy registers the compare of the pass's normal count with
the limit in the same stage as the spread (``p2_gains_q``), so the pick
itself adds no compare.

No space
~~~~~~~~

``no_space_o`` drives ``STATUS.GC_NO_SPACE``. The front end also takes it,
with the allocator's credit and superblock waits, to reject writes and
flushes that find no room in its write queue. It comes from a register and
is decided only at a pass
end with no victim in the unit (``victims_q`` zero, the erase stage idle, no
victim claim or job waiting) and no rebuild job in the engine, because a
victim in flight still frees a superblock and a rebuild job's end returns
its reserve. There it is set when the policy wants a victim (as for a normal
pick, including the quiesce rule), the pass found a normal victim that is
neither flagged nor within the gain limit or that the free superblocks
cannot take, and no wear-leveling victim is due that they can take. A
flagged victim that needs more superblocks than are free therefore sets it,
in the passes of either order. A pass without any closed superblock leaves it clear. The want must be
seen at two such pass ends in a row, so that a free count that the metadata
unit has not yet raised after the last erase does not set it. It clears at a
pass end that does not see the want, at every granted victim and while the
unit is disabled.

====================== ============================================================
Register               Meaning
====================== ============================================================
``p2_gains_q``         The pass's normal victim is within the gain limit, or no
                       limit is known yet
``no_space_seen_q``    The last decided pass end saw a want of space with no
                       victim
``no_space_q``         ``no_space_o``
``need_sum_q``         GC superblocks needed by the victims in the engine
``reserve_q``          ``need_sum_q`` and the needs of the rebuild jobs in the
                       engine
``p2_engine_empty_q``  No victim or rebuild job in the engine held a need at
                       the pass end
``flag_skip_q``        The next pass is ordered without flags
``need_q``,            Need and superblock of each victim in the engine, in grant
``need_sb_q``          order
====================== ============================================================

The pick is claimed from closed to relocating on the second claim port of
the metadata unit, or from open to relocating for a superblock left open. A
refused claim is dropped and the next pass decides again. It is not a victim, so it leaves the count of normal victims alone.
A granted victim becomes a job for the relocation engine.

Victims and rebuild jobs
------------------------

The engine takes one job at a time, and a granted victim goes ahead of a
rebuild job that waits at the same time. While ``free_count <=
cfg.gc_start`` (and the unit is enabled, and either not quiescing or
``host_wait_q`` set), a victim pick
also goes ahead of rebuild jobs that have not yet entered the engine. A
rebuild job is held from the cycle the free count falls to the start level
until a pass end at which the policy could pick, that is with the engine
free, no claim outstanding and room in the erase stage. If that pass picks a
victim, rebuild jobs stay held until its claim is answered. If it finds
none, a waiting rebuild job can enter in the cycle after that pass end.
Below the start level the engine therefore alternates between a victim and
at most one rebuild job per pass.

A rebuild job is taken into a one-job buffer and its superblock is claimed
from closed to relocating on the second claim port before the engine reads
its record, so that no victim pick can relocate and erase the superblock
under the job. When the job has committed, the superblock is claimed back
from relocating to closed, and only then is the job reported on
``job_done_o``. The claim port serves the claim back first, then a victim
pick, then the claim of a new rebuild job, one claim at a time.

A refused claim means that the superblock has already been picked as a
victim. The job then goes through the engine without any summary, source or
map read, like a job whose die is not a member, and ends in order with the
jobs ahead of it. The victim's relocation reads the failed die's sectors
through reconstruction, so the rebuild counts the superblock as handled.

A rebuild job is held whatever the other settings while the free count is
2 or less, because the GC stream keeps the last two free superblocks for
its own opens and a victim must be able to finish in them. It also waits
until the free count covers the engine's reserve and its own need
(``rjob_fits_q``), and it does not enter while a victim claim is launched,
sent or answered, so that a victim and a job never both count the same free
superblock. A pass end in the cycle after a job entered picks nothing,
because its space compare did not see the job's need. All these free-count
compares are registered, so they act one cycle late.

A held rebuild job must not wait for a victim that firmware's ``GC_START``
never allows. While a rebuild job is offered on ``job_valid_i`` or waits in
the job buffer (``rebuild_wait_q``), the policy takes the free count as
below the start level whenever it is 2 or less, so it picks as with
``GC_START`` at 2. This also holds while ``cfg.quiesce`` is set, because a
job offered before the quiesce must end before the unit is idle. Each victim
granted while a job waits sets the rebuild's
turn (``rebuild_turn_q``). While the turn is set and the free count is above
2, the policy picks no victim that is not flagged, and the job is no longer
held behind the victim debt, so it enters the engine next. The turn clears
when a rebuild job enters the engine or no job waits. At a free count of 2
or less the turn has no effect, because there only a victim can free space.

==================== ============================================================
Register             Meaning
==================== ============================================================
``rebuild_wait_q``   A rebuild job is offered or buffered (registered, one cycle
                     late)
``rebuild_turn_q``   A victim was granted while a rebuild job waited, so the job
                     goes before the next victim that is not flagged
``rjob_need_q``      GC superblocks that the buffered rebuild job needs
``rjob_fits_q``      The free count covers ``reserve_q`` and ``rjob_need_q``
``held_need_q``      Need of each rebuild job in the engine, in job order
==================== ============================================================

Credits
-------

While the free count is at or below ``GC_THRESHOLD``, each host data unit
spends one credit in the allocator. A victim grants
``4 * data_pages - valid_count`` credits, where ``data_pages`` is the data
page count of its superblock record and ``valid_count`` the count seen by
the pass that picked it. The grant is sent when the engine has read the
record. The record of a superblock left open holds no data page count,
because no close wrote it, and its erase frees a whole superblock, so it
grants ``capacity_o - valid_count`` of ``mdn_gc_space``, or the data units
of a superblock of every die while no size is known (491,040 in the default
build, 84 in the proof build), and nothing where the count is the larger.
A wear-leveling victim is never picked while the allocator waits for
credits, so every victim picked then grants the space it frees. Because
``GC_START`` is at or above ``GC_THRESHOLD`` in any useful setting, GC runs
before host writes start to spend credits, and a drive held at its
threshold keeps writing at the rate at which victims free space.

Credits granted above the threshold stay in the allocator. With
``GC_THRESHOLD`` at 2 the throttled host stream is also at the two
superblocks kept for GC, so it waits for a superblock (``sb_wait_o``) long
before the saved credits run out. ``top_gc_wear_credit`` and
``top_gc_wear_credit_tight`` therefore run the proof build at a threshold
of 3, with ``GC_START`` at 4 and 3.

Relocation engine
-----------------

A job is a superblock, a first and last row and an optional die filter.
A victim's job covers rows 0 to the row before the summary row with no
filter. The engine works through the job in these steps, each of which
keeps many requests in flight (a superblock left open skips steps 2 and 3,
see L2P walk):

#. Read the superblock record from DRAM (eight beats at
   ``RECORD_BASE + sb * 128``) for the member mask, the retired mask, the
   rotation, the summary row and the data page count. The read is sent
   only while ``rec_write_busy_i`` is low. The DRAM does not order a read
   behind a write of another id that has no response yet, and a superblock
   claimed right after its close would otherwise read its record as
   written at open, with no data pages. A job with a die
   filter whose die is not in the member mask ends here, without any
   summary read, and is reported once the jobs ahead of it have ended.
#. Read each summary page of the summary row from NAND into four GC
   handles, and stream it from the buffer in 4-beat bursts, at most two
   in flight. Beat ``i`` of summary page ``j`` holds the four LBAs of data
   page ``page_seq = j * 1024 + i``.
#. Walk the data positions of the superblock in ``page_seq`` order, one die
   a cycle, in the order the allocator filled them (row by row, group by
   group, data members in ascending die order, skipping each group's parity
   die), so every beat gets its die and row without a divide. Beats past the
   record's data page count, and beats of pages outside the job's rows or
   die filter, are dropped.
#. Look up each LBA that is not unmapped (``MAP_LOOKUP`` on the GC map
   source). A sector is valid when the entry equals its own address
   ``{die, sb, row, sector}``.
#. Read the valid sectors of a page with one address read
   (``RSRC_GC``), each sector into its own GC handle.
#. Hand each read sector to the allocator's GC stream as a ``gc_unit_t``
   with its LBA, handle and source address. The allocator maps it with a
   conditional update that applies only if the entry still holds the
   source.

The engine keeps up to 16 pages between lookup and hand-over. Each sector of
a page context has its own LBA slot (64 in all), which is written when the
sector's lookup is sent and read when the unit is loaded for hand-over. The
LBA stays at the slot bank's output while the unit waits for the allocator,
so the context can be taken by a new page meanwhile. A lookup never waits for
a slot. The sectors of a page that read ok are handed over at once, and its
uncorrectable sectors follow when their reconstruction results arrive. Half
of the slots are flops and half are a ``fakeregfile_32x46`` register file,
which keeps the unit within both the 1,024-bit limit for a flop array and the
SRAM budget.

A sector whose
source read is uncorrectable is reconstructed (the scheduler sends the
request, and the result comes back on the reconstruction completion with
source ``RSRC_GC``). A sector that cannot be reconstructed is handed over
with ``lost`` set and the pad handle, so its entry becomes lost
(0xFFFF_FFFE) if it still holds the source, and error 10 (lost) is logged
with the LBA as information.

L2P walk
~~~~~~~~

A failed summary program is not placed again (see the allocator unit guide,
Failures), so the summary page is read back through reconstruction of its
stripe. When that stripe has lost its parity too, a sector of the summary
page can be neither read nor rebuilt, and its 256 beats name no LBA. The
fetch notes every such beat in the job's range. At the end of the job's
stream it then finds the LBAs of the whole job in the L2P table instead.

A victim left open (``left_open`` in its job) has no summary row at all,
and its record can still name one from an earlier use or from a close
whose claim the reset cut off. The fetch therefore reads no summary page
of it and goes to the walk as soon as the record is read and the job has
its slot in the engine. The walk has three steps:

#. Wait until the engine is drained: no page in a context and every unit
   handed over committed. A lookup of the walk then never meets a
   conditional update of the stream still on its way, so no sector is
   handed over twice.
#. Ask for a map-cache clean pass on ``clean_pass_req_o`` and wait for the
   end of the first pass that starts after the ask, as the erase stage does.
   DRAM then holds every entry that names the superblock.
#. Read the L2P table from ``L2P_BASE`` over ``[0, CAPACITY)`` in bursts of
   up to 16 beats (four entries a beat, never crossing a 256-byte block)
   with id 1, up to eight bursts in flight. An entry that names the job's
   superblock, within its rows and die filter, is a hit. The hits of a beat
   go to the lookups as data pages, the hits on one page together, and from
   there on they are relocated like the stream's pages.

The lookup of each hit goes through the map cache, so a host write or trim
that overwrote the LBA after the clean pass wins, and the conditional update
covers the race after the lookup. A rebuild job walks in the same way, with
its die filter. The walk keeps no state over a reset. A table load turns a
relocating superblock back into a closed one, or into an open one left open,
and its next relocation walks again.

An entry in DRAM names only a page whose program reported ok, or a failed
data page (see the interface guide, Garbage collection), so the walk of a
superblock left open reads none of its unprogrammed pages. A failed page
reads as failed, and its sectors are rebuilt or handed over lost.

The read data is never held back, because the DRAM read channel is shared
with the map cache that the lookups of earlier hits wait for. A beat with
hits that finds the four-beat hit queue full, or a beat with an error
response, is dropped with every beat after it. Once the bursts in flight
have ended, the walk reads again from the dropped beat. A failed burst logs
error 4 as a record read does.

At four entries a cycle a walk takes at least ``CAPACITY / 4`` cycles, and
longer while the DRAM read latency is above 128 cycles, the beats that eight
bursts hold. The default build filled to its 2,011,299,840 data units (4,096
superblocks of 491,040) takes at least 502,824,960 cycles, 0.94 s at
533 MHz, and it takes that long for each superblock left open. The fetch
takes no other job meanwhile, so victims and rebuild jobs behind it wait.

A job ends when every unit it handed over has committed (see below). The
engine then reports the job on ``job_done_o`` to the rebuild unit, or
passes a victim to the erase stage. Rebuild jobs are reported in the order
they were taken. A victim goes to the erase stage as soon as its own units
have committed, also ahead of an older rebuild job, because that job can be
waiting for a GC superblock that only the victim's erase frees. At most 512
units handed over may wait
for their commit, which keeps the modular compares of the commit count
valid.

The engine raises ``gc_pad_req_o``, so that the allocator pads and commits
the GC stream's open page and stripe, only where no more units can fill
them. Units must wait for their commit, no lookup or source read may be
outstanding, and the condition must hold for 32 cycles. The engine then
pads once the 512 units are reached, also while sectors wait for
hand-over, because the hand-over waits for the commit. Otherwise no sector
may wait for reconstruction or hand-over, and one of these must hold:

* the job of the last unit handed over has ended (its end marker has come
  from the fetch and none of its pages is left in the engine),
* the fetch waits for the engine to drain before an L2P walk, or
* a source read waits for a handle while the allocator owes no GC page
  report (``gc_pages_out_i`` low), because the handles of the open page
  return only once it is programmed.

A slow summary read, L2P walk, source read, reconstruction or map answer
in the middle of a job therefore never pads. Apart from the pads of a
blocked engine (the drain, the handles and the 512 units), each job wastes
at most the one stripe less one unit that its superblock need counts. When
the next job hands over units within the 32 cycles, they fill the page, and
the pad waits for the end of that job. The pad is the only pad of a GC page
that is not a close or a quiesce, because the allocator's GC stream has no
idle timer. Without it the last units of a job would wait for later
relocations that may never come.

Commit
------

The allocator counts GC units in the order it accepts them. Its output
``gc_committed_i`` is the number of accepted GC units (modulo 2^16) whose
stripes have all had their parity programmed ok and whose conditional map
updates have been answered. The engine notes the count at which each job
handed its last unit, and the job has committed when ``gc_committed_i``
reaches it.

GC handle pool
--------------

The pool holds ``GC_HANDLE_COUNT`` handles from ``GC_HANDLE`` (at most 128,
and at least 16, because two summary pages can hold eight handles while a
page waits for its source read handles). Free handles are kept as a map of
128 bits, and the lowest free handle is given out first. The map is filled
one handle per cycle after enable. A handle leaves the map for a summary page
or a source read, and returns when:

* a summary handle has been streamed,
* the page of a relocated unit has programmed, the parity unit has read the
  unit for its XOR request, and every host read forwarded to it has been
  released on the release port, or
* its sector could not be reconstructed. The handle returns when the lost
  unit is loaded for hand-over, before the allocator takes it, because a
  lost unit carries the pad handle and nothing reads the sector's own handle
  after the failed reconstruction result.

The allocator reports such a page on ``gc_done_i``, with the four handles
and the unit mask of its descriptor, and the pool takes one page at a time
and returns its handles one per cycle. A unit whose handle is outside the
pool (a lost unit carries the pad handle) is dropped. The handle does not
wait for the stripe to commit, so a GC stream with a group width of 32
fills its stripes with 64 handles. A failed page keeps its handles for the
rewrite, which is reported when it programs.

The scheduler pulses ``gc_fwd_valid_i`` for every host read unit it
completes with a GC handle (location 2), and the host sends one release per
such completion. A forward comes only while the page's program is pending,
and the scheduler reports it before the completion of that program, so the
pool has counted it before the page's report arrives. The pool keeps an 8-bit count of forwards not yet released
for each handle. A count that would pass 255 stays at 255, and the handle is
then kept out of the pool for good and error 14 (GC handle pinned) is logged,
because a lost handle is safe and a reused one is not.

A release of a handle whose count is zero, or of a handle outside the GC
range (``GC_HANDLE_BASE`` and the handles above it), is ignored and logged as
error 14 with the released handle as information. It names no completion of the
block, for example one made before a reset, and counting it down would let
the handle be reused while a later forward is still being fetched. A
release of a kept handle is ignored without a log. The pinned and stray
logs use separate hold slots. The release port is not ready while a stray
release is found or its entry waits in its hold slot. A handle is pinned at
most once until reset, so the pool keeps one report flag per handle, and the
pinned reports leave the flags lowest handle first whenever their hold slot
is empty.

Erase
-----

A victim is erased when all of these hold:

* its job has committed,
* a scan pass after the commit has seen its valid count at zero, and
* every host read that had reached its lookup when that pass ended has
  completed (``stamp_oldest_i`` has passed the value of ``stamp_next_i``, the
  front end's lookup stamp, noted at the
  end of the pass), and
* a clean pass of the map cache that started after that scan pass ended has
  ended too.

The clean pass writes back every map-cache line that was dirty when it
started, so the lines dirtied by the updates that moved the victim's LBAs
elsewhere are in DRAM before the erase, and a reset without quiesce finds
no L2P entry in DRAM that names the erased superblock. A slot asks for a
pass (``clean_pass_req_o``, the OR of its asks and the L2P walk's ask) in
the cycle after the scan
pass that sees its count at zero. The first ``clean_pass_start_i`` after that
turns the ask into a wait, and the next ``clean_pass_end_i`` ends the wait,
so a pass already running when the slot asks does not count, and every slot
that asked before a pass starts shares it. The pass runs beside the read
stamp fence. The slot leaves the fence when the stamps have passed and then
waits for the pass, if it has not ended yet, so the stamp compare is made
only while the noted stamp is fresh and cannot wrap. The map cache's unit guide gives the bound of a pass. It
depends only on the map cache's issue slots and DRAM writes, never on an
erase, so the wait cannot close a loop through host writes that wait for a
free superblock, GC units that wait for the erase, or lookups that wait for
DRAM.

Valid-count changes reach the table through the combining buffer of the
metadata unit, so a count read in the first pass after the commit can still
be stale. A victim whose count is not zero at the end of a pass therefore
tries the next pass, up to four passes in all, and the stamp is noted at the
end of the pass that sees zero.

The erase stage holds up to four victims. It sends one erase per member die
of the victim's record whose block is not retired, and counts their
completions. For each failed erase it sends an erase result with ``ok = 0``
for that die to the metadata unit, which retires the block in the record.
When every erase has completed, it sends one result with ``ok = 1``, which
sets the superblock free and raises its erase count. A victim whose valid
count is not zero in any of its four passes is left relocating, and error 15
(victim not empty) is logged with the superblock. When two victims fail in
the same pass, or the hold slot of the erase stage is still full, the victim
is reported one pass later.

Status and events
-----------------

==================== ===========================================================
Output               Meaning
==================== ===========================================================
``idle_o``           High only while no victim or rebuild job is in the unit
                     (from its claim to its erase result or job end), no claim
                     waits for its answer, every GC handle is back in the pool
                     and no error waits on ``err_*``
``evt_victim_o``     One pulse per victim picked, in the cycle after its claim
                     is granted. A refused claim and the claims of rebuild jobs
                     give none.
``evt_reloc_o``      One pulse per unit that the allocator takes on
                     ``gc_unit_*``
``evt_erase_o``      One pulse per erase command that the scheduler takes
==================== ===========================================================

Error log
---------

The unit has five sources of error entries (summary fetch, relocation,
pinned handles, erase and stray releases), and each has one hold slot in
front of a four-entry queue to the error-log port. A source waits while its
slot is full, so the unit drops no entry. The fetch holds the last beat of
a failed DRAM or buffer burst (``dram_r_ready_o`` or ``buf_r_ready_o`` low),
the relocation engine holds a lost unit, and the erase stage keeps a victim
that is not empty relocating for another scan pass. Note that a slow
error-log port can therefore stall the summary fetch.

==== ===================== =================================================
Code Meaning               Information word
==== ===================== =================================================
4    AXI error             ``{port, id, resp}``, the access is retried
10   Lost sector           LBA
14   GC handle pinned      Handle (pool index when kept for good,
                           released handle for a stray release)
15   Victim not empty      Superblock
==== ===================== =================================================

Port list
---------

============================ ====== ============================ ==========================
Port                         Dir    Type                         Connects to
============================ ====== ============================ ==========================
``clk_i``, ``rst_ni``        in     ``logic``                    clock, reset
``cfg_i``                    in     ``cfg_t``                    registers
``scan_valid_i``             in     ``logic``                    metadata ``scan_valid_o``
``scan_i``                   in     ``sb_scan_beat_t``           metadata ``scan_o``
``free_count_i``             in     ``logic [BlockW:0]``         metadata ``free_count_o``
``claim_valid_o``            out    ``logic``                    metadata claim port 1
``claim_ready_i``            in     ``logic``
``claim_o``                  out    ``sb_claim_t``
``claim_rsp_valid_i``        in     ``logic``
``claim_rsp_ready_o``        out    ``logic``
``claim_rsp_i``              in     ``sb_claim_rsp_t``
``credit_valid_o``           out    ``logic``                    allocator ``credit_valid_i``
``credit_o``                 out    ``logic [ValidCountW-1:0]``  allocator ``credit_i``
``credit_wait_i``            in     ``logic``                    allocator ``credit_wait_o``
``sb_wait_i``                in     ``logic``                    allocator ``sb_wait_o``
``opened_valid_i``           in     ``logic``                    allocator ``opened_valid_o``
``opened_member_i``          in     ``logic [NumDies-1:0]``      allocator ``opened_member_o``
``die_excl_mask_i``          in     ``logic [NumDies-1:0]``      scheduler ``die_excl_mask_o``
``die_failed_mask_i``        in     ``logic [NumDies-1:0]``      scheduler ``die_failed_mask_o``
``job_valid_i``              in     ``logic``                    rebuild unit
``job_ready_o``              out    ``logic``
``job_i``                    in     ``reloc_job_t``
``job_done_valid_o``         out    ``logic``                    rebuild unit
``job_done_ready_i``         in     ``logic``
``job_done_o``               out    ``reloc_done_t``
``map_req_valid_o``          out    ``logic``                    map arbiter, ``MSRC_GC``
``map_req_ready_i``          in     ``logic``
``map_req_o``                out    ``map_req_t``
``map_rsp_valid_i``          in     ``logic``
``map_rsp_ready_o``          out    ``logic``
``map_rsp_i``                in     ``map_rsp_t``
``rd_valid_o``               out    ``logic``                    scheduler ``addr_rd_*``
``rd_ready_i``               in     ``logic``
``rd_o``                     out    ``rd_req_t``
``rd_cpl_valid_i``           in     ``logic``                    scheduler ``addr_cpl_*``
``rd_cpl_ready_o``           out    ``logic``                    (source ``RSRC_GC``)
``rd_cpl_i``                 in     ``rd_cpl_t``
``recon_cpl_valid_i``        in     ``logic``                    reconstruction completions
``recon_cpl_ready_o``        out    ``logic``                    (source ``RSRC_GC``)
``recon_cpl_i``              in     ``rd_cpl_t``
``gc_unit_valid_o``          out    ``logic``                    allocator ``gc_unit_*``
``gc_unit_ready_i``          in     ``logic``
``gc_unit_o``                out    ``gc_unit_t``
``gc_pad_req_o``             out    ``logic``                    allocator ``gc_pad_req_i``
``gc_committed_i``           in     ``logic [GcUnitSeqW-1:0]``   allocator ``gc_committed_o``
``gc_done_valid_i``          in     ``logic``                    allocator ``gc_done_*``
``gc_done_ready_o``          out    ``logic``
``gc_done_i``                in     ``gc_page_done_t``
``gc_pages_out_i``           in     ``logic``                    allocator ``gc_pages_out_o``
``erase_valid_o``            out    ``logic``                    scheduler ``erase_*``
``erase_ready_i``            in     ``logic``
``erase_o``                  out    ``erase_req_t``
``erase_cpl_valid_i``        in     ``logic``                    scheduler ``erase_cpl_*``
``erase_cpl_ready_o``        out    ``logic``
``erase_cpl_i``              in     ``erase_cpl_t``
``erased_valid_o``           out    ``logic``                    metadata ``erased_*``
``erased_ready_i``           in     ``logic``
``erased_o``                 out    ``erase_cpl_t``
``gc_fwd_valid_i``           in     ``logic``                    scheduler ``gc_fwd_valid_o``
``gc_fwd_handle_i``          in     ``logic [HandleW-1:0]``      scheduler ``gc_fwd_handle_o``
``rel_valid_i``              in     ``logic``                    host release port
``rel_ready_o``              out    ``logic``
``rel_i``                    in     ``host_release_t``
``stamp_next_i``             in     ``logic [StampW-1:0]``       front end ``stamp_lookup_o``
``stamp_oldest_i``           in     ``logic [StampW-1:0]``       front end ``stamp_oldest_o``
``clean_pass_req_o``         out    ``logic``                    map cache ``clean_pass_req_i``
``clean_pass_start_i``       in     ``logic``                    map cache ``clean_pass_start_o``
``clean_pass_end_i``         in     ``logic``                    map cache ``clean_pass_end_o``
``rec_write_busy_i``         in     ``logic``                    metadata ``rec_write_busy_o``
``dram_ar_valid_o``          out    ``logic``                    DRAM read arbiter port
``dram_ar_ready_i``          in     ``logic``                    ``DRAM_PORT_GC``
``dram_ar_o``                out    ``axi_req_t``
``dram_r_valid_i``           in     ``logic``
``dram_r_ready_o``           out    ``logic``
``dram_r_i``                 in     ``axi_r_t``
``buf_ar_valid_o``           out    ``logic``                    buffer read arbiter port
``buf_ar_ready_i``           in     ``logic``                    ``BUF_PORT_GC``
``buf_ar_o``                 out    ``axi_req_t``
``buf_r_valid_i``            in     ``logic``
``buf_r_ready_o``            out    ``logic``
``buf_r_i``                  in     ``axi_r_t``
``idle_o``                   out    ``logic``                    status
``feed_idle_o``              out    ``logic``                    allocator: nothing more to place, so the GC stream may close on quiesce
``no_space_o``               out    ``logic``                    registers ``STATUS.GC_NO_SPACE``, front end
``evt_victim_o``             out    ``logic``                    event counters
``evt_reloc_o``              out    ``logic``
``evt_erase_o``              out    ``logic``
``err_valid_o``              out    ``logic``                    error log
``err_ready_i``              in     ``logic``
``err_o``                    out    ``err_entry_t``
============================ ====== ============================ ==========================

The unit has no write channels. It reads records with id 0 and L2P bursts
with id 1 on the DRAM port, and summary bursts of 4 beats with ids 0 and 1 on the buffer port, keeps
``dram_r_ready_o`` and ``buf_r_ready_o`` high outside reset, and sends a
record read or a burst again after an error response. Every ready output is
low in reset and in the first cycle after it.

Verification
------------

The testbench (``dv/tests/gc/tb_gc.sv``) models the metadata table (scan
beats with gaps, claims by test and set, erase results), the map arbiter
(lookups answered from an L2P table), the scheduler (address reads after
random delays, some uncorrectable, reconstruction results of which some
fail, erases of which some fail), the allocator (units taken under
backpressure, placed in pages of four that report their handles in any
order after random delays and only once their forwards have been sent, and
committed in groups of eight whose pages have reported, or all after a pad
request),
host forwards and releases up to 3,000 cycles after the commit, and DRAM
and buffer slaves with error responses. Each superblock that the testbench
fills as closed has its close record write unanswered for up to 60 cycles
(``rec_write_busy_i`` high), and other record writes raise the input now
and then. A record read sent in that window returns the record as written
at open, so a read that ignores the input relocates nothing and the victim
fails its erase. It checks each claim against a
plain minimum search over the snapshot of the pass it follows, the credit
of each victim, that every valid sector is handed over exactly once with
its LBA and a handle that holds its data, that a handle is never taken
while a unit or a forwarded read still uses it, the erase fence, and the
erase results. Its map-cache model starts a clean pass a few cycles after
``clean_pass_req_o`` rises, and now and then unasked as firmware does, and
ends it after up to 300 cycles. The erase of a victim must follow the end of
a pass that started after the scan pass that saw its count at zero, and the
request must stay up until a pass starts. The handle of a lost sector counts as free once the unit has
taken its failed reconstruction result. With ``+hold_commit``
(``gc_early_return``, ``gc_early_wide``) the victims' data rows are full of
valid units, and nothing commits until the unit has handed over more units
than its 16 to 23 handles, lost units aside. It can do that only by taking
back the handles of reported pages. A pass that ends near a change of
the free count or of ``credit_wait_i`` is not checked, because the unit
may see either value. When such a pass yields a granted victim that is both
candidates, the testbench no longer knows the count of normal victims and
accepts either candidate until the next wear-leveling victim. A reset clears
the testbench's record of failed reconstructions, because the unit reads
those sectors again. Inside the pool, an assertion keeps
one bit per handle and fails when a handle leaves the free map while it is
out or returns while it is in, and the relocation engine checks its LBA
slots the same way. With ``+quiesce`` (``gc_quiesce``) ``cfg.quiesce`` stays set for the whole
run, so a claim is expected only after a pass that ended while
``credit_wait_i`` or ``sb_wait_i`` was high, each of which the testbench
raises at random, and the run must still reach its victim count. The tests
in the manifest are ``gc_random``, ``gc_reset``, ``gc_backpressure``,
``gc_default``, ``gc_wide``, ``gc_measure``, ``gc_early_return``,
``gc_early_wide``, ``gc_scan_restart``, ``gc_lost``, ``gc_err_burst``,
``gc_quiesce``, ``gc_left_open``, ``gc_left_open_default``,
``gc_left_open_small``, ``gc_need`` and ``gc_rebuild_reserve``.

========================================== ======== ===============
Measurement (gc_measure)                   Result   Target
========================================== ======== ===============
Scan, superblocks per cycle                5.90     4
Relocation, units per cycle, no            0.442
backpressure and short latencies
========================================== ======== ===============

With ``+rebuild`` (``gc_rebuild``, ``gc_rebuild_wide``) the testbench
then sends rebuild jobs for closed superblocks, alternating a die outside
the member mask, which must end within 400 cycles with no summary read,
buffer burst or lookup, and a member die, whose valid sectors must all be
handed over and no sector of another die. With ``+rebuild_hold`` (``gc_rebuild_hold``) the
free count is held at 2 for 2,000 cycles while a rebuild job is offered,
and the job must not be taken before the count rises. Each rebuild job
must have its superblock claimed to relocating before its record read and
claimed back to closed before its end, and one job per round is sent for a
superblock that is erasing, whose claim must be refused and whose job must
end without a read (``gc_rebuild``). With ``+stray`` (``gc_stray``) the
testbench sends, now and then, a release of a handle with no forward
outstanding, and each must be logged as error 14 with its handle and leave
the handle counts unchanged. In every test a
rebuild job taken at a free count of 2 or less, or below the start level
while a victim claim is outstanding, fails.

Every test also checks the status outputs. A victim event must follow each
granted victim claim in the next cycle, and no event may come without a
granted claim response just before it. ``idle_o`` must be low while a
granted victim has no erase result yet and while an error waits on the log
port, and the unit must be idle after the last victim, which needs every GC
handle back in the pool. Summary reconstructions always succeed in the
testbench, so only the top-level tests ``top_summary_lost_parity`` and
``top_cv_gc_not_empty`` run the L2P walk for lost summary beats. ``gc_lost``
reads 40 % of the source pages with
uncorrectable sectors, of which 70 % fail reconstruction, so that the
handles of lost units often return while the pool takes other handles.

The testbench also counts the DRAM and buffer read bursts that end with an
error response, and the unit must log error 4 exactly once for each of them.
``gc_err_burst`` answers 20 % of the read beats with an error and takes an
entry from the error-log port in only 1 % of the cycles, so the fetch keeps
its hold slot full and must wait for room. The stamp model of the
testbench lets the oldest read stamp fall behind by up to 256 stamps, the
number of host reads the front end can have in flight.

With ``+scan_restart`` (``gc_scan_restart``) the testbench now and then
loads new erase counts into its table, as a table load by firmware does, and
restarts the scan at word 0 in mid-pass. The counts of one load lie within
three of each other, and loads alternate between low and high counts, so a
pass that kept a minimum from before the restart shows a spread that the
pass itself does not have and picks a wear-leveling victim that the
testbench does not expect.

With ``+left_open`` (``gc_left_open``, ``gc_left_open_default``,
``gc_left_open_small``) 40 % of the superblocks that the testbench fills
(``+left_open_pct``) are made as a table load leaves a superblock that was
open at a reset: open with ``left_open`` and ``unprotected`` set, and a
record as written at open, or in 30 % of them a record whose close was
written but whose claim was not. Now and then none of its LBAs is still
mapped to it. The DRAM slave then also answers L2P reads from the
testbench's L2P table, with error responses, and checks that every burst
stays in its 256-byte block and inside ``CAPACITY``, and that the walk runs
only while such a superblock is relocating. The testbench picks these
superblocks as candidates in its plain search, expects their claims from
open, fails any summary read of them, and checks that each is walked,
relocated and erased with no LBA still mapped to it. It expects the credits
of such a victim from its own size model: the data units of the reported
open less the valid count, or of a superblock of every die when no open has
been reported, and zero when that is negative. With ``+opened`` the
testbench reports one open before the scan starts, of every die but one, or
with ``+small_open`` of two dies only, and it then checks the gain limit of
the normal victims too. With ``+small_open`` the testbench fills every data
row with valid units, so that a victim holds more valid units than the
reported superblock, and at least one victim must grant no credit.

The plain search also follows the needs. It sizes the next superblock from
the dies it excludes, and a flagged victim that needs two or three
superblocks, more than the free count of its pass, is replaced by the first
candidate of the order without flags, which must then fit and gain like any
victim that is not flagged. A wear-leveling victim that does not fit is not
expected, and one that needs more than one superblock also lets the normal
victim through. With ``+need`` (``gc_need``) the testbench, after the random
run, excludes every die but the first two, so that the next superblocks hold
one data die, holds the free count at 2, trims every candidate and fills one
flagged superblock of every die with valid units, which then needs three
superblocks. Over 40 passes it must not be picked and ``no_space_o`` must
rise. A small superblock filled next must be picked ahead of it, which clears
``no_space_o``, and the flagged one must be picked and erased once the free
count is 3.

With ``+rebuild_reserve`` (``gc_rebuild_reserve``) the testbench, after the
random run, sends a rebuild job at a free count of 3 for the die with the
most valid sectors of a closed superblock and commits nothing, so the job
stays in the engine with its reserve. It then flags a closed superblock of
one superblock's need and holds the free count at 1 for eight passes, in
which the victim must not be claimed, because the job's reserve and the
victim's need take two superblocks. At a free count of 2 the victim must be
claimed, and once commits go on again the job must end and the unit must
become idle.
