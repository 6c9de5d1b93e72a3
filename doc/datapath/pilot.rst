Pilot phase, carrier loop and drift (fgr_pilot)
===============================================

fgr_pilot fits a phase ramp to the pilot observations of each data symbol, feeds
the common phase to a proportional-integral carrier loop that trims the NCO in
fgr_cfo, and tracks the sampling-clock drift from the slope. It receives the
symbol's pilots from eq on ``i_pil`` and returns the common phase and the drift
ramp on ``o_pc``, which eq applies to the symbol's data tones as a rotation by
-(phase + ((slope · k) >>> 4)). The model is that pilot p at signed tone k_p has
the phase phase + slope_rad · k_p.

We fit the phase by least squares over the pilot phases. Each pilot's angle comes
from a vectoring fgr_cordic. Before the fit we remove the ramp that the drift
filter predicts for the symbol, and every angle is then taken relative to the
symbol's first pilot, so a common phase anywhere on the circle does not wrap the
fit. Only the spread of the residual across the band must stay within half a
turn. The pilots are weighted equally.

A symbol that arrives τ samples later than at training has tone k turned by
-2π·k·τ/N, so the slope gives the timing. A filter across symbols turns the noisy per-symbol slopes into a drift
estimate, and its ramp, not the raw slope, goes to eq. When the estimate passes
half a sample we ask fgr_sync to move the later windows by one sample and take
one whole sample out of the estimate at the symbol whose window moved.

Every value below is an exact integer. Shifts of signed values round towards minus
infinity. L is fft_log2 and N = 2^L.

Ports
-----

====================  =========  =====================================================
port                  direction  use
====================  =========  =====================================================
i_cfg                 in         fft_log2, cp, backoff and the CFG5 loop fields
i_plan_vld, i_plan    in         slot, n_sym of the burst that a slot starts
i_pil_vld, i_pil      in         one pilot per clock at most, ``first`` and ``last``
                                 mark the symbol's first and last pilot
i_win_vld, i_win      in         symbol windows from sync, used to time releases
o_pc_vld, o_pc        out        one pulse per symbol, at the clock given in Timing
o_ncorr_vld, o_ncorr  out        NCO phase step and increment trim, with the slot
o_slip_vld, o_slip    out        window slip by one sample, with the slot
====================  =========  =====================================================

A beat that arrives outside a symbol (after a ``last`` or after reset, without
``first``) is dropped, so a symbol cut by a reset produces no result. A symbol
without pilots sends no beats, so fgr_pilot returns nothing for it, and eq applies
a zero phase and slope itself.

Formats
-------

=============  =====================================  ================================
quantity       format                                 note
=============  =====================================  ================================
z              Q2.13 signed, 16 bits per part         equalized pilot, reference removed
k              signed, FFT_LOG2_MAX + 1 bits          k = tone if tone <= N/2, else
                                                      tone - N
theta          signed 16 bits, 2^16 per turn          CORDIC angle of z
g              signed 16 bits, 1/16 angle LSB         predicted ramp
               per tone
phase          signed 16 bits, 2^16 per turn          phase at k = 0, wraps
slope          signed 16 bits, 1/16 angle LSB         fitted residual slope,
               per tone                               saturated to ±32767
tau            signed, 2^-16 sample                   drift estimate, ±(2^16 - 1)
rate           signed, 2^-24 sample per symbol        drift rate, ±(2^21 - 1)
J              signed, 2^-8 NCO increment             loop integrator, ±(2^22 - 1)
=============  =====================================  ================================

One timing offset of a whole sample is a slope of 2^(20-L) in o_pc units, so
tau converts to a slope by an arithmetic shift of L - 4 bits.

Phase fit
---------

For a symbol with P pilots, p = 0 being the one with ``first``:

1. theta_p is the ``o_z`` of fgr_cordic in vectoring mode with DATA_W 16,
   ANGLE_W 16 and ITER 13, with x = z.re and y = z.im (doc/datapath/lib.rst gives
   the bit-exact steps).
2. r_p = (g · k_p) >>> 4 with the symbol's predicted ramp g (Drift filter
   below), and u_p = theta_p - r_p wrapped to 16 bits.
3. d_0 = 0, and d_p = (u_p - u_0) wrapped to 16 bits for p > 0.
4. The exact integer sums S1 = P, Sk = Σ k_p, Skk = Σ k_p², Sd = Σ d_p and
   Skd = Σ k_p · d_p.
