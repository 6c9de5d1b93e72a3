Soft demapper
=============

fgr_demap turns each equalized data tone into one LLR beat and measures the
decision-directed EVM of each burst. It takes one tone per clock on ``i_dt`` and
puts the tone's beat on ``o_llr`` exactly 3 clocks later, with ``tag``, ``tone``
and ``last`` copied from the input. The LLRs are the max-log values per axis in
their piecewise-linear form, scaled by the tone's SNR and a fixed gain of 1/4, and
saturated to ±31.

Constellation constants
-----------------------

With a = 1/√E (E = 1, 2, 10, 42 and 170 for BPSK to 256-QAM) the demapper uses
three constants, each rounded to the nearest integer:

- A = round(a · 2^15), the amplitude in u1.15;
- T_k = round(2^k · a · 2^13) for k = 0 to 3, the thresholds in Q2.13;
- V_i = round((2i + 1) · a · 2^13), the axis levels in Q2.13.

==========  =====  ============================  ================================
modulation  A      T_0, T_1, T_2, T_3            V_0 ... V_7 (as used)
==========  =====  ============================  ================================
BPSK        32768  8192                          8192
QPSK        23170  5793                          5793
16-QAM      10362  2591, 5181                    2591, 7772
64-QAM      5056   1264, 2528, 5056              1264, 3792, 6320, 8848
256-QAM     2513   628, 1257, 2513, 5026         628, 1885, 3141, 4398, 5655,
                                                 6911, 8168, 9424
==========  =====  ============================  ================================

LLRs
----

Each axis carries b bits (b = 1 for BPSK, on I alone, and for QPSK, 2, 3 and 4 for
16-, 64- and 256-QAM). For an axis value x (``x.re`` or ``x.im``, Q2.13) the
metrics are

- M_0 = x,
- M_1 = T_(b-1) - |x| when b >= 2,
- M_j = |M_(j-1)| - T_(b-j) for 2 <= j < b,

all exact in 18-bit two's complement. M_0 belongs to the sign bit and M_j to the
j-th Gray bit, so every metric is positive where its bit is more likely 0.

The weight is W = (scale · A + 2^14) >> 15, which is the tone's SNR times a, in
u8.8. Bit j of the tone takes its metric m (the I metrics M_0 to M_(b-1) are bits
0 to b-1, and the Q metrics are bits b to 2b-1) and gives

   LLR_j = sat31((m · W + 2^20) >>> 21),

rounded half up and clamped to -31 to 31. This is a · SNR · M in constellation
units, a quarter of the max-log LLR. A 16-QAM tone at 20 dB (``scale`` = 25600)
gets ±10 per unit of distance and reaches ±30 at its outer points. Fields above
the tone's bit count are zero.

We do not form the eight products m · W one by one. W is never negative, and every
metric is x, a threshold minus |x| or a magnitude minus a threshold, so
M_j · W follows exactly from three products:

- x.re · W and x.im · W, with |M · W| taken from the sign of M,
- T_1 · W, from which T_k · W = 2^(k-1) · T_1 · W + c_k · W for k = 2 and 3.

The corrections c_k = T_k - 2^(k-1) · T_1 are -1 and -2 for 256-QAM and 0 for
64-QAM. The demapper stops at elaboration if a table entry needs a correction
outside -2 to 2. Stage 1 forms W and the metric signs, stage 2 the three products
and stage 3 the sums, rounding and saturation.

Hard decision
-------------

The slice of each axis follows from the metric signs. The sign is negative when
M_0 < 0, the Gray index g has the bits (M_1 < 0, ..., M_(b-1) < 0) from the most
significant down, and i is g converted from Gray to binary. The sliced value is
±V_i in Q2.13. For BPSK the Q slice is zero. The EVM below and eq's LMS update
both use this decision, eq on its own output y with the slot's modulation, and
both take it from one slicer module (fgr_demap_slice).

EVM
---

The tone's error power is

   e = min(((x.re - s.re)² + (x.im - s.im)²) >> 10, 2^20 - 1),

which is u4.16 relative to unit energy. The power and a count of tones are summed
over the burst, and at the burst's last tone (``tag.last`` and ``last`` both set)
the divider returns the mean floor(Σe / count). ``o_evm`` is that mean in u0.16,
65535 when it is 1.0 or more. It appears with ``o_evm_vld`` and the burst's
``o_evm_slot`` 22 clocks after the last tone. The EVM in dB is
10 · log10(o_evm / 65536).

The divider is fgr_div_iter (Q_W 17, FRAC 0) at one quotient bit per clock. It
takes 18 clocks and one register after it keeps the 22 clocks. It holds one
division at a time, so the last tones of two bursts must be at least 18 clocks
apart. At the top level the training symbols of the later burst always separate
them, and an assertion checks the rule.

A burst's sums start at its first tone, which is the first tone of data symbol 0
(``tag.idx`` = 0 after a symbol boundary) or the first tone whose slot differs
from the previous tone's. After reset the next tone starts a burst as well.

Results
-------

``make test TEST=demap`` sends 400 bursts of 1 to 4 symbols with random
modulation, scale and noise, with the last tones of two bursts at least 18
clocks apart. It resets the unit once every 100 bursts with beats and an EVM
value in flight, and checks every beat and EVM value against a model of the
formulas above. On the noise-free bursts it also checks the sign of every non-zero
LLR against the bits that were mapped by the Gray rule of doc/interface.rst.

==============================================  ======================
measured (seed 1, large and small builds)        value
==============================================  ======================
``o_llr`` after ``i_dt``, clocks                3 (budget 8)
LLR signs checked against the sent bits          24,272
measured EVM against the added noise power       -0.09 dB, mean over
                                                 266 bursts
==============================================  ======================
