Implementation
==============

The receiver is synthesized and laid out with the stock OpenROAD flow on IHP
SG13G2, at one clock (``i_clk``) of 80 MHz. Memories of 4,096 bits and more are
the PDK's SRAM macros, and everything else is standard cells. We keep only the
design configuration, the constraints and a few short report scripts in
``syn/``. The flow itself, its platform files and the PDK are used where they
are installed.

Running the flow
----------------

Three make targets drive the flow. ``FLOW_HOME`` must point to the OpenROAD flow
and ``PDK_ROOT`` to the PDK installation. The flow uses ``JOBS`` threads (two by
default).

.. code-block:: text

   make synth BUILD=large
   make synth BUILD=small
   make place BUILD=small
   make pnr BUILD=small

``make synth`` copies ``rtl/`` to ``build/<BUILD>/syn/src`` and synthesizes the
files of ``rtl/sources.f`` from that copy with the slang front end, the
top-level parameters of the build and the define ``FGR_SRAM_MACROS``. The copy
keeps the file times, so an unchanged tree is not synthesized again. The target
prints the cells and area of every unit, and OpenSTA then times the netlist at
the slow corner with ideal wires. The register-to-register figure counts the
SRAM macros as registers: their port clocks (``A_CLK``, ``B_CLK``) are start
points and their other inputs are end points, because ``all_registers`` does not
return them.

``make place`` and ``make pnr`` continue in the same work area from the netlist
of ``make synth``, so synthesis is never run twice. ``make place`` stops after
the flow's placement with resizing (``3_4_place_resized``), the step that
buffers the high-fanout nets and resizes the cells. It estimates the wires from
the placement and prints the worst register-to-register setup slack at the slow
corner and the twenty worst register-to-register endpoints, each with its unit,
its start point and the number of cells on the path. ``PLACE_CORNER`` and
``PLACE_ENDPOINTS`` change the corner and the count. ``make pnr`` takes the
design on through clock tree synthesis and routing, extracts the parasitics
with OpenRCX, and prints the routed nets, the router DRC count and the worst
setup and hold slack at the slow and fast corners. Every printed line starts
with the make target that produced it.

Each target then checks its figures with ``check_figures.py`` and fails when
one of them misses its limit, or when a figure is missing or its line does not
parse. The limits are those of the specification's sign-off.

===========  ==================================================================
target       fails on
===========  ==================================================================
make synth   negative setup slack at the slow corner, register to register
             or on any path that does not start at ``i_rst_n``
make place   negative setup slack at ``PLACE_CORNER``, register to register
             or on any path
make pnr     a net that is not routed, a router DRC violation, or negative
             setup or hold slack at any corner of ``CORNERS`` (slow and fast)
===========  ==================================================================

``make synth`` prints the slack of the paths from ``i_rst_n`` but does not judge
it, because the reset net is not buffered until placement. ``make place`` and
``make pnr`` start from the netlist whatever its slack (the ``synth-netlist``
step), so that a failing path can still be studied after placement.

================  ==================================================================
file              content
================  ==================================================================
flow.mk           the ``synth``, ``place`` and ``pnr`` targets, included by the
                  Makefile
config.mk         design configuration for the flow
sram.mk           the SRAM macros that the RAM wrappers can instantiate
constraint.sdc    clock, input and output delays, drive and load
pdn.tcl           power grid, standard cells and SRAM macros
synth_units.py    cells, buffers, macros and area per unit from the Yosys report
sta_synth.tcl     slow-corner timing of the synthesized netlist
report_place.tcl  register-to-register slack and worst endpoints after placement
report_pnr.tcl    routed nets, DRC count, extraction and slack per corner after
                  routing
check_figures.py  the pass or fail of each target from its figures
================  ==================================================================

Synthesis settings
------------------

The flow synthesizes with the hierarchy kept (``SYNTH_HIERARCHICAL``), so that
Yosys reports every module and ``synth_units.py`` can add them up per unit. The
layout tools flatten the netlist when they read it, and the instance names keep
the unit as their first level.

In a hierarchical run the flow passes the design through Yosys's coarse script
twice. With Yosys 0.69 the second FSM extraction takes fe's leading-one register
(``s7_lead_r``), which the first pass had already mapped as a state register,
and leaves a flop whose output has no bits. ``opt_clean`` then stops with a
segmentation fault. We pass ``-nofsm`` in ``SYNTH_ARGS``, which applies only to
the second pass, so the crash is gone and the first pass still extracts the
FSMs. The RTL itself needs no change.

