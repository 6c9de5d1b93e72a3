Implementation
==============

The receiver is synthesized and laid out with the stock OpenROAD flow on IHP
SG13G2, at one clock (``i_clk``) of 80 MHz. Memories over 4,096 bits are the
PDK's SRAM macros, and everything else is standard cells. We keep only the
design configuration, the constraints and two short report scripts in
``syn/``. The flow itself, its platform files and the PDK are used where they
are installed.

Running the flow
----------------

Two make targets drive the flow. ``FLOW_HOME`` must point to the OpenROAD flow
and ``PDK_ROOT`` to the PDK installation.

.. code-block:: text

   make synth BUILD=large
   make synth BUILD=small
   make pnr BUILD=small

``make synth`` copies ``rtl/`` to ``build/<BUILD>/syn/src`` and synthesizes
the files of ``rtl/sources.f`` from that copy with the slang front end, the
top-level parameters of the build and the define ``FGR_SRAM_MACROS``. The
copy keeps the file times, so an unchanged tree is not synthesized again.
OpenSTA then times the netlist at the slow corner, and the target prints the
worst setup slack and the cell count, each line starting with the make target
that produced it.

``make pnr`` runs ``make synth`` first and then takes its netlist through
floorplan, placement, clock tree synthesis and routing in
``build/<BUILD>/pnr``. After routing, the parasitics are extracted with
OpenRCX, and the target prints the routed nets, the router DRC count and the
worst setup and hold slack at the slow and fast corners. The flow uses
``JOBS`` threads (two by default).

================  ==================================================================
file              content
================  ==================================================================
flow.mk           the ``synth`` and ``pnr`` targets, included by the Makefile
config.mk         design configuration for the flow
sram.mk           the SRAM macros that the RAM wrappers can instantiate
constraint.sdc    clock, input and output delays, drive and load
pdn.tcl           power grid, standard cells and SRAM macros
sta_synth.tcl     slow-corner timing of the synthesized netlist
report_pnr.tcl    routed nets, DRC count and slack per corner after routing
================  ==================================================================

SRAM macros
-----------

``fgr_ram_1p`` and ``fgr_ram_2p`` choose the macro shape from the width and
depth of the array and tile wider or deeper arrays from several macros. With
``FGR_SRAM_MACROS`` defined, an array of more than 4,096 bits is built from
macros and a smaller one from flops. ``syn/sram.mk`` lists every macro that
the wrappers can instantiate, and the flow gets the LEF, the GDS and the
Liberty views at the slow (1.08 V, 125 C), typical (1.2 V, 25 C) and fast
(1.32 V, -55 C) corners of each. The typical views are also given to
synthesis, so the macros are black boxes there.

The wrappers map the memories of the two builds onto the macros below. The
counts come from elaborating ``rtl/sources.f`` with ``FGR_SRAM_MACROS`` in
Yosys through the slang front end, as ``make synth`` does. Smaller arrays,
such as the small build's tone buffer (two banks of exactly 4,096 bits), are
flops.

======================  ================================  =====  =====
memory                  macro                             large  small
======================  ================================  =====  =====
sample ring (sync)      RM_IHPSG13_2P_1024x32_c2_bm_bist  4
sample ring (sync)      RM_IHPSG13_2P_256x32_c2_bm_bist          1
SDF delay lines (fft)   RM_IHPSG13_2P_256x32_c2_bm_bist   4
tone buffer (fft)       RM_IHPSG13_2P_1024x32_c2_bm_bist  4
training sums (est)     RM_IHPSG13_2P_1024x32_c2_bm_bist  6
training sums (est)     RM_IHPSG13_2P_256x32_c2_bm_bist          6
solve beats (eq)        RM_IHPSG13_2P_256x32_c2_bm_bist   5      5
weights W (eq)          RM_IHPSG13_1P_2048x64_c2_bm_bist  2
weights W (eq)          RM_IHPSG13_1P_256x64_c2_bm_bist          2
LLR scale (eq)          RM_IHPSG13_1P_512x32_c2_bm_bist   1
LLR buffer (ctl)        RM_IHPSG13_2P_512x32_c2_bm_bist   2      2
total                                                     28     16
======================  ================================  =====  =====

The macros bring ``VDD!``, ``VDDARRAY!`` and ``VSS!`` out as vertical Metal4
bars. ``pdn.tcl`` joins ``VDD!`` and ``VDDARRAY!`` to ``VDD`` and ``VSS!`` to
``VSS``, lays horizontal Metal5 stripes (2.2 um wide, 15 um pitch) over every
macro and connects them down to the bars and up to the TopMetal1 stripes of
the standard-cell grid. The standard-cell grid is the platform's own, with a
TopMetal1 and TopMetal2 ring.

