Pilot phase
===========

fgr_pilot fits a phase ramp to the pilot observations of each data symbol. It
receives the symbol's pilots from eq on ``i_pil`` and returns the common phase
and the phase slope on ``o_pc``, which eq applies to the symbol's data tones as a
rotation by -(phase + ((slope · k) >>> 4)). The model is that pilot p at signed
tone k_p has the phase phase + slope_rad · k_p.

We fit it by least squares over the pilot phases. Each pilot's angle comes from a
vectoring fgr_cordic, and every angle is taken relative to the symbol's first
pilot, so a common phase anywhere on the circle does not wrap the fit. Only the
spread of the phase across the band must stay within half a turn, which holds
for any timing error below half a sample. The pilots are weighted equally.

Ports
-----

====================  =========  =====================================================
port                  direction  use
====================  =========  =====================================================
i_cfg.fft_log2        in         N, for the signed tone index
i_pil_vld, i_pil      in         one pilot per clock at most, ``first`` and ``last``
                                 mark the symbol's first and last pilot
o_pc_vld, o_pc        out        one pulse per symbol, 22 clocks after the beat with
                                 ``last``
o_ncorr_vld, o_ncorr  out        held at zero, the loop filter is not built
o_slip_vld, o_slip    out        held at zero, the drift estimate is not built
i_plan_vld, i_plan    in         not used yet
====================  =========  =====================================================

The pilot's ``slot`` is not used. A beat that arrives outside a symbol (after a
``last`` or after reset, without ``first``) is dropped, so a symbol cut by a reset
produces no result. A symbol without pilots sends no beats, so fgr_pilot returns
nothing for it, and eq applies a zero phase and slope itself.

Formats
-------

=============  =====================================  ================================
quantity       format                                 note
=============  =====================================  ================================
z              Q2.13 signed, 16 bits per part         equalized pilot, reference removed
k              signed, FFT_LOG2_MAX + 1 bits           k = tone if tone <= N/2, else
                                                      tone - N
theta          signed 16 bits, 2^16 per turn          CORDIC angle of z
phase          signed 16 bits, 2^16 per turn          phase at k = 0, wraps
slope          signed 16 bits, 1/16 angle LSB         saturated to ±32767
               per tone
=============  =====================================  ================================

Steps
-----

For a symbol with P pilots, p = 0 being the one with ``first``:

1. theta_p is the ``o_z`` of fgr_cordic in vectoring mode with DATA_W 16,
   ANGLE_W 16 and ITER 13, with x = z.re and y = z.im (doc/datapath/lib.rst gives
   the bit-exact steps).
2. d_0 = 0, and d_p = (theta_p - theta_0) wrapped to 16 bits for p > 0.
3. The exact integer sums S1 = P, Sk = Σ k_p, Skk = Σ k_p², Sd = Σ d_p and
   Skd = Σ k_p · d_p.
4. D = S1 · Skk - Sk², Ns = S1 · Skd - Sk · Sd and Nc = Skk · Sd - Sk · Skd, all
   exact.
5. When D = 0 (a single pilot), the result is slope = 0 and phase = theta_0.
6. Otherwise, L is the bit length of D (2^(L-1) <= D < 2^L) and the mantissa
   m = D >> (L - 16) when L >= 16, or m = D << (16 - L) when L < 16, so that
   2^15 <= m < 2^16.
7. R = floor(2^26 / m) from fgr_div (NUM_W 2, DEN_W 16, Q_W 13, FRAC 26).
8. slope = sat((Ns · R + 2^(L+5)) >>> (L + 6)) to ±32767, which is
   16 · Ns / D in 1/16 angle LSB per tone, rounded half up.
9. c = (Nc · R + 2^(L+9)) >>> (L + 10), which is Nc / D in angle LSB, and
   phase = (theta_0 + c) modulo 2^16.

Timing
------

The geometry sums (P, Sk, Skk) are formed as the pilots arrive, so the reciprocal
of D runs while the CORDIC works on the last pilots. Counting from the clock in
which the beat with ``last`` is on ``i_pil``:

====================================================  ======
step                                                  clock
====================================================  ======
geometry sums complete                                1
D formed, normalized                                  3, 4
angle of the last pilot from fgr_cordic (LATENCY 16)  16
relative phase and k · d, phase sums complete         17, 18
Ns from S1 · Skd and Sk · Sd                          19
R from fgr_div (LATENCY 15)                           19
Nc from Skk · Sd and Sk · Skd, and Ns · R             20
Nc · R                                                21
rounding, ``o_pc_vld``                                22
====================================================  ======

The budget is 24 clocks. The next symbol's pilots can follow at once.

Only a symbol with two or more pilots needs the numerator and scaling products,
because a single pilot gives D = 0. The last pilots of two such symbols are at
least two clocks apart, so we share the multipliers over two clocks:

- two multipliers form S1 · Skd and Sk · Sd in the first clock and Sk · Skd and
  Skk · Sd in the second,
- one multiplier forms Ns · R in the clock in which R leaves the divider and
  Nc · R in the next.

The phase totals are loaded only for symbols with two or more pilots, so they
hold for both clocks even when a single-pilot symbol follows at once.

Results
-------

``make test TEST=pilot`` sends 3,000 symbols with 1 to 16 pilots, N from 64 to
2^FFT_LOG2_MAX, any common phase and slopes up to a third of a turn across the band,
and checks every result against a model of the steps above. It also drops one
symbol with a reset in the middle of its pilots, and ends with 300 symbols of one
or two pilots sent with no clock between them.

=======================================================  =========  =========
measured (seed 1)                                         large      small
=======================================================  =========  =========
``o_pc_vld`` after the last pilot, clocks                 22         22
phase error, angle LSB (noise-free, 4 or more pilots)     5.00       4.00
slope error, 1/16 angle LSB per tone (same symbols)       4.96       5.01
=======================================================  =========  =========

Later work
----------

The loop filter to the NCO (``o_ncorr``) and the drift estimate with slip requests
(``o_slip``) are not built. Their valids stay low and their fields are zero.
