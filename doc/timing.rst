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
flat netlist, and the cells, flops and area of each unit, into
``build/synth/summary.txt``. The areas come from the Liberty files that
synthesis read. The target fails if the macros hold more than 128 KiB, if any
flop array holds more than 1,024 bits or if a cell has no area.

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
Cells (macros included)                       308,363
Registers                                     71,662
Area, all cells                               93,208.9 um²
Area of the 48 macros                         46,803.7 um²
Worst slack, estimate of the layout           +5 ps (met)
Worst slack, path reports of the netlist      -162 ps
Endpoints below zero, path reports            1,269 of 80,223
============================================  =================================

The latest path by the estimate runs inside the GC unit's relocation engine,
from a context index (``u_gc/u_reloc.hv_idx_q``) to its map update register
(``u_gc/u_reloc.gu_q``).

Note that the make target still ends with an error, because the GC unit holds
two flop arrays of 4,096 bits (see Area).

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
top level   ``u_gc/u_fetch.job_q[50]``                   ``u_dram_rd_arb.ar_addr_q[39]``              82          33
u_regs      ``apb_paddr_i[4]``                           ``u_regs/buffer_base_q[0]``                  45          13
u_front     ``u_front/u_map_queue.rd_ptr_q[0]``          ``u_front/u_map_queue.storage_q[1][3]``      14          19
u_map_arb   ``u_alloc/u_issue.u_map_queue.rd_ptr_q[0]``  ``u_map_arb/u_queue.storage_q[0][121]``      381         15
u_mapc      ``u_mapc/s1_q[15]``                          ``u_mapc/s2_addr_q[36]``                     -123        32
u_alloc     ``u_alloc/u_issue.xor_count_q[0]``           ``u_alloc/u_gc.cls_out_q[15]``               -83         19
u_parity    ``u_parity/u_dispatch.gen_stream[0]``        ``u_parity/u_dispatch.ar_q[46]``             -133        38
            ``.u_queue.rd_ptr_q[1]``
u_sched     ``u_sched/u_core.b_q[357]``                  ``u_sched/u_core.u_state_ram.gen_macros``    -162        32
                                                         ``.gen_row[0].gen_col[0].gen_128x64``
                                                         ``.u_macro/wdata_in[58]``
u_meta      ``u_meta/u_vc_buf.stage_old_q[7]``           ``u_meta/u_vc_buf.delta_q[4][19]``           -32         28
u_gc        ``u_gc/u_pool.rel_idx_q[4]``                 ``u_gc/u_pool.u_free_list.storage_q[1][5]``  -69         24
u_recon     ``dram_arready_i``                           ``u_recon/ar_q[47]``                         -145        29
u_rebuild   ``u_rebuild/u_queue.group_q[1]``             ``u_rebuild/u_queue.pend_q[54]``             230         18
==========  ===========================================  ===========================================  ==========  =====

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
the budget free, room for one small macro such as ``fakeregfile_32x46``
(1,472 bits) but for no array of 4,096 bits.

Area
----

Area comes first in the requirements. The table gives each unit's share of
``build/synth/summary.txt``, largest first. The AXI arbiters, the read route
and the reset synchronizer, each under 21 um², are left out.

==========  =======  ======  ======  ==========  ==========
Unit        Cells    Flops   Macros  Area (um²)  Macro area
==========  =======  ======  ======  ==========  ==========
u_parity    27,094   6,226   10      31,557.8    27,518.8
u_meta      18,314   4,294   5       12,826.3    10,056.0
u_gc        79,092   18,548  0       11,754.0    0.0
u_sched     59,184   13,562  26      11,116.7    2,528.3
u_mapc      27,630   5,956   6       10,461.3    6,356.6
u_front     45,658   10,678  1       7,264.3     344.0
u_alloc     32,555   8,329   0       5,364.1     0.0
u_recon     8,349    1,655   0       1,260.1     0.0
u_regs      5,618    1,399   0       904.9       0.0
u_rebuild   2,548    515     0       370.2       0.0
u_map_arb   1,012    256     0       147.5       0.0
top level   1,052    0       0       106.5       0.0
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
``u_gc.u_reloc.ctx_lba_q``                     4,096  The LBAs of the four sectors of each of the 32
                                                      pages in relocation. Two steps read different
                                                      pages in one cycle while a third writes.
``u_gc.u_fetch.lba_q``                         4,096  The summary LBAs of two 16-beat buffer bursts,
                                                      four a beat, written a beat at a time and read an
                                                      LBA at a time.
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
register.

None of the five can move to a macro. The window LBAs are a CAM, and the
other four are read and written in the same cycle, which a single-port
``fakeram7`` cannot do. A register file can, but either GC array would take at
least three ``fakeregfile_32x46`` (4,416 bits), more than the 2,688 bits left
in the SRAM budget, and the relocation LBAs are read at two addresses in one
cycle. The two 1,024-bit queues would take more macro bits than they hold in
flops. No field can be narrowed either, because the LBAs use all
32 bits of the host LBA and the queues carry whole bus beats and words.

Note that the two GC arrays are each larger than the 1,024-bit limit for a
flop array. They belong to the GC unit and have not been changed here.

The map cache's fill queue keeps only the set of each line, which the issue
stage compares, instead of the whole line, which saves 44 flops. A further
candidate is the map cache's valid-count queue (eight entries of 64 bits). It
carries the old and new L2P entries, of which the metadata unit uses only the
two block numbers and whether each entry is mapped, so 26 bits an entry would
do. That would change the interface between the two units and their unit
testbenches, and it has not been made.
