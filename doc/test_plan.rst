Test plan
=========

Every test runs from ``make test`` on fixed seeds with assertions on. The
manifest ``dv/tests/manifest.txt`` lists each test with its build, file list
and seeds. Unit tests check a unit against a model written in its own
testbench. The top-level tests drive the block through its ports with models
of the NAND dies, channel sequencers, DRAM, buffer, host and firmware, and
predict every result with the transaction-level reference model in
``dv/ref``, which was written from the interface guide alone.

``make test`` takes ``TESTS`` (a regular expression on test names), ``JOBS``
and ``SEEDS``. ``SEEDS`` replaces the manifest's seeds of every selected test
with a list such as ``4-20`` or ``4,7,9-12``, for a seed sweep. ``JOBS``
defaults to the number of cores. The runner prints each run's wall-clock and
processor time as it finishes, and the total processor time before the
summary line, and it writes the processor time of every run to
``times.tsv`` in the build folder.

Runs outside CI
---------------

CI runs ``dv/tests/manifest.txt``, and ``dv/tests/manifest_coverage.txt``
in ``make coverage`` (see Coverage). The runs in
``dv/tests/manifest_long.txt`` are left out of CI, and you run them with
``make test-long``. A run moves from the first manifest to the second when
it took more than 20 s of processor time and its test keeps a run in CI,
either the first seed of the same line or the same test in the proof build.
A run stays in CI, whatever its time, when it is the only CI run that
measures a target of the specification, when its test is on the known-issues
list, when a row of the mutant table names its line (a mutant runs every seed
of its line), or when the regression cases below name its seed. The times
come from one measurement on a shared and heavily loaded machine, where the
processor time of one run varied by up to three times between two runs (38.7
and 12.8 s for ``top_gc_fill`` seed 3), so a run near the limit can fall on
either side of it when measured again.

======================================== ==================================
Runs in the long manifest                Reason
======================================== ==================================
``top_gc_fill_def``,                     Default and wide builds, up to an
``top_gc_wear_credit_def``,              hour each. The proof-build runs
``top_rb_degraded_read_def``,            of the same tests stay in CI
``top_rb_rebuild_def``,
``top_hz_gc_wide_fill_wide``
``top_gc_fill`` seeds 2 and 3,           Later seeds over 20 s (22 to
``top_gc_wear_credit`` seed 2,           58 s each). Seed 1 of each line
``top_gc_wear_credit_tight`` seed 2,     stays in CI
``top_gc_no_space`` seed 2,
``top_rb_rebuild`` seed 2,
``top_rb_degraded_read`` seed 2,
``top_pr_l2p_writeback`` seed 2,
``top_rand_rw_narrow`` seed 2,
``top_fail_staging_lost`` seed 2,
``top_gc_record_race`` seeds 2 and 3,
``top_fence_many_tags`` seed 2,
``top_parity_prog_wait`` seeds 2 and 3,
``top_reset_after_open``,
``top_reset_after_erase`` and
``top_reset_after_reopen`` seeds 2
and 3,
``top_parity_gc_host_padded`` seed 9,    Later seeds over 20 s (20 to 33 s
``top_pr_declare_queued`` seed 1,        each). Seeds 2 and 6, seed 2 and
``top_reset_open_reclaim`` seeds 1, 3    seed 2 stay in CI
and 4
``top_rand_rw_def``,                     Default build, 23 and 25 s. The
``top_backpressure_def``                 proof-build runs stay in CI
``top_seq_write_16k_long``,              Four and 4.8 times the writes of the
``top_seq_write_128k_long``              CI runs, so that the 12 commands of
                                         the write queue are at most 5 % of
                                         the writes counted (72 and 99 s).
                                         The shorter runs stay in CI
``top_gc_narrow_declared`` and           Later seeds and variants over 20 s
``top_gc_narrow_excluded`` seeds 2 and   (25 to 37 s each, the narrow-build
3, ``top_gc_narrow_excluded_narrow``,    run 87 s). Seed 1 of both lines
``top_gc_narrow_excluded_early``,        and the failing narrow-build run
``top_gc_narrow_excluded_full``          stay in CI
``top_reset_reload`` seed 3,             Later seeds over 20 s (20 to 24 s
``top_pr_open_die_mask``,                each). The first seed of each line
``top_quiesce_credit_wait``,             stays in CI
``top_quiesce_superblock_trim``,
``top_pr_overwrite_spread`` and
``top_multi_unit_limit`` seed 2,
``top_parity_padded_latency`` seed 8,
``top_reset_clean_traffic`` seeds 2
and 3
``top_gc_degraded_pad`` and              Later seeds of the GC stream pad
``top_gc_degraded_pad_latency`` seeds    tests (13 to 51 s each). Seed 1 of
2 and 3                                  each line stays in CI
``top_gc_dram_err_commit`` seeds 1       Seeds of the GC commit test under
and 3, ``top_gc_dram_err_commit_long``   DRAM errors (60 to 160 s each, 150
                                         rounds in the long line). Seed 2,
                                         which gave error 15 before the
                                         commit waited for map updates,
                                         stays in CI
``vl_lib_*`` and the other ``vl_``       Fourteen Verilator model builds,
runs of the unit benches                 about 20 processor-minutes.
                                         ``make coverage`` builds most of
                                         these benches with coverage
======================================== ==================================

Twenty-seven runs of the CI manifest took more than 20 s in the last
measurement and stay. Each is the first seed of its line, except
``top_backpressure`` seeds 2 and 3. The longest are the known failures that
run into the watchdog (``top_rb_slot_pressure``, 67 s, and
``top_pr_rebuild_registers``, 59 s) and the first seeds of the proof-build
wear tests (51 to 54 s). ``tr_slot_bound``, ``top_gc_wide_stripes`` and
``tr_pool_full`` run only in the default or wide build, and
``top_seq_write_16k``, ``top_seq_write_128k``, ``top_random_read_iops`` and
``top_rb_read_throughput`` are the only CI measures of their targets.

Unit tests
----------

============ ==============================================================
Tests        What they cover
============ ==============================================================
``lib_*``    FIFO, RAM wrappers and AXI arbiters against models, with
             backpressure, reset in mid-traffic and write-address locks
             (no other grant between the bursts of a locked group of up
             to ``LockGrants``)
``front_*``  Intake rate, split, write window, write queue (reads inside
             writes that wait for the allocator, the port stopping when the
             queue is full, and writes and flushes rejected with status no
             space when the queue is full while writes wait for space),
             trims that wait, read stamps and the write fence,
             completions, errors, reset
``mapc_*``   Lookups and updates against a flat L2P model, protocol cases T1
             to T10, out-of-order DRAM, errors, clean, translation rate,
             pseudo-LRU eviction order, the clean walk beside traffic, the
             clean passes asked for by GC under traffic, checked against the
             model and their bound
``alloc_*``  Placement against a model of the walk, holes, pads, flush,
             summary row, failures and rewrites, credits, early close, XOR
             retirement before completion, and the release of an unprotected
             slot only after the read back that lists its stripe, with one
             read back held (``alloc_unprot_pair``)
``parity_*`` XOR contents against a model, slot hold, lending and read
             turns, retire pointer, latency and XOR-rate measurements
``sched_*``  Dispatch order, records and forwarding, address reads that
             wait, failures, exclusion, pool limits, dispatch rate,
             reconstruction reads behind a pool full of held reads
             (``sched_held_many``), a full rewrite queue and a full program
             completion queue, a GC program on a die that always has a read
             and a parity program waiting (``sched_parity_stream``),
             pending-program lookups of failed pages and of completed
             programs whose reports are held, with completions that never
             wait for a held output port (``sched_pend``), the channel
             turn when two channels get room in the same cycle
             (``sched_chan_turns``), and a progress watchdog
``meta_*``   Valid counts, claims, free candidate, records, P2L staging,
             summary copy order, table image
``regs_*``   Every register's reset value and access, error log, interrupt
============ ==============================================================

Top-level tests
---------------

============================== =============================================
Tests                          What they cover
============================== =============================================
``top_smoke*``,                Start-up, an APB access in the first cycle
``top_registers``,             after reset, registers, interrupt, the port
``top_interrupt``,             held off until enable, random initial state,
``top_port_held_off``,         rejected commands
``top_random_init*``,
``top_rejects*``
``top_seq_write_read*``,       Write and read back through the NAND models,
``top_rand_rw*``,              overwrite, trim, flush with pad pages, holes
``top_overwrite*``,            from retired blocks, reads answered from the
``top_trim*``,                 window and from pending programs. Each ends
``top_flush_pad*``,            with a checkpoint that compares the L2P image,
``top_holes*``,                the summary rows, the table image and every
``top_forward*``               parity page with the reference model
``top_backpressure*``,         Backpressure on every port, AXI errors,
``top_axi_error*``,            program and read faults, a failed die, reset
``top_prog_fail*``,            alone and in mid-traffic
``top_read_fault``,
``top_die_fail*``,
``top_reset_*``
``top_parity_latency``,        Measured figures. The throughput tests use
``top_read_rate``,             the NAND timing stated under Performance in
``top_seq_write_16k*``,        the interface guide and check every unit
``top_seq_write_128k*``,       read against the reference model. The random
``top_random_read_iops``,      read test times intake in clock cycles after
``top_sram_budget``            the first quarter of its commands. The
                               sequential write tests count write
                               completions from the first quarter of them to
                               the last acceptance, while the host keeps the
                               write queue full, and fail on a window shorter
                               than three program times. They also check
                               that no more stripes are live at once, from a
                               data program to the report of the parity
                               program, than there are parity slots, and
                               that the figure stays within the slot bound
                               of the interface guide (Performance) with
                               the one wait of the stream that the window
                               can leave out
