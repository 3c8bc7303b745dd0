Timing
======

The default build of ``mdn_ftl`` is synthesized whole at the ASAP7 slow
corner (SS libraries, RVT cells) for its single clock of 533 MHz (1,876 ps).
The SRAMs are the platform's ``fakeram7`` and ``fakeregfile`` macros, which
the RAM wrappers instantiate by name. Synthesis reads them as library cells,
so their Liberty timing counts on every path into and out of them. Each unit
is kept as one level of hierarchy, so that its paths can be told apart.

Running it
----------

You run synthesis with the flow's platform files, found through
``FLOW_HOME``:

.. code-block:: sh

   make synth

The target runs outside CI and writes everything to ``build/synth``. Runs
of 4 to 24 minutes were seen on busy machines. The tool, its script and
the report files are described in ``tools/README.rst``. After synthesis,
``scripts/netlist_summary.py`` counts the macros and the register bits of the
flat netlist, the cells, flops and area of each unit and each unit's
register groups of 256 bits or more, into ``build/synth/summary.txt``. The
areas come from the Liberty files that synthesis read. The target fails if
the macros hold more than 128 KiB, if any flop array holds more than 1,024
bits, if a cell has no area or if the netlist has no flops.

Constraints
-----------

The constraints are in ``syn/mdn_ftl.sdc``:

=====================  ========================================================
Constraint             Value
=====================  ========================================================
Clock ``clk_i``        1,876 ps
Input delay            375 ps maximum (a fifth of the period), 0 minimum, on
                       every input but ``clk_i`` and ``rst_ni``
Output delay           375 ps maximum, 0 minimum, on every output
Reset                  false path from ``rst_ni`` and to every asynchronous
                       reset pin
=====================  ========================================================

The reset exception is needed because, before placement, the reset net is a
single unbuffered net that reaches every register. Its recovery and removal
checks are left to the layout, which builds the reset tree. Only data pins are
timed here.

Results
-------

Synthesis gives two timing figures. The estimate of the layout counts the
wires, the clock tree, the port buffers and the resizing and buffering that
placement will do, and it is the figure that synthesis builds for. The path
reports time the netlist as it is written, with ideal clocks and wires by
fan-out, before any of that repair. Because synthesis gives back spare time as
area, the path reports show slack below zero on paths that the estimate meets.
Every figure below was measured by ``make synth``.

============================================  =================================
Result                                        Value
============================================  =================================
Cells (macros included)                       322,104
Registers                                     71,076
Area, all cells                               95,244.2 um²
Area of the 53 macros                         46,944.1 um²
Worst slack, estimate of the layout           -21 ps (missed)
Worst slack, path reports of the netlist      -367 ps
Endpoints below zero, path reports            1,957 of 79,788
============================================  =================================

These figures come from ``make synth`` on the RTL in this tree. The latest
path by the estimate runs inside the GC unit's L2P walk, from
``u_gc/u_fetch.u_l2p_walk.issue_beat_q`` to
``u_gc/u_fetch.u_l2p_walk.left_q``, a 30-bit subtraction that synthesis
built as a ripple of full adders, and it misses the clock by 21 ps (see
Known issues). No flop array holds more than 1,024 bits, so the make target
ends without an error.

Worst path of each unit
~~~~~~~~~~~~~~~~~~~~~~~

The table lists the worst endpoint of each unit in the path reports of the
netlist (``build/synth/units.tsv``, full paths in
``build/synth/unit_paths.rpt``), from the same run. Depth counts the cells
between the start register or port and the end pin. Names are those of the
netlist, without the register cell suffix.

==========  ===========================================  ===========================================  ==========  =====
Unit        Start                                        End                                          Slack (ps)  Depth
==========  ===========================================  ===========================================  ==========  =====
top level   ``u_regs/record_base_q[7]``                  ``u_dram_rd_arb.ar_addr_q[39]``              186         29
u_regs      ``u_front/err_valid_q``                      ``u_regs/u_log.storage_q[14][0]``            161         21
u_front     ``u_front/u_write_queue.head_q[0]``          ``u_front/u_write_queue.u_splitter``         -67         34
                                                         ``.handle_q[19]``