5. D = S1 · Skk - Sk², Ns = S1 · Skd - Sk · Sd and Nc = Skk · Sd - Sk · Skd, all
   exact.
6. When D = 0 (a single pilot), the result is slope = 0 and phase = u_0.
7. Otherwise, B is the bit length of D (2^(B-1) <= D < 2^B) and the mantissa
   m = D >> (B - 16) when B >= 16, or m = D << (16 - B) when B < 16, so that
   2^15 <= m < 2^16.
8. R = floor(2^26 / m), the quotient of fgr_div_iter (doc/datapath/lib.rst) with
   NUM_W 2, DEN_W 16, Q_W 13 and FRAC 26, at one quotient bit per clock.
9. slope = sat((Ns · R + 2^(B+5)) >>> (B + 6)) to ±32767, which is
   16 · Ns / D in 1/16 angle LSB per tone, rounded half up.
10. c = (Nc · R + 2^(B+9)) >>> (B + 10), which is Nc / D in angle LSB, and
    phase = (u_0 + c) modulo 2^16.

o_pc.phase is this phase. The symbol's slope is slope + g, and it only feeds the
drift filter.

Drift filter
------------

The filter is an alpha-beta tracker on the timing, so a steady clock offset leaves
no lag in the ramp. With s = drift_shift, data symbol d of a burst is handled in
this order:

1. Prediction, before the symbol's pilots are fitted:

   - b = tau - 2^16 when a late slip takes effect at symbol d, b = tau + 2^16
     when an early slip does, b = tau otherwise, then b is saturated to
     ±(2^16 - 1)
   - pred = b + (rate >>> 8)
   - g = (-pred) >>> (L - 4)

2. Measurement, after the fit: m = -((slope + g) << (L - 4)) and
   err = m - pred.
3. Update: tau = sat(pred + (err >>> s)) to ±(2^16 - 1) and
   rate = sat(rate + ((err << 8) >>> (2·s + 1))) to ±(2^21 - 1).
4. Ramp: o_pc.slope = (-tau) >>> (L - 4).

tau, rate and every slip state start at zero for the first data symbol of each
burst. A slope of 16 bits at L = 6 holds more than one sample, so the ramp never
saturates. tau is bounded at just under one sample. With slip_en clear the
ramp alone corrects the drift, and beyond that bound it no longer can. The
rate bound is 1/8 sample per symbol, about 195 ppm at N = 512 and cp = 128.

Slip decision
-------------

After the update of data symbol d, a slip is decided when slip_en is set, no
slip of the burst is pending, the burst has a data symbol d + 4
(d + 4 <= n_sym - 1), and one of these holds, with n the net number of slips
decided in the burst so far (late counts +1, early -1):

- tau > 2^15 and n + 1 <= backoff: a late slip, n becomes n + 1
- tau < -2^15 and n - 1 >= backoff - cp: an early slip, n becomes n - 1

A late slip moves the windows one sample later. The slip takes effect at data
symbol d + 4, which is then the symbol whose prediction drops a whole sample
(step 1 above), and it is pending until that symbol has been handled. The bounds
keep every window start between the prefix start and the body start of the
training grid, which is exactly the rule that sync applies, so a slip never puts
a window outside the prefix or into the next symbol.

Carrier loop
------------

The loop drives the common phase of the data symbols to zero. Its proportional
path is a phase step of the NCO and its integral path is a trim of the NCO
increment, so the NCO increment itself is the loop's frequency state. With
e = o_pc.phase of data symbol d, kp = loop_kp and ki = loop_ki:

1. dphase = e >>> kp, signed 16 bits.
2. J' = sat(J + ((e << 16) >>> (L + ki))) to ±(2^22 - 1).
3. dinc = (J' >>> 8) - (J >>> 8), and J becomes J'.

A phase of e per symbol is a frequency error of about e · 2^(8-L) NCO units per
sample, so step 2 integrates 2^-ki of it. J starts at zero for the first data
symbol of each burst, and its bound is ±16383 NCO units, about ±19.5 kHz. With
loop_en clear J holds and no correction is made. The correction applies four
symbols after the one that measured it, and with that delay kp must be 2 or more
and ki 5 or more for a stable loop. The reset values (kp 2, ki 6) are inside that
range.

Release
-------

The correction and the slip decision of data symbol d are held until sync takes
the window of data symbol d + 3 of the same slot (``i_win_vld`` with
``tag.train`` clear and ``tag.idx`` = d + 3). In the next clock fgr_pilot sends
``o_ncorr`` (when loop_en was set for symbol d) and ``o_slip`` (when a slip was
decided), both with the slot. fgr_cfo then applies the correction at sample time
wend + 8 of that window, and sync moves the windows of data symbol d + 4 onwards.
eq turns the image terms of data symbol d + 4 onwards by twice the phase step
(doc/datapath/eq.rst, "Image rotation").

The last three data symbols of a burst (d + 3 >= n_sym) have no window to wait
for. Their corrections are summed instead, and the sum is sent once, in the clock
after the loop update of data symbol n_sym - 1:

- ``o_ncorr.dphase`` is the sum of their dphase, modulo 2^16
- ``o_ncorr.dinc`` is the sum of their dinc, modulo 2^24
- only symbols with loop_en set contribute, and nothing is sent when none has it

A burst with fewer than four data symbols sends only this sum. The sum reaches
cfo after the burst's last window, so cfo applies it at the next sample time
(its target wend + 8 is already past) unless the next burst's coarse load has
begun. It moves the NCO only between bursts and turns no data symbol, and its
purpose is the record's CFO, which then holds every correction of the burst
(doc/interface.rst). A slip is never decided for these symbols, because it
needs data symbol d + 4.

Symbols of a burst are counted from its ``i_plan_vld`` on the slot in the order
of their pilots, which is the order of their data indices because only a tail of
a burst is ever dropped. The results of symbol d must leave (``o_pc_vld``) at
least three clocks before the window of data symbol d + 3 is taken. The back end
delivers a symbol's LLRs within two symbol periods of its window, which leaves a
whole symbol period of margin. A late result is never released, and an assertion
reports it.

Timing
------

The geometry sums (P, Sk, Skk) are formed as the pilots arrive, so the reciprocal
of D runs while the CORDIC works on the last pilots. In the large build, counting
from the clock in which the beat with ``last`` is on ``i_pil``:

====================================================  ======
step                                                  clock
====================================================  ======
geometry sums complete                                1
D formed, normalized                                  3, 4
angle of the last pilot from fgr_cordic               16
ramp product g · k                                    17
relative phase and k · d                              18
phase sums complete                                   19
R from fgr_div_iter and one register, held            19
Ns from S1 · Skd and Sk · Sd                          20
Nc from Skk · Sd and Sk · Skd, and Ns · R             21
Nc · R                                                22
rounding, drift error                                 23
drift update, ``o_pc_vld``                            24
loop update, correction and slip held                 25
====================================================  ======

Pilots can arrive every second clock, too often for an iterative CORDIC, so the
angles come from the pipelined fgr_cordic registered after every second
micro-rotation (ROTATIONS_PER_STAGE 2, LATENCY 10), followed by six registers
that restore the 16 clocks above. fgr_div_iter takes 14 clocks at one bit per
clock, and one register after it restores the 15 clocks of the pipelined divider.

The prediction g of a symbol is formed from the previous symbol's update, so the
first pilot of a symbol must reach ``i_pil`` no earlier than 8 clocks before the
previous symbol's ``o_pc_vld``. eq sends a symbol's pilots only after the phase
of the previous symbol has arrived, so this always holds at the top level. The
same rule puts the last pilots of two symbols at least 16 clocks apart, so the
divider is free whenever a new D is ready.

Only a symbol with two or more pilots needs the numerator and scaling products,
because a single pilot gives D = 0. The last pilots of two such symbols are at
least two clocks apart, so the large build shares the multipliers over two
clocks:

- two multipliers form S1 · Skd and Sk · Sd in the first clock and Sk · Skd and
  Skk · Sd in the second,
- one multiplier forms Ns · R in the first clock and Nc · R in the next.

The phase totals are loaded only for symbols with two or more pilots, so they
hold for both clocks even when a single-pilot symbol follows at once. The drift
and loop updates use shifts and adds only.

Small build
~~~~~~~~~~~

The numerator and scaling products of both builds sit in fgr_pilot_fit. The small
build (NUM_CHAINS = 1) has no product with an operand wider than 18 bits. Its wide products of D, of the numerators and of the scaling are cut into
limbs of 17 bits, the top limb of each operand signed and up to 18 bits wide, and
the limb products are added with their shifts on an 18 x 18 multiplier
(fgr_pilot_mul), one limb pair per clock. An operand of w bits has one limb for
w <= 18 and 1 + ceil((w - 18)/17) limbs otherwise. Every product stays exact, so
the results are those of the large build. One multiplier forms P · Skk (2
clocks) and Sk · Sk (1 clock). A second one forms S1 · Skd (2), Sk · Sd (2),
Skk · Sd (4), Sk · Skd (2), Ns · R (3) and Nc · R (3) in this order, each as soon
as the multiplier and its operands are free, so Ns · R waits for Ns and R and
Nc · R waits for Nc.

====================================================  ======
step (small build)                                    clock
====================================================  ======
geometry sums complete                                1
D formed                                              8
phase sums complete                                   19
R from fgr_div_iter and one register, held            24
Ns · R and Nc · R complete                            40
rounding, drift error                                 42
drift update, ``o_pc_vld``                            43
loop update, correction and slip held                 44
====================================================  ======

A symbol with a single pilot needs no fit products, and its ``o_pc_vld`` comes
22 clocks after its pilot. The spacing rule above then puts the last pilots of
two symbols with two or more pilots at least 35 clocks apart, so both multipliers
and the divider are free whenever the next symbol needs them. The limbs cost 19
clocks of latency, which the small build's data pass absorbs (``make test
BUILD=small TEST=latency`` measured 305 clocks, as before). The large build
keeps the whole products. With four chains at N = 64 a walk with many pilot
entries waits for the phase, and with the limbs in the large build ``make test
BUILD=large TEST=latency_sweep`` measured 596 clocks against 576 for a map with
24 pilot entries, which meets the limit with the whole products.

