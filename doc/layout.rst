Layout
======

The default build of ``mdn_ftl`` is laid out unit by unit in the ASAP7 PDK
by the stock OpenROAD flow. The whole block has about 289,000 cells and 53
SRAM macros, far past the 40,000 cells up to which a block is laid out
whole, and a reduced build does not bring it near that size (``make synth
SYNTH_BUILD=proof`` gives 259,000 cells and the narrow build 265,000),
because the tag table, the parity slots, the map cache and the host and GC
queues do not shrink with the geometry. Each unit of the default build is
therefore synthesized as its own top and placed and routed alone, from the
same configuration (``syn/config.mk``) and the same constraints
(``syn/mdn_ftl_layout.sdc``). The tools that run each step are listed in
``tools/README.rst``.

Running it
----------

Every target below runs outside CI and needs ``FLOW_HOME``:

.. code-block:: sh

   make pnr              # every unit, three at once, then the verdict of each
   make pnr-mdn_mapc     # one unit: synthesis, layout and its figures
   make pnr-reset-tree   # the top-level reset tree from the synchronizer
   make figures-mdn_mapc # the figures of a finished layout again
   make eqcheck          # every routed unit against its RTL
   make eqcheck-mdn_mapc # one unit
   make synth            # the whole block, synthesized and timed
   make gates            # top-level tests on the netlist of make synth

``make pnr-UNIT`` synthesizes the unit into ``build/units/UNIT/synth`` and
lays it out in ``build/pnr/UNIT``, which starts empty on every run, with 4
threads unless ``LAYOUT_CORES`` says otherwise. ``make pnr`` runs
``LAYOUT_JOBS`` units at once (3 by default) and goes on past a unit that
fails. The units are listed in ``LAYOUT_UNITS``. ``make pnr-whole`` lays out
the netlist of ``make synth`` as one block, with the same configuration and
constraints.

When the flow ends, ``scripts/layout_figures.py`` prints the figures of both
corners into ``figures.txt`` beside the run. It fails if a report or a
section of one is missing, if a line cannot be read, or if a target is
missed: a clock period other than the constraint's, negative setup, hold,
recovery or removal slack at either corner, a signal net of two or more pins
without wires in the routed DEF, a DRC violation of the router, or an
antenna violation.

Configuration
-------------

``DESIGN_NAME`` selects the unit, and the netlist of synthesis is given to
the flow as ``SYNTH_NETLIST_FILES``, so the flow's own synthesis stage only
copies it in. The core is sized by utilisation, because area comes first.

=====================  =========================================================
Setting                Value
=====================  =========================================================
Core utilisation       55 % (macros included), square core, 2 um margin
Placement density      0.62
Macros                 ``fakeram7_256x256``, ``fakeram7_64x256``,
                       ``fakeram7_128x64``, ``fakeram7_256x32``,
                       ``fakeram7_64x25``, ``fakeram7_256x34``,
                       ``fakeregfile_128x64``, ``fakeregfile_32x46``, with a
                       halo of 2 um on each side