``top_reset_reload``           A reset without quiesce at a random point of
                               random writes, trims and reads with GC
                               relocating, after ``MAP_CLEAN`` and
                               ``TABLE_SAVE``, then ``TABLE_LOAD``. The
                               reference model holds the values each LBA may
                               read (see Bench assumptions), every LBA is
                               read, and after more traffic every LBA and its
                               L2P entry are checked
``top_l2p_evict_pending``      After a clean and a save at rest, one page of
                               a line is rewritten with a program that runs
                               150,000 cycles, and reads of four other lines
                               of its map-cache set evict the line. It fails
                               while an L2P entry in DRAM names that page,
                               then resets without quiesce, loads the table
                               and reads the LBAs against the reference model
``top_l2p_victim_erased``      After a clean and a save at rest, overwrites
                               make GC relocate and erase a victim. A reset
                               without quiesce follows the erase, and every
                               LBA is read after the load against the
                               reference model
``top_reset_clean_traffic``    A clean and a save while random writes, trims
                               and reads run with GC relocating, and a reset
                               without quiesce 0 to 3,000 cycles after the
                               save has ended. After the load every LBA is
                               read against the values the reference model
                               allows, and again once the streams have
                               opened superblocks after the load, and the
                               L2P table is checked after a stop
``top_reset_after_open``       After a save at rest, writes of the lower
                               half of the LBAs open a superblock that is
                               free in the image, and a second clean without
                               a save puts their L2P entries into DRAM.
                               After the reset and the load, writes of the
                               upper half fill every superblock once more,
                               and every LBA is read against the reference
                               model
``top_reset_after_erase``      After a save at rest, GC relocates and erases
                               a superblock that is closed in the image,
                               then a second clean and a reset without
                               quiesce follow. After the load, traffic runs
                               until GC erases again, every LBA is read
                               against the reference model, no error 15 may
                               be logged, further writes must complete and
                               ``FREE_COUNT`` must come back to
                               ``GC_THRESHOLD``
``top_reset_after_reopen``     As ``top_reset_after_erase``, with a stream
                               programming the erased superblock again
                               before the second clean
``top_reset_open_reclaim``     With ``GC_START`` and ``GC_THRESHOLD`` at 4
                               and NAND programs of 2,000 to 6,000 cycles,
                               LBAs 0 to 79 are written, and random writes,
                               trims and reads run with up to 16 commands in
                               flight, with a clean and a save under them.
                               The reset without quiesce waits for a point
                               where the host stream holds a superblock
                               opened after the save beside another open
                               one, preferring a point where the closed and
                               relocating superblocks of the image would
                               grant fewer credits after the load than one
                               superblock holds. After the load every LBA is
                               read against the reference model, and writes
                               of LBAs 0 to 79, a flush, and overwrites of
                               more units than all the superblocks hold must
                               complete with status ok. When commands wait
                               and none is taken or completes for 150,000
                               cycles, the test fails as a hang
``top_read_after_write_held``  LBAs 0 to 3 are overwritten with a program
                               that runs 150,000 cycles, and misses into
                               their set evict the line into a write-back
                               entry that waits for it. After 20 reads of
                               LBAs 4 to 7, 15 reads of unmapped LBAs in
                               other lines must complete within 2,000
                               cycles, and every read and the L2P table are
                               checked against the reference model
``top_clean_pass_bound``       Random host writes (70 %) and reads of 1 to
                               8 units over 400 LBAs, at most 24 in flight,
                               with NAND programs of 2,000 to 6,000 cycles,
                               DRAM reads of up to 70 cycles and writes of
                               up to 50. After 40,000 cycles ``MAP_CLEAN``
                               is written four times under the traffic, and
                               ``STATUS.CLEAN_BUSY`` must read clear within
                               37,104 cycles of each write, the map cache's
                               pass bound for 64 lines at 120-cycle reads
                               and writes. The tuning registers keep their
                               reset values except ``GC_START`` (4) and
                               ``GC_THRESHOLD`` (3), which the interface
                               guide asks you to lower in the proof build.
                               Throughout the test every mapped entry of an
                               L2P line written to DRAM must name a sector
                               whose program reported ok on the channel
                               ports before the data beat was taken, and
                               which holds data of that LBA. Each clean
                               prints the map cache's passes in its window
``top_clean_snapshot``         Random writes, trims and reads over 256 LBAs
                               with GC relocating and the same NAND and DRAM
                               timing, and five ``MAP_CLEAN`` writes at
                               random points under the traffic. When
                               ``CLEAN_BUSY`` reads clear, every LBA's entry
                               in the L2P table in DRAM must be one that the
                               reference model allows, the state that the
                               newest write or trim completed before the
                               write of ``MAP_CLEAN`` left or one that a
                               later write or trim left, and a mapped entry
                               must name a sector holding that write's
                               data. The test fails if no clean had to
                               replace an entry that DRAM held before it.
                               The L2P write check of
                               ``top_clean_pass_bound`` runs as well
``top_parity_edge*``           Parity latency at the edge of the buffer
                               latency bound: buffer reads of 4 to 8 cycles,
                               write responses of 120 to 124, NAND programs
                               of 150 to 400 cycles, no channel backpressure
                               and ``PAD_IDLE`` at 65,535. One 16 KiB write
                               is followed two cycles later by a flush, and
                               the parity program must issue within 1,200
                               cycles of the flush with its die idle
``top_short_group_narrow``     A last group of two dies in the narrow
                               build: one data and one parity page at
                               rotations 0 and 2, then skipped in a
                               superblock with a retired block and in one
                               opened after a program failure excluded a die
``tr_*``                       One test for each design-review finding the
                               main path can show
``vl_*``                       Five top-level tests in Verilator, in
                               ``make coverage``, and each unit bench in
                               ``make test-long``
============================== =============================================

Builds
------

A test name ends in the build it runs in, where that is not the default:
``_proof``, ``_wide``, ``_narrow`` or ``_deep``. The narrow and deep builds
cover the rest of the parameter range (see Build parameters in the interface
guide). Each of them runs the smoke test, sequential and random reads and
writes, and the scheduler's own bench runs in the narrow build.

Simulators
----------

A manifest line runs in the simulator unless it has the option
``sim=verilator``. Verilator then builds the bench once for each build, file
list and top, and every test of that model shares the build. The builds start
first, so they overlap the simulator's tests. A random start
(``random=MODULE``) in Verilator starts every flop and variable of the model
from a random value, not only those of the named module.

The top-level bench builds in Verilator in the proof build, and five of its
tests run there in ``make coverage`` (``vl_top_*``), in the model built with
coverage, which passes or fails each of them as ``make test`` does. The
Verilator runs of the unit benches without coverage (``vl_front``,
``vl_sched`` and the rest) are in the long manifest. Verilator inlines every
task into its caller, so each test has a process of its own in ``tb.sv`` and
the firmware model keeps its register sequences in a class
(``mdn_tb_fw_pkg``). A test that calls many module tasks from one process
makes the model much larger and slower to build.

Verilator does not pass a task's output argument back to a variable of the
calling task when the call is a statement of ``fork ... join_none``, and the
variable keeps its old value. A test that sends a command from such a fork
therefore calls ``u_host.issue`` inside a ``begin`` block with a local
variable for the entry, and copies the entry out after the call.

Coverage
--------

``make coverage`` runs ``dv/tests/manifest_coverage.txt`` in Verilator with
line and branch coverage and counts the cover properties, then writes
``doc/coverage.rst`` with ``scripts/coverage.py``. The runs keep the names of
their tests in the test manifest, and the top-level tests in Verilator are
named ``vl_top_*``. A run goes on after an error, so that it still leaves its
coverage file, but it fails as usual. The testbench and the SRAM macro models
are not counted (``dv/coverage/verilator.vlt``).