Technology mapping uses ABC's area script (``ABC_AREA``). The speed script
mapped an earlier small build to 1,654,464 cells in 111 minutes, 738,911 of them
``sg13g2_buf_1``, and the flow removes such buffers again before placement. A
flat synthesis of the small build with the area script failed in ABC (status 9)
after 38 minutes at a peak of 11.7 GB, while the hierarchical run maps one module
at a time and stayed below 2.6 GB. The area script still puts a buffer behind most gates, which doubles the
depth of the netlist's long paths. The floorplan removes these buffers
(``REMOVE_ABC_BUFFERS``) instead of repairing timing on ideal wires, and the
placement buffers and resizes the nets again.

SRAM macros
-----------

``fgr_ram_1p`` and ``fgr_ram_2p`` choose the macro shape from the width and
depth of the array and tile wider or deeper arrays from several macros. With
``FGR_SRAM_MACROS`` defined, an array of 4,096 bits or more is built from
macros and a smaller one from flops. A few words past a whole number of macro
rows (1,024 bits at most) go into a row of flops in the 2-port wrapper, so eq's
W memory of 1028 words takes four macros instead of eight. ``syn/sram.mk``
lists every macro that the wrappers can instantiate, and the flow gets the LEF,
the GDS and the Liberty views at the slow (1.08 V, 125 C), typical (1.2 V,
25 C) and fast (1.32 V, -55 C) corners of each. The typical views are also
given to synthesis, so the macros are black boxes there.

The wrappers map the memories of the two builds onto the macros below. The
counts come from elaborating ``rtl/sources.f`` with ``FGR_SRAM_MACROS`` in Yosys
through the slang front end, as ``make synth`` does, and they match the macro
count that ``make synth BUILD=small`` prints.

=======================  ================================  =====  =====
memory                   macro                             large  small
=======================  ================================  =====  =====
sample ring (sync)       RM_IHPSG13_2P_1024x32_c2_bm_bist  4
sample ring (sync)       RM_IHPSG13_2P_256x32_c2_bm_bist          1
metric ring (sync)       RM_IHPSG13_1P_1024x32_c2_bm_bist  2
metric ring (sync)       RM_IHPSG13_1P_512x32_c2_bm_bist          1
SDF delay lines (fft)    RM_IHPSG13_2P_256x32_c2_bm_bist   4
tone buffer (fft)        RM_IHPSG13_2P_1024x32_c2_bm_bist  4
tone buffer (fft)        RM_IHPSG13_2P_256x32_c2_bm_bist          2
training sums (est)      RM_IHPSG13_2P_1024x32_c2_bm_bist  6
training sums (est)      RM_IHPSG13_2P_256x32_c2_bm_bist          6
tone hold FIFO (est)     RM_IHPSG13_2P_256x32_c2_bm_bist   3      3
solve beats (eq)         RM_IHPSG13_2P_1024x32_c2_bm_bist  5
solve beats (eq)         RM_IHPSG13_2P_256x32_c2_bm_bist          5
weights W (eq)           RM_IHPSG13_2P_1024x32_c2_bm_bist  4
weights W (eq)           RM_IHPSG13_2P_256x32_c2_bm_bist          4
LLR scale (eq)           RM_IHPSG13_2P_256x32_c2_bm_bist   1
LLR buffer (ctl)         RM_IHPSG13_2P_512x32_c2_bm_bist   2      2
total                                                      35     24
=======================  ================================  =====  =====

The small build's LLR scale (65 × 32) and every delay line of its FFT are
flops. The small build's tone buffer holds exactly 4,096 bits per bank, half of
a 256 × 32 macro. In a synthesis of fft alone with the flow's script, one bank
in flops took about 39,000 cells and 0.57 mm2, against 0.096 mm2 for the macro.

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
stay stable for 0.3 ns after the edge.

Floorplan
---------

The core is sized for 40% utilization of the cell and macro area and is
square. It sits 20 um inside the die, because the TopMetal ring of the IHP
platform needs about 17.5 um outside the core. The macros are placed by the
flow's macro placer with a 20 um halo, and the cells are placed at a target
density of 0.60.

Timing repair and routed timing
-------------------------------

The flow repairs setup and hold twice, after clock tree synthesis and again on
the global routes (``SKIP_CTS_REPAIR_TIMING = 0``, ``SKIP_INCREMENTAL_REPAIR =
0``). These are the only steps of the stock flow that insert hold buffers. Hold
is repaired at every corner with a margin of 0.2 ns (``HOLD_SLACK_MARGIN``).
The last-gasp pass of the setup repair is skipped (``SKIP_LAST_GASP``), and the
timing-driven and routability-driven modes of global placement are off, both
for run time. The detailed router runs the flow's default of 64 iterations, and
any violation left after them fails ``make pnr``.

``report_pnr.tcl`` extracts the routed design with OpenRCX once per timing
corner, writes each extraction as a SPEF file
(``results/.../fgr_route_<corner>.spef``) and reads it back into OpenSTA for
that corner, as the flow's own final report does. The platform has a single
OpenRCX rule deck, so both corners are extracted from the same deck, and only
the cell libraries differ between them.

