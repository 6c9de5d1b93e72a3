Library modules
===============

The library holds the RAM wrappers, the FIFO and the arithmetic blocks that the
units share. Every module resets its control state with the synchronous
active-low ``i_rst_n`` (the RAM wrappers have no reset). The arithmetic blocks
also reset their pipeline data, so every output is known from the first clock
after reset. Each result leaves exactly ``LATENCY`` clocks after its input with
its ``i_tag`` unchanged. All of them accept one input per clock, except the
iterative divider and CORDIC, which hold one input at a time behind ``o_ready``.

===============  ===================================  =========================
module           LATENCY (clocks, input to output)    default parameters
===============  ===================================  =========================
fgr_ram_1p       1 (address to read data)             DEPTH 256, WIDTH 32
fgr_ram_2p       1 on each port                       DEPTH 256, WIDTH 32,
                                                      A_READ 1, B_WRITE 1
fgr_fifo         see below                            WIDTH 32, DEPTH 8
fgr_cordic       G + 3 (17 by default), G below       DATA_W 18, ANGLE_W 16,
                                                      ITER 14,
                                                      ROTATIONS_PER_STAGE 1
fgr_cordic_iter  G + 3 (17 by default), G below       DATA_W 18, ANGLE_W 16,
                                                      ITER 14,
                                                      ROTATIONS_PER_CLOCK 1
fgr_div_iter     R + 2 (10 by default), R below       NUM_W 32, DEN_W 32,
                                                      Q_W 16, FRAC 12,
                                                      BITS_PER_CLOCK 2
fgr_recip        4                                    DEN_W 32
fgr_recip_mul    3                                    NUM_W 32, Q_W 16,
                                                      FRAC 12, SHIFT_W 5
fgr_cmult        2                                    A_W 16, B_W 16, OUT_W 16,
                                                      SHIFT 15
===============  ===================================  =========================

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

Two parameters of ``fgr_ram_2p`` leave out what an instance never uses. With
``A_READ`` = 0 port A only writes and ``o_a_rdata`` is zero, and with ``B_WRITE``
= 0 port B only reads, and an assertion stops the simulation if it writes. Both
default to 1. Synthesis keeps the wrapper as a module of its own, so tied-off
inputs alone would leave the flop back end with a second write mux per bit and a
second read tree.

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
least 2^(DATA_W-3) in magnitude. The figures below come from the two benches
with one micro-rotation per stage, about 17,500 results each.

==========================================  ===============  ===============
measured with seed 1                        DATA_W 18,       DATA_W 24,
                                            ITER 14          ITER 16
==========================================  ===============  ===============
vectoring angle error, angle LSB            1.83             0.93
vectoring magnitude error, LSB              0.93             not measured
rotation error as an angle, angle LSB       1.51             0.44
==========================================  ===============  ===============

The same test runs (18, 14) with two micro-rotations per stage and (24, 16) with
three, and ``fgr_cordic_iter`` at (18, 14) with one and two rotations per clock
and at (24, 16) with three, each against the same model and with a reset in
mid-traffic.

Micro-rotations per stage
~~~~~~~~~~~~~~~~~~~~~~~~~

With ROTATIONS_PER_STAGE = r (1, 2 or 3), a register follows every r-th
micro-rotation and the last one, so step 2 takes G = ceil(ITER / r) clocks and
LATENCY is G + 3. The arithmetic is unchanged, and so are the results. At r = 2
and the defaults, LATENCY is 10.

Iterative CORDIC
~~~~~~~~~~~~~~~~

``fgr_cordic_iter`` has the ports of ``fgr_cordic`` and an ``o_ready`` output,
and gives the same results for the same DATA_W, ANGLE_W and ITER. It holds one
input at a time and applies ROTATIONS_PER_CLOCK = r micro-rotations to it per
clock (1 by default), with one shifter and one adder each for x and y per
rotation. Step 2 then takes G = ceil(ITER / r) clocks, and a last round with
fewer rotations left passes the spare steps through unchanged.

Both blocks build step 1 from ``fgr_cordic_pre`` and steps 3 and 4 from
``fgr_cordic_post``, so the two cannot drift apart. ``fgr_cordic_post`` loads
its data registers every clock in the pipelined block and only with a valid
result in the iterative one (``LOAD_ON_VALID``), where they otherwise hold.

An input is taken in a clock where ``i_vld`` and ``o_ready`` are both high. Its
result appears G + 3 clocks later, which is ITER + 3 at r = 1, as in the
pipelined block. ``o_ready`` is low from the clock after the input until G
clocks later, so the next input can be taken G + 1 clocks after the previous one
while the gain and output steps of the previous one finish. ``o_ready`` is also
low while ``i_rst_n`` is low and in the first clock after it.

