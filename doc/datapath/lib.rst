Library modules
===============

The library holds the RAM wrappers, the FIFO and the three arithmetic blocks that
the units share. Every module resets its control state with the synchronous
active-low ``i_rst_n`` (the RAM wrappers have no reset). The arithmetic blocks
also reset their pipeline data, so every output is known from the first clock
after reset. All of them accept one input per clock, and each result leaves
exactly ``LATENCY`` clocks after its input with its ``i_tag`` unchanged.

=============  ===================================  =========================
module         LATENCY (clocks, input to output)    default parameters
=============  ===================================  =========================
fgr_ram_1p     1 (address to read data)             DEPTH 256, WIDTH 32
fgr_ram_2p     1 on each port                       DEPTH 256, WIDTH 32
fgr_fifo       see below                            WIDTH 32, DEPTH 8
fgr_cordic     ITER + 3 (17 by default)             DATA_W 18, ANGLE_W 16,
                                                    ITER 14
fgr_div        Q_W + 2 (18 by default)              NUM_W 32, DEN_W 32,
                                                    Q_W 16, FRAC 12
fgr_cmult      2                                    A_W 16, B_W 16, OUT_W 16,
                                                    SHIFT 15
=============  ===================================  =========================

In the formulas below, ``>>>`` is an arithmetic right shift, which rounds toward
minus infinity, and ``sat_W(v)`` clamps v to the range of a W-bit signed number,
-2^(W-1) to 2^(W-1)-1.

RAM wrappers
------------

``fgr_ram_1p`` has one read/write port and ``fgr_ram_2p`` has two independent
read/write ports (A and B) on one clock. A port does nothing while its enable is
low, and its read data then holds. With the enable high and the write enable low
the word at the address appears on the read data one clock later. With both high
the word is written and the read data of the next clock is the old content of that
address.

The 2-port wrapper forbids a write on one port in the same clock as any access to
the same address on the other port, because the SRAM macros have no collision
logic. An assertion stops the simulation when it happens, so the outcome is never
defined. Addresses at or above DEPTH are also caught by an assertion.

Arrays of fewer than 4,096 bits are always flops. When the define
``FGR_SRAM_MACROS`` is set (synthesis and the ``ram_macro`` test) an array of
4,096 bits or more is built from IHP SG13G2 SRAM macros, tiled by depth and width. The
macro is chosen as follows, and depth tiles use the top address bits with a
registered select on the read data.

==========  =============  ===================================================
wrapper     data width     macro
==========  =============  ===================================================
1-port      up to 16       RM_IHPSG13_1P_{256,512,1024,4096}x16
1-port      17 to 32       RM_IHPSG13_1P_{256,512,1024}x32
1-port      over 32        RM_IHPSG13_1P_{256,512,1024,2048}x64, width tiles
2-port      up to 16       RM_IHPSG13_2P_{256,512,1024}x16
2-port      over 16        RM_IHPSG13_2P_{256,512,1024}x32, width tiles
==========  =============  ===================================================

The smallest macro depth that holds DEPTH is used, and deeper arrays use several
macros of the largest depth. In the 2-port wrapper, a few words past a whole
number of macro rows (at most 1,024 bits, for example 1028 × 128 or 257 × 32) are
kept in a flop row instead of a further row of macros. That row behaves like a
macro port and also holds its read data on a write. The ``*_DLY`` pins are tied to 1 as the datasheet
requires, the bit masks are all ones and the BIST pins are tied inactive.

Note that a macro cannot return the old word on a write. On the macro path the
read data after a write clock holds the last word read instead. A unit must not
use the read data of a write clock if it is meant for both builds.

The behavioural models of the macros in ``rtl/lib/sram`` are for simulation only.
They implement read, write and write-through as the datasheets give them, hold the
output on a write without read enable, and stop on a port collision or an active
BIST enable.

FIFO
----

``fgr_fifo`` is a first-word fall-through FIFO. ``o_rdata`` shows the oldest word
while ``o_empty`` is low, and ``i_pop`` removes it at the clock edge. A push and a
pop in the same clock are allowed at any fill level, also when the FIFO is full.
A push while full without a pop, and a pop while empty, are errors caught by
assertions. While the FIFO is empty ``o_rdata`` reads zero in the flop version.

=====================  =====================================================
storage                behaviour
=====================  =====================================================
DEPTH·WIDTH <= 4,096   Flops. A word pushed in clock t is on ``o_rdata`` in
                       clock t+1. ``o_count`` is the number of words held and
                       ``o_empty`` is ``o_count == 0``.
DEPTH·WIDTH > 4,096    ``fgr_ram_2p`` with a two-word output queue. A word
                       pushed into an empty FIFO is on ``o_rdata`` in clock t+3.
                       ``o_count`` includes words on their way to the output, so
                       ``o_empty`` can be high while ``o_count`` is not zero.
                       One pop per clock is sustained.
=====================  =====================================================

``o_full`` is ``o_count == DEPTH`` in both versions, and DEPTH need not be a power
of two.

CORDIC
------

``fgr_cordic`` rotates (``i_vector`` = 0) or vectors (``i_vector`` = 1) one input
per clock. Angles are two's complement with a full turn of 2^ANGLE_W, so they wrap
and are never saturated. The data path carries GUARD = 4 extra fraction bits on x
and y and ZG = 4 extra fraction bits on the angle.

Formats
~~~~~~~