We checked the report script and ``check_figures.py`` on the flow's small
example design (gcd) routed with ``CORNERS = slow fast``. The script read both
SPEF files back, and the slow-corner setup slack of gcd moved from +0.224 ns on
the flow's estimated parasitics to -0.190 ns on the extraction, which the check
then reported as a failure.

No layout of this design has been run with these settings. A layout of the
small build (about 730,000 cells) takes many hours on this machine, and the
repairs add to it. No layout from this flow has therefore passed ``make pnr``
yet, and neither hold at the fast corner nor the routed setup slack is known.

Results
-------

The table of figures and make targets in this section gives the latest result
of each target, from the section "Pipelined data pass and setup-phase decode" at the end.
The rest of this section describes the earlier runs.

``make synth BUILD=small`` ran to the end on the RTL before the LMS, the image
smoothing, the whole-burst noise, the carrier loop and the lag-8 detector rule
were merged, and it was not repeated on the merged RTL. Yosys took 59 minutes, 22
of them in ABC. The table gives every unit with the library
blocks that it instantiates. Cells are every standard cell and macro except the
``sg13g2_buf_*`` buffers that the mapping inserts, which are counted apart. The
area is that of the Yosys report, with the buffers and the macros.

=========  =========  =========  ======  ===========
unit       cells      buffers    macros  area (mm2)
=========  =========  =========  ======  ===========
eq         236,813    113,902    9       5.38
est        110,302    41,064     9       2.81
sync       85,576     66,571     1       1.68
ctl        72,883     14,497     2       1.42
det        53,008     50,316     0       1.34
fe         40,761     35,413     0       1.07
fft        63,074     3,317      2       1.07
cfo        69,393     10,783     0       0.93
pilot      44,214     8,520      0       0.60
demap      26,592     1,348      0       0.32
total      802,616    345,731    23      16.61
=========  =========  =========  ======  ===========

The small build has 62,617 flops, which take 18% of the area. The library
blocks inside the units add up as follows in the same run.

=============  ==========  =========  ===========
module         instances   cells      area (mm2)
=============  ==========  =========  ===========
fgr_cordic     5           76,748     1.01
fgr_div        6           72,605     1.08
fgr_cmult      3           35,821     0.37
=============  ==========  =========  ===========

The netlist misses the specification's limit of 250,000 cells in the small build
by a factor of 3.2. A multiplier costs about nine cells per bit-product here,
because the library has no full-adder cell, so the 32,675 bit-products of the
small build alone come to about 290,000 cells. Of the settings we tried on fe
alone, Booth encoding in Yosys saved 15% of the cells, but the flow can only
apply it in a flat run, and a flat run does not finish in ABC on this machine.

=========================================================  ======================  ==============
figure                                                     target                  result
=========================================================  ======================  ==============
cells without mapping buffers, small build, limit 250,000  make synth BUILD=small  730,629
SRAM macros, small build                                   make synth BUILD=small  42
register-to-register setup slack, ideal wires, small       make synth BUILD=small  +0.737 ns
cells without mapping buffers, large build, limit 400,000  make synth BUILD=large  944,118
register-to-register setup slack, ideal wires, large       make synth BUILD=large  -0.907 ns
register-to-register setup slack after resizing, small     make place BUILD=small  not finished
routed nets, DRC count, slack per corner                   make pnr BUILD=small    not run
=========================================================  ======================  ==============

The register-to-register rows count the SRAM macros as registers. For the large
build we ran ``sta_synth.tcl`` by hand, as ``make synth`` runs it, on a netlist of
``make synth BUILD=large`` of the present RTL. With the 54 macros and their 108
port clocks included, the worst register-to-register slack is -0.907 ns on the
path from ``chain_mask`` to the combiner's W write data, and the worst of all paths
is also -0.907 ns. The worst path that starts at a macro fails by -0.026 ns, from
the read data of ctl's tone-map macro to ``o_prdata`` (an output port, so not a
register-to-register path), and the worst path that ends at a macro has +1.997
ns. ``make synth BUILD=large`` therefore fails on its slack.

``make synth BUILD=small`` also times the netlist at the slow corner, with ideal
wires and with the ABC buffers still in place, which makes every long path
slower than it will be after placement. The worst setup slack is -6.126 ns, and
it is a register path, not one from ``i_rst_n``. We grouped the endpoints with
OpenSTA on the same netlist. Only 755 register endpoints have less than 2 ns of
slack, and they lie in eq (301), det (265), est (141), sync (34), ctl (12) and fe
(2). The worst of each failing group is below, with the cells on the path other
than buffers.

