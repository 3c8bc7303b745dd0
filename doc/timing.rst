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
of 4 to 17 minutes were seen on a busy machine. The tool, its script and
the report files are described in ``tools/README.rst``. After synthesis,
``scripts/netlist_summary.py`` counts the macros and the register bits of the
flat netlist into ``build/synth/summary.txt``. The target fails if the macros
hold more than 128 KiB or if any flop array holds more than 1,024 bits.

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

============================================  =================================
Result                                        Value
============================================  =================================
Cells (macros included)                       309,956
Registers                                     71,666
Area, all cells                               93,219.6 um²
Area of the 48 macros                         46,803.7 um²
Worst slack, estimate of the layout           +46 ps (met)
Worst slack, path reports of the netlist      -193 ps
Endpoints below zero, path reports            1,347 of 80,227
============================================  =================================

The latest path by the estimate runs from the GC unit's summary fetch state
to the reconstruction unit's DRAM read address (``u_recon/ar_q``).

Worst path of each unit
~~~~~~~~~~~~~~~~~~~~~~~

The table lists the worst endpoint of each unit in the path reports of the
netlist (``build/synth/units.tsv``, full paths in
``build/synth/unit_paths.rpt``). Depth counts the cells between the start
register or port and the end pin. Names are those of the netlist, without
the register cell suffix.

==========  ================================================  ================================================  ==========  =====
Unit        Start                                             End                                               Slack (ps)  Depth
==========  ================================================  ================================================  ==========  =====
top level   ``u_gc/u_fetch.job_q[51]``                        ``u_dram_rd_arb.ar_addr_q[37]``                   66          32
u_regs      ``apb_paddr_i[10]``                               ``u_regs/u_log.count_q[4]``                       61          20
u_front     ``u_front/u_map_queue.rd_ptr_q[0]``               ``u_front/u_window.dep_write_q[18]``              -193        33
u_map_arb   ``u_mapc/u_mshr.wbfill_idx_q[2]``                 ``u_map_arb/u_queue.count_q[1]``                  156         26
u_mapc      ``u_mapc/u_mshr.wbfill_idx_q[2]``                 ``u_mapc/u_replay.free_q[29]``                    -65         28
u_alloc     ``u_front/u_wr_queue.rd_ptr_q[0]``                ``u_alloc/credit_q[14]``                          121         30
u_parity    ``buf_rid_i[0]``                                  ``u_parity/u_dispatch.gen_stream[1]``             -182        20
                                                              ``.u_retire.parts_q[20][4]``
u_sched     ``u_sched/u_core.u_issue.u_pick``                 ``u_sched/u_core.u_issue.u_pick``                 -118        36
            ``.cpl_sel_chan_q[3]``                            ``.u_cpl_arb.mask_q[13]``
u_meta      ``u_meta/u_vc_buf.valid_q[0]``                    ``u_meta/u_vc_buf.delta_q[2][19]``                -159        32
u_gc        ``u_gc/u_pool.rel_idx_q[3]``                      ``u_gc/u_pool.u_free_list.storage_q[6][0]``       8           26
u_recon     ``dram_arready_i``                                ``u_recon/ar_q[47]``                              -123        31
u_rebuild   ``u_rebuild/u_queue.group_q[0]``                  ``u_rebuild/u_queue.pend_q[124]``                 109         21
==========  ================================================  ================================================  ==========  =====

The paths below zero are listed in ``doc/known_issues.rst``. These paths were
shortened in the RTL after earlier runs:

- The metadata unit picked its next DRAM read request with conditions that
  included the port's ready, so synthesis placed the address sums behind the
  ready (-401 ps from ``dram_arready_i``). The request is now chosen without
  the ready, which only loads the address register.
- The scheduler found a free pool entry with one priority chain over the 128
  entries of the read pool (44 cells deep by the estimate). The search now
  runs per group of 16 entries and then over the groups.
- The scheduler's channel completion ports ran through the way decode, the
  busy flag and the take decision into the completion arbiter's mask (-155
  ps, 29 cells, from ``chan_cpl_i``). Each port now feeds a two-entry queue,
  and the worst path from a completion port ends at that queue with 1,216 ps
  to spare. The path from the registered completion choice into the
  arbiter's mask remains (the ``u_sched`` row). After this run the take was
  taken out of the arbiter's request, so that it only enables the update,
  and the chosen queue head is registered with the choice. That change has
  not been synthesized yet.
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
fakeram7_128x64         2      16,384
fakeram7_256x32         1      8,192
fakeregfile_128x64      2      16,384
fakeregfile_32x46       26     38,272
Total                   48     1,045,888
======================  =====  =========

The total is 127.67 KiB, within the 128 KiB budget of the default build, and
it equals the count of the simulation models (``make test
TESTS=top_sram_budget``). The scheduler holds 51,712 bits of it:

==================================  ==========  ==========================
Scheduler array                     Size        Macros
==================================  ==========  ==========================
Die state                           128 x 64    1 ``fakeregfile_128x64``
Record addresses                    128 x 44    4 ``fakeregfile_32x46``
Read descriptors                    128 x 64    1 ``fakeregfile_128x64``
Read handles                        128 x 80    8 ``fakeregfile_32x46``
Program and erase pool              96 x 180    12 ``fakeregfile_32x46``
==================================  ==========  ==========================

The program pool moved from one ``fakeram7_64x256`` (64 entries) to twelve
register files (96 entries), which adds 1,280 bits and leaves 2,688 bits of
the budget free.

Flop arrays
~~~~~~~~~~~

The register bits of the netlist are grouped by their source name: the cell
suffix and the register's own indexes are removed, and the instance path,
generate indexes included, is kept. Each group is one register or flop array
of one instance. Two groups of the GC unit hold more than 1,024 bits, so the
summary step of ``make synth`` fails (see ``doc/known_issues.rst``). The
largest groups are:

=============================================  =====
Register                                       Bits
=============================================  =====
``u_gc.u_fetch.lba_q``                         4,096
``u_gc.u_reloc.ctx_lba_q``                     4,096
``u_meta.u_copy.u_beats.storage_q``            1,024
``u_parity.u_xor.u_words.storage_q``           1,024
``u_front.u_window.lba_q``                     1,024
``u_front.u_intake.u_stamps.open_q``           1,024
``u_front.u_window.older_q``                   1,024
``u_gc.u_pool.fwd_count_q``                    1,024
``u_sched.u_core.burst_q``                     1,024
=============================================  =====

Note that a bit that synthesis found constant or unread has no flip-flop, so a
group can hold fewer bits than its declaration.