Divider
-------

``fgr_div_iter`` computes

   q = sign(num) · floor(abs(num) · 2^FRAC / d), d = max(den, den_min, 1)

and saturates it to ±(2^(Q_W-1) - 1). ``i_num`` is signed, ``i_den`` and
``i_den_min`` are unsigned. The quotient is truncated toward zero, so
-7 / 2 gives -3 with FRAC = 0. ``o_sat`` is set exactly when
floor(abs(num) · 2^FRAC / d) > 2^(Q_W-1) - 1. The most negative Q_W-bit value is
never produced.

It decides BITS_PER_CLOCK quotient bits per clock and holds one division at a
time. An input is taken in a clock where both ``i_vld`` and ``o_ready`` are high,
and ``o_ready`` is low from the clock after that until the clock in which
``o_vld`` is high, when the next input can be taken. ``o_ready`` is also low
while ``i_rst_n`` is low and in the first clock after it.

=============  =========  ==================================================
port           width      meaning
=============  =========  ==================================================
i_vld          1          input valid, taken when ``o_ready`` is high
o_ready        1          no division in progress
i_num          NUM_W      numerator, signed
i_den          DEN_W      divisor, unsigned
i_den_min      DEN_W      divisor floor, unsigned
i_tag          TAG_W      passed to ``o_tag`` with the result
o_vld          1          result valid for one clock
o_q            Q_W        quotient q
o_sat          1          the quotient saturated
o_tag          TAG_W      tag of the input
=============  =========  ==================================================

With R = ceil((Q_W - 1) / BITS_PER_CLOCK) rounds, one clock registers abs(num)
and d, one clock compares abs(num) · 2^FRAC with d · 2^(Q_W-1) for saturation and
forms the first partial remainder, R clocks each make BITS_PER_CLOCK restoring
steps from the most significant quotient bit down, and the sign and the
saturation are applied as the last round is registered. When Q_W - 1 is not a
multiple of BITS_PER_CLOCK the first round also decides quotient bits above
Q_W - 2, which are zero unless the quotient saturates.

A step that decides bit j only needs the part of the remainder above bit j, which
is below 2·d whenever the quotient does not saturate, so each step works on
DEN_W + 1 bits and the dividend bits below j wait in a shift register. When the
quotient saturates the steps may lose high bits, but their result is replaced by
the saturated value.

A round makes its BITS_PER_CLOCK = b restoring steps at once. The partial
remainder with the round's other b - 1 dividend bits appended is below 2^b · d,
and it is compared with every multiple m · d, m = 1 to 2^b - 1, in parallel. The
largest m that fits is the round's b quotient bits and its difference is the new
remainder, which is exactly what b serial steps give. The multiples are formed
from shifted copies of d in the clock before the first round. One
(DEN_W + b)-bit subtraction and a select are then in series per clock. A pipelined
stage with one DEN_W + 1-bit subtraction left 5.3 ns of slack at 12.5 ns in
``make synth BUILD=small`` (doc/implementation.rst). The cost of more bits per
clock is 2^b - 1 subtractors. The pilot and EVM dividers use b = 1.

``make test TEST=div`` checks every quotient against integer division in the
testbench, with random gaps between inputs and a reset in mid-traffic, for six
shapes given as (NUM_W, DEN_W, Q_W, FRAC) at b bits per clock:

====================  ==  =======================================
shape                 b   note
====================  ==  =======================================
(32, 32, 16, 12)      2   default
(40, 24, 18, 14)      3
(32, 16, 25, 8)       2   divisor far narrower than the dividend
(2, 34, 28, 44)       4   reciprocal of a wide divisor
(32, 32, 16, 12)      1   one bit per clock
(2, 16, 13, 26)       1   the pilot's reciprocal
====================  ==  =======================================

Reciprocal
----------

``fgr_recip`` gives the reciprocal of an unsigned divisor as an 18-bit mantissa
and an exponent, at one input per clock. ``fgr_recip_mul`` multiplies a signed
numerator by that reciprocal and returns a saturated quotient. Together they
serve wherever a quotient is needed every clock or every few clocks, where the
iterative divider is too slow. The results are not those of ``fgr_div_iter``,
which is exact.

=============  =========  ==================================================
port           width      meaning
=============  =========  ==================================================
i_vld          1          input valid
i_den          DEN_W      divisor, unsigned
i_den_min      DEN_W      divisor floor, unsigned (tie to zero when unused)
i_tag          TAG_W      passed to ``o_tag`` with the result
o_vld          1          result valid, 4 clocks after ``i_vld``
o_mant         18         reciprocal mantissa M, unsigned, 2^17 <= M < 2^18
o_shift        SHIFT_W    exponent E, so that 1/d is about M · 2^-(E+18)
o_zero         1          max(den, den_min) was zero, and d = 1 was used
o_tag          TAG_W      tag of the input
=============  =========  ==================================================