=========  ==============================  ======================================
name       width                           meaning
=========  ==============================  ======================================
x, y       XW = DATA_W + 6, signed         input << 4
z          ZW = ANGLE_W + 4, signed        angle << 4, wraps modulo 2^ZW
A(i)       ZW                              round(atan(2^-i) / 2π · 2^ZW)
KINV       18, signed                      round(2^17 · prod over i < ITER of
                                           1 / sqrt(1 + 2^-2i))
=========  ==============================  ======================================

For the defaults, A(0..13) = 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
652, 326, 163, 81, 41, 20 and KINV = 79594. Rounding here is to the nearest
integer (the values are never ties). A longer ITER continues the same formula
(A(14) = 10, A(15) = 5).

Steps
~~~~~

1. Input (clock 1). x = i_x << 4, y = i_y << 4. The quarter turn Q is 2^(ZW-2).

   - Rotation: z = i_z << 4. When the top two bits of i_z are 01, (x, y) becomes
     (-y, x) and z becomes z - Q. When they are 10, (x, y) becomes (y, -x) and z
     becomes z + Q. Otherwise nothing changes.
   - Vectoring: i_z is ignored. When i_x < 0 and i_y >= 0, (x, y) becomes (y, -x)
     and z = Q. When i_x < 0 and i_y < 0, (x, y) becomes (-y, x) and z = -Q.
     Otherwise z = 0.

2. Micro-rotations i = 0 to ITER-1 (one clock each). The direction is up when
   z >= 0 in rotation and when y < 0 in vectoring. Up gives
   x' = x - (y >>> i), y' = y + (x >>> i), z' = z - A(i). Down gives
   x' = x + (y >>> i), y' = y - (x >>> i), z' = z + A(i). x and y never overflow
   XW bits.

3. Gain (one clock). px = x · KINV and py = y · KINV, exact. KINV is a constant, so
   each product is built as a sum of shifted copies of x, one per digit of its
   signed-digit form (seven digits for 79594), and no multiplier is needed.

4. Output (one clock). o_x = sat_DATA_W((px + 2^20) >>> 21), and the same for
   o_y from py, which rounds half up. o_z = ((z + 8) >>> 4) modulo 2^ANGLE_W.

In rotation o_x, o_y is the input turned by +i_z (counter-clockwise) at the same
magnitude, and o_z is the small residual angle. In vectoring o_z is
atan2(i_y, i_x), o_x is the magnitude and o_y is near zero. A magnitude of
2^(DATA_W-1) or more saturates o_x, so a caller that needs the magnitude keeps its
inputs within that circle.

Accuracy
~~~~~~~~

``make test TEST=cordic`` compares every result with a bit-exact model of the
steps above and measures the error against real arithmetic for inputs of at
least 2^(DATA_W-3) in magnitude.

==========================================  ===============  ===============
measured on 35,000 results (seed 1)         DATA_W 18,       DATA_W 24,
                                            ITER 14          ITER 16
==========================================  ===============  ===============
vectoring angle error, angle LSB            1.89             0.92
vectoring magnitude error, LSB              0.90             not measured
rotation error as an angle, angle LSB       1.48             0.48
==========================================  ===============  ===============

Divider
-------

``fgr_div`` computes

   q = sign(num) · floor(abs(num) · 2^FRAC / d), d = max(den, den_min, 1)

and saturates it to ±(2^(Q_W-1) - 1). ``i_num`` is signed, ``i_den`` and
``i_den_min`` are unsigned. The quotient is truncated toward zero, so
-7 / 2 gives -3 with FRAC = 0. ``o_sat`` is set exactly when
floor(abs(num) · 2^FRAC / d) > 2^(Q_W-1) - 1. The most negative Q_W-bit value is
never produced.

The pipeline is one input clock (abs(num) and d), one clock that compares
abs(num) · 2^FRAC with d · 2^(Q_W-1) for saturation, Q_W-1 restoring stages that each
decide one quotient bit from the most significant down, and one clock that applies
the sign and the saturation.

A stage that decides bit j only needs the part of the remainder above bit j, which is
below 2·d whenever the quotient does not saturate. Each stage therefore compares and
subtracts DEN_W + 1 bits, and the dividend bits below j wait in a shift register
until their stage. When the quotient saturates the stages may lose high bits, but
their result is replaced by the saturated value.

``make test TEST=div`` checks every quotient against integer division in the
testbench, for the default shape and for three more given
as (NUM_W, DEN_W, Q_W, FRAC): (40, 24, 18, 14), (32, 16, 25, 8) and (2, 34, 28, 44).

Complex multiplier
------------------

``fgr_cmult`` computes p = a · b, or p = a · conj(b) when ``i_conj_b`` is set, and
returns

   o_re = sat_OUT_W((Re p + 2^(SHIFT-1)) >>> SHIFT)

and the same for o_im, which rounds half up. With SHIFT = 0 no rounding term is
added. ``o_sat`` is set when either part was clamped. The products are formed in
the first clock from the input ports and registered, so the caller should drive
the inputs from registers. The sums, rounding and clamp take the second clock.

Three multiplies are used instead of four. With c = conj(b) when ``i_conj_b`` is
set and c = b otherwise, the first clock forms

   k = a_re · (c_re + c_im), m1 = c_im · (a_re + a_im), m2 = c_re · (a_im - a_re)

and the second takes Re p = k - m1 and Im p = k + m2. Each pre-add widens one
operand by a bit, and the results are exact.

``make test TEST=cmult`` checks every product for the default shape and for
(18, 12, 20, 10) and (8, 8, 12, 0) as (A_W, B_W, OUT_W, SHIFT).