u_map_arb   ``u_alloc/u_issue.u_map_queue.rd_ptr_q[2]``  ``u_map_arb/u_queue.storage_q[1][33]``       210         25
u_mapc      ``u_mapc/s2_q[29]``                          ``u_mapc/u_tag.plru_q[109][2]``              21          26
u_alloc     ``u_sched/u_out.u_prog_fifo.rd_ptr_q[1]``    ``u_alloc/u_cpl.u_wr_done_queue``            -31         19
                                                         ``.gen_map_wait.map_left_q[7]``
u_parity    ``u_parity/u_dispatch.gen_stream[1]``        ``u_parity/u_dispatch.ar_q[40]``             -367        37
            ``.u_queue.rd_ptr_q[1]``
u_sched     ``u_sched/u_core.b_q[360]``                  ``u_sched/u_core.u_pools.pg_await_q[3]``     -186        37
u_meta      ``u_meta/u_dram.qstate_q[0]``                ``u_meta/u_dram.ar_q[46]``                   -40         37
u_gc        ``u_alloc/u_cpl.u_gc_done_queue.head_q[0]``  ``u_gc/u_pool.page_mask_q[2]``               -25         36
u_recon     ``dram_arready_i``                           ``u_recon/ar_q[46]``                         -57         29
u_rebuild   ``u_rebuild/walk_base_q[1]``                 ``u_rebuild/close_valid_q``                  207         22
==========  ===========================================  ===========================================  ==========  =====

The endpoints below zero sit in the parity unit (1,140), the scheduler
(791), the reconstruction unit (8), the allocator (6), the metadata unit
(5), the front end (5) and the GC unit (2). Every unit
meets its clock once laid out
(see the layout guide, Results), where the repair shortens these paths.

The paths below zero are listed in Known issues. These paths were shortened
in the RTL:

- The metadata unit picked its next DRAM read request with conditions that
  included the port's ready, so synthesis placed the address sums behind the
  ready (-401 ps from ``dram_arready_i``). The request is now chosen without
  the ready, which only loads the address register.
- The scheduler found a free pool entry with one priority chain over the 128
  entries of the read pool (44 cells deep by the estimate). The search now
  runs per group of 16 entries and then over the groups.
- The map cache chose its next operation and updated the MSHRs, the replay
  lists and their counts in one cycle from the fill queue's head (-155 ps,
  40 cells). The fill queue and the registered write-back fill and replay
  candidates now keep the set and the first request of their lines, the
  last-request flag is formed per candidate, a released MSHR is free from the
  next cycle, and the replay counts and the free count take their pops and
  releases a cycle late.
- The valid-count buffer matched the change queue's head against its entries
  in the cycle it was offered (-182 ps, 38 cells). A one-entry input stage
  now registers the change, and an entry drained in the cycle a change hits
  it stays, so the accept stage's ready no longer takes part in the match.
- The front end picked the youngest window match and set the wait bits in one
  cycle from the match bits (-46 ps, 17 cells), and took a unit counter in
  stage B behind the command checks (-111 ps, 21 cells). The window compare
  now runs at the split and the pick is registered, the counter is written a
  cycle later, and the write fence compare is registered.
- The scheduler's channel completion ports ran through the way decode, the
  busy flag and the take decision into the completion arbiter's mask (-155
  ps, 29 cells, from ``chan_cpl_i``). Each port now feeds a two-entry queue,
  and the worst path from a completion port ends at that queue with 1,216 ps
  to spare. The path from the registered completion choice into the
  arbiter's mask remained. The take was then taken out of the arbiter's
  request, so that it only enables the update, and the chosen queue head is
  registered with the choice. No endpoint of the arbiter is below zero in
  the current build.
- The scheduler's program pool counts and read-burst counters were written
  from the state stage's free and dispatch decisions (-166 ps, 36 cells, and
  -58 ps in the first run with the 96-entry pool). Both are now written from
  registers a cycle later. The worst endpoint of the two groups is now -15 ps,
  on the count's increment from the issue decision.

SRAM
~~~~

The macros are counted by cell name in the flat netlist, and their bits
follow from the words and width in the name.