=======================================  ===========================================  ========  =====
endpoint                                 start point                                  slack     cells
=======================================  ===========================================  ========  =====
``u_eq/u_solve/u_comb/w2_m[0][32]``      ``u_eq/u_solve/u_beats`` macro, ``B_DOUT``   -6.126    54
``u_est/u_moment/ma_sp_lo[21]``          ``u_est/u_acc/u_bank_hi`` macro, ``A_DOUT``  -2.146    54
``u_det/b2_c_im_r[31]``                  ``u_det/b1_x16_r[17]``                       -1.857    52
``u_eq/u_solve/e1_t[0][30]``             ``u_eq/u_solve/u_beats`` macro, ``B_DOUT``   -1.297    48
``u_sync/lw_group_r[25]``                ``u_ctl/u_tables/select_r[0]``               -0.110    82
=======================================  ===========================================  ========  =====

The FFT and the library blocks have at least 5.3 ns of slack in the same run:
fft 5.950 ns (the product stage of the stage-6 twiddle multiplier, 38 cells),
the dividers 5.322 ns and the CORDICs 7.509 ns.

``make place BUILD=small`` was started on this netlist with the timing-driven
and routability-driven modes of global placement turned off
(``GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0``) to save time. Its floorplan
removed 344,630 ABC buffers and inserted 62,420 tie-high and 5,571 tie-low
cells, one tie-high for the reset pin of almost every flop, because the library
has no flop without a reset pin. After 20 minutes the run was still in the floorplan
step, in the flow's metric report, and we stopped it to free its cores for the
large build's synthesis, so it gives no slack after resizing. The configuration
now skips those metric reports (``SKIP_REPORT_METRICS``).

``make synth BUILD=large`` was started on the same RTL after that. After 21
minutes it had passed both coarse passes and was mapping the third of its 82
modules in ABC, and it was stopped there, so it gives no figure. ``make place
BUILD=small`` was then started on the merged RTL, synthesis included, and had not
reached placement when this revision was made. Its synthesis on the merged RTL
gave 907,616 cells without the 364,797 mapping buffers, 38 macros, 19.46 mm2
and the same worst slack of -6.126 ns, with eq at 280,882 cells, est at 156,494
and pilot at 52,279. The table above is that of the earlier run.

These figures are from the RTL before the pipeline stages of eq, det, est and
sync and before est's rotated LS weights. The stages take the register after
every macro read that fed arithmetic in eq's solve, its data pass and its LMS
update, and in est's moments, split det's products from their sums and its
magnitude of C over two clocks, and register the configuration and template in
sync, which covers the five failing paths of the table. The design has not been
synthesized again since, so no slack says whether they now pass.

``make place BUILD=small`` was started a second time on the merged RTL of the
synthesis above, continuing from its netlist. The floorplan removed 363,399 ABC
buffers and 27,274 unused instances, inserted 71,253 tie-high and 8,633 tie-low
cells, and took a die of 6,956 um square at 40% utilization. The global placement
without the I/O pins took about 30 minutes. The full global placement then entered
its first timing-driven repair of 964,172 nets and was still in it after 95
minutes when this revision was made, so the run gives no slack.

Products
--------

We count what the RTL asks for with a quick Yosys pass rather than a synthesis:
``read_slang`` with the build's parameters and ``rtl/sources.f``, then
``hierarchy -top fgr_top; proc; opt -fast; wreduce; opt_clean``, and for every
``$mul`` cell the product of its two operand widths (its bit-products). read_slang
flattens the design, so each product is given to the file of its ``src``
attribute, and every instance of ``fgr_cmult`` counts under that file. The pass
takes about two minutes.

The first column is the count before the units were made smaller, the second the
count before the LMS, smoothing and carrier loop were added, and the last two
are this revision.

============================  ==============  ==============  ==============  ==============
file                          large, first    large, before   large, now      small, now
============================  ==============  ==============  ==============  ==============
fgr_eq_solve (solve)          27,025          3,952           3,952           1,976
fgr_eq_comb (solve)                           9,384           9,384           4,692
fgr_eq_inv (solve)                            737             737             737
fgr_eq_apply (data pass)      5,280           5,280           4,994           4,994
fgr_eq_lms and fgr_eq_err                                     1,468           1,468
fgr_eq_out                                                    160             160
fgr_est (all files)           7,040           3,584           4,072           4,072
fgr_pilot                     4,986           3,398           3,558           2,644
fgr_demap                     3,496           1,752           1,752           1,752
fgr_cmult (all instances)     5,376           4,244           4,244           3,036
fgr_sync (all files)          4,650           1,137           1,137           369
fgr_det                       3,648           2,960           3,288           3,288
fgr_cfo_bins                  3,344           2,452           2,452           2,452
fgr_cordic (all instances)    2,448           0               0               0
fgr_fe                        2,336           2,128           2,128           2,128
fgr_fft, fgr_cfo, fgr_ctl     905             1,193           1,193           1,193
whole design                  70,534          42,201          44,519          34,961
============================  ==============  ==============  ==============  ==============

