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

============================================ ======================================
Port group                                   Connects to
============================================ ======================================
``die_failed_mask_i``                        scheduler: failed dies
``close_req_*``                              allocator: early close of the
                                             superblocks holding a die
``scan_valid_i``, ``scan_i``                 metadata scan (superblock states)
``job_*`` (``reloc_job_t``),                 GC unit relocation engine
``job_done_*`` (``reloc_done_t``)
``ckpt_*``                                   registers: checkpoint write and value
``status_o``                                 registers: rebuild status
``evt_done_o``, ``evt_second_o``            interrupts
``err_*``                                    error log
============================================ ======================================

Operation
---------

#. A die enters the rebuild queue when its bit rises in the failed-die mask
   (declared by firmware through ``DIE_COMMAND.DECLARE_FAILED`` or by the
   scheduler's failure threshold). The queue holds up to four dies and
   serves them in order. A die that fails while another is being rebuilt
   raises the second-failure interrupt and waits in the queue.
#. When it starts a die, the unit asks the allocator to close early each
   stream's superblock that holds the die (one close request with the die),
   so no open superblock keeps the die as a member.
#. It walks the superblocks from the checkpoint (``REBUILD_CHECKPOINT``,
   zero unless firmware wrote it) to the last one, taking each one's state
   from the table scan. For each superblock in the closed state it issues a
   job ``{JOB_REBUILD, sb, all rows, die filter = die}``. The relocation
   engine reads the superblock record first and ends the job at once when
   the member mask does not hold the die. Superblocks in any other state are skipped:
   free and erasing ones hold no data, a relocating one is already being
   emptied by GC (its reads of the die are reconstructed in the same way),
   and open ones were closed in step 2 and are rebuilt when the walk
   reaches them after they close. A superblock that is still open when the
   walk reaches it is waited for.
#. Jobs finish in order. ``REBUILD_CHECKPOINT`` holds the first superblock
   whose job has not finished, so every relocation below it has committed.
   When the walk has passed the last superblock and every job has finished,
   the die is done: the done interrupt is raised and the next queued die
   starts from superblock 0.

Up to ``REBUILD_JOBS`` jobs (two) are in flight. Pacing comes from the GC
unit, which takes one job at a time and whose address reads are limited by
the scheduler to 32 of the 128 read descriptors, so host reads keep the
rest.

When two failed dies share a parity group, the sectors that lost two members
of their stripe come back uncorrectable from reconstruction, and the GC unit
maps them to lost with a conditional update and logs error 10. Every other
sector is rebuilt.

Reset and resume
----------------

A reset loses the rebuild state, the queue and the failed-die mask. To
resume, firmware declares the die failed again and writes the checkpoint it
saved before the reset to ``REBUILD_CHECKPOINT`` before it sets
``CTRL.ENABLE``. The walk then starts there. Superblocks below the
checkpoint were rebuilt before the reset, and their relocations had all
committed. A quiesce before the reset (``CTRL.QUIESCE`` until
``STATUS.IDLE``) makes the saved checkpoint the last one; without it the
checkpoint read at the time of the reset is still safe, because it only
ever names work that committed.