SHIFT_W defaults to ceil(log2(DEN_W)). ``fgr_recip_mul`` takes ``i_num``
(signed, NUM_W), ``i_mant`` and ``i_shift`` from ``fgr_recip`` and ``i_tag``,
and returns ``o_q`` (signed, Q_W), ``o_sat`` and ``o_tag`` 3 clocks later. Its
SHIFT_W must match the reciprocal's, and Q_W must not exceed 35. The caller
delays the numerator by the 4 clocks of ``fgr_recip``, so a quotient takes 7
clocks from the divisor.

Reciprocal steps
~~~~~~~~~~~~~~~~

All values are integers. ``floor(log2 v)`` is the position of the leading one of v.

1. Floor and normalize (clock 1). d = max(den, den_min), and d = 1 when that is
   zero. E = floor(log2 d). The normalized divisor is D = d >> (E - 17) when
   E >= 17 and D = d << (17 - E) otherwise, so 2^17 <= D < 2^18 and bits below
   the top 18 are dropped.
2. Seed (clock 1). i = (D >> 10) mod 128, the seven bits below the leading one.
   The seed is S = round(2^20 / (257 + 2i)), computed as
   (floor(2^21 / (257 + 2i)) + 1) >> 1, so S(0) = 4080, S(1) = 4049,
   S(126) = 2060 and S(127) = 2052. S is the reciprocal of the middle of the
   interval of D, with 12 fraction bits.
3. Error term (clock 2). P = D · S (18 × 12 bits, unsigned). T = (2^29 - P) >>> 5,
   which always fits 18 bits signed (-66,498 to 65,536).
4. Correction (clock 3). C = S · T (13 × 18 bits, signed).
5. Mantissa (clock 4). M = S · 2^6 + ((C + 2^17) >>> 18). M always lies in
   2^17 to 2^18 - 1, so it needs no saturation.

Steps 3 to 5 are the Newton step x1 = x0 · (2 - D · x0) written as
x0 + x0 · (1 - D · x0), with the small term 1 - D · x0 kept at 24 fraction bits
to fit an 18-bit operand.

Quotient steps
~~~~~~~~~~~~~~

The quotient follows the formula of ``fgr_div_iter``, with the reciprocal in place of
the division:

   q ≈ sign(num) · abs(num) · 2^FRAC / d

1. Normalize (clock 1). a = abs(num), which is exact also for the most negative
   num. When a = 0 the result is q = 0 with ``o_sat`` low. Otherwise
   L = floor(log2 a) and the 18-bit mantissa A is formed from a as D is formed
   from d in step 1 above. R = 35 - FRAC + E - L.
2. Product (clock 2). Z = A · M (18 × 18 bits, unsigned, below 2^36).
3. Shift, round and saturate (clock 3). With Qmax = 2^(Q_W-1) - 1:

   - R < 1 gives the saturated magnitude Qmax.
   - 1 <= R <= 36 gives m = (Z + 2^(R-1)) >> R, the magnitude rounded half up.
     When m > Qmax the magnitude is Qmax.
   - R > 36 gives m = 0.

   ``o_sat`` is set when the magnitude was replaced by Qmax. o_q is m, or -m for
   a negative num, so the most negative Q_W-bit value is never produced.

Accuracy
~~~~~~~~

``make test TEST=recip`` checks every reciprocal and quotient against a model of
the steps above, for (NUM_W, DEN_W, Q_W, FRAC) of (32, 32, 16, 12), (40, 40, 18, 14),
(24, 12, 20, 8) and (2, 34, 28, 44), and the first shape passes every 18-bit
mantissa of the divisor once. It also measures the error against real division
and fails above the bounds in the last column.

=====================================================  ==========  ===========
measured on 208,896 results (seed 1)                   worst       bound
=====================================================  ==========  ===========
reciprocal, abs(M · 2^-(E+18) · d - 1)                  1.73e-5     1.86e-5
quotient, (abs(q - x) - 0.5) / abs(x), abs(x) >= 1     2.0e-5      3.05e-5
=====================================================  ==========  ===========

Here x is the real quotient abs(num) · 2^FRAC / d clamped to ±Qmax. The Newton
step leaves the reciprocal low by up to the square of the seed error, about
2^-16, and the truncation of d to 18 bits can push it up by at most 2^-17.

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