======================  =====  =========
Macro                   Count  Bits
======================  =====  =========
fakeram7_256x256        14     917,504
fakeram7_64x256         3      49,152
fakeram7_256x32         1      8,192
fakeram7_64x25          8      12,800
fakeram7_256x34         2      17,408
fakeregfile_128x64      1      8,192
fakeregfile_32x46       24     35,328
Total                   53     1,048,576
======================  =====  =========

The total is 128.00 KiB, exactly the budget of the default build, and it
equals the count of the simulation models (``make test
TESTS=top_sram_budget``). No flop array holds more than 1,024 bits. These
figures are from a run made while the read pool grew to 288 entries, on RTL
whose scheduler still differed from the final one in the enable of the link
read and in the head kept when a queue empties. That run gave +41 ps by the
estimate of the layout and -151 ps in the path reports (688 endpoints below
zero, the worst in the parity unit's retire part counts). The scheduler's
worst path was -41 ps, from the state stage's operation register to the
rewrite queue. The scheduler holds 56,512 bits of
the SRAM:

==================================  ==========  ==========================
Scheduler array                     Size        Macros
==================================  ==========  ==========================
Die state                           128 x 64    1 ``fakeregfile_128x64``
Record addresses                    128 x 44    4 ``fakeregfile_32x46``
Host read entries                   256 x 68    2 ``fakeram7_256x34``
Address read entries                32 x 132    3 ``fakeregfile_32x46``
Read queue links                    64 x 45     2 ``fakeregfile_32x46``
Program and erase pool              96 x 180    12 ``fakeregfile_32x46``
==================================  ==========  ==========================

The map cache tags moved from two ``fakeram7_128x64`` to eight
``fakeram7_64x25``, which saved 3,584 bits, and the read pool's 288 entries
take 4,800 bits more than its 128 entries did, which used the 1,216 bits
that were free.

Area
----

Area comes first in the requirements. The table gives each unit's share of
``build/synth/summary.txt`` as measured by ``make synth``, largest first. The
AXI arbiters, the read route and the reset synchronizer, each under 21 um²,
are left out.

==========  =======  ======  ======  ==========  ==========
Unit        Cells    Flops   Macros  Area (um²)  Macro area
==========  =======  ======  ======  ==========  ==========
u_parity    27,248   6,234   10      31,575.5    27,518.8
u_meta      18,375   4,298   5       12,830.8    10,056.0
u_sched     58,618   13,457  24      11,327.1    2,736.8
u_mapc      26,647   5,652   12      10,127.7    6,206.1
u_gc        47,968   10,597  1       7,304.3     82.4
u_front     46,259   10,510  1       7,213.1     344.0
u_alloc     33,066   8,336   0       5,436.1     0.0
u_recon     8,351    1,655   0       1,264.8     0.0
u_regs      5,947    1,402   0       914.3       0.0
u_rebuild   2,549    515     0       369.3       0.0
u_map_arb   1,005    256     0       144.9       0.0
top level   1,032    0       0       104.6       0.0
==========  =======  ======  ======  ==========  ==========

Largest register groups
~~~~~~~~~~~~~~~~~~~~~~~

The register bits of the netlist are grouped by their source name: the cell
suffix and the register's own indexes are removed, and the instance path,
generate indexes included, is kept. Each group is one register or flop array
of one instance. Note that a bit that synthesis found constant or unread has
no flip-flop, so a group can hold fewer bits than its declaration.

=============================================  =====  ==================================================
Register                                       Bits   Contents and why it is held in flops
=============================================  =====  ==================================================
``u_gc.u_reloc.gen_lba_bank[0]``               1,024  The flop half of the 64 LBA slots of the
``.u_lba.gen_flops.storage_q``                        relocation engine, written at each lookup and
                                                      read at each hand-over.
``u_gc.u_fetch.lba_q``                         1,024  The summary LBAs of two 4-beat buffer bursts,
                                                      four a beat, written and read a beat at a time.
``u_meta.u_copy.u_beats.storage_q``            1,024  Eight 128-bit staging beats of a summary chunk
                                                      between the DRAM read and the buffer write,
                                                      pushed and popped in one cycle.
``u_parity.u_xor.u_words.storage_q``           1,024  Four 256-bit write-through words between the slot
                                                      macros and the buffer's write channel.
``u_front.u_window.lba_q``                     1,024  The LBAs of the 32 window entries, compared with
                                                      every unit as it leaves the splitter.
=============================================  =====  ==================================================

Four more groups hold 1,024 bits each: the front end's open read stamps and
window age matrix, the GC unit's forward counts and the scheduler's burst
register. No flop array holds more than 1,024 bits. The window age matrix has
since become 496 bits of pair order (see Flops of the GC unit and the front
end below).

None of these can move to a macro. The window LBAs are a CAM, and the others
are read and written in the same cycle, which a single-port ``fakeram7``
cannot do. A register file can, but after the relocation slots only 1,216
bits of the SRAM budget are left, less than one ``fakeregfile_32x46``, and a
1,024-bit array would take more macro bits than it holds in flops. No field
can be narrowed either, because the LBAs use all 32 bits of the host LBA and
the queues carry whole bus beats and words.

The summary LBAs of the GC fetch stage held 4,096 bits until its buffer bursts
were cut from 16 beats to 4, which left the relocation rate of ``gc_measure``
unchanged. The relocation engine held the LBAs of all four sectors of its 32
pages in flops (4,096 bits, ``ctx_lba_q``) until they moved to 64 slots that
only the sectors in flight hold (see the GC unit guide, Relocation engine).
One bank of 32 slots is flops and the other a ``fakeregfile_32x46``, which
used 1,472 of the 2,688 bits then left in the SRAM budget. Against a run of
``make synth`` on the design with the flop array, the GC unit has 1,389 fewer
flops and 886.6 um² less cell area (804.2 um² with the register file's macro
area counted). ``gc_measure`` relocated 0.406 units per cycle before and
after the change with the same testbench, and 0.415 with the testbench's
later checks, which shift its random stream. With the 32 slots in flops
alone, only 8 fully valid pages could be read at once, as in an earlier
trial with ``GcPagesInFlight`` at 8, in which ``gc_measure`` fell to 0.373.
A pool of 32 slots was not measured.

The map cache's fill queue keeps only the set of each line, which the issue
stage compares, instead of the whole line, which saves 44 flops. Its
valid-count queue (eight entries) carried the old and new L2P entries, 64
bits an entry, of which the metadata unit uses only the two block numbers and
whether each entry is mapped. An entry now holds those 26 bits (see the
metadata unit guide, Valid-count changes). Against a run of ``make synth`` on
the design before the change, the map cache has 304 fewer flops and 167.8 um²
less cell area. The metadata unit kept its 4,294 flops (12,819.2 um² before
and 12,819.0 um² after).

Between the same two runs, the allocator's ``wr_done`` queue and GC page
queue became two instances of one queue module with the same registers. The
allocator kept its 8,329 flops (5,364.2 um² before and 5,360.5 um² after).
Units whose RTL did not change moved by up to 18.4 um² between the two runs,
because synthesis optimizes the whole design at once, so differences of that
size are noise.

Register groups of each unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` lists every register group of 256 bits or more, unit by
unit, in ``build/synth/summary.txt`` (the lines that begin with ``group``).
Groups are formed as in the table of the largest groups above, and the name
below leaves out the unit's own instance. The table was produced by
``make synth`` on the design with both changes above. It held 72 groups. The
25 groups of the GC unit and the front end are listed under Flops of the GC
unit and the front end below instead, because both units have changed since.

========  =====================================================  =====
Unit      Register group                                          Bits
========  =====================================================  =====
u_sched   ``u_core.burst_q``                                     1,024
u_sched   ``u_core.u_pools.rd_next_q``                             896
u_sched   ``u_out.u_prog_fifo.storage_q``                          716
u_sched   ``u_core.u_pools.pg_next_q``                             672
u_sched   ``u_core.u_pools.hold_mark_q``                           640
u_sched   ``u_prog_fifo.storage_q``                                358
u_sched   ``u_out.u_recon_fifo.storage_q``                         280
u_sched   ``u_core.b_q``                                           278
u_sched   ``u_host_rd_fifo.storage_q``                             276
u_sched   ``u_core.rec_valid_q``                                   256
u_alloc   ``u_issue.u_map_queue.storage_q``                        840
u_alloc   ``u_gc.rw_entry_q``                                      684
u_alloc   ``u_host.rw_entry_q``                                    684
u_alloc   ``u_gc.rw_lba_q``                                        512
u_alloc   ``u_host.rw_lba_q``                                      512
u_alloc   ``u_gc.out_q``                                           479
u_alloc   ``u_issue.page_q``                                       478
u_alloc   ``u_host.out_q``                                         370
u_alloc   ``u_cpl.u_gc_done_queue.entry_q``                        336
u_alloc   ``u_gc.units_q``                                         336
u_alloc   ``u_host.units_q``                                       260
u_alloc   ``u_rec.member_q``                                       256
u_alloc   ``u_rec.retired_q``                                      256
u_parity  ``u_xor.u_words.storage_q``                            1,024
u_parity  ``u_dispatch.u_retries.storage_q``                       516
u_parity  ``u_xor.u_member_ctx.storage_q``                         450
u_parity  ``u_dispatch.gen_stream[0].u_retire.parts_q``            320
u_parity  ``u_dispatch.gen_stream[1].u_retire.parts_q``            320
u_parity  ``u_dispatch.gen_stream[0].u_queue.storage_q``           272
u_parity  ``u_dispatch.gen_stream[1].u_queue.storage_q``           272
u_parity  ``u_xor.a_q``                                            270
u_parity  ``u_xor.b_q``                                            270
u_parity  ``u_xor.half_q``                                         256
u_mapc    ``u_fill.u_queue.storage_q``                             546
u_mapc    ``u_wb.data_q``                                          512
u_mapc    ``u_out.u_rsp_queue.storage_q``                          480
u_mapc    ``u_mshr.line_q``                                        464
u_mapc    ``u_tag.plru_q``                                         384
u_mapc    ``s5_line_q``                                            256
u_mapc    ``s6_data_wdata_q``                                      256
u_meta    ``u_copy.u_beats.storage_q``                           1,024
u_meta    ``u_dram.rec_rsp_q``                                     556
u_meta    ``u_dram.img_load_word_q``                               256
u_meta    ``u_table.p2_data_q``                                    256
u_regs    ``u_log.storage_q``                                      624
u_regs    ``counter_q``                                            256
========  =====================================================  =====

Flops of the GC unit and the front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The GC unit and the front end were each synthesized as their own top, before
and after the changes listed below, with ``make synth-mdn_gc`` and ``make
synth-mdn_front``. These are per-unit figures. They differ from the unit rows
of ``make synth`` above (14,375 flops of ``u_gc`` there and 14,512 alone),
because a unit synthesized alone keeps logic at its ports that the whole
design optimizes away. ``make synth`` was not run after the changes. Area
includes the unit's macros, and the slack is the synthesis estimate of the
layout.

=============  ==========================  ======  ======  ======  ======  ==========  ==========  ======  ======
Unit           Make target                 Flops   Flops   Cells   Cells   Area (um²)  Area (um²)  Slack   Slack
                                           before  after   before  after   before      after       before  after
=============  ==========================  ======  ======  ======  ======  ==========  ==========  ======  ======
``mdn_gc``     ``make synth-mdn_gc``       14,512  10,493  64,019  47,189  9,561.6     7,178.3     +8 ps   +7 ps
``mdn_front``  ``make synth-mdn_front``    13,075  10,535  57,885  45,463  8,940.7     7,183.5     +11 ps  +18 ps
=============  ==========================  ======  ======  ======  ======  ==========  ==========  ======  ======

The GC unit has 27.7% fewer flops and the front end 19.4% fewer, 23.8% fewer
in the two units together. Neither uses more macro bits than before. The
table below lists every register group of 256 bits or more of the two units
in the run before the changes, with its bits after them. A group that is
kept gives its reason. The rates that the changes could affect were measured
again by the tests named in the table, and the figures in the README are
those of the changed design.

=======================================================  ======  ======  ==================================================
Register group                                           Before  After   Change, or why the group stays
=======================================================  ======  ======  ==================================================
``u_fetch.lba_q``                                        1,024   1,024   Kept. Bursts of 2 beats in place of 4 cut
                                                                         ``gc_measure`` from 0.412 to 0.357 units per cycle.
``u_pool.fwd_count_q``                                   1,024   1,024   Kept. A narrower forward count would pin handles
                                                                         for good after fewer reads of one LBA.
``u_reloc.gen_lba_bank[0].u_lba.gen_flops.storage_q``    1,024   1,024   Kept. The flop half of the 64 LBA slots, one per
                                                                         sector of the 16 page contexts.
``u_pool.u_free_list.storage_q``                         896     0       A 128-bit map of free handles, lowest first.
``u_reloc.ctx_handle_q``                                 896     448     16 page contexts in place of 32 (``gc_measure``,
                                                                         ``top_gc_fill``).
``u_reloc.ctx_slot_q``                                   768     0       Each sector of a context owns its LBA slot.
``u_erase.mask_q``                                       512     512     Kept. The die masks of the four victims that the
                                                                         erase stage sends erases from.
``u_reloc.job_mask_q``                                   512     512     Kept. Two jobs left ``gc_measure`` unchanged, but
                                                                         no test measures jobs waiting on NAND programs.
``u_reloc.u_slot_back.storage_q``                        384     0       Each sector of a context owns its LBA slot.
``u_reloc.u_slot_fresh.storage_q``                       384     0       Each sector of a context owns its LBA slot.
``u_reloc.ctx_row_q``                                    320     160     16 page contexts in place of 32.
``u_reloc.u_lookup_queue.storage_q``                     274     272     Kept. Two pages and their four LBAs in front of
                                                                         the lookup issue, which reads them by sector.
``u_window.lba_q``                                       1,024   1,024   Kept. The LBAs that every unit is compared with.
``u_window.older_q``                                     1,024   496     One age bit per pair of entries (``after_q``).
``u_intake.u_stamps.open_q``                             1,024   1,024   Kept. A span of 512 stamps cut
                                                                         ``top_random_read_iops`` to 1,383,816.
``u_lookups.answer_q``                                   792     660     20 lookup entries in place of 24
                                                                         (``top_read_rate``).
``u_cpl.u_fence_queue.storage_q``                        768     768     Now two fence generations of a flag per tag
                                                                         (``u_cpl.u_fence.member_q``) and a flush flag
                                                                         per tag, so that every tag can wait.
``u_window.handle_q``                                    640     640     Kept. The handle that a write hit returns, and
                                                                         now the tag of a trim.
``u_lookups.key_q``                                      576     480     20 lookup entries.
``u_write_queue.end_q``                                  512     384     A write queue of 12 commands in place of 16
                                                                         (``top_seq_write_16k``, ``top_seq_write_128k``).
``u_write_queue.first_q``                                512     384     A write queue of 12 commands.
``u_slots.left_q``                                       512     512     Kept. Fewer unit counters would hold multi-unit
                                                                         reads at the port, which no test measures.
``u_lookups.handle_q``                                   480     400     20 lookup entries.
``u_write_queue.base_q``                                 320     240     A write queue of 12 commands.
``u_lookups.u_req_queue.storage_q``                      276     152     Only the fields of a one-sector read are queued.
``u_write_queue.older_q``                                256     0       The queue is a ring, so the head gives the order.
``u_write_queue.units_q``                                256     0       The count is the end LBA less the first.
``u_intake.inflight_q``                                  256     256     Kept. One flag for each of the 256 tags.
``u_slots.tag_q``                                        256     256     Kept. The tag of each of the 32 unit counters.
``u_window.tag_q``                                       256     0       A trim keeps its tag in the handle field.
``u_wr_queue.storage_q``                                 264     264     Kept. Four write units whose every field the
                                                                         allocator uses.
=======================================================  ======  ======  ==================================================

Below 256 bits, the GC unit's two walks over the data positions of a job no
longer copy the record's member mask (128 bits each), which the fetch stage
holds until the job's walks end. The read splitter and the write queue's
splitter are now two instances of one module, and only the window keeps age
bits, so neither duplicate remains. The window compares each unit with its
entries for equality, and the write queue compares it with ranges, so the
two compares stay apart.