Corners                WC (slow, used by the flow's repair) and BC (fast)
Macro timing           The macros' Liberty files are read at both corners
=====================  =========================================================

The RAM wrapper can also map an array to ``fakeregfile_64x64``, but no
array of the default build takes it, so the layout does not read that
macro. No array of the default build takes ``fakeram7_128x64`` either, but
the layout still reads it.

The layout constraints match those of synthesis for the clock and the ports.

=====================  =========================================================
Constraint             Value
=====================  =========================================================
Clock ``clk_i``        1,876 ps (533 MHz)
Input delay            375 ps maximum, 0 minimum, on every input but ``clk_i``
                       and a unit's ``rst_ni``
Output delay           375 ps maximum, 0 minimum, on every output
Reset of the block     false path from ``rst_ni`` only
Reset of a unit        450 ps maximum, 0 minimum, on ``rst_ni``
=====================  =========================================================

In the whole block the raw reset port only enters the reset synchronizer,
and its release is asynchronous by design, so paths from it are not timed.
A unit laid out alone has no synchronizer. Its ``rst_ni`` is the
synchronizer's output in the block, so it carries a port delay and its
recovery and removal checks are timed. The reset release has to cross the
top-level tree from the synchronizer to every unit, so it takes 450 ps of
the period at a unit's ``rst_ni``, more than the 375 ps of the other ports. In both cases the reset reaches some
thousands of asynchronous reset pins through the tree that placement builds.
Before placement the reset is still one unbuffered net, and the repair after
floorplanning would chase its recovery checks, so the pins are left untimed
by ``syn/layout_reset_untimed.tcl`` at the floorplan, and
``syn/layout_reset_timed.tcl`` removes that exception before clock tree
synthesis. From the clock tree on, no path to a reset pin is excluded.

Reset tree
----------

The release of the block's reset is timed in two parts, which meet at each
unit's ``rst_ni`` pin. Each unit laid out alone times the recovery and
removal of its own reset pins from ``rst_ni``, which arrives at most 450 ps
after the clock edge and at the earliest with it. ``make pnr-reset-tree``
times the other part, from the reset synchronizer to the unit pins, against
that window. It lays out a small timing harness (``syn/reset_tree``, not
part of the design) that holds the block's synchronizer and drives eleven
outputs, one for each laid-out unit, with its own constraints
(``syn/reset_tree/mdn_reset_tree.sdc``).

The harness is placed on a square die of 440 um, a little larger than the
412 um square that the unit cores fill, with the clock and the raw reset at
the middle of one edge and the unit pins at the four corners and along the
edges, so that its longest branch is at least as long as any branch from the
synchronizer to a unit pin in the block. Each unit pin must be reached within
the 450 ps of the unit budget less 50 ps of clock uncertainty, and no sooner
than 50 ps after the clock edge. The uncertainty stands for a unit whose
``clk_i`` pin the block's clock tree reaches before the synchronizer's clock
pin. The arrival counts from the clock edge at the harness's own clock port,
so it also holds the synchronizer's own clock buffering.

=====================  ==========  ==========
Figure                 WC          BC
=====================  ==========  ==========
Worst setup slack      +62.9 ps    +196 ps
Worst hold slack       +82.3 ps    +10.7 ps
=====================  ==========  ==========

The run routes every net with no DRC or antenna violation. The longest
branch, to a far corner of the die, takes about 355 ps at the slow corner:
59 ps of the harness's clock buffering, 106 ps for the synchronizer's flop
and its output gate and about 140 ps of buffered wire. With the unit budget
at 375 ps, a fifth of the period like the other ports, the same harness
missed by 20.9 ps, and a run that asked the repair for 60 ps of margin by
36.5 ps (with its pins then off the routing grid), so the reset budget of a
unit was raised to 450 ps. Every unit below meets its recovery checks with
that budget.

The reset pins of the top-level logic outside the units (the AXI arbiters
and the read router) are not timed, because that logic is not laid out.

Note that the port delays are taken against the ideal clock edge, while the
registers inside see the propagated clock after clock tree synthesis. Short
paths from the inputs then fall short of hold by up to the insertion delay,
and the hold repair buffers them. In the whole block the launching register
sits on the same tree, so most of these buffers are the cost of laying out a
unit alone.

Results
-------

The runs below were made with ``make pnr`` (two threads a unit, two units
at once) while other runs shared the machine, where a unit took 1 to 8
minutes, from the RTL in this tree. The metadata unit was laid out again
at two threads a unit and three units at once, the map cache and its
arbiter at one thread each, and the scheduler alone at four threads, after
the changes below. The allocator, after its GC commit began to wait for the
answers to the GC stream's map updates and the GC stream stopped padding on
the idle timer, and GC, after rebuild jobs began to reserve superblocks and
the relocation engine's pad rule changed, were laid out last, one at a time
at three threads. Slack, power and area come from
the final report after routing and filling, and the power is taken with the
default switching activity. The setup slack at WC and the hold slack at BC
are the targets. Times are in picoseconds, areas in um².

The first table holds the timing of each unit. The total negative slack
is 0 wherever the worst slack is not negative, so it is left out.

===============  ========  ========  ========  =======  ========  ========  =======
Unit             Cells     WC setup  BC hold   WC hold  BC setup  Recovery  Removal
                 (synth.)  (target)  (target)                     (worst)   (worst)
===============  ========  ========  ========  =======  ========  ========  =======
``mdn_gc``       53,294    +85       +14       +67      +634      +340      +100
``mdn_sched``    74,279    +77       +15       +62      +839      +436      +69
``mdn_front``    50,466    +186      +11       +74      +881      +724      +67
``mdn_alloc``    37,324    +91       +23       +71      +638      +513      +137
``mdn_parity``   28,370    +120      +15       +71      +769      +573      +80
``mdn_mapc``     33,385    +71       +16       +50      +719      +669      +84
``mdn_meta``     25,085    +4        +21       +64      +786      +584      +30
``mdn_recon``    9,259     +110      +16       +69      +833      +960      +35
``mdn_regs``     5,935     +230      +16       +67      +743      +919      +29
``mdn_rebuild``  2,488     +591      +12       +42      +1,248    +1,040    +23
``mdn_map_arb``  1,881     +301      +0.0      +0.0     +727      +1,327    +21
===============  ========  ========  ========  =======  ========  ========  =======

The hold slack of ``mdn_map_arb`` is positive but below 0.1 ps at both
corners, because the hold repair stops as soon as it is met.

The second table holds the area, the power of each corner and the routing
checks. Utilisation counts cells and macros over the core.

===============  ======  ======  ===========  ======  ========  ========  ======  ========  ===  =======
Unit             Core    Cells   Macros       Util.   Power WC  Power BC  Nets    Unrouted  DRC  Antenna
===============  ======  ======  ===========  ======  ========  ========  ======  ========  ===  =======
``mdn_gc``       14,920  9,744   102 (1)      66.0 %  14.9 mW   22.5 mW   72,315  0         0    0
``mdn_sched``    34,427  12,866  3,176 (24)   46.6 %  85.5 mW   95.8 mW   99,762  0         0    0
``mdn_front``    14,139  8,088   351 (1)      59.7 %  12.8 mW   19.8 mW   57,135  0         0    0
``mdn_alloc``    11,048  7,885   none         71.4 %  10.8 mW   17.6 mW   59,077  0         0    0
``mdn_parity``   58,342  5,287   27,930 (10)  56.9 %  23.6 mW   28.5 mW   42,355  0         0    0
``mdn_mapc``     20,757  5,887   6,420 (12)   59.3 %  30.3 mW   35.7 mW   42,871  0         0    0
``mdn_meta``     25,428  5,162   10,254 (5)   60.6 %  14.6 mW   18.8 mW   42,267  0         0    0
``mdn_recon``    2,530   1,715   none         67.8 %  2.27 mW   3.71 mW   13,717  0         0    0
``mdn_regs``     1,669   1,101   none         66.0 %  1.5 mW    2.46 mW   8,792   0         0    0
``mdn_rebuild``  652     483     none         74.0 %  0.583 mW  0.953 mW  4,025   0         0    0
``mdn_map_arb``  427     310     none         72.7 %  0.651 mW  1.08 mW   3,429   0         0    0
===============  ======  ======  ===========  ======  ========  ========  ======  ========  ===  =======

Every unit meets every target of the layout. The scheduler, with its
program intakes, pending-program lookups and owed outputs, left 351 router
violations on metal 4 (76 of them shorts) with a core sized at 55 % and 289
(77 shorts) at 45 %, so its core is sized at 40 % (``syn/config.mk``), where
it routes clean. The metadata unit first
missed setup by 5.3 ps on the P2L staging address sum, which the hold repair
had lengthened on its way from the input port, and the sum now sits after
the offset register. Its worst setup slack is now +4 ps. Every layout
comes from the flow alone, with no ECO script or metal patch.

The smallest unit (``mdn_map_arb``) first stopped at pin placement, with
952 port bits and 868 pin places on a core sized by its cells. Pins were
then allowed on every track (``PLACE_PINS_ARGS``).

Note that the port budgets of a unit (a fifth of the period on each side)
are not proved to add up across the units. A path that leaves one unit and
enters another is timed whole only by ``make synth``, which meets the clock
by its estimate of the layout (-21 ps, missed). The logic of the top level outside
the units (the four AXI arbiters, the read router, the reset synchronizer
and about 1,000 cells of port logic, some 1,300 cells in all) is not laid out
on its own.

Whole block
-----------

``make synth`` on the default build of the RTL in this tree gives 322,104
cells, 71,076 of them registers, and 53 macros (128.00 KiB), and misses the
clock at the slow corner by its estimate of the layout by 21 ps, on the GC
unit's L2P walk (see Known issues). The path reports of the netlist before
repair show 1,957 of 79,788 endpoints below zero, the worst at -367 ps (the
parity unit's dispatch queue pointer to its buffer read address). No flop array is over the limit, and the
target passes.

``make pnr-whole`` was not run in this round. The one earlier run of the
whole block placed it with no negative slack by the placement estimate and
ran out of time in clock tree synthesis.

Equivalence
-----------

``make eqcheck-UNIT`` compares the routed netlist of a unit
(``6_final.v``) with the RTL of that unit in the default build. The
reference is the RTL as written by synthesis without optimisation, with the
macros kept as black boxes and compared at their pins. The stages of the
unit's synthesis are given to the checker as hints. Where the RTL holds
unknown values (a constant or an index out of range), the netlist may take
any value there. Only a proof passes, and a run that ends with no answer
fails. The wall budget is ``EQCHECK_BUDGET_S`` (3,600 s).

The table gives the result of each routed unit of the table above, with
the wall time of the check. Every unit was checked against the RTL in this
tree, from which it was laid out. In every unit the reference holds unknown
values, so every job let the netlist take any value there.

===============  ==========  =============  ====================================
Unit             Result      Wall time      Boxes compared at their pins
===============  ==========  =============  ====================================
``mdn_gc``       proved      34 s           1
``mdn_sched``    proved      22 s           24
``mdn_front``    proved      16 s           1
``mdn_alloc``    proved      13 s           none
``mdn_parity``   proved      10 s           10
``mdn_mapc``     proved      10 s           12
``mdn_meta``     proved      39 s           5
``mdn_recon``    proved      3 s            none
``mdn_regs``     proved      2 s            none
``mdn_rebuild``  proved      2 s            none
``mdn_map_arb``  proved      1 s            none
===============  ==========  =============  ====================================

``make eqcheck-whole`` compares the netlist of ``make synth`` with the RTL
of the whole block. An earlier run gave no answer within 3,600 s (exit 2),
and it was not run again.

Gate-level test
---------------

``make gates`` runs two tests of the top-level testbench on the netlist of
``make synth`` (the whole default build, from the run above), with the macro
models of ``rtl/macro`` and the platform's cell models, without timing.
Every register and every macro word starts unknown. The testbench is built
with ``MDN_GATES`` (file list ``dv/tests/top/gates.f``), which leaves out
the cover points and the report that read the units' internal names, and
checks in every cycle after the first reset that the handshake outputs and
the interrupt are known. The random run is cut by plusargs
(``GATES_ARGS_rand_rw``) to 16 random commands over 48 LBAs, then a read of
all 48 and the full checkpoint, because the netlist simulates far slower
than the RTL. Note that its random draws differ from those of the same seed
on the RTL.

==============  =========  ========  ===========================================
Test (seed 1)   Cycles     Result    Checks
==============  =========  ========  ===========================================
``smoke``       3,623      pass      every read against the reference model,
                                     control outputs known after reset
``rand_rw``     21,332     pass      69,925 checkpoint checks with no error,
                                     control outputs known after reset
==============  =========  ========  ===========================================