Area
----

The quick count of doc/implementation.rst gives fgr_pilot, with fgr_pilot_mul,
1,032 bit-products in the small build, against 2,644 with the whole products.
The two limb multipliers add 446 flop bits for their operands, limb products and
sums. The large build keeps its 3,558 bit-products. ``make synth BUILD=small``
has not been run on this version.

Reset and bursts
----------------

Reset clears the drift filter, the integrator, the held releases and the symbol
counts. ``i_plan_vld`` for a slot marks the slot's next data symbol as symbol 0
of a new burst, and the filter, the integrator, the slip state and the tail sum
are cleared when that symbol's pilots are handled. The state is shared by the two slots,
because a burst's first data symbol always follows the previous burst's last
one. Releases carry the slot, so a window of one burst never releases the
correction of another. ``i_plan_vld`` for a slot also drops every release that
the slot still holds from its previous burst.

Results
-------

``make test TEST=pilot`` checks every ``o_pc``, every correction and every slip
against a model of the steps above, and checks that each release leaves in the
clock after its window, or for the summed corrections of the last three symbols
in the clock after the last symbol's ``o_pc_vld``, and nowhere else. The testbench closes the loop itself.
Corrections and slips that it has released turn and shift the pilots of the later
symbols as cfo and sync would, at the same symbols. It runs:

- 60 bursts over every N of the build with random cp, backoff, pilot sets (1 to
  16 pilots), carrier spin, timing offset and drift, some with noise, with windows
  of the other slot mixed in, which must release nothing
- a reset in the middle of a symbol's pilots, then a new burst
- a sampling-clock offset of +40 ppm and of -40 ppm at the largest N with
  cp = N/4 over 100 data symbols
- a drift of 0.05 sample per symbol with backoff = 1, which allows one late slip,
  after which the estimate saturates
- a carrier that turns by 300 angle LSB per symbol, which the loop must pull back
- loop_ki = 0 with a fast carrier, which must saturate the integrator
- loop_en and slip_en clear, which must send nothing
- 200 symbols of one or two pilots at the shortest allowed spacing

=======================================================  =========  =========
measured (seed 1)                                         large      small
=======================================================  =========  =========
symbols checked bit-exact                                 1929       2079
releases checked                                          1740       1890
of which summed corrections of the last three symbols     67         67
``o_pc_vld`` after the last pilot, clocks, largest        24         43
slips at +40 ppm and at -40 ppm (N = 512 and 128)         2 and 2    1 and 1
ramp error over the last 20 symbols at 40 ppm, sample     0.002      0.000
slips with backoff = 1, largest tau                       1, 65535   1, 65535
common phase over the last 20 symbols after the spin,     12         12
angle LSB
largest integrator value with loop_ki = 0                 4194303    4194303
=======================================================  =========  =========

The small build runs at N = 128, where 40 ppm moves the timing by 0.64 sample in
100 symbols, so one slip of each sign is all there is to see.