The back end (est, eq with its solve, pilot and demap, without their fgr_cmult
instances) went from 47,827 to 28,087 bit-products in the large build, and the
LMS, the image rotation and the drift ramp bring it to 29,589, and the rotated LS
weights of est (its four shared products widened to 21 x 18) to 30,077, against the
15,000 that it must reach. This is a miss, listed in the README. The LMS update and its error take 1,468, and forming the data
pass and the turned terms from three multiplies per complex product saved 1,278.
The solve runs at two clocks per estimate beat
with four chains and four with one. It cannot take longer with four chains,
because est streams its beats without a gap and the first data symbol at N = 64,
cp = 8 with a full map follows the last beat by about 75 clocks. The twelve
products of est's pair moments stay in one stage, because pairs complete on
consecutive clocks in the FFT's bit-reversed order, and they also form the
smoothed ratio's products, since the two never run at once.

The same pass gives 72,309 flop bits in the large build (73,779 before) and
818,828 bits in arrays (691,442 before). The increase is the solve's 1024 x 141
beat buffer, which holds est's stream while the solve runs behind it.

Area rebuild
------------

The area rebuild (the architecture's section on area and sharing) replaced every
pipelined divider with the reciprocal or the iterative divider, moved the
per-burst and per-symbol angles to iterative CORDICs, registered the derotator
after every second micro-rotation, put the tone maps and schedules into RAM, cut
the solve's and the data pass's operands to 18 bits and shared the small build's
data pass over four clocks per beat. The quick count of the rebuilt RTL is below,
with each file's products and flop bits. The counting method is the one of the
previous section, and arrays kept as memories are not in the flop column.

================================  ============  ============  ============  ============
files                             large, mul    large, flops  small, mul    small, flops
================================  ============  ============  ============  ============
eq (all files)                    14,798        9,110         7,565         6,852
est (all files)                   3,856         6,954         3,856         5,218
fgr_recip and fgr_recip_mul       2,322         1,311         2,322         1,297
fgr_pilot                         3,558         1,796         2,644         1,660
fgr_demap                         1,752         538           1,752         538
fgr_cmult (FFT twiddles)          4,244         676           3,036         486
sync (all files)                  1,137         11,692        369           6,422
fgr_det                           3,288         2,185         3,288         2,179
fgr_fe                            2,128         1,781         2,128         1,771
fgr_cfo and fgr_cfo_bins          1,417         2,341         1,417         1,837
fgr_ctl (all files)               288           5,807         288           5,607
fgr_cordic and fgr_cordic_iter    0             3,450         0             3,410
fgr_div_iter                      0             550           0             550
fgr_fft (all files)               512           1,489         512           1,188
other                             0             2,045         0             1,841
whole design                      39,300        51,725        29,177        40,856
================================  ============  ============  ============  ============

The whole design went from 44,519 to 39,300 bit-products in the large build and
from 34,961 to 29,177 in the small build, and from 85,763 to 51,725 and from
63,258 to 40,856 flop bits. Both builds still miss their budgets (28,000 and
40,000 in the large build, 14,000 and 22,000 in the small build). The README's
known issues list what is left.

``make synth BUILD=small`` on the revision before the rebuild gave 953,877 cells
without the 366,382 mapping buffers and 40 macros, with eq at 280,994 and est at
202,787 cells. Its worst setup slack at the slow corner with ideal wires was
-3.603 ns, on an APB read from ``i_paddr`` through the old tone-map tables to
``o_prdata``, which the tables in RAM replace. The run took 2 hours and 21 minutes
on a loaded machine. The first synthesis of the rebuilt RTL stopped in Yosys
because eq's quarter-wave phasor table of 257 words became a ROM of 512 words,
over the flow's limit of 4,096 bits for an inferred memory. The table now has 256
words and gives the quarter point as a constant, and the second run finished
(Yosys took 30 minutes).

=========  =========  =========  ======  ===========  ===========
unit       cells      buffers    macros  area (mm2)   limit
=========  =========  =========  ======  ===========  ===========
eq         176,829    24,472     21      4.37         45,000
est        154,611    46,022     16      4.02         35,000
ctl        92,141     15,065     2       1.70         30,000
sync       68,949     44,547     1       1.45         25,000
det        52,968     50,590     0       1.32         18,000
fe         40,761     35,413     0       1.07         15,000
fft        62,986     3,312      2       1.07         32,000
cfo        59,215     9,549      0       0.77         20,000
pilot      51,965     9,623      0       0.68         10,000
demap      20,275     1,074      0       0.22         10,000
total      780,702    239,667    42      16.66        250,000
=========  =========  =========  ======  ===========  ===========

The rebuilt small build has 780,702 cells without mapping buffers
(``make synth BUILD=small``), against 953,877 before the rebuild and a limit of
250,000, and every unit is still over its limit. eq and est lost about a third,
while ctl grew by 16,378 cells, because its tables in the small build are below the
macro threshold and are built from flops behind the RAM wrapper, with the valid
flops and region counts beside them. The worst setup slack at the slow corner with
ideal wires is -2.171 ns, on the APB read from ``i_paddr`` to ``o_prdata``. That
path is combinational between the half-clock input and output delays of the
constraints, so it cannot meet them at any logic depth and needs a registered read
or different port delays.

Narrower front end and control
------------------------------

The second round narrowed fe, det and the small build's pilot, shared their
multipliers over the small build's four-clock sample period, rewrote
fgr_ctl_slot with one register and a short priority per field, stored the
schedule entries in 15 bits, gave CFG and TEMPLATE an active and a shadow copy
instead of a bank select, and registered the APB read data. The quick count of
this revision is below, with the same method as above.

================================  ============  ============  ============  ============
files                             large, mul    large, flops  small, mul    small, flops
================================  ============  ============  ============  ============
eq (all files)                    14,798        8,777         7,565         6,519
est (all files)                   3,856         6,846         3,856         5,011
fgr_recip and fgr_recip_mul       2,322         1,269         2,322         1,255
pilot (all files)                 3,558         1,837         1,032         2,154
fgr_demap                         1,752         493           1,752         493
fgr_cmult (FFT twiddles)          4,244         676           3,036         486
sync (all files)                  1,137         11,705        369           6,675
fgr_det                           1,656         4,673         756           2,585
fgr_fe                            2,128         1,674         544           1,428
fgr_cfo and fgr_cfo_bins          1,417         2,261         1,417         1,752
fgr_ctl (all files)               288           5,797         288           4,973
CORDICs and their stages          0             3,439         0             3,399
fgr_div_iter                      0             549           0             549
fgr_fft (all files)               512           1,487         512           1,184
other                             0             382           0             382
whole design                      37,668        51,865        23,449        38,845
================================  ============  ============  ============  ============

The whole design went from 39,300 to 37,668 bit-products in the large build and
from 29,177 to 23,449 in the small build. The flop bits are 51,865 and 38,845.
Both builds still miss their budgets. det's products now have operands of at
most 18 bits, fe's products never had more (the rule it broke was several
multiplies in one stage), and the large build's pilot keeps its whole products
because the 17-bit pieces add 27 clocks to its pilot phase.