Constraints
-----------

One clock ``i_clk`` of 12.5 ns is defined with 0.25 ns of uncertainty. There
is no other clock and no timing exception. Every input is driven by a
``sg13g2_buf_4`` and every output drives 10 fF. The input and output delays
are given separately as minimum and maximum, relative to ``i_clk``.

==================================  =========  =========  ===========================================
ports                               max (ns)   min (ns)   reason
==================================  =========  =========  ===========================================
``i_rst_n``                         3.75       0.30       leaves a reset synchronizer flop, then
                                                          crosses the die
APB inputs                          6.25       0.50       the bus fabric decodes the address before
                                                          ``PSEL``, so half the period is spent
                                                          outside the block
``i_adc_*``, ``i_agc_gain``         3.00       0.30       output registers of the converters on the
                                                          same die, only a route in front of them
``i_tready``                        6.25       0.50       the sink may form ``TREADY`` from its FIFO
                                                          level in logic
APB and AXI4-Stream outputs         6.25       -0.30      the receiver has half the period, and its
                                                          flop needs 0.3 ns of hold
``o_agc_hold``, ``o_irq``           5.00       -0.30      registered again by the receiver, but
                                                          ``o_agc_hold`` crosses to the analog edge
==================================  =========  =========  ===========================================

A negative minimum output delay is a hold requirement, so each output must
stay stable for 0.3 ns after the edge. Hold is repaired at the fast corner
with a margin of 0.2 ns (``HOLD_SLACK_MARGIN``).

Floorplan
---------

The core is sized for 40% utilization of the cell and macro area and is
square. It sits 20 um inside the die, because the TopMetal ring of the IHP
platform needs about 17.5 um outside the core. The macros are placed by the
flow's macro placer with a 20 um halo, and the cells are placed at a target
density of 0.60.

Results
-------

``make synth BUILD=small`` finished in 111 minutes, 72 of them in the flow's
ABC technology mapping. The slow-corner figures below are from the netlist
before placement, with ideal wires and no buffering of high-fanout nets. The
worst path from ``i_rst_n`` and the worst register path (from the bank select
of ``fgr_ctl_tables``, whose unbuffered inverter alone takes 238 ns)
are both set by such nets, so they do not show the logic depth that placement
will leave.

====================================================  ======================  ============
figure                                                target                  result
====================================================  ======================  ============
cells, including buffers inserted by ABC              make synth BUILD=small  1,654,464
cell area, including 16 SRAM macros                   make synth BUILD=small  19.15 mm2
SRAM macros                                           make synth BUILD=small  16
worst setup slack, slow corner, all paths             make synth BUILD=small  -585.3 ns
worst setup slack, slow corner, not from ``i_rst_n``  make synth BUILD=small  -296.2 ns
worst setup slack and cells, large build              make synth BUILD=large  not finished
routed nets, DRC count, slack per corner              make pnr BUILD=small    not run
====================================================  ======================  ============

Of the 1,654,464 cells, 738,911 are ``sg13g2_buf_1`` and 90,747 are
``sg13g2_buf_2`` (``make synth BUILD=small``). The flow removes such buffers
at the floorplan and inserts its own during placement.

``make synth BUILD=large`` was still in ABC after 80 minutes, with 1,110,267
generic gates handed to it against 959,242 in the small build. Both runs used
the RTL as it stood during integration.

``make pnr BUILD=small`` has not been run. A netlist of this size cannot be
placed and routed in the time we had, so the floorplan, power grid and report
scripts are untried on this design.

Known problems
--------------

The netlist is much larger than the flow was set up for, and most of it does
not scale with the number of chains, so the small build is nearly as big
as the large one. The bulk is in the number of multipliers, each pipelined on
its own, and in the pipelined dividers:

* ``fgr_eq_solve`` holds the largest share of the multipliers, among them the
  eight products of ``rtl/eq/fgr_eq_solve.sv`` lines 685 and 713 and the
  products of the ``row1`` helper (line 633). The small build has the same
  solve datapath as the large one.
* ``fgr_est``, ``fgr_cfo``, ``fgr_eq``, ``fgr_det``, ``fgr_demap`` and
  ``fgr_pilot`` follow.
* The six ``fgr_div`` instances carry a full partial remainder through every
  stage.

These units have to shrink, by sharing multipliers where the schedule leaves
them idle and by narrowing operands to the widths of the datapath
specification, before synthesis and layout can finish in the time the flow
allows.
