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

Products
--------

The figures above come from the RTL before est, eq and its solve, pilot, demap,
sync's prefix correlator, det, cfo's bin test, fe and the library arithmetic were
rebuilt to share their multipliers and to keep their operands at the widths of
the datapath document. ``make synth`` has not been run on the rebuilt RTL.

We count what the RTL asks for with a quick Yosys pass rather than a synthesis:
``read_slang`` with the build's parameters and ``rtl/sources.f``, then
``hierarchy -top fgr_top; proc; opt -fast; wreduce; opt_clean``, and for every
``$mul`` cell the product of its two operand widths (its bit-products). read_slang
flattens the design, so each product is given to the file of its ``src``
attribute, and every instance of ``fgr_cmult`` counts under that file. The pass
takes about two minutes.

============================  ==============  ==============  ==============
file                          large, before   large, now      small, now
============================  ==============  ==============  ==============
fgr_eq_solve (solve)          27,025          3,952           1,976
fgr_eq_comb (solve)                           9,384           4,692
fgr_eq_inv (solve)                            737             737
fgr_eq and fgr_eq_out         5,280           5,280           5,280
fgr_est (all files)           7,040           3,584           3,584
fgr_pilot                     4,986           3,398           2,516
fgr_demap                     3,496           1,752           1,752
fgr_cmult (all instances)     5,376           4,244           3,036
fgr_sync (all files)          4,650           1,137           369
fgr_det                       3,648           2,960           2,960
fgr_cfo_bins                  3,344           2,452           2,452
fgr_cordic (all instances)    2,448           0               0
fgr_fe                        2,336           2,128           2,128
fgr_fft, fgr_cfo, fgr_ctl     905             1,193           1,193
whole design                  70,534          42,201          32,675
============================  ==============  ==============  ==============

The back end (est, eq with its solve, pilot and demap, without their fgr_cmult
instances) went from 47,827 to 28,087 bit-products in the large build, against
the 15,000 that it must reach. The solve runs at two clocks per estimate beat
with four chains and four with one. It cannot take longer with four chains,
because est streams its beats without a gap and the first data symbol at N = 64,
cp = 8 with a full map follows the last beat by about 75 clocks. The twelve
products of est's pair moments stay in one stage, because pairs complete on
consecutive clocks in the FFT's bit-reversed order.

The same pass gives 72,309 flop bits in the large build (73,779 before) and
818,828 bits in arrays (691,442 before). The increase is the solve's 1024 x 141
beat buffer, which holds est's stream while the solve runs behind it.