The functional cover points are in ``dv/tb/mdn_tb_cover.sv``. Some of them
watch signals inside the units (the map cache's second stage, the parity
slot states, the allocator's issue stage and the rebuild state), so a
renamed signal there must be renamed in ``tb.sv`` too.

Every line or cover point that no run reaches gets a reason in
``dv/coverage/reasons.txt``: unreachable in this build, defensive (both left
out of the totals), or a missing test. An entry names the file, the lines
and a piece of the first line's text, and the script refuses an entry whose
text has moved, and one that matches nothing uncovered. ``make
coverage-reasons`` moves an entry whose text is now on exactly one other line
of its file, and leaves the rest to be moved by hand. The target fails when
a unit is below 90 % of its lines or branches, or an uncovered line has no
reason.

The pool ``dv/tests/manifest_coverage_pool.txt`` holds one seed of most unit
tests and proof-build top-level tests of the CI manifest, and default-build
runs of the allocator, GC, metadata and rebuild benches, because the proof
build has no group after the first. The top-level tests run in the proof
build only, so that one top-level model is built. The long runs
``top_rb_slot_pressure``, ``top_hz_held_slot_rebuild`` and
``top_sp_seq_write_degraded`` and ``top_rb_reset_gc_in_flight``, which the
pool was chosen without, are left out. ``top_rb_parity_held`` keeps
its reads at 20,000 cycles, so its run has a limit of 2,700 s
(``timeout=2700``) in place of the runner's 900 s.

``make coverage-pool`` runs the whole pool, and ``make coverage-select``
(``scripts/coverage_select.py``) then writes the coverage manifest. It keeps
the ``vl_top_*`` runs, adds runs by the number of points that each adds for
its processor time, counting a model's build with its first run, drops any
run that the others make redundant, and tries to leave out each model in
turn. The chosen runs must have every line, branch and cover point that the
pool's models have, and reach every one that the pool reaches, so the
totals of ``doc/coverage.rst`` are those of the pool. Run both again after
a change that could move what the runs reach, because ``make coverage``
checks the chosen runs alone.

The tests below drive error and corner paths that the other tests leave
unreached. Each checks every read against the reference model and ends
with a checkpoint, unless it states otherwise.

============================== =============================================
Tests                          What they cover
============================== =============================================
``top_cv_record_read_error``   The first DRAM read of every superblock
                               record fails, logged by the metadata unit
                               and the allocator
``top_cv_gc_dram_error``       The first beat of every GC handle fails on
                               the GC buffer port, and the victim is still
                               relocated and erased
``top_cv_fail_burst``,         Every program of row 0 fails (``_pair``: on
``top_cv_fail_pair``           dies 1 and 2 only), and each failure is
                               logged once by the scheduler and once by the
                               allocator
``top_cv_meta_errors``         DRAM read errors on the staging beats and
                               buffer write errors on the summary handles
                               in one summary copy
``top_cv_spurious_cpl``        A channel completion on an idle way with no
                               command behind it: exactly one error 12,
                               and traffic before and after it reads back.
                               The scheduler's assertion on such a
                               completion is held off around it
``top_cv_cond_update_evict``   Two data pages fail while the host reads
                               one LBA of every L2P line of a 4,096-LBA
                               drive, so the conditional updates of the
                               rewrites find their lines evicted or being
                               fetched. The test fails unless one of them
                               misses or merges
``top_cv_gc_not_empty``        The summary row of a full victim reads
                               uncorrectable on every die, and the walk's
                               first L2P burst fails once. GC must
                               relocate the victim through the L2P walk
                               and erase it, log error 4 once and no
                               error 15, and every unit must read back
``top_cv_fail_repeat``         The next six programs on two data dies fail
                               with the failure threshold off and slow
                               programs. Every write must complete and read
                               back, and a full rewrite queue must log
                               error 13
``top_cv_fail_repeat_def``     The same in the default build, whose 4,096
                               superblocks fill the superblock field. The
                               summary page of superblock 0 and a second
                               page of its stripe fail, so GC relocates
                               nothing from it. It must not be erased,
                               and its LBAs must read back
============================== =============================================

GC tests
--------

The GC tests run in the proof build in the manifest, except
``top_gc_wide_stripes``, which needs the wide build. The reference model checks every victim against the victim order within one scan pass, the
credits and the units each victim relocates. The bench compares the parity
page of every stripe with the XOR of its stripe in the die models as soon as
the stripe is whole, and refuses an erase that would destroy the only copy of
an LBA's data.

============================== =============================================
Tests                          What they cover
============================== =============================================
``top_gc_fill*``               Fill to the GC threshold, random overwrites
                               for several drive writes, every read checked,
                               write amplification and relocation rate
``top_gc_race``                A host write racing relocation of its LBA in
                               both orders, and trims of LBAs in relocation
``top_gc_erase_fence``         A read held on a busy die while GC empties its
                               victim
``top_gc_early_close``         A superblock closed early after a program
                               failure and picked at once
``top_gc_late_release``        A read answered from a GC handle whose release
                               comes long after the program reports
``top_gc_lone_sector``         One relocated sector alone in the GC page
``top_gc_quiesce``             A quiesce while a victim relocates, which
                               must still reach ``STATUS.IDLE``
``top_gc_wear_credit*``        Wear leveling held off while host writes wait
                               for credits, as ``STATUS`` shows the wait
                               (``GC_THRESHOLD`` 3 with ``GC_START`` 4, and
                               ``_tight`` with both at 3)
``top_gc_no_space``            Four full superblocks at ``GC_START``: no
                               victim, ``STATUS.GC_NO_SPACE`` and its
                               interrupt, then one victim once overwrites
                               let it gain space
``top_gc_failed_die``          The rebuild of a failed die with victims
                               picked at a free count of 2
``top_gc_prog_fail``,          A GC program failure, a victim's erase
``top_gc_erase_fail``,         failure and an uncorrectable source read
``top_gc_uncorr_source``
``top_gc_uncorr_many``         Every page of one data die of the victim
                               uncorrectable while 240 slow host reads wait,
                               so that many reads wait for reconstruction at
                               once
``top_gc_wide_stripes``        Wide build: a victim of six stripes of group
                               width 32 relocated into GC stripes with no pad
                               unit ahead of the last
``top_fail_staging_lost``      A data page fails and every read of its
                               staged LBAs fails, so its units stay on the
                               failed page: error 10 and its interrupt, its
                               superblock held, never picked or erased while
                               GC relocates other victims, and every read
                               rebuilt from the stripe
``top_parity_two_streams``     Final pages of the GC and host streams at the
                               XOR port together: each parity program
                               measured from its stripe's last unit at the
                               port
``top_parity_summary_wait``    Host and GC stripes close back to back while
                               summary copies run: no summary burst between
                               two quarters of one slot, at most four parity
                               bursts ahead of a waiting one, a burst that
                               began to wait in mid-slot, and each data
                               stripe's parity program within 1,200 cycles
                               of its last unit at the XOR port
``top_parity_gc_host_padded``  The stimulus of ``top_parity_gc_host_latency``
                               with the stripes that end in pad units
                               counted too, each timed from the last buffer
                               read beat of its data units, less the parity
                               die's busy cycles, against 1,200 cycles.
                               Full and padded stripes have a ``MEASURE``
                               line each, and both kinds must be reached
============================== =============================================

The runs in the default build (``top_gc_fill_def`` and
``top_gc_wear_credit_def``) fill superblocks of 1,023 rows, and their
manifest lines allow an hour each, so they run only in ``make test-long``
(see Runs outside CI).

The proof-build fill and wear tests use a ``GC_START`` of 3 and a
``GC_THRESHOLD`` of 2, and the wear test keeps one cold superblock and 100
hot LBAs. Their valid data then fits in two closed superblocks beside the
two open ones, so the compacted drive keeps four superblocks free, above
``GC_START``.
GC picks a victim at or below ``GC_START`` whenever one is within the gain
limit, so a drive that compacts to ``GC_START`` free superblocks keeps
relocating until no closed superblock gains space. The wear test fails when
no host write waited for credits.

``top_gc_uncorr_source`` and ``top_gc_uncorr_many`` run with ``+recon``,
because the block now holds the reconstruction unit, and expect the sectors
rebuilt from their stripes. Without ``+recon`` ``top_gc_uncorr_source``
expects the sector lost. ``top_gc_uncorr_many`` turns the failure threshold
off, because every read of its unreadable die fails.

Failure-path tests
------------------

These tests take their expected outcomes from the interface guide and the
unit guides alone. Each checks every read against the reference model, and
the ones with a failed die also check the completion bound of the interface
guide (Performance) on every command of one to eight units accepted while
the die was failed.

================================ =============================================
Tests                            What they cover
================================ =============================================
``top_hz_gc_uncorr_many``        A victim of the narrow build whose every data
                                 page has one uncorrectable sector, each
                                 sector index on one member of its stripe
                                 only, with 128 GC handles. The test fails
                                 unless 16 source reads, one for every page
                                 of the relocation engine, wait for
                                 reconstruction at once (measured from the
                                 channel reports and the write-outs into GC
                                 handles), the victim is erased and every
                                 LBA reads back its data
``top_hz_rb_uncorr_many``        A rebuild of a die with 34 pages in one
                                 superblock, so every rebuild read in flight
                                 waits for reconstruction
``top_hz_recon_sector_mix*``     The reduced case of the two above: each data
                                 page of one stripe has a different sector
                                 uncorrectable, and reads one at a time and
                                 all at once are rebuilt
``top_hz_held_slot_reopen``,     A parity program fails and its slot is held.
``top_hz_held_slot_rebuild``     GC picks the superblock at once, erases it,
                                 and the next parity failure is held again
                                 (error 11, no error 9). The superblock is
                                 written again, a die of its first stripe
                                 fails, and reads through reconstruction
                                 return the new data. With
                                 ``+wait_rebuild`` the rebuild must also
                                 finish
``top_hz_flag_prompt``           A parity read given up four times leaves a
                                 stripe unprotected. The superblock is picked
                                 within four scan windows and 2,000 cycles of
                                 its close with the free count above
                                 ``GC_START``
``top_hz_gc_wide_fill``          Group width 32 with 128 GC handles and no
                                 idle page pad: only the last GC stripe of a
                                 job may hold pad units
``top_hz_rb_idle_close``,        A rebuild with no host traffic while both
``top_hz_rb_two_members``        streams have an open superblock that holds
                                 the failed die, within a bound worked out
                                 from the XOR rate and the NAND times. In
                                 the second test superblock 0 has two
                                 members, so its summary page falls on the
                                 failed die and is left to its parity
``top_hz_recon_axi_error``       A SLVERR and a DECERR on one beat of a
                                 reconstruction's record read, and a SLVERR
                                 on one beat of its member reads in the
                                 buffer: each is logged with the burst's ID
                                 and response or handle, and the sector is
                                 rebuilt
``top_rb_queued_open``           A die of the other group fails while the
                                 first rebuild waits at its first
                                 superblock, after the host stream has
                                 opened a superblock that holds it. With
                                 the host idle from then on, both rebuilds
                                 must finish and every LBA read back
``top_hz_rb_resume_two_dies``    The resume procedure of the rebuild unit
                                 guide with a second failed die queued at the
                                 reset
================================ =============================================

Die priority, waiting writes and the XOR port
---------------------------------------------

These tests check the die priority, the reads that pass writes waiting for the
allocator and the XOR port that takes one final page at a time, each from its
rule in the interface guide, and the parity program and GC space cases at
their limits. They run in the proof build, except
``top_sp_fail_last_rewrite``, which needs the dies of the default build for
the three exclusions its failures leave. A die's queue cannot be seen at the
ports, so the priority checker counts a program as waiting only from 300
cycles after the bench can see that it exists: a parity program from the write
response of its parity handles, and a GC data page from the parity unit's read
of each of its units. A parity program is taken by its die only while one of
the die's two records is free (interface guide, Ordering, Same die). When
another program of its die completes later than 64 cycles before that point,
the parity program may have waited for the record that completion frees, so it
counts as waiting from 300 cycles after the first such completion. A write
that waits for credits or a superblock stays in the write queue, and the port
must still take reads and trims while the queue is full of such writes. The
write-queue tests send nine writes of four units, 36 units against the 32 of
the window, and then the reads, trims and flushes of the case.

================================= ===========================================
Tests                             What they cover
================================= ===========================================
``top_sp_fail_last_rewrite``      The last data page of stripe 0 fails, its
                                  rewrite fails, and the stripe's parity page
                                  fails. Every command completes, every read
                                  returns its data, and each failure is logged
                                  once by the scheduler and once by the
                                  allocator (error 5, or 11 for the parity)
``top_sp_gc_no_space_trim``       A rebuild held at a free count of 2 with six
                                  full superblocks. The ``GC_NO_SPACE``
                                  interrupt, the only one enabled, is answered
                                  by trimming one superblock's LBAs, until the
                                  rebuild finishes and every LBA reads back
``top_sp_parity_priority``        One die that is parity in the host stream's
                                  superblock and data in the GC stream's, with
                                  reads and parity programs queued on it. A
                                  parity program goes after at most one read,
                                  and a GC program after at most
                                  ``READ_BURST`` reads and parity programs
``top_sp_reads_past_credit_wait`` 200 random reads at the command port with
                                  nine writes waiting for credits, against the
                                  same reads alone. The rate must stay within
                                  10 % (``MEASURE`` lines)
``top_sp_read_in_waiting_write``  Reads inside the youngest write that waits
                                  for credits complete with its handle plus
                                  the unit's offset within 200 cycles, while
                                  the write still waits
``top_sp_wait_superblock``        Writes waiting for a superblock past the
                                  window, a read inside the youngest, and
                                  trims that empty superblock 0, which GC then
                                  erases, after which every write completes
``top_pr_queue_same_lba``         With the window full of writes that wait
                                  for a superblock, two writes of LBAs 200
                                  to 203 and a trim of LBA 202 join the write
                                  queue. A read of LBA 201 must get the
                                  second write's handle and a read of LBA
                                  202 unmapped while the writes still wait.
                                  A flush and a write of LBA 203 follow.
                                  Once GC has freed a superblock, the flush
                                  must complete after every earlier write and
                                  LBA 202 must read unmapped
``top_pr_flush_credit_wait``      A flush behind nine writes that wait for
                                  credits is taken within 3,000 cycles and is
                                  still open 2,000 cycles later. Trims of
                                  superblock 0 let GC grant credits, and the
                                  flush must complete after every one of the
                                  writes
``top_pr_save_erase``             A flagged victim's erases take 20,000
                                  cycles, and ``TABLE_SAVE`` runs while they
                                  do. The image must hold the victim
                                  relocating with erase count 0 and valid
                                  count 0, and a save after the erase must
                                  hold it free with erase count 1. The first
                                  image is loaded after a reset:
                                  ``FREE_COUNT`` must equal the free entries
                                  of the image, the victim must be erased
                                  again on every member, ``FREE_COUNT`` must
                                  rise by one, every LBA must read back, and
                                  the final image must hold it free with
                                  erase count 1. ``top_pr_save_erase_fail``
                                  makes one member's erase fail after 300
                                  cycles and saves after its report, with the
                                  same expectations
``top_pr_table_live``             ``TABLE_INIT``, ``TABLE_LOAD`` and each
                                  with ``TABLE_SAVE`` or ``MAP_CLEAN`` in one
                                  write, while random traffic runs. Each must
                                  be answered with ``pslverr``, move no image
                                  beat and keep ``TABLE_READY``, the clean
                                  must run, and every LBA must read back. A
                                  load with the block disabled and idle then
                                  runs
``top_pr_reset_open_stripe``      One stripe with parity and one page of the
                                  next, a clean, a save and a reset without
                                  quiesce, then ``TABLE_LOAD``. The page of
                                  the stripe without parity must read its
                                  data. With its NAND read failing, a read of
                                  it must return its data or uncorrectable
``top_pr_reset_late_stripe``      The same with the save taken after the
                                  first stripe's parity program and the page
                                  of the next stripe written after the save,
                                  with a second clean before the reset
``top_rb_held_reset``,            The parity program of superblock 0 row 0
``top_rb_held_reset_uncorr``      fails and leaves its page blank (it reads
                                  as erased with good status), so its slot is
                                  held. The stop sequence, a save, a reset
                                  and ``TABLE_LOAD`` follow. With the NAND
                                  reads of one sector of that stripe, one of
                                  another stripe of the superblock and one
                                  of the next superblock failing, the first
                                  must read uncorrectable and the others
                                  their data, GC must relocate the
                                  superblock and log error 10 for the first
                                  LBA only, and every LBA must read back.
                                  ``top_rb_held_reset_uncorr`` lets the
                                  failed page read uncorrectable instead
``top_pr_open_die_mask``          Sixteen trials, each failing one data
                                  program of the host stream, which excludes
                                  its die, and writing ``CLEAR_EXCLUSION`` 0
                                  to 80 cycles after the record read of the
                                  next open. Each new superblock must hold
                                  every unretired die, or every one but that
                                  die, both must be seen, and every LBA must
                                  read back. A trial whose failure lands on
                                  a pad or summary page of a closing
                                  superblock with no open after it is
                                  skipped
``top_sp_two_streams_close``      GC relocates two superblocks while the host
                                  writes seven stripes, each final page sent
                                  0 to 1,200 cycles after a GC stripe has
                                  programmed its second page. Each parity
                                  program is timed from the parity unit's
                                  buffer read of the last data unit of its
                                  stripe, which comes no earlier than the
                                  unit's acceptance at the XOR port, with the
                                  parity die's busy time taken off. The case
                                  counts as reached when a host and a GC final
                                  page are offered at the XOR port within
                                  1,024 cycles of each other
``top_sp_seq_write_degraded``     Sequential writes faster than the parity
                                  slots turn over, GC and the rebuild running,
                                  and 16 degraded reads of the failed die in
                                  flight. Every command of one to eight units
                                  completes within the bound of the interface
                                  guide (Performance)
================================= ===========================================

Port-level fault cases
----------------------

These tests drive a case through the ports alone and check one rule of the
interface guide against the reference model. Each reports a stall as an
error with the last cycle in which the command or completion port moved.

================================= ===========================================
Tests                             What they cover
================================= ===========================================
``top_fence_many_tags``           With NAND reads of 1,000 to 2,000 cycles
                                  and programs of 2,000 to 6,000, every tag
                                  carries a one-unit read (80 %) or write of
                                  LBAs 0 to 95 and is sent again once its
                                  completion is taken. Every command must
                                  complete, with no 50,000 cycles in which
                                  no port moves
``top_no_space_trims``            ``CAPACITY`` 600 and ``PAD_IDLE`` 60,000.
                                  Sequential writes of four units (at most
                                  16 outstanding) until
                                  ``STATUS.GC_NO_SPACE``, then at most nine
                                  until they wait for credits, so that eight
                                  fill the write queue. A read must then be
                                  taken within 3,000 cycles, and trims of
                                  LBAs 0 to 199 must be taken and let GC
                                  grant credits, after which every command
                                  completes
``top_port_no_space_trims``       ``GC_START`` 4, ``GC_THRESHOLD`` 4,
                                  ``CAPACITY`` 600 and ``PAD_IDLE`` 60,000.
                                  Sequential writes of four units (at most
                                  16 outstanding) until one is rejected
                                  with status no space or none is taken for
                                  30,000 cycles, then trims of LBAs 0 to
                                  199 behind the command already offered.
                                  Every trim and queued write completes,
                                  each rejection comes at once with
                                  ``GC_NO_SPACE`` set and is logged, each
                                  rejected write sent again completes,
                                  ``GC_NO_SPACE`` clears, and every LBA
                                  reads as the reference model says
``top_parity_stripe_loss``        ``FAIL_THRESHOLD`` 100, LBAs 0 to 47
                                  written and flushed, and the second and
                                  third parity programs of superblock 0 fail
                                  (error 11, then error 9). Reads of LBA 0
                                  (row 0, parity programmed) and LBA 12 (row
                                  1, parity held in a slot) with their NAND
                                  reads uncorrectable must be rebuilt from
                                  their stripes (loc 0). LBA 24 in the
                                  unprotected row 2 may read uncorrectable
``top_parity_unprot_pair``        The parity programs of superblock 0 rows
                                  0 to 2 fail, so row 0 holds its slot and
                                  rows 1 and 2 become unprotected one after
                                  the other. Row 2's failed parity page
                                  reads back blank and DRAM reads take 1,500
                                  cycles. LBA 24 (row 2) with its NAND reads
                                  uncorrectable is read every 200 cycles
                                  until row 2 is listed in the record, and
                                  every read must complete uncorrectable.
                                  Some of its NAND reads must finish in the
                                  second half of the time between the list
                                  entries of rows 1 and 2
``top_gc_record_race``            GC at its reset thresholds (``GC_START``
                                  8, ``GC_THRESHOLD`` 4) with random reads,
                                  writes, trims and flushes of 1 to 8 units
                                  over LBAs 0 to 95, at most 24 outstanding.
                                  DRAM reads take 10 to 200 cycles and write
                                  responses 4 to 40, and IDs are answered out
                                  of order. Any error-log entry fails the
                                  test, every LBA is read at the end and no
                                  superblock of the saved table may be
                                  relocating
``top_flush_spill_pad``           On a fresh drive with ``PAD_IDLE`` at
                                  60,000, LBAs 0 to 80 are written, then a
                                  write of LBAs 81 to 84 spills into the next
                                  superblock with a flush right behind it.
                                  When the flush completes, every die of the
                                  row that holds LBA 84 must have programmed
                                  and its parity program must have reported
                                  (channel ports)
``top_parity_gc_host_latency``    Buffer reads of 8 to 64 cycles and write
                                  responses of 4 to 48, channel commands
                                  always ready, ``PAD_IDLE`` off. LBAs 0 to
                                  95 are written, then 80 random writes of 1
                                  to 8 units (at most 24 outstanding) while
                                  GC relocates. Every stripe without pad
                                  units is timed from the last buffer read
                                  beat of its data units to its parity
                                  program, less the parity die's busy
                                  cycles, against 1,200 cycles (``MEASURE``
                                  line)
``top_quiesce_credit_wait``       Three rounds of 40 random writes (80 %)
                                  and trims of 1 to 8 units over LBAs 0 to
                                  95, at most 24 outstanding, each ending
                                  with ``CTRL.QUIESCE`` while commands are
                                  open, a wait for ``STATUS.IDLE``,
                                  ``MAP_CLEAN`` and ``CTRL.ENABLE``. Every
                                  accepted command must complete and
                                  ``STATUS.IDLE`` must rise within 300,000
                                  cycles
``top_quiesce_credit_trim``       Reset thresholds, LBAs 0 to 167 written
                                  once (two full superblocks, no victim).
                                  With parity programs of 20,000 cycles,
                                  three new writes of 16 units, an
                                  overwrite of LBAs 0 to 7, a trim of LBAs
                                  0 to 83 that joins the write queue behind
                                  it and two new writes of 16 units are
                                  taken, and ``CTRL.QUIESCE`` follows at
                                  once. The trim lands after the quiesce,
                                  and the last write must wait for credits
                                  that only superblock 0 can give. Every
                                  accepted command must complete and
                                  ``STATUS.IDLE`` must rise within 150,000
                                  cycles, and every LBA is read back
``top_quiesce_superblock_trim``   The same over LBAs 0 to 419 (five full
                                  superblocks) with ``GC_THRESHOLD`` 0, so
                                  that the last write waits for a free
                                  superblock (``STATUS.SB_WAIT``)
``top_gc_failed_last_row``        ``CAPACITY`` 600, ``GC_START`` 4,
                                  ``GC_THRESHOLD`` 0, ``PAD_IDLE`` 60,000
                                  and ``FAIL_THRESHOLD`` 100. Sequential
                                  writes of four units (at most 12
                                  outstanding) of LBAs 0 to 503 open
                                  superblock 5 with two superblocks left
                                  free. The programs of its last data row
                                  (page 6) fail on its first and last data
                                  die, which the earlier rows show at the
                                  channel ports. Once only the writes of
                                  the failed pages are outstanding, their
                                  LBAs are read, and trims of LBAs 0 to
                                  251 leave superblocks 0 to 2 without
                                  valid data. GC must erase those three on
                                  every die, the rewrites must take
                                  another superblock, both writes must
                                  complete ok, and every LBA and stripe is
                                  then checked. The test fails with each
                                  outstanding command named once no host
                                  port has moved for 100,000 cycles
``top_gc_failed_mid_row``         The input of ``top_gc_failed_last_row``
                                  with the two failed programs on page 4
                                  of superblock 5, which closes early and
                                  becomes a flagged victim of 64 valid
                                  units. The new superblocks leave the two
                                  failed dies out, so they hold 28 units
                                  each. No trim is sent until every write
                                  has completed or been refused with
                                  status no space, or ``STATUS`` has shown
                                  ``GC_NO_SPACE`` with host writes waiting
                                  for 80,000 cycles. Trims of LBAs 0 to 251
                                  follow, and then the refused writes and
                                  overwrites of the failed pages' LBAs.
                                  Every write must complete, each refusal
                                  must come at once with ``GC_NO_SPACE``
                                  set, superblock 5 must be picked and
                                  erased, and every LBA and stripe is
                                  checked. The test fails with each
                                  outstanding command, ``STATUS``,
                                  ``FREE_COUNT`` and the picks named once
                                  no host port has moved for 200,000 cycles
``top_parity_padded_latency``     The input of ``top_parity_gc_host_latency``
                                  with every stripe timed, summary rows
                                  included. A stripe with pad units is timed
                                  from the later of the last buffer read
                                  beat of its data and summary units and the
                                  program of its last page with pad units,
                                  less the parity die's busy cycles, against
                                  1,200 cycles (``MEASURE`` lines).
                                  ``+max_units``, ``+most``, ``+writes`` and
                                  ``+pad_idle`` change the input
================================= ===========================================

Requests that meet, further cases
---------------------------------

These tests check outcomes of the table in the interface guide (Requests
that meet) that the tests above leave open. Each fails when its stimulus
does not bring the two requests together.

================================= ===========================================
Tests                             What they cover
================================= ===========================================
``top_pr_trim_pad``               ``PAD_IDLE`` 60,000. A trim of a unit
                                  whose write is in the window, then a trim
                                  inside a write of three units. The trim
                                  and the write must each complete within
                                  15,000 cycles, which only a pad on demand
                                  allows, and the trimmed units read
                                  unmapped
``top_pr_trim_pending_program``   Programs of 4,000 cycles. Reads of a
                                  trimmed unit while the trim waits, once it
                                  has completed and while the program of
                                  its write still runs must read unmapped
``top_pr_overwrite_spread``       240 random writes, reads, trims and
                                  flushes of LBAs 0 to 15 with programs of
                                  100 to 8,000 cycles, so that older pages
                                  report after newer ones. Every read is
                                  checked against the model, and the map
                                  at the end
``top_pr_write_waits_read``       A read of a die with 9,000-cycle reads,
                                  accepted while the program of a write of
                                  other LBAs runs on another die. The write
                                  must not complete before the read
``top_pr_clean_busy``             A second ``MAP_CLEAN`` written while a
                                  clean of 32 dirty lines runs, with DRAM
                                  write responses of 3,000 to 4,000 cycles,
                                  must not answer with ``pslverr``, and no
                                  clean may run after the first or set
                                  ``CLEAN_DONE`` again. A ``MAP_CLEAN``
                                  written while a save runs must run, set
                                  ``CLEAN_DONE`` beside ``TABLE_DONE`` and
                                  leave the save whole
``top_pr_quiesce_victim``         ``CTRL.QUIESCE`` while a flagged victim
                                  with 40 valid units relocates. Its erases
                                  must have reported when ``STATUS.IDLE`` is
                                  first read set, no victim may be picked
                                  after the quiesce, and the table saved
                                  then must hold it free with erase count 1
``top_pr_disable_gc``             ``CTRL.ENABLE`` cleared while that victim
                                  relocates, with a read offered at the port.
                                  The victim must be relocated and erased
                                  with the port closed, and the read must be
                                  taken once ``ENABLE`` is set again
``top_pr_disable_rebuild``        ``TABLE_LOAD`` with ``MAP_CLEAN`` and
                                  ``TABLE_INIT`` written during a rebuild
                                  must be refused with ``TABLE_READY`` kept.
                                  ``CTRL.ENABLE`` is then cleared, and the
                                  rebuild must complete with the port closed
``top_pr_declare_queued``         ``DECLARE_FAILED`` of a die with eight of
                                  its reads outstanding (2,000-cycle reads)
                                  and twelve writes in flight. Every read
                                  must be rebuilt (loc 0) and every command
                                  complete with its data
``top_pr_held_declare_logs``      ``top_rb_parity_held_early`` and then its
                                  log and channels. The die declared failed
                                  must have had a stripe waiting for its
                                  parity, the log must hold one error 11 and
                                  no error 9, and no parity program may go
                                  to the die after the declaration
``top_pr_record_open_late``       DRAM write responses of 12,000 cycles.
                                  Superblock 0 opens, and a read of a sector
                                  that NAND cannot correct comes while its
                                  record write is unanswered. The sector
                                  must be rebuilt
``top_pr_record_close_late``      The last row of a flagged superblock 0 is
                                  written with DRAM write responses of
                                  12,000 cycles, so its record write at
                                  close is answered late. GC must relocate
                                  all 84 units, and every LBA reads back
``top_pr_stray_release``          Releases of two GC handles, a host handle
                                  and handle 0xFFFFF, none named by a loc 2
                                  completion. Each must be taken and logged
                                  once as error 14 with its handle, and
                                  random traffic then runs as usual
``top_pr_late_clear``             A failed program excludes its die, and the
                                  next superblock must open without it.
                                  ``CLEAR_EXCLUSION`` written after that open
                                  must clear ``DIE_STATUS.EXCLUDED``, leave
                                  that superblock's mask alone and bring the
                                  die into the mask of the next open. Every
                                  LBA reads back
``top_pr_table_busy_disabled``    With the block disabled, ``TABLE_LOAD``
                                  and ``TABLE_INIT`` written while a save
                                  runs (DRAM write responses of 3,000 to
                                  4,000 cycles). Neither may answer with
                                  ``pslverr``, read an image beat or clear
                                  ``TABLE_READY``, no table command may run
                                  after the save, and the drive goes on from
                                  its table
================================= ===========================================

Register and port rules
-----------------------

These tests check statements of the interface guide and the register tables
at the ports and registers. Expected values come from those statements, the
channel commands and the reference model, and each test ends with a
checkpoint.

================================= ===========================================
Tests                             What they cover
================================= ===========================================
``top_status_reset*``             A reset in mid-traffic, then 24 resets,
                                  each followed by a read of ``STATUS``
                                  started 0 to 23 cycles after ``rst_ni``
                                  rises. Each read is matched to the edge at
                                  which it completed: 0 up to the 19th edge,
                                  ``IDLE`` alone from the 20th, and the read
                                  set up in the first cycle waits at most two
                                  cycles
``top_gc_start_range``            ``GC_START`` at its proof-build reset value,
                                  the superblock count. Without host
                                  commands, ``STATUS.IDLE`` may rise only
                                  with ``GC_NO_SPACE`` set and no closed
                                  superblock that the reference model shows
                                  gaining space. A quiesce with a victim in
                                  flight must reach ``IDLE`` with every
                                  victim erased, after which no channel
                                  command comes for 30,000 cycles. Then both
                                  thresholds at the superblock count less 4,
                                  40 LBAs kept and overwritten, and no
                                  channel command once ``FREE_COUNT`` is
                                  above ``GC_START``
``top_multi_unit_limit``          32 two-unit reads held by 6,000-cycle NAND
                                  reads: a one-unit read, an eight-unit
                                  write, a flush and a one-unit trim must be
                                  taken at once, and a 33rd two-unit read no
                                  earlier than 33 cycles before the first of
                                  the 32 completes and no later than that
                                  completion. Then 150 random commands with
                                  trims behind slow writes and rejected
                                  multi-unit commands: no multi-unit command
                                  may be taken while 32 others surely count,
                                  taking each read or trim as counting until
                                  33 or 17 cycles before its completion.
                                  ``HOST_COMMANDS`` must equal every command
                                  taken, rejected ones included
``top_error_info``                A data program failure, an erase failure,
                                  two parity program failures (error 11,
                                  then error 9 with the parity die), a
                                  parity read given up after four failures
                                  (error 9 with no die), an uncorrectable
                                  read that its stripe rebuilds, one that it
                                  cannot (error 7 from reconstruction) and a
                                  completion on an idle way. Every log entry
                                  must match one channel event in all 32
                                  bits of its information word, and every
                                  event its entries
``top_die_failed_irq``            ``DIE_COMMAND.DECLARE_FAILED`` leaves
                                  ``INT_STATUS.DIE_FAILED`` and the interrupt
                                  clear and logs no error 8. After a reset,
                                  reads of a dead die reach
                                  ``FAIL_THRESHOLD`` one by one: the bit, the
                                  interrupt and ``DIE_STATUS.FAILED`` rise
                                  only at the fourth, with error 8 naming the
                                  die and error 7 for each failed read
``top_event_counters``            ``STRIPES_CLOSED`` and ``PAD_PAGES`` after
                                  flushes, idle pads and a failed parity
                                  program, against the stripes and padded
                                  data pages on the channel ports, and
                                  ``STRIPES_CLOSED`` again after the parity
                                  die of an open stripe is declared failed
``top_sb_record_layout*``         Superblock records read from the bytes in
                                  DRAM after ``TABLE_SAVE``: member and
                                  retired masks, rotation, summary row, data
                                  page count, flags, spare bits and the
                                  unprotected list against the channel
                                  commands. Bad blocks preset in the retired
                                  masks before ``TABLE_INIT`` and before
                                  ``TABLE_LOAD`` receive no command, and the
                                  retired bit of a die outside the build is
                                  kept
================================= ===========================================

Held slots, unprotected stripes and GC progress
-----------------------------------------------

These tests take cases of the design review (rows H1, H3, H4 and H9) to the
ports. Each fails when its stimulus does not reach the case, and the known
issues list those that fail now.

================================= ===========================================
Tests                             What they cover
================================= ===========================================
``top_held_given_up``             ``FAIL_THRESHOLD`` 0. The parity unit's
                                  buffer read of LBA 0, the first unit of
                                  superblock 0 row 0, fails four times, so
                                  the stripe is left unprotected (error 9),
                                  and the row's parity program then fails
                                  with no slot held. A read of LBA 0 with
                                  its NAND read uncorrectable, issued as
                                  soon as the parity program has failed,
                                  must read the page and complete
                                  uncorrectable (loc 4), never with data
                                  rebuilt from the incomplete slot
``top_held_given_up_gc``          The same stripe and parity failure with
                                  no host read. Once the parity program has
                                  failed, the NAND read of LBA 0's sector
                                  fails, and GC relocates and erases the
                                  flagged superblock. GC must log error 10
                                  for LBA 0 and for no other LBA, and LBA 0
                                  must then read uncorrectable
``top_held_close_reset``,         Parity programs of 4,000 cycles, and the
``top_held_close_reset_slow``     one of superblock 0's last data row fails
                                  and leaves its page blank. LBAs 0 to 83
                                  are written and cleaned. Shortly before
                                  the failure DRAM reads start to take
                                  16,000 cycles (with ``+slow_writes`` write
                                  responses 3,000) and one write opens
                                  superblock 1, so the list update and the
                                  close of superblock 0 wait for the record
                                  engine together, which the test checks
                                  from the record reads at the DRAM port.
                                  ``TABLE_SAVE`` follows as soon as the
                                  close is in DRAM, then a reset without
                                  quiesce and ``TABLE_LOAD``. A read of the
                                  held stripe with its NAND read
                                  uncorrectable must complete uncorrectable
``top_held_superblock_slot``      ``FAIL_THRESHOLD`` 255. Superblock 0 row
                                  0's parity program fails with no slot held
                                  and a data page of row 1 fails with every
                                  read of its staged beat, so superblock 0
                                  closes held. Sequential writes with parity
                                  programs of 14,000 cycles must use all
                                  five slots, the held one included, and
                                  keep five stripes live, and the next
                                  parity failure must be held (error 11).
                                  ``MEASURE`` lines give the live stripes,
                                  the slots used and the wait of the fifth
                                  stripe's first page
``top_gc_pad_degraded``           ``GC_START`` 2, ``GC_THRESHOLD`` 2, LBAs 0
                                  to 119 written and a data die of
                                  superblock 0 declared failed. For 120,000
                                  cycles (``+traffic_cycles``) 16 degraded
                                  reads of the failed die stay in flight,
                                  beside writes of one to four LBAs off it
                                  (at most 16 open). Every command must
                                  complete, no 100,000 cycles may pass in
                                  which no port moves or in which
                                  ``FREE_COUNT`` reads 0 with no erase, GC
                                  data pages and an erase must be seen, and
                                  no more GC pages may go out with one unit
                                  than victims erased and superblocks
                                  written before the failure (one rebuild
                                  job each). The run reports the GC
                                  pages by units, the GC data pages of each
                                  superblock, the lowest free count and the
                                  status waits
``top_gc_degraded_pad``           ``CAPACITY`` 308, ``GC_START`` 3,
                                  ``GC_THRESHOLD`` 2 and 32 GC handles. LBAs
                                  0 to 299 are written in order (at most 12
                                  open) and die 0 is declared failed. With
                                  NAND reads of 1,000 to 4,000 cycles and
                                  programs of 6,000, 16 single-unit reads of
                                  die 0 stay in flight for 420,000 cycles
                                  (``+traffic_cycles``), beside writes of one
                                  to four LBAs off it (at most 16 open).
                                  Until the rebuild ends, also after the
                                  traffic, the bench acts as firmware and
                                  trims four LBAs off die 0 that no open
                                  write covers whenever
                                  ``STATUS.GC_NO_SPACE`` reads 1. Every
                                  command must complete and the rebuild must
                                  make progress, so the block must not stop,
                                  which is 200,000 cycles (``+hang_cycles``)
                                  with a command open or the rebuild busy, no
                                  port moving and no NAND program or erase. A
                                  stop names ``FREE_COUNT``, ``STATUS`` and
                                  ``REBUILD_STATUS``, and one at or below
                                  ``GC_START`` must show ``GC_NO_SPACE``. A
                                  ``FREE_COUNT`` of 0 while GC works is
                                  allowed, because the GC stream takes the
                                  two superblocks that the host stream
                                  leaves. The rebuild must end and every LBA
                                  must read back as the model predicts. From
                                  the NAND model, the GC stream's pad units
                                  since the failure must stay within one
                                  stripe less one unit for each relocation
                                  job and two early closes, and its part
                                  filled data pages within one for each. The
                                  run reports the longest window with no port
                                  move and no NAND program or erase, and the
                                  worst completion time, which only the next
                                  test holds to the bound
``top_gc_degraded_pad_latency``   The same with 200 LBAs (``CAPACITY`` 208,
                                  ``+lbas``), and every command accepted with
                                  the failed die within the completion bound
                                  of 150,000 cycles (``+check_latency``)
``top_gc_dram_err_commit``        ``CAPACITY`` 2,048, ``GC_START`` 4 and
                                  ``GC_THRESHOLD`` 4, NAND programs of 1,000
                                  to 6,000 cycles. In each of 30 rounds
                                  (``+rounds``) on a new drive, 15 % of the
                                  DRAM bursts inside the L2P table answer
                                  SLVERR or DECERR and 30 % of the buffer
                                  reads of host handles answer SLVERR, while
                                  200 single-unit commands (40 % writes)
                                  over 100 LBAs one map line apart run with
                                  at most 24 open. No error 15 may be
                                  logged, no log entry may be dropped, and
                                  every superblock that GC picked must be
                                  erased
``top_reset_failed_overwrite``,   LBAs 0 to 491 written, then three 4-unit
``top_reset_failed_overwrite_``   overwrites whose host data pages fail in
``random``                        the last data row of the host stream's
                                  superblock at the host reserve (with
                                  ``+fail_random`` and ``+lba_random`` a
                                  random set of pages and LBAs).
                                  ``MAP_CLEAN``, ``TABLE_SAVE`` and a reset
                                  without quiesce follow while the writes
                                  wait for their rewrites. After
                                  ``TABLE_LOAD`` each LBA of a failed page
                                  must read its older, completed write or
                                  the failed write's data, also after GC has
                                  erased that superblock
================================= ===========================================

Victims that need narrower superblocks
--------------------------------------

A die declared failed, or dies excluded after program failures, leave the
superblocks opened afterwards smaller than those written before. These tests
make GC relocate a victim of such an older superblock whose valid units fill
more than one of the new ones. Each checks that every accepted command
completes, that every read returns the reference model's data, and that the
port refuses a write or flush for want of space only at once and only while
``STATUS`` shows ``GC_NO_SPACE`` with host writes waiting. The host then
trims a quarter of the LBAs to make space, and at the end sends the refused
writes again. A test fails when its stimulus does not reach the case, and
once no host port has moved for 200,000 cycles with a command outstanding,
naming ``STATUS``, ``FREE_COUNT``, the GC unit's record reads, the GC data
pages of each superblock and the erases since the failure.

==================================== ========================================
Tests                                What they cover
==================================== ========================================
``top_gc_narrow_declared``           ``GC_START`` 3 and ``GC_THRESHOLD`` 2,
                                     with ``CAPACITY`` 9/14 of four
                                     superblocks that leave one die out (144
                                     in the proof build). The LBAs are
                                     written in order, and those past the
                                     first superblock's are overwritten at
                                     random twice their count
                                     (``+rounds``). The parity die of the
                                     fullest closed superblock (superblock 0,
                                     84 valid units) is declared failed, and
                                     a corrected read flags the superblock,
                                     whose units fill more than one
                                     superblock without that die (56 units).
                                     Random writes of three times the LBA
                                     count (``+volume``), one command in five
                                     a read, follow with the rebuild running.
                                     The flagged superblock must be erased,
                                     GC must place more than one new
                                     superblock's worth of units without the
                                     failed die, and after the rebuild every
                                     LBA, its L2P entry and every stripe are
                                     checked
``top_gc_narrow_declared_narrow``    The same in the narrow build on its
                                     first eight superblocks (``CAPACITY``
                                     1,944, superblock 0 of 1,008 valid
                                     units, 756 units without the die), with
                                     one overwrite round and writes of one
                                     LBA count
``top_gc_narrow_excluded``           ``GC_START`` 3 and ``GC_THRESHOLD`` 2,
                                     with ``CAPACITY`` 6/7 of four
                                     superblocks that leave two data dies of
                                     group 0 out (96 in the proof build, 28
                                     units a superblock). The LBAs are
                                     written in order and then at random for
                                     one LBA count, until the host stream
                                     places early in a superblock. The host
                                     data programs of that superblock's last
                                     data row but one fail on its first two
                                     data dies. Both dies must show
                                     ``DIE_STATUS.EXCLUDED`` and not
                                     ``FAILED``, the superblock must be
                                     picked with more valid units than a new
                                     superblock holds and then erased, and
                                     random writes of three times the LBA
                                     count follow. Every LBA, the L2P table,
                                     the table image and every stripe are
                                     then checked
``top_gc_narrow_excluded_early``     The same with the programs failing
                                     right after the fill, at the middle row
                                     of the host stream's second superblock,
                                     which the host reaches by overwriting
                                     the LBAs in order (``+early``)
``top_gc_narrow_excluded_full``      The same with ``CAPACITY`` 108 of the
                                     112 units that four such superblocks
                                     hold
``top_gc_narrow_excluded_narrow``    ``+early`` in the narrow build on its
                                     first eight superblocks (``CAPACITY``
                                     1,728, 504 units a superblock without
                                     the two dies), with writes of one LBA
                                     count
==================================== ========================================

Regression cases
----------------

Each of these failures was found by a top-level test and then fixed, in the
design or, where the specification changed, in the bench. The test beside
it keeps the failure from coming back.

================================================ ======================================
Failure                                          Test
================================================ ======================================
``pready`` low in the first APB access after     ``top_registers``. The specification
reset                                            now allows ``pready`` low for the two
                                                 cycles in which the internal reset is
                                                 released
Command port open while ``CTRL.QUIESCE`` is set  Port checker of every test that
                                                 quiesces. The port now closes on
                                                 quiesce
Summary pages past the last data page held       Checkpoint of every main-path test.
zeros                                            The pages after the needed summary
                                                 pages are now pad pages of zeros
Table image packed at a 41-bit stride            Checkpoint of every main-path test,
                                                 now with 41-bit entries
A program failure did not exclude its die        ``top_prog_fail*``. ``DIE_STATUS`` now
                                                 counts consecutive failures
Summary copy read a staging beat before its      ``top_backpressure`` (proof build,
write                                            seeds 2 and 3). The copy now waits
                                                 until no P2L beat is pending
Translation at 8.55 cycles per read              ``top_read_rate``
Parity program 1,428 to 1,523 cycles after the   ``tr_parity_latency``
last write in the proof build
Host rejection entries without the bare tag      ``top_rejects*``. The information word
                                                 now holds op, tag and count
Outputs high until the first clock edge of a     ``top_random_init*``. The reset now
reset, from a random start                       clears the outputs at once
Parity program 3,507 cycles late while long      ``tr_pool_full``
data programs fill the pool
Channel completions stopped once a rebuild job   ``top_rb_degraded_read``,
and a reconstruction met (proof build)           ``top_rb_rebuild``. A read whose
                                                 reconstruction requests find the
                                                 scheduler's queue full is held with its
                                                 pool entry and sends them later
Quiesce while a victim relocates never reached   ``top_gc_quiesce``. The GC stream closes
``STATUS.IDLE``                                  on quiesce only once GC has nothing
                                                 more to place
GC assertion on an uncorrectable source read,    ``top_gc_uncorr_source``,
and on a reconstructed GC read                   ``top_rb_degraded_read*``.
                                                 Reconstruction results name their
                                                 sector in every completion
No error 9 for a second parity failure while a   ``top_rb_parity_second``,
slot is held                                     ``alloc_parsecond``. The bench had
                                                 expected error 11 twice and compared
                                                 stripes of an erased superblock
GC stripes of group width 32 padded early with   ``top_hz_gc_wide_fill`` (deep build).
128 GC handles                                   GC handles return once their page has
                                                 programmed and been read for parity
Reconstruction AXI error entry with an           ``top_hz_recon_axi_error``. The entry
information word of zero                         carries the response of the burst's
                                                 first failing beat
GC relocated full victims without end after      ``top_gc_wear_credit_tight``. A normal
host writes stopped                              victim is picked only within the gain
                                                 limit, and ``STATUS.GC_NO_SPACE`` shows
                                                 when none can be
================================================ ======================================

Bench assumptions
-----------------

Where the specification leaves an outcome open, the top-level bench predicts
it as the table below states. Each row stays an assumption until the
specification settles it.

=============================================== ========================================
Open point                                      What the bench assumes
=============================================== ========================================
When a victim is picked, seen from the ports    At the GC unit's read of the superblock
                                                record on the DRAM port (ID bits [5:4]
                                                equal to 2). The scan result may be
                                                older by ``4 x 3 x SbWords + 300``
                                                cycles, four passes at the slowest scan
                                                rate plus the claim
Valid count seen by the scan                    Map updates are not visible, so the model
                                                bounds each count over that window from
                                                the LBA history and the die contents. A
                                                pick fails only when another superblock,
                                                closed throughout the window, surely
                                                comes ahead of it
Credit balance when the free count first        Not checked. The model sums each
reaches ``GC_THRESHOLD``                        victim's grant (``4 x data_pages -
                                                valid_count``) within the valid-count
                                                bounds and prints it