``make synth BUILD=small`` on this revision gave the table below. Yosys took 24
minutes on a loaded machine.

=========  =========  =========  ======  ===========  ===========
unit       cells      buffers    macros  area (mm2)   limit
=========  =========  =========  ======  ===========  ===========
eq         175,313    23,493     21      4.34         45,000
est        158,167    45,974     16      4.04         35,000
ctl        69,377     7,809      2       1.35         30,000
fft        63,197     3,279      2       1.07         32,000
sync       60,406     13,465     1       1.01         25,000
cfo        61,690     9,626      0       0.79         20,000
pilot      49,823     2,888      0       0.59         10,000
det        26,335     7,502      0       0.42         18,000
fe         24,564     1,351      0       0.31         15,000
demap      20,374     1,104      0       0.23         10,000
total      709,248    116,491    42      14.16        250,000
=========  =========  =========  ======  ===========  ===========

The small build has 709,248 cells without mapping buffers against 780,702 in
the first round and a limit of 250,000, and every unit is still over its limit,
from 1.5 times (det) to 5.0 times (pilot). fe went from 40,761 to 24,564,
det from 52,968 to 26,335 and ctl from 92,141 to 69,377 cells. With the ABC
buffers still in place and ideal wires, the worst register-to-register setup
slack at the slow corner is +0.614 ns (``u_sync/cfg_r`` to
``u_sync/u_lead/lw_group_r``), so no register path of the small build fails.
The worst path of all is -1.318 ns, from ``i_paddr`` through the decode of an
APB write to ``cut_need_r`` of a burst slot, inside the input delay of half a
period. Decoding the write address in the setup phase, as the read already
does, is not built.

``make synth BUILD=large`` ran to the end for the first time, on the revision
before this round (930,329 cells without mapping buffers, Yosys 70 minutes) and
again on this revision (Yosys 33 minutes). The table gives this revision, with
the previous round's cells beside it.

=========  =========  =========  ======  ===========  ==============
unit       cells      buffers    macros  area (mm2)   previous round
=========  =========  =========  ======  ===========  ==============
eq         247,166    129,970    22      8.36         247,742
est        167,884    49,030     16      6.41         165,299
sync       110,509    66,329     4       3.24         112,461
fft        84,496     4,473      8       2.57         84,262
ctl        54,350     5,721      4       1.32         55,658
fe         45,161     39,185     0       1.16         48,041
det        46,385     45,031     0       1.16         72,000
cfo        64,759     10,808     0       0.86         63,426
pilot      65,423     9,596      0       0.82         60,849
demap      20,581     1,067      0       0.23         20,589
total      906,716    361,210    54      26.13        930,329
=========  =========  =========  ======  ===========  ==============

