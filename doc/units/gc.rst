GC unit
=======

The GC unit (``mdn_gc``) picks victim superblocks, relocates their valid
sectors through the GC stream of the allocator, and erases a victim once
nothing can still read it. It also takes relocation jobs from the rebuild
unit. It owns the GC handle pool and the host credits granted by victims.

============================ ===================================================
Module                       Job
============================ ===================================================
``mdn_gc``                   Port mapping, policy, claims, credits and status
``mdn_gc_scan``              Minimum trees over the table scan
``mdn_gc_reloc``             Relocation engine: record, summary, lookups and
                             source reads
``mdn_gc_pool``              GC handle pool and forward counts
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
``job_*`` (``reloc_job_t``),                 rebuild unit
``job_done_*`` (``reloc_done_t``)
``map_req_*``, ``map_rsp_*``                 map arbiter, source ``MSRC_GC``
``rd_*`` (``rd_req_t``),                     scheduler address reads, source
``rd_cpl_*`` (``rd_cpl_t``)                  ``RSRC_GC``
``recon_cpl_*`` (``rd_cpl_t``)               reconstruction results for GC reads
``gc_unit_*`` (``gc_unit_t``),               allocator GC stream
``gc_pad_req_o``, ``gc_committed_i``
``erase_*`` (``erase_req_t``),               scheduler erases
``erase_cpl_*`` (``erase_cpl_t``)
``erased_*`` (``erase_cpl_t``)               metadata erase results
``gc_fwd_valid_i``, ``gc_fwd_handle_i``      scheduler forwards (valid only)
``rel_*`` (``host_release_t``)               host release port of the block
``stamp_next_i``, ``stamp_oldest_i``         front end read stamps
``dram_ar_*``, ``dram_r_*``                  DRAM read port ``DRAM_PORT_GC``
``buf_ar_*``, ``buf_r_*``                    buffer read port ``BUF_PORT_GC``
``idle_o``, ``evt_victim_o``,                status and event counters
``evt_reloc_o``, ``evt_erase_o``
``err_*``                                    error log
============================================ ======================================

Victim selection
----------------

The metadata unit streams the superblock table on its scan output, one word
of six entries per cycle, so a pass over the default build's 4,096
superblocks takes 683 cycles. The scan module reads each entry once, as it
passes, and keeps over the pass:

* the normal victim, the closed superblock that is lowest in the order
  (flagged first, then lowest valid count, then lowest erase count, then
  lowest index), where flagged means ``refresh``, ``fail_flag`` or
  ``unprotected`` is set;
* the wear-leveling victim, the closed superblock with the lowest erase count
  (lowest index on ties);
* the highest and the lowest erase count over every superblock that is not
  retired.

A six-input minimum tree of three stages reduces each word, and a fourth
stage folds the word's result into the pass result. Each stage holds one
compare of at most 32 bits. At the end of a pass the results move to the
policy, and the next pass starts from empty. The free superblock with the
lowest erase count for the next open is kept by the same scan inside the
metadata unit (see the metadata unit guide).

The policy picks at most one victim per pass, only while the relocation
engine can take a job and the erase stage has room for the victim:

#. A flagged closed superblock is picked whatever the free count.
#. Otherwise, while ``free_count <= cfg.gc_start``, a victim is picked.
   It is the wear-leveling victim when the spread (highest minus lowest
   erase count) is greater than ``cfg.wl_threshold``, at least
   ``cfg.wl_ratio`` normal victims have been picked since the last
   wear-leveling victim, and the allocator is not holding host units for
   want of credits (``credit_wait_i`` low). In every other case it is the
   normal victim.

The pick is claimed from closed to relocating on the second claim port of
the metadata unit. A refused claim is dropped and the next pass decides
again. A granted victim becomes a job for the relocation engine.

Credits
-------

While the free count is at or below ``GC_THRESHOLD``, each host data unit
spends one credit in the allocator. A victim grants
``4 * data_pages - valid_count`` credits, where ``data_pages`` is the data
page count of its superblock record and ``valid_count`` the count seen by
the pass that picked it. The grant is sent when the engine has read the
record. A wear-leveling victim is never picked while the allocator waits
for credits, so every victim picked then grants the space it frees. Because
``GC_START`` is at or above ``GC_THRESHOLD`` in any useful setting, GC runs
before host writes start to spend credits, and a drive held at its
threshold keeps writing at the rate at which victims free space.

Relocation engine
-----------------

A job is a superblock, a first and last row and an optional die filter.
A victim's job covers rows 0 to the row before the summary row with no
filter. The engine works through the job in these steps, each of which
keeps many requests in flight:

#. Read the superblock record from DRAM (eight beats at
   ``RECORD_BASE + sb * 128``) for the member mask, the retired mask, the
   rotation, the summary row and the data page count.
#. Read each summary page of the summary row from NAND into four GC
   handles, and stream it from the buffer in 16-beat bursts. Beat ``i`` of
   summary page ``j`` holds the four LBAs of data page
   ``page_seq = j * 1024 + i``.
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

The engine keeps up to 32 pages between lookup and hand-over. A sector whose
source read is uncorrectable is reconstructed (the scheduler sends the
request, and the result comes back on the reconstruction completion with
source ``RSRC_GC``). A sector that cannot be reconstructed is handed over
with ``lost`` set and the pad handle, so its entry becomes lost
(0xFFFF_FFFE) if it still holds the source, and error 10 (lost) is logged
with the LBA as information.

A job ends when every unit it handed over has committed (see below). The
engine then reports the job on ``job_done_o`` to the rebuild unit, or
passes a victim to the erase stage. When the engine has handed over the
last unit of a job and waits only for commits, it raises
``gc_pad_req_o`` so the allocator pads and commits the GC stream's open
page and stripe. Without this the last units of a victim would wait for
later relocations that may never come.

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

The pool holds ``GC_HANDLE_COUNT`` handles from ``GC_HANDLE`` (at most 128).
It fills its free list after enable. A handle leaves the free list for a
summary page or a source read, and returns when:

* a summary handle has been streamed, or
* a relocated unit has committed and every host read forwarded to it has
  been released on the release port.

The scheduler pulses ``gc_fwd_valid_i`` for every host read unit it
completes with a GC handle (location 2), and the host sends one release per
such completion. The pool keeps an 8-bit count of forwards not yet released
for each handle. A count that would pass 255 stays at 255, and the handle is
then kept out of the pool for good and error 14 (GC handle pinned) is logged,
because a lost handle is safe and a reused one is not.

Erase
-----

A victim is erased when all of these hold:

* its job has committed,
* a scan pass after the commit has seen its valid count at zero, and
* every host read stamped before that pass ended has completed
  (``stamp_oldest_i`` has passed the value of ``stamp_next_i`` noted at the
  end of the pass).

The erase stage holds up to four victims. It sends one erase per member die
of the victim's record whose block is not retired, and counts their
completions. For each failed erase it sends an erase result with ``ok = 0``
for that die to the metadata unit, which retires the block in the record.
When every erase has completed, it sends one result with ``ok = 1``, which
sets the superblock free and raises its erase count. A victim whose valid
count is not zero a full pass after its commit is left relocating, and
error 15 (victim not empty) is logged with the superblock.

Error log
---------

==== ===================== =================================================
Code Meaning               Information word
==== ===================== =================================================
4    AXI error             ``{port, id, resp}``, the access is retried
10   Lost sector           LBA
14   GC handle pinned      Handle
15   Victim not empty      Superblock
==== ===================== =================================================