Reconstruction of an uncorrectable read         The read is rebuilt from its stripe
                                                (``top_read_fault``: loc 0 and error 7).
                                                ``top_gc_uncorr_source`` without
                                                ``+recon`` expects the sector lost (L2P
                                                ``0xFFFF_FFFE``, error 10, reads
                                                uncorrectable). The interface guide
                                                (Read) still answers such a read with
                                                loc 4
Erase counts of a loaded table image            Used by the free candidate and the
                                                spread. Retired entries take no part in
                                                the spread
A GC address read meeting a queued program of   Not possible with GC alone, because a
the same page                                   superblock can be picked only after its
                                                summary row has programmed. The test
                                                picks an early-closed superblock under
                                                slow programs and fails on any NAND read
                                                of an erased page
A victim that frees nothing                     Picked while the free count is at or
                                                below ``GC_START``. The fill tests use
                                                ``GC_START`` 3 and ``GC_THRESHOLD`` 2 to
                                                stay above it. Every test that does not
                                                set ``GC_START`` writes 0, because the
                                                reset value 8 starts GC at once in the
                                                proof build
Sectors lost to a second failure in the same    Every sector whose only copies sit in
group                                           stripes holding both failed dies or
                                                another erasure, decided once the
                                                rebuilds have settled. Until then reads
                                                of the group may return data or
                                                uncorrectable, and data is always checked