The large build has 906,716 cells without mapping buffers against its limit of
400,000. Its worst register-to-register setup slack at the slow corner with ideal
wires is -3.562 ns, in eq's data pass. With four lanes, the sum of each lane's
products, the shift by the entry's exponent, the sum over the chains and the
accumulation of the two output rows take one stage from the product register
``u_eq/u_apply/pr`` to ``acc_re_r`` and ``acc_im_r`` (86 bits). A register after
the lane sums would split it, and it is not built. In the previous round the same
path failed by -3.438 ns, and paths from ctl's bank-select flop into eq's
combiner failed by up to -5.136 ns. CFG and TEMPLATE no longer pass through the
bank select, and the ten worst register paths of this revision are all in the
data pass.

Layout
~~~~~~

``make pnr BUILD=small`` was started on the netlist of the first round (the
780,702-cell synthesis above, whose RTL differs from this revision by this round's
changes) with the run-time options of ``syn/config.mk``. It is the first layout
run of the rebuilt RTL. The floorplan took 15 minutes and removed 238,183 ABC
buffers, the global placement 47 minutes without and 42 minutes with the I/O pins,
and the placement with resizing 40 minutes, which inserted 54,742 buffers in
12,243 nets and resized 803 cells, at a peak of 5.0 GB. The detailed placement
took 27 minutes and the clock tree 10 minutes (55,710 register sinks and 84
macro clock pins, 5,217 clock nets, no timing repair). Global routing was still
in its pin access when this revision was made, so the run gives no slack after
routing, no DRC count and no clock skew yet.

The report script of ``make place`` (``report_place.tcl``), run through the
flow on the resized placement while the layout went on, stopped after 55 minutes
with a segmentation fault in OpenROAD after loading the design and before its
first report, so there is no register-to-register slack after placement either.

Pipelined data pass and setup-phase decode
------------------------------------------

Two failing paths of the previous synthesis were cut in the RTL:

- eq's data pass now sums each lane's products, shifts them by the entry's
  exponent, sums the rows and accumulates them in separate stages (two more
  clocks), and the large build sums its rows from the fixed map of lanes 0 and 1
  to row 0 and lanes 2 and 3 to row 1. The solve gained a register after the Gram
  sums, after the weight shift and for the combiner's product bit length (three
  clocks), the LMS one between its step and its bound (one clock), and the error
  turn one between its products and their sums (one clock). The arithmetic is
  unchanged.
- fgr_ctl_regs decodes an APB write in its setup phase and holds its target,
  data and strobes in flops for the access phase, so no APB input reaches the
  sequencer in the clock of the write (``doc/interface.rst``).

``make synth BUILD=small`` on the merged RTL gave the table below.

=========  =========  =========  ======  ===========  ===========
unit       cells      buffers    macros  area (mm2)   limit
=========  =========  =========  ======  ===========  ===========
eq         187,359    25,603     21      4.53         45,000
est        158,909    46,117     16      4.04         35,000
ctl        70,629     7,915      2       1.36         30,000
fft        63,036     3,295      2       1.07         32,000
cfo        62,187     9,727      0       0.80         20,000
sync       60,788     12,847     1       1.03         25,000
pilot      50,214     2,890      0       0.59         10,000
fe         28,927     8,017      0       0.45         15,000
det        28,133     8,049      0       0.44         18,000
demap      20,445     1,072      0       0.23         10,000
total      730,629    125,532    42      14.53        250,000
=========  =========  =========  ======  ===========  ===========

The cells grew from 709,248 to 730,629. eq's new stages add about 12,000, fe's
DC tracker on every chain with its window after a gain step about 4,400, det's
idle floors about 1,800 and ctl's setup-phase decode about 1,300. Every path of
the small build meets 12.5 ns at the slow corner with ideal wires: the worst
register-to-register slack is +0.737 ns and the worst of all paths +0.551 ns
(``i_rst_n`` to ``o_prdata``, inside the output delay of half a period). The
APB path to ``cut_need_r`` that failed by -1.318 ns is gone.

``make synth BUILD=large`` on the merged RTL gave the table below, with the
previous revision's cells beside it.

=========  =========  =========  ======  ===========  ==============
unit       cells      buffers    macros  area (mm2)   previous
=========  =========  =========  ======  ===========  ==============
eq         259,232    133,499    22      8.80         247,166
est        168,851    49,172     16      6.41         167,884
sync       111,708    66,420     4       3.32         110,509
fft        84,244     4,411      8       2.57         84,496
pilot      65,913     9,572      0       0.82         65,423
cfo        65,017     10,530     0       0.85         64,759
fe         59,416     52,932     0       1.53         45,161
ctl        55,455     5,807      4       1.33         54,350
det        54,010     52,085     0       1.37         46,385
demap      20,270     1,060      0       0.22         20,581
total      944,118    385,488    54      27.23        906,716
=========  =========  =========  ======  ===========  ==============

