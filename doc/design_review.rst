Design review
=============

The architecture was reviewed before design work began, by reviewers who had
no part in it and were given only the requirements and the plan. They worked
concrete cases through it (operations meeting on the same state, full queues,
errors and resets in mid-operation) and recomputed its budgets. A second
review of the plan added six cases, a third review, of the garbage
collection, reconstruction and rebuild additions, added ten, a review of
the scheduling changes five, a review of the erase, write-channel and
table changes ten, and a review of the held-read order and the
unprotected-stripe changes nine. Faults seen later at the block's ports are
listed in the same form at the end, and so are the seven cases that a review
of the pass copies, the owed reports and the reclaim after a reset added. Each finding below states the failing case,
its severity, the fix that the design carries, and the test or run that
shows it. Where that test is on the known-issues list, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A single write at queue depth 1 sits in the open page with no pad
       trigger and never completes. Trims queued behind it fill the window
       and stall the next write.
     - Hang
     - The host stream pads its open page after ``PAD_IDLE`` idle cycles.
       Trims go straight to the map cache, and only a trim that hits a window
       entry waits, requesting a page pad.
     - ``tr_lone_write``, ``tr_trims_behind_write`` (top level),
       ``alloc_lone``, ``alloc_padreq`` (unit)
   * - 2
     - A read translated to a victim superblock waits on a busy die while GC
       empties the victim, and the erase overtakes the read. The read then
       returns another LBA's data.
     - Data corruption
     - Reads are stamped at acceptance. A victim is erased only after every
       read stamped before its valid count reached zero has completed.
     - Read stamps and the write fence: ``front_directed`` (unit). The
       erase fence: ``gc_random`` (unit), ``top_gc_erase_fence`` (top
       level).
   * - 3
     - A read forwarded to a write or GC handle completes after the
       program reports, and the handle has already been freed and reused.
     - Data corruption
     - A write completes only after every read accepted before its last
       unit reported has completed. GC handles are returned only after
       their program has reported and the host has released every forward
       (second review, case 1).
     - ``front_directed`` (unit), ``tr_fwd_handle`` (top level). GC
       handles: ``gc_random`` (unit), ``top_gc_late_release`` (top level).
   * - 4
     - Address reads (degraded reads, GC summary reads) overtake queued
       programs of the same page and read erased pages.
     - Data corruption
     - Every program has a pending record. An address read that matches one
       waits until the program reports. A superblock closes only after its
       summary row has programmed.
     - ``sched_default`` (unit, directed case of an address read waiting
       for its page's program), ``top_gc_early_close`` (top level, GC picks
       an early-closed superblock at once, every NAND read of an erased page
       fails the test)
   * - 5
     - A stale scan result lets both streams open the same free superblock.
     - Data corruption
     - Superblock state changes are claims made by test and set in the
       metadata unit. A stale pick is refused.
     - ``meta_default`` (unit, two ports claiming one superblock)
   * - 6
     - With a failed die and many degraded reads, freed parity slots are
       lent out by quarters and never become whole, so the GC stream stops.
     - Hang
     - Quarters are lent from one slot at a time, and no new quarter is lent
       while a stream waits for a slot, except in a read turn. A quarter
       request that waits while the last slot went to a stream opens a turn,
       and the next free slot lends before it is offered, so streams that
       always want a slot cannot hold off the degraded reads either.
     - ``parity_random`` and ``parity_read_turn`` (unit, lending rules and
       read turns), and the rebuild case ``top_rb_slot_pressure`` (top
       level).
   * - 7
     - Two failed programs on one die hold both of its pending records, and
       the rewrite needs a record on the same die.
     - Hang
     - A record is freed at every completion. The failed descriptor waits on
       a rewrite queue and is reused.
     - ``sched_default``, ``alloc_twofail`` (unit), ``tr_two_fails`` (top
       level)
   * - 8
     - The parity program misses 1,200 cycles when other work, reconstruction
       and a flush's pad units compete with the final page's XOR.
     - Target miss
     - Pad units skip read and XOR. Final-page units go first and other
       bursts are cut to 16 beats. The descriptor goes out on the last write
       response. The buffer latency bound (128 cycles read plus write
       response) is stated in the interface.
     - ``parity_latency``, ``parity_latency_flush`` (unit),
       ``top_parity_latency``, ``tr_parity_latency`` (top level)
   * - 9
     - Held programs or a victim's erases fill the program pool and the
       parity descriptor waits for a completion.
     - Target miss
     - Five pool entries are kept for parity programs and at most 16 may be
       erases. A parity program goes after at most one read on its die. The
       pool holds 96 entries, so 6 GB/s of 16 KiB writes fits with program
       times up to about 132,000 cycles.
     - ``sched_default`` (unit, pool limits), ``tr_pool_full`` (top level)
   * - 10
     - Five slots cap sequential write below 6 GB/s at TLC program times.
     - Throughput
     - No plan change reaches 6 GB/s at 1 ms program times. The bound is
       (S - 1) x 240 KiB per program time. A parity program goes after at
       most one read on its die.
     - ``tr_slot_bound`` (top level) measures sequential write at two
       program times against the bound. ``top_seq_write_16k`` and
       ``top_seq_write_128k`` measure the 6 GB/s figure at a 120 us
       program time.
   * - 11
     - Single-port macros cannot serve one-per-cycle rates for die state,
       tag table and superblock table.
     - Minor
     - Die state in a two-port register file, command intake every second
       cycle with in-flight flags in flops, valid-count changes combined
       before the read-modify-write.
     - ``mapc_measure`` (unit), ``top_read_rate``, ``tr_translation_rate``
       (top level)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A host read forwarded to a GC handle completes, the program then
       reports, and the handle returns to the GC pool while the host is
       still fetching from it.
     - Data corruption
     - The completion names a GC handle with its own location code, and the
       host releases it on the release port. The GC unit returns a handle
       only after its program has reported and every forward is released.
     - ``gc_random`` (unit, releases up to 3,000 cycles after commit),
       ``top_gc_late_release`` (top level)
   * - S2
     - Two data pages of one stripe fail in the last rows while the host
       stream may not take a new superblock. Reads of those LBAs find no
       pending record and return uncorrectable, and GC later maps them to
       lost while the host writes complete successfully.
     - Data corruption
     - The scheduler keeps a forwarding entry for each failed page until
       its rewrite has been mapped, so host reads get the write's handle.
       A superblock is not closed while a rewrite of one of its pages is
       pending.
     - ``sched_default`` (unit, failed-page forwarding until the clear),
       ``alloc_fail`` (unit)
   * - S3
     - After a reset, a late channel completion or AXI response from before
       the reset is taken as the answer to a new request.
     - Data corruption
     - The interface requires the sequencers, DRAM and buffer to be reset
       with the block. A completion on a way with no command outstanding is
       logged, dropped and flagged by an assertion.
     - ``sched_default`` (unit, completion with nothing outstanding),
       ``top_reset_traffic`` (top level)
   * - S4
     - A die that fails every program but reads well uses up the GC reserve,
       because each new superblock still includes it and closes early.
     - Hang
     - A die on which a program has failed is left out of newly opened
       superblocks until firmware clears the exclusion or declares the die
       failed. Later successful programs do not lift it, because the
       rewrite and pad pages of the failing superblock succeed on the same
       die. Exclusions that would leave a new superblock without a group of
       two members are not applied to it, so failures on most dies cannot
       stop the rewrites.
     - ``sched_default`` (unit, declare and clear), ``top_prog_fail``,
       ``top_cv_fail_burst`` (top level)
   * - S5
     - The last relocated sectors stay in the GC stream's open page, so a
       rebuild never commits them and never finishes.
     - Hang
     - The GC unit asks the allocator to pad and commit the GC stream's
       open stripe when it has nothing more to send and a job waits for
       its data to commit.
     - ``alloc_gcpad``, ``gc_random`` (unit), ``top_gc_lone_sector`` (top
       level), and the rebuild case ``top_rb_rebuild`` (top level).
   * - S6
     - Wear leveling replaces normal GC while host writes need credits, so
       no credits are granted for minutes.
     - Hang
     - Wear leveling takes at most one victim after every N normal victims,
       and normal victims are chosen whenever host writes wait for credits.
     - ``gc_random`` (unit, wear-leveling picks against an independent
       search), ``top_gc_wear_credit`` (top level)

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A degraded read of a stripe whose parity transfer was given up reads
       the superblock record before the unprotected flag lands in DRAM and
       rebuilds the sector from a wrong parity.
     - Data corruption
     - The allocator's slot view shows the stripe unprotected until its
       slot's release, and the slot is released only after the record that
       lists it reads back. Reconstruction reads the record after any open-stripe
       wait and answers uncorrectable for an unprotected stripe.
     - ``alloc_random``, ``recon_random`` (unit)
   * - R2
     - A slot held after a parity failure is never freed, and when its
       superblock is erased and reopened, a degraded read of the same
       stripe position takes the stale held parity.
     - Data corruption
     - The held slot is freed when the GC unit's erase result for its
       superblock is taken. The parity failure flags the superblock and
       closes it early, so GC picks it at once whatever the free count.
     - ``alloc_helderase`` (unit), ``top_rb_held_release`` and
       ``top_hz_held_slot_reopen`` (top level: a
       second parity failure after the erase holds its slot again, and the
       reopened superblock's first stripe is rebuilt from its new parity)
   * - R3
     - Handles named in loc 1 or loc 2 completions before a reset are
       fetched or released after it.
     - Data corruption
     - The interface states that a reset voids those handles and that no
       release may follow. A release of a handle with no forward outstanding
       is logged and ignored.
     - ``gc_stray`` (unit)
   * - R4
     - Rebuild jobs back to back keep the relocation engine busy, so no
       victim is picked and the free count falls to zero.
     - Hang
     - Victims go ahead of rebuild jobs while the free count is at or below
       ``GC_START``. A victim whose units have all committed also leaves the
       engine ahead of an older rebuild job, and a victim is picked only
       while the victims in the engine are fewer than the free superblocks.
     - ``gc_rebuild`` (unit), ``top_gc_fill`` and
       ``top_rb_reloc_race`` (top level)
   * - R5
     - Under quiesce the GC stream closes its superblock at every gap in
       the relocation, until no superblock is free.
     - Hang
     - The GC stream closes on quiesce only once the GC unit has nothing
       more to place.
     - ``top_gc_quiesce`` (top level)
   * - R6
     - Handles return to the pool only when their stripe commits, so with a
       wide group or few handles the GC stream pads most of each stripe and
       frees less space than it uses.
     - Hang
     - A GC handle returns to the pool once its page has programmed, the
       parity unit has read the unit and every forward has been released.
       The allocator reports each programmed GC page with its handles, and
       the GC unit asks for a pad only while no GC page report is owed.
     - ``gc_early_return``, ``gc_early_wide`` (unit, more units handed over
       than the pool holds before any commit), the allocator tests (each GC
       page report checked against its program and XOR requests),
       ``top_gc_wide_stripes`` (wide build), ``top_hz_gc_wide_fill`` (deep
       build), both with no pad unit in a GC stripe ahead of the last one, ``top_hz_gc_wide_fill`` (deep build, group width
       32, pad units counted in every GC stripe)
   * - R7
     - The rebuild walk waits for good at an open superblock that a stream
       opened without the failed die.
     - Hang
     - The allocator shows per stream whether its superblock holds a failed
       die, and the walk passes an open superblock that does not.
     - ``rebuild_random`` (unit)
   * - R8
     - A rebuild job for a superblock that was just picked as a victim
       reads it after its erase.
     - Hang
     - A rebuild job claims its superblock from closed to relocating before
       its record read and gives it back at the end. A refused claim ends
       the job, and the victim's relocation covers the die.
     - ``gc_rebuild`` (unit)
   * - R9
     - ``STATUS.IDLE`` cannot rise while a die is being rebuilt, so the
       quiesce before a saved checkpoint never ends.
     - Hang
     - The rebuild unit counts as idle with no job in flight or offered and
       no close request pending.
     - ``rebuild_random`` (unit)
   * - R10
     - After a reset, a checkpoint restored with two dies declared in the
       wrong order is applied to the wrong die, and a checkpoint taken
       without quiesce may name relocations whose map updates were lost.
     - Minor
     - The rebuild guide's resume procedure declares the checkpointed die
       first and requires a map clean and table save after the checkpoint
       read. A table load turns relocating superblocks back into closed
       ones, so a resumed walk takes the jobs that were in flight again, and
       marks open ones left open, which the walk passes.
     - Procedure in the rebuild unit guide, ``top_rb_reset_quiesce`` and
       ``top_rb_reset_abrupt`` (top level), and
       ``top_hz_rb_resume_two_dies`` with a second failed die queued at the
       reset
   * - R11
     - A summary program fails and is not placed again, and its stripe has
       also lost its parity. The victim's summary page can neither be read
       nor rebuilt, so GC relocates none of its data pages, logs error 15
       and leaves the superblock relocating for good with its LBAs still
       mapped into it. Two such superblocks leave the free count at 3 with
       ``STATUS.GC_NO_SPACE`` set, and a host write waits for good.
     - Hang
     - The fetch notes the lost summary beats. At the end of the job's
       stream it waits until the engine has drained, waits for a map-cache
       clean pass, walks the L2P table in DRAM over ``[0, CAPACITY)`` and
       relocates every LBA whose entry names the superblock.
     - ``top_summary_lost_parity`` (top level)

Review of the scheduling changes
--------------------------------

The plan was changed after measurement. The scheduler's read pool grew to
256 host entries and 32 address entries for the random-read figure, parity
programs no longer go ahead of every read on their die, and reads no longer
wait behind writes that wait for the allocator. A reviewer who had no part
in the change read the requirements and the changed plan and tried to break
it. Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The write window is full of writes that the allocator cannot place
       because no superblock is free, and a read of an LBA inside an
       accepted write that is not yet in the window waits, stamped. The
       victim whose erase would free a superblock waits for that read
       through the erase fence, so nothing moves.
     - Hang
     - Accepted writes not yet in the window wait in a queue of 12 commands
       that reads compare with, and an overlapping read completes at once
       with that write's handle plus its offset. The window and the queue
       match only writes accepted before the read. The interface guide
       (Host command port) states the rule.
     - ``front_queue`` (unit), ``top_sp_wait_superblock``,
       ``top_sp_read_in_waiting_write`` and ``top_sp_reads_past_credit_wait``
       (top level)
   * - C2
     - A die that is data in one superblock and parity in another serves
       read, parity, read, parity without end, and a GC data program or an
       erase on that die waits as long as the host writes, because every
       parity dispatch restarts the read burst.
     - Hang
     - The ``READ_BURST`` count for other programs and erases counts reads
       and parity programs since the die's last program or erase that is
       not parity. A waiting parity program goes after at most one read.
     - ``sched_parity_stream`` (unit, the GC program goes after exactly
       ``READ_BURST`` reads and parity programs for 1, 2, 4 and 8),
       ``top_sp_parity_priority`` (top level)
   * - C3
     - Every freed slot goes to a stream that already waits, so no slot
       becomes the lending slot, and degraded reads and rebuild
       reconstructions wait as long as both streams write.
     - Hang
     - A slot freed while reconstructions wait for quarters becomes the
       lending slot when the previous freed slot went to a stream.
     - ``parity_random`` (unit, lending model of the bench),
       ``top_rb_slot_pressure`` (seeds 1 to 9 in the seed sweep),
       ``top_sp_seq_write_degraded`` (top level)
   * - C4
     - The SRAM table of the changed plan adds up to about 129.4 KiB of
       macros, and to about 129 KiB of bits used, against 128 KiB.
     - Target miss
     - A host entry holds one handle and no die, only the 32 address entries
       hold four handles, the links are packed five to a register file word
       under a write mask, and the map cache tags use macros that fit their
       words. The budget is counted as macro capacity.
     - ``top_sram_budget`` (128.00 KiB of 128), ``make synth``
   * - C5
     - The final pages of the host and GC streams reach the single XOR
       datapath together, and the second one's parity program comes about
       2,000 cycles after its last unit.
     - Target miss
     - The XOR port takes one final page at a time and holds the other
       stream's final page until the first has been summed, and the
       1,200 cycles count from acceptance at the port. The hold is in the
       parity unit, which also holds a final page's data units until the
       earlier units of their own stripe are summed.
     - ``top_sp_two_streams_close`` and ``top_parity_two_streams`` (top
       level), ``parity_final_hold`` (parity unit)

Review of the erase, write-channel and table changes
----------------------------------------------------

The plan was changed again. A victim is erased only after a map-cache
write-back pass that started after its count was seen at zero, the parity
unit locks the buffer's write address while it writes a slot through,
``TABLE_SAVE`` tags open superblocks that ``TABLE_LOAD`` marks unprotected
in their records, and a save ends only once every record write has its
response. A reviewer who had no part in the change read the requirements
and the changed plan and tried to break it. Its findings are below. No
fault was found in the save's wait for record writes or in the sharing of
the walk by ``MAP_CLEAN`` and GC.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A victim with count 0 waits for its pass, and ``MAP_CLEAN`` and
       ``TABLE_SAVE`` run, so the image holds it relocating. The pass
       ends, the victim is erased, a stream reopens it and is still
       writing LBAs into it at the reset, and a later GC pass has written
       their L2P lines to DRAM. After a
       reset without quiesce the load makes it closed with count 0, its
       record shows no data pages, and GC erases it again. The LBAs read
       erased pages.
     - Data corruption
     - Fixed. After a save or a load the metadata unit rewrites the image
       word of every entry whose state or flags change, and answers an
       open's claim only once its word has its write response, so the image
       names the superblock open before any page of it can report. The load
       leaves it open and marks it as in E3. ``TABLE_LOAD`` also counts the
       valid sectors of every superblock from the L2P table instead of
       taking the image's counts, so a victim's count reaches zero after
       its relocation and GC logs no error 15 for it. GC does not wait for
       a victim's zero count to reach the image before the erase. The clean
       pass that the erase already waits for puts every L2P line that moved
       the victim's LBAs in DRAM, so a load counts zero for the victim even
       where the reset came before its erase result rewrote the word, loads
       it closed and GC erases it again.
     - ``top_reset_after_erase``, ``top_reset_after_reopen`` (top level,
       erased pages read or error 15 before the fix), ``meta_default``
       (image compared with the table after each phase, counts of a load
       from a random L2P table)
   * - E2
     - After ``MAP_CLEAN`` and ``TABLE_SAVE``, GC relocates a victim into a
       superblock that the GC stream opens after the save. The victim's
       pass writes L2P entries naming the new superblock to DRAM, and the
       victim is erased. After a reset and the load that superblock is
       free, a stream opens it and programs over its pages, and the LBAs
       read another LBA's data. The interface guide (Garbage collection)
       states that no LBA is left mapped to an erased page.
     - Data corruption
     - Fixed by the fix of E1, which also finds a superblock opened after
       the save.
     - ``top_reset_after_open`` (top level, the superblock programmed again
       without an erase before the fix)
   * - E3
     - With the host idle, every stripe of an open superblock has its
       parity, so ``stripes_open_i`` is low when the save reads its word. A
       host write is then placed in its next stripe and programmed, a GC
       pass writes its L2P line to DRAM, and the reset comes before the
       parity program. After the load the record lists nothing, and a
       failed NAND read of the LBA is rebuilt from the erased parity page
       (loc 0, wrong data). The known issues excuse stripes opened after
       the save because only a write-back after the clean names their
       pages, which the pass before every erase now makes routine.
     - Data corruption
     - ``TABLE_SAVE`` tags every open entry that is not left open, and the
       parity slots no longer take part. On quiesce the allocator closes a
       stream's superblock early once no unit waits at its input, and
       ``STATUS.IDLE`` waits for the close, so the quiesce case loses
       nothing. The saves after the stop sequence in 13 top-level tests
       (``top_rb_reset_quiesce`` and ``top_pr_table_commands`` among them)
       held no open entry other than one left open by an earlier load. A
       superblock opened after the save is tagged when its open rewrites
       its image word (E1).
     - ``top_pr_reset_late_stripe`` (top level, read rebuilt
       from the erased parity page before the fix), ``meta_default`` (tags
       of a save with no input from the parity slots)
   * - E4
     - ``TABLE_LOAD`` tags a superblock, and the mark's write of beat 0
       answers ``SLVERR``. The metadata unit retries no write, the
       response counts, ``TABLE_READY`` rises and the record keeps count 0,
       so a failed read in the open stripe is rebuilt from erased parity.
       The guide does not say what a mark does when its read of beat 0
       fails.
     - Data corruption
     - A mark's read and its write are each tried up to four times, and
       the mark leaves the queue only after a good write response. Each
       failed attempt logs error 4, and a mark that fails four times ends
       the load with ``TABLE_READY`` low, as an image read error does. The
       metadata unit guide (Records) and the interface guide (Reset) state
       it.
     - ``meta_default``, ``meta_proof``, ``meta_wide`` (reads that fail
       three and four times with wrong data, writes that fail three and
       four times)
   * - E5
     - Single-unit trims of LBAs mapped into a few superblocks, each in
       another line, keep the 16
       MSHRs full, and every fill evicts a dirty line, so fills wait for
       the two write-back entries. An urgent step waits for every admitted
       fill, because fills go first, which is about eight write responses
       and the parked miss's read, not the two responses of the bound.
       With 120-cycle DRAM a step takes about 735 cycles and a pass about
       376,000, against 295,152. The wait for the DRAM write arbiter before
       the address handshake is not counted either.
     - Target miss (stated bound)
     - While the walk is urgent, a fill that needs a write-back entry
       issues only when a second one stays free, so the step takes the
       first entry that frees and the stated bound holds. An entry held
       for a miss is released by that miss's fill, which reuses it, so the
       fills and the step never wait on each other. The write response
       time of the bound counts from the map cache's address valid, so the
       wait for the write arbiter is in it. Without the rule the same
       traffic gave passes of up to 218,622 cycles with 120-cycle DRAM,
       within the bound, but steps that waited up to 1,167 cycles after
       they became urgent (581 allowed), and with 20-cycle reads and
       300-cycle writes passes of 591,498 cycles against a bound of
       431,196.
     - ``mapc_pass_trim``, ``mapc_pass_trim_slow_write`` (pass and step
       bounds), assertion ``mdn_mapc_issue_urgent_entry``
   * - E6
     - Host and GC final pages close one after the other (case C5), so
       eight write-through jobs queue and the lock stays high. A summary
       burst starts to wait after the host's second quarter. As written,
       the four grants in a row while it waits are host 3, host 4, GC 1 and
       GC 2, so its eight beats go ahead of the GC slot's third quarter,
       which is the case that measured 1,207 cycles before the lock. The
       parity unit guide measures 1,188 cycles for a flush beside the other
       stream, 12 under the target.
     - Target miss
     - The parity unit marks the address of a slot's last write-through
       (``aw_lock_end_o``), and the write arbiter lets a waiting unit in
       right after that grant, or after four grants in a row if no mark
       comes first. A waiting unit still waits for at most four bursts and
       never goes between two quarters of a slot. The target is not held
       for a stripe with a repeated buffer transfer (parity unit guide,
       Rates and measured latency).
     - ``top_parity_summary_wait`` (a summary burst that begins to wait in
       the GC stream's row-6 slot goes between that slot and the host's
       row-6 slot that follows, and no longer between two quarters of the
       host's slot, which took the host stripe to 1,158 cycles, now 1,116),
       ``lib_axi_wr_arb`` (no grant between the bursts of a locked group)
   * - E7
     - The interface guide (Reset) tags while any stripe waits for its
       parity program, and the metadata unit guide while any slot holds a
       stripe with a placed page, sampled at each word's read. A slot held
       after a parity failure holds a stripe that waits for nothing, so a
       save at rest with a held slot tags under one text and not the
       other.
     - Ambiguous
     - The fix of E3 removes the condition. The interface guide (Reset)
       and the metadata unit guide both tag every open superblock that an
       earlier load did not leave open, whatever the parity slots hold.
     - ``meta_default`` (tags against the unit bench's model)
   * - E8
     - The interface guide states that a pass ends within the bound
       whatever the map traffic. The map cache's bound holds only with no
       DRAM error and with responses and valid-count changes taken at
       once. During a table command the metadata unit applies no change,
       so the valid-count queue fills and the pass waits for the command.
     - Ambiguous
     - The interface guide (Garbage collection) states the bound's
       conditions (no failed DRAM access of the map cache, responses and
       valid-count changes taken within a few cycles), adds the time of
       every table command that runs during the pass, and counts the write
       response time from the map cache's address valid.
     - No test (documentation)
   * - E9
     - The erase proof (``gc_erase``) assumes that a pass writes every line
       dirty at its start, and the map cache's protocol models leave the
       clean out, so the walk's way cursor, urgent hold and owed entries
       are checked only by random simulation.
     - Minor
     - Add the walk and one GC ask to the pipeline model, and check that a
       line dirty at a pass start is in DRAM when the pass ends.
     - ``mapc_pass_random``, ``mapc_pass_errors`` (simulation only)
   * - E10
     - The changes add no SRAM (tags in spare bits 251:246 of the table
       word, walk state and owed flags in flops). The unit guides still
       give the superblock table as three ``fakeram7_256x256`` (24 KiB) and
       the map-cache tags as two ``fakeram7_128x64``, against 22 KiB and
       eight ``fakeram7_64x25`` in the design guide. Their figures add up
       to 130.44 KiB.
     - Minor
     - The storage tables of the map cache and metadata unit guides give
       the macros that are built: eight ``fakeram7_64x25`` for the map
       tags (12 macros, 17.92 KiB for the map cache), and two
       ``fakeram7_256x256`` and three ``fakeram7_64x256`` for the
       superblock table (22 KiB), which with the other arrays make the
       128.00 KiB of the design guide.
     - ``top_sram_budget``, macro count of ``make synth``
   * - E11
     - After ``TABLE_SAVE`` a stream claims a free superblock, and the write
       of its image word is answered with ``SLVERR`` four times. The
       metadata unit gave the word up and answered the claim, so the stream
       programmed the superblock while the image held it free. After a
       reset without quiesce and ``TABLE_LOAD`` a stream programs it again
       without an erase.
     - Data corruption
     - A failed write of an image word is sent again until DRAM answers
       ``OKAY``, each failure logged as ``ERR_AXI``, and the claim is
       answered only then, as the map cache treats its failed L2P writes.
       An assertion checks that a held claim is released only with a good
       response.
     - ``meta_default`` (an open whose word write fails six times)
   * - E12
     - A ``TABLE_SAVE`` that ends with an image write error made the image
       live, so later words were written through into a partly written
       image.
     - Minor
     - The save makes the image live only without an image error, as a
       load does.
     - ``meta_default`` (a claim after a save whose first image write
       failed writes nothing)

Review of the held-read order and the unprotected-stripe changes
----------------------------------------------------------------

The plan was changed again. Held host reads go to reconstruction ahead of
held GC and rebuild reads, a stripe whose slot is held after a parity
program failure is also listed in its superblock record while the slot
takes precedence over the list, the slot of an unprotected stripe waits for
the read back that lists its own stripe, and ``TABLE_SAVE`` tags every open
superblock, whose records ``TABLE_LOAD`` marks with retried reads and
writes. A reviewer who had no part in the change read the requirements and
the changed plan and tried to break it. Its findings are below. No fault
was found in the order in which read backs are matched to slots or in the
retries of a mark. Only the fix of H1 is built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A write-through of a stripe is given up, so the stripe is listed and
       error 9 is logged, and its parity page is programmed from the
       incomplete slot. That program fails while no slot is held, and
       nothing in the allocator guide (Failures) keeps the slot from being
       held (error 11). The slot's ``unprotected`` flag lasts only until
       the slot's release, and the held slot takes precedence over the
       list (interface guide, Same parity slot), so a read of the stripe
       that fails on NAND is rebuilt from the incomplete parity handle
       (loc 0, wrong data). With a slot already held, the stripe is listed
       a second time instead.
     - Data corruption
     - A slot whose sum lacks a unit is never held. A failed parity program
       of a slot that shows ``unprotected`` frees it with ``hold = 0``,
       logs error 11 and adds no list entry, so the record's entry alone
       decides and every reconstruction of the stripe (host read, GC
       relocation, rebuild) answers uncorrectable. The hold stays free for
       a stripe whose parity is good, and an assertion checks that no slot
       showing ``unprotected`` is held. Built.
     - ``top_held_given_up``, ``top_held_given_up_gc``,
       ``alloc_unprot_parfail``
   * - H2
     - A stripe is marked unprotected and DRAM answers its record write
       with ``SLVERR``. Record writes are not retried (metadata unit guide,
       Errors), the read back returns the record without the entry, and
       the allocator guide (Failures) releases the slot once the read back
       is answered, so a failed NAND read of the stripe is rebuilt from its
       bad parity page. Its rule for verification wants a read back that
       lists the stripe, which never comes, and the slot is then lost. A
       held stripe's write has no read back, so after the stop sequence and
       a reset it is not listed. What a retire does with a record read
       answered ``error = 1`` is not stated. Taken as zeros, as at an open,
       its write clears the member mask and the earlier entries.
     - Data corruption
     - The record engine repeats an update (read, write, read back) until
       the read back lists the stripe or shows a count above 23, and keeps
       the slot until then, as the map cache repeats its writes. A held
       stripe's update gets the same read back, and a retire never writes
       back a record whose read failed. Not built.
     - No test
   * - H3
     - The parity program of the last stripe of a closing superblock fails
       with no slot held. The record engine serves closes before retired
       blocks (allocator guide, Opening a superblock), so the superblock is
       claimed closed while its list update still waits. A ``TABLE_SAVE``
       without quiesce reads it closed, tags nothing, ends after the
       close's write response, and the reset comes before the update is
       written. After ``TABLE_LOAD`` no slot, tag or entry names the
       stripe, and a failed NAND read of it is rebuilt from the failed
       parity page (wrong data when that page reads back blank). The
       interface guide (Reset) accepts this window without saying so, and
       the known issues do not list it. A stripe of error 9 has the same
       window.
     - Data corruption
     - No change is needed, because the design avoids the case. When the
       list update and the close of the superblock wait for the record
       engine together (the next open holds it with DRAM reads of 16,000
       cycles), the list update's record read and write are seen at the
       DRAM port first, and the close's record write that follows already
       holds the entry. A ``TABLE_SAVE`` written as soon as the close is in
       DRAM, and a reset after it, leave the stripe listed, and its failed
       read after ``TABLE_LOAD`` completes uncorrectable. The ports cannot
       tell whether the close was not yet due in the engine or the order of
       the allocator guide (Opening a superblock), closes first, does not
       hold.
     - ``top_held_close_reset``, ``top_held_close_reset_slow``
   * - H4
     - Proof build with one die failed, so a new GC superblock holds 14
       data pages and the gain limit is 48. Degraded host reads keep 16 or
       more held, so held GC entries get their turns at least 16 host
       reconstructions (over 12,000 cycles) apart. The allocator pads a GC
       page ``PAD_IDLE`` (1,024) cycles after its first unit, so a victim
       of 48 units whose 7 pages on the failed die hold one valid unit each
       takes 7 pages of one unit and 11 pages for its other 41 units, 18 in
       all, while the pick counts one superblock. At ``GC_START`` 2 with
       host writes waiting, each victim fills more than it frees, and the
       fourth finds the free count at 0 with units still to place, so no
       erase frees a superblock again. Shown by arithmetic, not run.
     - Hang
     - The GC stream has no idle pad. Its page waits for its units
       however far apart they come, and it is padded only when the
       relocation engine has no sector in flight (the pad that ends a
       relocation), on a close and on quiesce, so a victim of 48 units
       fills 12 pages and the pad wastes at most one stripe after it.
       Rebuild jobs in the engine reserve GC superblocks as victims do,
       and a job or victim enters only where the free count covers the
       whole reserve (GC unit guide, Victims and rebuild jobs).
     - ``alloc_gcslow``, ``gc_rebuild_reserve``, ``top_gc_pad_degraded``
   * - H5
     - Recomputed with the new order, a held host read waits for at most
       16 address entries, 64 GC and rebuild sectors against the 4 A = 120
       of B_D, so B still holds. A held GC or rebuild entry waits for at
       most 29 other entries (the scheduler guide says 31) and 16 host
       reads before each of 30 turns, about 600 reconstructions or 150
       T_C (3.5 million cycles with the T_C of the proof-build example).
       GC reads do not starve, but its credits come that late, so host
       writes wait with ``STATUS.CREDIT_WAIT``, which B leaves out and
       the 150,000-cycle target of the Performance section does not.
     - Target miss
     - The known issues (Targets not met) list the miss. Give held GC
       entries every second turn while host writes wait for credits. Not
       built.
     - ``top_sp_seq_write_degraded`` (on the known-issues list)
   * - H6
     - A held GC read with four failed sectors meets a reconstruction
       queue of two entries. The scheduler guide (Reads held for
       reconstruction) takes a held read while the queue has room for the
       operations in flight and has it send every request and free its
       entry, but not how four requests pass two entries. If the issue
       stage waits for room for all four the entry is never taken, and if
       the rest is held again the guide does not say where the entry then
       stands, on which its stated wait depends.
     - Ambiguous
     - State that an entry sends what the queue takes and keeps its turn
       until its last sector has gone, and give the wait of a held address
       entry as 29 other entries. Not built.
     - ``sched_held_many``, ``sched_default`` (unit)
   * - H7
     - An image burst of ``TABLE_LOAD`` is answered with ``SLVERR``. The
       metadata unit guide (Table commands) still marks the tagged
       superblocks before the load ends with ``TABLE_READY`` low, and does
       not say whether the words of the failed burst are written and their
       tags kept. A closed superblock marked from such a word keeps count
       24 after a good load, because only an open clears it, so its failed
       NAND reads complete with loc 4 and a die failure loses its sectors
       on that die.
     - Ambiguous
     - A load with an image read error writes no word of the failed burst
       and queues no mark. The next load marks the tagged superblocks. Not
       built.
     - No test
   * - H8
     - A parity program fails and its slot is held, and the parity die
       fails afterwards. A read of a data member of the held stripe fails
       on NAND. The interface guide (Same parity slot) rebuilds it from the
       held slot, while the reconstruction unit guide (Second erasure)
       answers uncorrectable because another member die has failed, so the
       reference model cannot choose between loc 0 and loc 4.
     - Ambiguous
     - State one rule in both guides. Rebuilding from the slot loses
       nothing, because the slot stands for the failed die's page. Not
       built.
     - No test
   * - H9
     - A data page of a superblock fails and its staged LBAs cannot be
       read, so the superblock closes held (``SB_HELD``). A parity program
       of the same superblock fails with no slot held, and its slot waits
       for an erase result of that superblock, which never comes because
       GC never picks a held superblock. One of the five slots is lost
       until a reset, and every later parity failure leaves its stripe
       unprotected.
     - Minor
     - Built. The allocator frees the held slot with ``hold = 0`` when the
       close of its superblock to ``SB_HELD`` ends. The close's record
       read is answered only after the held stripe's list entry is in
       DRAM, and a hold still owed is sent to the parity unit first. The stripe is then decided by the list
       as after a reset, and nothing more is logged (interface guide, Same
       parity slot).
     - ``top_held_superblock_slot``

Faults seen at the ports
------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - NAND programs more slowly than the host writes (proof build, programs
       of 2,000 to 6,000 cycles, random host writes while GC relocates). A
       program for a die whose two records are in use waits at the head of
       the scheduler's in-order program input, and the last data page of a
       stripe and its parity program wait behind it, so the parity program
       of an idle die is issued thousands of cycles after the stripe's last
       data unit was taken.
     - Target miss
     - Programs and parity programs enter intakes of four and five entries,
       from which the oldest program of each die with a free record is
       taken, so a waiting program holds back none of another die. The
       allocator places a page for a die without a free record only while
       two program entries are free.
     - ``top_parity_prog_wait`` (top level), ``sched_*`` (unit, per-die
       order of the taken programs)
   * - F2
     - Writes wait for credits with ``STATUS.GC_NO_SPACE`` set and ten writes
       in the write queue. The port holds the next write, and since it is
       in order, the trims sent after that write, which would make space,
       never reach the block, so nothing moves again.
     - Hang
     - While writes wait for credits or a superblock and GC finds no
       victim that gains space, a write that finds ten writes queued, or a
       flush that finds the queue full, is taken and completed at once with
       status 6 (no space), and logged as error 16. The no-space condition
       must hold for 64 cycles before the port acts on it.
     - ``top_port_no_space_trims`` (top level), ``front_queue`` (unit)
   * - F6
     - Two host data programs of a middle row of the host stream's last
       superblock fail (proof build). The superblock closes early and is
       a flagged victim of 64 units, and the new superblocks leave both
       dies out, so they hold 28 units each. GC counted the victim's need
       with the last open's 84 units, picked it with two superblocks free
       and stopped after filling them, with ``GC_NO_SPACE`` clear and host
       writes waiting for good.
     - Hang
     - The need is counted with the members that the failed and excluded
       dies give the next superblock opened. A victim that needs more
       than one superblock waits for the free count even when no other
       victim is in the engine. A flagged victim that does not fit makes
       every other pass ignore the flags, so victims that gain space can
       free superblocks, and ``GC_NO_SPACE`` is set while nothing fits.
     - ``top_gc_failed_mid_row`` (hung before the change), ``gc_need``
       (unit)
   * - F7
     - Overwrites of LBAs whose older writes have completed fail to
       program in the last data row of the host stream's superblock at
       the host reserve. ``MAP_CLEAN`` writes the failed pages' entries to
       DRAM while the writes wait for their rewrites, and after a reset
       without quiesce the LBAs read uncorrectable, so completed data is
       lost.
     - Data loss
     - None yet. The replaced entry exists only in the map response to the
       allocator, and keeping it for every unit until its program reports,
       writing it in place of the failed page, and keeping its data from
       being erased needs the design given under Known issues.
     - ``top_reset_failed_overwrite`` (fails, known issues)
   * - F8
     - DRAM error responses stretch a clean pass while the map cache's
       arbiter holds a GC relocation's conditional map update for a copy
       entry. The allocator commits the GC unit on its stripe's release
       alone, the erase stage finds a valid count above zero in its four
       scan passes, drops the victim with error 15, and the superblock
       stays relocating.
     - Space lost
     - A GC stripe's entry in the commit order counts the conditional
       map updates of its pages from the descriptor's issue and is
       committed only when they have all been answered (allocator
       guide). Map responses are always taken, so nothing waits on the
       commit.
     - ``top_gc_dram_err_commit`` (error 15 on seed 2 before the change),
       ``alloc_commit``, ``alloc_commit_proof``, ``alloc_commit_fail``
       (unit)
   * - F9
     - A die is declared failed with 16 degraded reads always in flight.
       GC source reads get a turn only after 16 host reads, so GC units
       reach the GC stream further apart than ``PAD_IDLE`` and most GC
       pages are padded after one unit. The relocation engine also asked
       for a pad whenever a slow summary read left nothing moving for 32
       cycles. The victim's need counts full pages, and a rebuild job in
       the engine reserved nothing, so the GC stream took every free
       superblock with its victim unfinished, and the block stopped at
       ``FREE_COUNT`` 0 with ``GC_NO_SPACE`` clear.
     - Hang
     - The GC stream pads only on a pad request, never on the idle timer.
       The engine asks for a pad only at a job's end, when its commit room
       or its handles run out, or when the fetch waits for the engine to
       drain. A rebuild job in the engine reserves the superblocks its
       units fill, as a victim does, and ``GC_NO_SPACE`` is decided only
       while no job holds a reserve.
     - ``top_gc_degraded_pad`` (stopped on seeds 1 to 3 before the
       change), ``top_gc_degraded_pad_latency`` (fails the completion
       bound, known issues), ``alloc_gcslow``, ``gc_rebuild_reserve``,
       ``gc_slow_fetch`` (unit)

Cases of the pending-program check
----------------------------------

A map-cache write-back now carries no entry that names a page whose program
has not reported ok. Map updates are still made as soon as the scheduler
holds the program, because reads of the LBAs in flight would otherwise have
to be answered from the front end's write window. At 6 GB/s (11.26 bytes
per cycle) and 120 us programs about 176 units lie between the acceptance
of a program and its report, and the 32 entries of the window would cap
sequential writes at 2.05 bytes per cycle. The cases below were worked
through against the change, with the same columns as above.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - ``MAP_CLEAN``, an eviction or GC's pass before an erase writes a
       dirty line whose entry names a page still being programmed. A reset
       ends the program, and after ``TABLE_LOAD`` the LBA reads the erased
       page with loc 0.
     - Data corruption
     - A write-back entry looks up each mapped entry of its line in the
       scheduler (the die's records and the program and parity intakes)
       and sends its burst only when none is pending. A blocked entry is
       checked again after 64 cycles. A failed page is not pending (F3).
     - ``top_reset_reload`` and ``top_reset_clean_traffic`` (seeds 1 to
       12 read every LBA as allowed after the load, and seeds 6 and 7 of
       the first and 10 of the second then stop with error 15, see the
       known issues), ``top_l2p_evict_pending``,
       ``top_rb_reset_gc_in_flight`` (seeds 1 to 6). Each read erased pages
       before the change on at least one of its manifest seeds.
   * - P2
     - A program leaves the program intake in one cycle and its state
       stage writes its record in the next. A lookup that reads the record
       array in that cycle gets the old word from the register file and
       finds neither the queued page nor the record.
     - Data corruption
     - A lookup reads only in cycles in which the issue stage issues
       nothing, so no program leaves the queue then, and it takes the word
       written in its read cycle, as the state stage does.
     - Assertions ``mdn_sched_core_pend_port`` and ``mdn_sched_pend_port``,
       the top-level tests of P1
   * - P3
     - A merge into a write-back entry while its burst is on the bus puts
       the new line into the second beat, which was never looked up.
     - Data corruption
     - A burst keeps its second beat from its start, and a merge starts
       the check again.
     - Assertion ``mdn_mapc_wb_send_checked``, ``mapc_random`` with
       ``+pend_pct`` (map cache guide, Testbench)
   * - P4
     - Both write-back entries wait for reports, and the clean walk becomes
       urgent and holds new requests until an entry frees. The allocator's
       map updates stop, its ``wr_done`` queue fills, it takes no program
       completion, and the scheduler processes no completion, so the
       report never comes.
     - Hang
     - The walk is not urgent while an entry waits for a program.
     - ``top_reset_clean_traffic`` (the clean under traffic ends in seeds
       1 to 12), assertion ``mdn_mapc_issue_urgent_walk``
   * - P5
     - Both entries wait for reports, and a fill that would evict a dirty
       line waits at the head of the fill queue. The map cache stops
       taking read data, which stops the DRAM read channel that it shares
       with the metadata unit, GC and reconstruction, so record reads of
       the allocator's completion stage stop too.
     - Hang
     - A fill without a free entry takes a way that needs no write-back,
       found from a flag word per set beside the tags, or its line is read
       again as after a read error, with no log entry.
     - ``mapc_random`` with ``+pend_pct``, cover points
       ``mdn_mapc_issue_cover_keep`` and ``mdn_mapc_issue_cover_bounce``,
       assertion ``mdn_mapc_spare_tags``
   * - P6
     - Steady overwrites of one line: the line is filled back from its
       waiting entry, updated and evicted again, and each merge brings a
       newer pending page and starts the check again, so the entry, the
       clean and the erases behind GC's pass wait for good.
     - Hang
     - A miss on a line whose entry waits for a program is not filled from
       it until the entry has been written, and the updates to the line
       wait on the miss's replay list, so the entry waits only for the
       programs it names. Lookups go ahead (P10).
     - ``top_reset_clean_traffic``, ``mapc_random`` with ``+pend_pct``
   * - P9
     - The hold of P6 also holds a line whose entry waits only for a failed
       page. The rewrite's conditional update is accepted behind a host
       read's lookup of the line, ``fail_clear`` takes the page out of the
       rewrite queue, and the lookup, answered only after the entry has
       been written, sends the read to the failed page, which completes
       uncorrectable.
     - Data corruption
     - The scheduler answers a failed page not pending once it has
       processed the failure, so every pending answer comes from a record
       or a queued program, and the map cache holds every waiting entry.
       It checks that the scheduler's ``pend_rsp_program`` flag is set with
       every pending answer.
     - ``top_cv_cond_update_evict`` (failed while the scheduler still
       answered failed pages pending), assertion
       ``mdn_mapc_wb_program_pending``
   * - P10
     - The hold of P6 also held lookups. Every host read of a held line
       kept one of the front end's 20 lookups until the program reported,
       so 20 reads of recently written LBAs stopped all host translation
       for a program time.
     - Major
     - A lookup at the head of a held line's replay list is answered from
       the write-back entry's copy of the line, and the line is not
       installed. Only an update at the head waits.
     - ``top_read_after_write_held`` (about 146,000 cycles before the
       change, 200 after), assertions ``mdn_mapc_issue_peek_lookup``,
       ``mdn_mapc_mshr_peek_state``, ``mdn_mapc_peek_quiet``
   * - P7
     - With P10 no lookup and no fill waits for a report, and each held
       line keeps one MSHR, so at most two MSHRs wait (one per write-back
       entry). Updates still wait on a held line's replay list. Steady
       overwrites of the LBAs of a held line can fill the 32-entry replay
       queue, which stops the map cache's input. The scheduler processes a
       completion only with room in every output queue, which the
       allocator (``wr_done`` waits for map updates), GC and the front end
       give only while map traffic moves, so the report that the entry
       waits for may not come. The argument does not close.
     - Hang
     - The scheduler processes every completion without waiting for
       output room and keeps a report that finds none in its pool entry,
       so no program report waits on map traffic (scheduler guide).
     - ``sched_pend`` (completions processed with every output port held),
       ``top_parity_prog_wait``, which stopped this way on seeds 1 and 5
       while map updates waited at the arbiter for a copy entry (F5)
   * - P8
     - A write-back entry copied its line before a rewrite's map update and
       is looked up after the rewrite was mapped and ``fail_clear`` took
       the failed page out of the rewrite queue, or the failed page found
       the rewrite queue full (error 13). The entry then writes the failed
       page to DRAM until the line is written again.
     - Data corruption
     - Superseded by F3, under which a write-back writes a failed page
       whenever its line is written before the rewrite is mapped. After a
       reset the read fails on NAND and is rebuilt from its stripe, or
       completes with loc 4 in a stripe open at the reset (R5, known
       issues).
     - No test

Review of the pass copies, the owed reports and the reclaim after a reset
-------------------------------------------------------------------------

Three faults seen at the ports changed the plan again (F3 to F5 below). A
clean pass now copies a line before a change that would overwrite the
values it held at the pass start, so the lines it writes wait only for
programs accepted before the start. The scheduler processes every
completion without waiting for output room and keeps a report or a read
output that finds no room in its pool entry, and it answers a failed data
page not pending once it has processed the failure. The load makes every
superblock it finds open a GC candidate, which GC relocates from the L2P
table. A review of these changes worked cases through them with the same
columns as above.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F3
     - Two host data pages of the last data row of the host stream's
       superblock fail at the GC reserve. Each write-back entry waits on a
       line that names a failed page until its rewrite is mapped, the
       rewrite needs a new superblock, the erase of the emptied victims
       waits for a write-back pass, and the pass waits for the entries.
     - Hang
     - The scheduler answers a failed data page not pending once it has
       processed the failure, so a write-back writes it (known issues).
     - ``top_gc_failed_last_row`` (hung before the change)
   * - F4
     - A reset without quiesce leaves the host stream's superblocks open.
       No stream writes them again and GC never picks them, so in the
       proof build host writes wait for credits with no closed superblock
       and ``GC_NO_SPACE`` clear.
     - Hang
     - The load marks every superblock it finds open as left open and
       unprotected, and GC picks it like a closed one, skips its summary
       row and relocates it from the L2P table.
     - ``top_reset_open_reclaim`` (hung on seeds 1, 3 and 4 before the
       change), ``gc_left_open``, ``gc_left_open_default``,
       ``gc_left_open_small``
   * - F5
     - A clean pass under host writes: every line that names a pending
       page holds a write-back entry until the program reports, the walk
       stops while both entries are held, and the lines it reaches later
       name newer pending pages, so the waits add up to 20,604 to 74,970
       cycles in the proof build.
     - Wrong bound
     - Copy before change during the walk (map cache guide, Clean passes).
       A pass ends within ``T + T_P + 128`` cycles of its start.
     - ``top_clean_pass_bound``, ``top_clean_snapshot``,
       ``mapc_pass_copy``, ``mapc_pass_steady``, ``mapc_pass_programs``
   * - R1
     - Fills take the write-back entries ahead of the walk. An entry that
       takes a line the walk has visited waits for a program accepted after
       the start, and under steady misses every freed entry goes to such a
       line, so the walk waits line after line again.
     - Wrong bound
     - While the walk is on, at most one entry takes a visited line, and
       a fill does not evict a dirty line into an entry that the pass still
       needs. Entries that hold visited lines are not owed to the pass.
     - ``mapc_pass_steady``, ``mapc_proof_pass_steady``
   * - R2
     - A change waiting for a copy entry after it was accepted retires the
       front end's window entry of its LBA, and a later lookup of another
       requester passes it on the same line and reads the old page.
     - Data corruption
     - A change that needs a copy waits at the arbiter, before it is
       granted, so nothing retires and the front end still answers the
       LBA from its window.
     - ``mapc_pass_copy``, ``top_clean_snapshot``
   * - R3
     - An update granted before a pass misses, its line is installed during
       the walk and marked visited, and the update is then applied, so the
       walk skips a value that a write completed before ``MAP_CLEAN``
       needs.
     - Data corruption
     - A pass starts once every change granted before it has reached its
       line.
     - ``mapc_pass_granted``, ``mapc_proof_pass_granted`` (failed in every
       round before the change)
   * - R4
     - With the host stream waiting for a superblock, a die failure drains
       five host data pages. Four fill the allocator's rewrite queue, the
       fifth holds its completion stage, and GC's program reports behind it
       are never taken, so no erase frees a superblock.
     - Hang
     - Not built. The scheduler no longer waits on it, but the allocator
       still takes reports in order (known issues).
     - No test
   * - R5
     - A write-back writes a failed page, and a save and a reset follow
       before the rewrite's entry reaches DRAM. Its superblock is open
       while the rewrite is pending, so the load marks every stripe of it
       unprotected and the LBA reads uncorrectable even where the parity
       was programmed.
     - Data loss
     - Not built, and listed in the known issues. Leaving DRAM's older
       entry instead could name an erased superblock.
     - No test
   * - R6
     - An open superblock's record has no data pages and no summary row,
       so GC's fetch ends a left-open victim at once and its credit
       wraps.
     - Hang
     - A left-open victim goes straight to the drain, the clean pass and
       the L2P walk, and its credit comes from the size of the last
       superblock opened, never below zero.
     - ``gc_left_open``, ``top_reset_open_reclaim``
   * - R7
     - Each superblock left open costs one walk of the whole L2P table,
       during which no other victim starts.
     - Minor
     - Listed in the known issues.
     - ``gc_left_open_default``