A failed parity page whose slot is held         Not an erasure, because the held slot
                                                stands in
Firmware at a reset without quiesce             The checkpoint names committed work only.
                                                ``top_rb_reset_abrupt`` cleans the map,
                                                saves the table, reads the checkpoint and
                                                resumes from it
Data after a reset without quiesce              What the newest write or trim that
                                                completed before ``MAP_CLEAN`` was
                                                written left, or what any write or trim
                                                accepted after it left. A write that
                                                completed between the clean and the reset
                                                counts as in flight, because its map
                                                update may have missed the clean. The
                                                first read of the LBA after the load
                                                settles which (``top_reset_reload``)
Uncorrectable reads and ``FAIL_THRESHOLD``      They count. Tests that make many reads
                                                uncorrectable without a failed die set
                                                the threshold to 255
Prompt relocation of a flagged superblock above Picked within four pick windows plus
``GC_START``                                    2,000 cycles of its summary row (3,296
                                                cycles in the proof build)
Completion bound while GC relocates a victim    The failed-die bound of the interface
that needs reconstruction, with no failed die   guide (Performance), for commands of one
                                                to eight units
Rebuild time with no host traffic               Twice the sum, over the valid sectors of
                                                the failed die, of W - 1 member XORs, a
                                                write-out and one XOR in its GC stripe
                                                at 256 cycles each, and a read and a
                                                program at the slowest NAND times, plus
                                                2,000 cycles per superblock and four
                                                program times and 2,000 cycles each for
                                                the early closes
                                                (``top_hz_rb_idle_close`` prints it)
