Layout
======

The default build of ``mdn_ftl`` is placed and routed whole, as one block,
in the ASAP7 PDK by the stock OpenROAD flow. The layout starts from the
netlist of ``make synth`` (about 309,000 cells and 48 SRAM macros), so the
flow's own synthesis stage only copies that netlist in. The SRAMs are the
platform's ``fakeram7`` and ``fakeregfile`` macros, placed with a halo of
2 um. The tools that run each step are listed in ``tools/README.rst``.

Running it
----------

You run synthesis first, then the layout, the equivalence check and the
gate-level tests. None of them runs in CI, and each needs ``FLOW_HOME``:

.. code-block:: sh

   make synth
   make pnr       # place and route, then the figures of each corner
   make eqcheck   # netlist of synthesis against the RTL
   make gates     # top-level tests on the netlist of synthesis

``make pnr`` writes everything to ``build/pnr`` and starts from an empty
folder on every run. It uses 4 cores unless ``LAYOUT_CORES`` says otherwise.
When the flow ends, ``scripts/layout_figures.py`` prints the figures of both
corners and fails if a report or a section of one is missing, if a line
cannot be read, or if a target is missed.

Configuration
-------------

The configuration is ``syn/config.mk`` and the constraints are
``syn/mdn_ftl_layout.sdc``. The die is sized by utilisation, because area
comes first.

=====================  =========================================================
Setting                Value
=====================  =========================================================
Core utilisation       55 % (macros included), square core
Die                    418.5 um x 418.5 um, core 171,657 um²
Placement density      0.62
Macro halo             2 um on each side
Corners                WC (slow, used by the flow's repair) and BC (fast)
Macro timing           The macros' Liberty files are read at both corners
=====================  =========================================================

The layout constraints match those of synthesis for the clock and the ports.

=====================  =========================================================
Constraint             Value
=====================  =========================================================
Clock ``clk_i``        1,876 ps (533 MHz)
Input delay            375 ps maximum, 0 minimum, on every input but ``clk_i``
Output delay           375 ps maximum, 0 minimum, on every output
Reset                  false path from ``rst_ni`` only
=====================  =========================================================

The raw reset port only enters the reset synchronizer, and its release is
asynchronous by design, so paths from it are not timed. The synchronizer's
output drives every asynchronous reset pin through the tree that placement
builds, and those recovery and removal checks are timed from the clock tree
stage on. Before placement the reset is still one unbuffered net that
reaches some 72,000 pins, and the repair after floorplanning would chase
its recovery checks (-45 ns by the wire-load estimate). The pins are
therefore left untimed by ``syn/layout_reset_untimed.tcl`` at the
floorplan, and ``syn/layout_reset_timed.tcl`` removes that exception before
clock tree synthesis. The synthesis constraints keep their own reset
exception, because the netlist of synthesis has no reset tree.

Results
-------

The whole block was taken to the flow first, as the requirements ask, and
it did not finish in the time given to it. The run started on a shared
machine whose load stood near 100 on 8 cores. Floorplanning, macro placement,
taps, power grid, pin placement, global and detailed placement finished,
and the run was in clock tree synthesis when its time ran out, so no figure
after clock tree synthesis or routing exists yet. The slack figures of the
stages below are the flow's own, before the clock tree, with ideal clocks. The block has not been split into units, because the
run did not fail, it only ran out of time.

=================================  ============================================
Stage reached                      Result
=================================  ============================================
Floorplan                          Die 418.5 um square, utilisation 0.551
Repair after floorplanning         Worst slack +328.6 ps by the wire-load
                                   estimate, 1,729 buffers inserted and 74,108
                                   cells resized
Macro placement                    48 macros, 114,476 um² of rows left for
                                   47,949 um² of cells; the placer warned that
                                   about 4 wires too many pass between two
                                   macros
Taps, power grid, pin placement    Done
Global placement                   Finished in 20 minutes, worst setup slack
                                   +101 ps and no negative slack at the slow
                                   corner by the placement estimate, cell
                                   area 98,169 um² (57 %)
Repair after placement             Worst slack +101 ps, no negative slack
Detailed placement                 Worst slack +147 ps, no negative slack
Clock tree synthesis               Started with the recovery and removal
                                   checks of 62,394 reset pins timed, not
                                   finished
Routing, final report              Not reached
=================================  ============================================

The figures that ``make pnr`` prints at the end are listed below. None of
them has been measured yet, so every target of the layout counts as missed.

==============================  ===========  ===========  =================
Figure                          WC (slow)    BC (fast)    Target
==============================  ===========  ===========  =================
Clock period                    not reached  not reached  1,876 ps
Setup worst slack and TNS       not reached  not reached  0 or more
Hold worst slack and TNS        not reached  not reached  0 or more
Reset recovery and removal      not reached  not reached  0 or more
Power                           not reached  not reached  none set
==============================  ===========  ===========  =================

The core, cell and macro areas after routing and the DRC and antenna
counts (target 0) are not measured either.

Until the layout has run, the paths below zero in the path reports of
synthesis are the best known cases for the RTL (see ``doc/timing.rst``).

Note that the netlist of every result on this page was synthesized before
the latest changes to the front end, the GC unit and the top level, so
``make synth`` must be run again before the next layout, equivalence check
or gate-level run.

Equivalence
-----------

``make eqcheck`` compares the netlist of synthesis with the RTL of the
default build. The reference is the RTL as written by synthesis without
optimisation, with the 48 macros kept as black boxes and compared at their
pins. The synthesis stages are given to the checker as hints. The RTL holds
unknown values in two places (a constant and an index out of range), so the
netlist may take any value there. The run has a wall budget of 3,600 s, and
only a proof passes. An undecided run fails.

The run on the whole netlist ended with no answer when its wall budget ran
out after 3,613 s (exit 2), so equivalence is not proved. Its report notes
that the reset synchronizer's second flop (``u_rst_sync.sync_q``) has no
partner of its own in the reference. The next attempt is a longer budget or
a check unit by unit.

Gate-level test
---------------

``make gates`` runs two tests of the top-level testbench on the netlist of
synthesis, with the macro models of ``rtl/macro`` and the platform's cell
models, without timing. Every register and every macro word starts unknown.
The testbench is built with ``MDN_GATES`` (file list
``dv/tests/top/gates.f``), which leaves out the cover points and the
report that read the units' internal names, and checks in every cycle after
the first reset that the handshake outputs and the interrupt are known. The
random run is cut by plusargs (``GATES_ARGS_rand_rw``) to 16 random commands
over 48 LBAs, then a read of all 48 and the full checkpoint, because the
netlist simulates far slower than the RTL. Note that its random draws
differ from those of the same seed on the RTL.

==============  =========  ========  ===========================================
Test            Cycles     Result    Checks
==============  =========  ========  ===========================================
``smoke``       3,622      pass      every read against the reference model,
                                     control outputs known after reset
``rand_rw``     25,346     pass      69,908 checkpoint checks with no error,
                                     control outputs known after reset
==============  =========  ========  ===========================================
