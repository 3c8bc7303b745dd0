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
Cells (macros included)                       181,067
Registers                                     42,795
Area, all cells                               74,678.6 um²
Area of the 37 macros                         47,332.1 um²
Worst slack, estimate of the layout           +39 ps (met)
Worst slack, path reports of the netlist      -159 ps
Endpoints below zero, path reports            963 of 50,883
============================================  =================================

The latest path by the estimate runs inside the scheduler, from the core's
pipeline register to the program pool's count (``pg_np_count_q``).

Worst path of each unit
~~~~~~~~~~~~~~~~~~~~~~~

The table lists the worst endpoint of each unit in the path reports of the
netlist (``build/synth/units.tsv``, full paths in
``build/synth/unit_paths.rpt``). Depth counts the cells between the start
register or port and the end pin. Names are those of the netlist, without
the register cell suffix.

==========  ===========================================  ===========================================  ==========  =====
Unit        Start                                        End                                          Slack (ps)  Depth
==========  ===========================================  ===========================================  ==========  =====
top level   ``apb_paddr_i[4]``                           ``apb_prdata_o[1]``                          215         7
u_regs      ``apb_paddr_i[2]``                           ``u_regs/staging_base_q[0]``                 169         12
u_front     ``u_front/u_window.valid_q[28]``             ``u_front/u_window.wait_q[11]``              -50         17
u_map_arb   ``u_mapc/u_fill.u_queue.rd_ptr_q``           ``u_map_arb/u_queue.count_q[1]``             411         27
u_mapc      ``u_mapc/u_fill.u_queue.rd_ptr_q``           ``u_mapc/u_replay.count_q[11][5]``           -159        38
u_alloc     ``u_alloc/u_host.state_q[1]``                ``u_alloc/u_host.sum_count_q[9]``            104         23
u_parity    ``u_parity/u_jobs.rd_ptr_q[2]``              ``u_parity/aw_q[42]``                        14          29
u_sched     ``chan_cpl_i[128]``                          ``u_sched/u_core.u_issue.u_pick``            -155        29
                                                         ``.u_cpl_arb.mask_q[15]``
u_meta      ``u_mapc/u_vc_queue.rd_ptr_q[0]``            ``u_meta/u_vc_buf.delta_q[6][18]``           -78         29
==========  ===========================================  ===========================================  ==========  =====

The four paths below zero are listed in ``doc/known_issues.rst``. Two paths
were shortened in the RTL after the first run:

- The metadata unit picked its next DRAM read request with conditions that
  included the port's ready, so synthesis placed the address sums behind the
  ready (-401 ps from ``dram_arready_i``). The request is now chosen without
  the ready, which only loads the address register.
- The scheduler found a free pool entry with one priority chain over the 128
  entries of the read pool (44 cells deep by the estimate). The search now
  runs per group of 16 entries and then over the groups.

SRAM
~~~~

The macros are counted by cell name in the flat netlist, and their bits
follow from the words and width in the name.

======================  =====  =========
Macro                   Count  Bits
======================  =====  =========
fakeram7_256x256        14     917,504
fakeram7_64x256         4      65,536
fakeram7_128x64         2      16,384
fakeram7_256x32         1      8,192
fakeregfile_128x64      2      16,384
fakeregfile_32x46       14     20,608
Total                   37     1,044,608
======================  =====  =========

The total is 127.52 KiB, within the 128 KiB budget of the default build, and
it equals the count of the simulation models (``make test
TESTS=top_sram_budget``).

Flop arrays
~~~~~~~~~~~

The register bits of the netlist are grouped by their source name: the cell
suffix and the register's own indexes are removed, and the instance path,
generate indexes included, is kept. Each group is one register or flop array
of one instance. No group holds more than 1,024 bits. The largest hold
exactly 1,024:

=============================================  ====
Register                                       Bits
=============================================  ====
``u_front.u_window.lba_q``                     1,024
``u_front.u_window.older_q``                   1,024
``u_parity.u_xor.u_words.storage_q``           1,024
``u_meta.u_copy.u_beats.storage_q``            1,024
``u_sched.u_core.u_pools.rd_next_q``           896
=============================================  ====

Note that a bit that synthesis found constant or unread has no flip-flop, so a
group can hold fewer bits than its declaration.