Response in the parity unit's AXI error entry   Not checked. Only the handle and the
                                                read or write bit are, and the response
                                                only for the record read on the DRAM
                                                port
A rebuild with no superblock that can hold      Not stated. ``top_hz_held_slot_rebuild``
data                                            clears each exclusion through
                                                ``DIE_COMMAND`` once ``DIE_STATUS`` shows
                                                it, so that the rebuild can finish
Return of a GC handle to the pool               Once the relocated page has programmed
                                                and every release has arrived, as the
                                                interface guide (Release port) states.
                                                The GC unit guide still waits for the
                                                stripe's commit
=============================================== ========================================

The bench also checks these rules of the specification in a particular way:

- The failed-die completion bound is checked on every command of one to
  eight units accepted after the first failure, whichever task sent it.
  Longer commands are measured apart.
- Write amplification counts the units of host and GC data pages, without
  pad units, per host unit written.
- The checkpoint accepts ``SB_RELOCATING`` once GC has run, because a victim
  that stays non-empty is left relocating with error 15.
- ``top_gc_wear_credit`` reads ``STATUS`` back to back and counts a victim
  outside the normal order as a fault only when ``CREDIT_HELD`` shows that
  the credit wait held through the whole window of its pick. The other GC
  tests take a write held for more than 10,000 cycles at ``GC_THRESHOLD`` or
  below as a credit wait.

Cases for units not yet built
-----------------------------

These cases wait for the GC, reconstruction and rebuild units. Each is stated
as a rule in the interface or design-review documents.

- A host read forwarded to a GC handle, released late by the host, while
  GC wants the handle back: the handle stays out of the pool until the
  release.
- A read held on a busy die while its victim is emptied and becomes
  eligible for erase: the erase waits for the read.
- The last relocated sectors of a rebuild job in the GC stream's open page:
  the GC stream pads and commits them, and the rebuild finishes.
- Wear leveling while host writes wait for credits: normal victims are
  chosen, and host writes get credits within a stated bound.
- A degraded read of an open stripe, a second die failure during rebuild,
  reset in mid-rebuild and resume from the checkpoint, and a trim or
  overwrite of an LBA whose relocation is in flight.