The data pass no longer fails. Its path of -3.562 ns is split, and on an
intermediate revision (before the fixed row map and the last changes of det and
fe) the worst register path was -0.445 ns, on the same start point as below. On the merged RTL the worst register-to-register setup slack at the
slow corner with ideal wires is -0.907 ns, from ``u_ctl/u_tables/o_cfg[128]``
(a bit of ``chain_mask``) through the combiner to its W write data
``u_eq/u_solve/u_comb/o_w_wdata``. The chain mask reaches the combiner's last
stage without a register of its own in eq. A copy of the mask registered in eq
(it changes only at a bank swap) would cut the path, and it is not built. Every
other register path of the ten worst lies on the same start point.

Early ends, phase and saturation count
--------------------------------------

The flush of fft and eq, est's scaled noise, the pilot phase, the phase of maps
without pilots, fe's gated DC tracker, det's three-part CW term, sync's search
tests and ctl's count of saturated samples before the timing report changed every
unit but demap. ``make synth`` of both builds on this RTL, before a last change
that gates the write of one register of cfo, gave the table below, with the
macro clock pins counted as register start points (``syn/sta_synth.tcl``).

=========  =========  =========  ======  =========  =========  ======
unit       small      buffers    macros  large      buffers    macros
=========  =========  =========  ======  =========  =========  ======
eq         192,806    27,173     21      264,453    133,872    22
est        160,021    46,216     16      171,218    49,594     16
ctl        83,717     9,396      2       71,180     7,651      4
sync       65,264     13,921     1       115,100    70,486     4
fft        63,908     3,307      2       85,188     4,511      8
cfo        62,875     9,729      0       65,463     10,729     0
pilot      48,950     2,868      0       56,409     3,261      0
det        29,400     8,434      0       55,266     53,104     0
fe         29,296     7,882      0       61,872     55,378     0
demap      20,512     1,077      0       20,294     1,087      0
total      756,751    130,003    42      966,445    389,673    54
=========  =========  =========  ======  =========  =========  ======

The small build meets 12.5 ns at the slow corner with ideal wires (+0.611 ns
register to register, +0.552 ns on all paths), so ``make synth BUILD=small``
passes. The large build misses it by 0.642 ns on the chain-mask path into eq's
combiner described above, so ``make synth BUILD=large`` fails. Outside the
combiner's W write data only ``o_prdata[0]`` misses, by 0.001 ns inside its output
delay of half a period, and every register endpoint has positive slack.

A first synthesis of this round failed by 7.5 ns (small) and 10.7 ns (large) on
the count of saturated samples before the timing report, which summed 32 entries
of a per-sample history in one clock. The count now takes the difference of a
running count and its value at the first counted sample time, read a clock
earlier, and gives the same result in the same clock. ctl grew from 70,629 to
83,717 cells in the small build, most of it in that history (2,322 flops).

Timing withdrawal, offset blocker and LMS delay memory
------------------------------------------------------

The latest revision changed only sync (the early window's decision points).
``make synth`` of both builds on this RTL gave the table below.

=========  =========  =========  ======  =========  =========  ======
unit       small      buffers    macros  large      buffers    macros
=========  =========  =========  ======  =========  =========  ======
eq         209,818    28,285     25      273,755    134,700    29
est        161,484    46,910     16      171,036    50,250     16
ctl        88,306     15,801     2       75,753     14,306     4
sync       66,508     44,050     1       118,773    76,198     4
fft        63,829     3,334      2       85,292     4,517      8
cfo        63,668     9,815      0       66,060     10,852     0
pilot      48,872     2,857      0       55,984     3,262      0
det        37,770     10,609     0       64,630     61,134     0
fe         29,296     7,882      0       61,968     55,420     0
demap      20,468     1,067      0       20,546     1,085      0
total      790,021    170,610    46      993,799    411,724    61
=========  =========  =========  ======  =========  =========  ======

The small build meets 12.5 ns at the slow corner with ideal wires (+0.490 ns on
all paths and register to register), so ``make synth BUILD=small`` passes. Each
group pair of sync's shared tap sums has its own registered turn
bits, so no select fans out over all the tap multiplexers. The large build meets
it by 0.017 ns on the chain-mask path into eq's combiner (``o_cfg`` of ctl's tables
to ``o_w_wdata`` of ``u_comb``), which missed by 0.027 ns on the revision before with
the same eq and ctl. A change elsewhere in the design moved that path by 0.044 ns, so
its margin is not one to rely on. eq takes 29 SRAM
macros in the large build and 25 in the small build, against 22 and 21 before its
LMS delay memory and update queues were sized for every entry.
