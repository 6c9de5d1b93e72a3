Pilot phase, carrier loop and drift (fgr_pilot)
===============================================

fgr_pilot fits a phase ramp to the pilot observations of each data symbol, feeds
the common phase to a proportional-integral carrier loop that trims the NCO in
fgr_cfo, and tracks the sampling-clock drift from the slope. It receives the
symbol's pilots from eq on ``i_pil`` and returns the common phase and the drift
ramp on ``o_pc``, which eq applies to the symbol's data tones as a rotation by
-(phase + ((slope · k) >>> 4)). The model is that pilot p at signed tone k_p has
the phase phase + slope_rad · k_p.

Each pilot's angle comes from a vectoring fgr_cordic. Before anything else we
remove the ramp that the drift filter predicts for the symbol, and every angle is
then taken relative to the symbol's first pilot, so a common phase anywhere on the
circle does not wrap the sums. Only the spread of the residual across the band
must stay within half a turn. The pilots are weighted equally.

The common phase is the mean of these residual angles. It is the phase at the
pilots' centroid, carried to k = 0 by the predicted ramp only, so the noise of
one symbol's slope never reaches the phase. A least-squares intercept would
multiply the slope noise by the distance from the centroid to DC, which is 25
times for two neighbouring pilots near k = 25. The least-squares slope of the
same residuals is the drift filter's measurement, and the filter takes it with a
gain that falls with the spread of the pilot tones.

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
without pilots sends no beats, so fgr_pilot returns nothing for it, and eq forms
its phase itself (Symbols without pilots, below).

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
5. D = S1 · Skk - Sk² and Ns = S1 · Skd - Sk · Sd, both exact.
6. B_P is the bit length of P (2^(B_P-1) <= P < 2^B_P), m_P = P << (16 - B_P) and
   R_P = floor(2^26 / m_P).
7. c = (Sd · R_P + 2^(B_P+9)) >>> (B_P + 10), which is Sd / P in angle LSB, and
   phase = (u_0 + c) modulo 2^16. A single pilot gives c = 0.
8. When D = 0 (a single pilot), slope = 0 and the symbol has no slope
   measurement (Drift filter, step 2).
9. Otherwise, B is the bit length of D and the mantissa m = D >> (B - 16) when
   B >= 16, or m = D << (16 - B) when B < 16, so that 2^15 <= m < 2^16.
10. R = floor(2^26 / m).
11. slope = sat((Ns · R + 2^(B+5)) >>> (B + 6)) to ±32767, which is
    16 · Ns / D in 1/16 angle LSB per tone, rounded half up.
12. The spread weight is w = B_P + 8 - B, limited to 0 to 15. D / P is the sum
    of (k_p - mean k)², so w is about log2(2^8 · P / D), and pilots whose summed
    squared spread is about 2^8 or more get w = 0.

Both reciprocals are the quotient of an fgr_div_iter (doc/datapath/lib.rst) with
NUM_W 2, DEN_W 16, Q_W 13 and FRAC 26, at one quotient bit per clock.

o_pc.phase is this phase. The symbol's slope is slope + g, and it only feeds the
drift filter.

For example, pilots at k = 25 and 26 give D = 1 and w = 9, and pilots at ±7 and
±21 give D = 3920 and w = 0.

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
   err = (m - pred) >>> w, with the spread weight w of the fit. When D = 0,
   err = 0.
3. Update: tau = sat(pred + (err >>> s)) to ±(2^16 - 1) and
   rate = sat(rate + ((err << 8) >>> (2·s + 1))) to ±(2^21 - 1).
4. Ramp: o_pc.slope = (-tau) >>> (L - 4).

tau, rate and every slip state start at zero for the first data symbol of each
burst. A slope of 16 bits at L = 6 holds more than one sample, so the ramp never
saturates. tau is bounded at just under one sample. With slip_en clear the
ramp alone corrects the drift, and beyond that bound it no longer can. The
rate bound is 1/8 sample per symbol, about 195 ppm at N = 512 and cp = 128.

The spread weight lowers the timing gain and the rate gain together. Pilots that
sit close together cannot measure the drift, and with them the filter hardly
moves from its prediction. A single pilot leaves it coasting on its rate. A
sampling-clock offset is then not followed, so tones far from the pilots turn
with it.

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

Symbols without pilots
----------------------

When the active schedule has no pilot entry (i_sc_pilots = 0), nothing measures
the common phase, so eq forms it itself with a slope of zero. est refers the
channel to the centre of training window 0, while the NCO takes the fine residual
r only at the commit (doc/datapath/cfo.rst, "Fine CFO"). A data symbol derotated
before the commit carries r times its distance from training window 0, and one
derotated after it carries the phase that r gathered up to the commit.

eq keeps per slot:

- inc_fin, the ``o_cfo_inc`` of the slot's latest fine estimate (``o_cfo_vld``
  with ``o_tph_vld``)
- cph, the slot's latest ``o_cph`` (doc/datapath/cfo.rst, "Commit phase")
- n_train of the slot's latest ``i_plan``

inc_fin and cph are cleared by ``i_plan_vld`` for the slot. For data symbol d of
slot S, with inc_d the increment that derotated it (inc_s of doc/datapath/eq.rst,
"Image rotation") and the values held in the clock before its ``i_sym_go``:

1. a = (inc_fin - inc_d) modulo 2^24, signed.
2. When a = 0, phase = cph.
3. Otherwise phase = ((a' · dist + 128) >>> 8) modulo 2^16, with a' = a limited
   to ±(2^17 - 1) and dist = (n_train + d)·(N + cp) limited to 2^17 - 1.

A map without pilots has no loop correction and no slip, so inc_d is inc_fin
after the commit and inc_fin - r before it, and dist is the distance between the
window ends of training symbol 0 and data symbol d. A burst too short for a
commit gets step 3 on every symbol. The fine estimates and the commit phase of a
burst reach eq long before the symbols that use them.

These steps remove the phase of the design's own residual. What stays on a data
symbol is the error of the fine estimate itself, which nothing measures without
pilots. With the image columns off est weights the training symbols equally, so
an estimate that is e Hz off turns data symbol d against its channel by

.. code-block:: text

   2π · e · (n_train + d - (n_train - 1) / 2) · (N + cp) / 20 MHz

which is 1.1 degrees for data symbol 0 and 1.8 degrees for data symbol 1 per
500 Hz at N = 64, cp 16 and n_train = 2. The prefix correlation (fgr_sync,
"Prefix correlation") sums n_train·(cp - D) sample pairs, and its rms error is
about 20 MHz / (2π·N·sqrt(n_train·(cp - D)·snr)) at a sample SNR snr, which is
360 Hz at N = 64, cp 16, D = 4 and 29 dB. At high SNR this phase error, and not
the noise of the data tones, sets the EVM of such a map.

``make test TEST=eq`` checks these steps at every go of four bursts on a map
without pilots (doc/datapath/eq.rst, "Timing").

Timing
------

The geometry sums (P, Sk, Skk) are formed as the pilots arrive, so both
reciprocals run while the CORDIC works on the last pilots. In the large build, counting
from the clock in which the beat with ``last`` is on ``i_pil``:

====================================================  ======
step                                                  clock
====================================================  ======
geometry sums complete                                1
D formed, normalized                                  3, 4
angle of the last pilot from fgr_cordic               16
ramp product g · k                                    17
R_P from its fgr_div_iter and one register, held      17
relative phase and k · d                              18
phase sums complete                                   19
R from fgr_div_iter and one register, held            19
Ns from S1 · Skd and Sk · Sd                          20
Ns · R                                                21
Sd · R_P                                              22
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
same rule puts the last pilots of two symbols at least 16 clocks apart, so both
dividers are free whenever a new P or D is ready, and R_P is held until Sd · R_P
has taken it.

Only a symbol with two or more pilots needs the numerator and scaling products,
because a single pilot gives D = 0 and c = 0. The last pilots of two such symbols
are at least two clocks apart, so the large build shares the scaling multiplier
over two clocks:

- two multipliers form S1 · Skd and Sk · Sd in one clock,
- one multiplier forms Ns · R in the next clock and Sd · R_P in the one after.

The phase totals are loaded only for symbols with two or more pilots, so Sd holds
for both clocks even when a single-pilot symbol follows at once. The drift and
loop updates use shifts and adds only.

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
Ns · R (3) and Sd · R_P (2) in this order, each as soon as the multiplier and its
operands are free, so Ns · R waits for Ns and R.

====================================================  ======
step (small build)                                    clock
====================================================  ======
geometry sums complete                                1
D formed                                              8
R_P from its fgr_div_iter and one register, held      17
phase sums complete                                   19
R from fgr_div_iter and one register, held            24
Ns · R and Sd · R_P complete                          36
rounding, drift error                                 38
drift update, ``o_pc_vld``                            39
loop update, correction and slip held                 40
====================================================  ======

A symbol with a single pilot needs no fit products, and its ``o_pc_vld`` comes
22 clocks after its pilot. The spacing rule above then puts the last pilots of
two symbols with two or more pilots at least 31 clocks apart, so both multipliers
and both dividers are free whenever the next symbol needs them. The limbs cost 15
clocks of latency, which the small build's data pass absorbs. The large build
keeps the whole products, because with four chains at N = 64 a walk with many
pilot entries waits for the phase.

Area
----

The quick count of doc/implementation.rst gives fgr_pilot, with fgr_pilot_mul
and both dividers, 968 bit-products in the small build and 2,708 in the large
build. The flop bits have not been counted again with that method since the
reciprocal of P was added. ``make synth`` has not been run on this version.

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
- two pilots one tone apart (k = 25 and 26), then four pilots at ±7 and ±21, at
  N = 64 over 40 symbols each with noise, where the rotation that eq applies
  from the DUT's own ``o_pc`` must stay within 360 angle LSB (2 degrees) of the
  true carrier phase and timing at every tone of the band

=======================================================  =========  =========
measured (seed 1)                                         large      small
=======================================================  =========  =========
symbols checked bit-exact                                 2009       2159
releases checked                                          1816       1966
of which summed corrections of the last three symbols     69         69
``o_pc_vld`` after the last pilot, clocks, largest        24         39
slips at +40 ppm and at -40 ppm (N = 512 and 128)         2 and 2    1 and 1
ramp error over the last 20 symbols at 40 ppm, sample     0.002      0.000
slips with backoff = 1, largest tau                       1, 65535   1, 65535
common phase over the last 20 symbols after the spin,     14         12
angle LSB
largest integrator value with loop_ki = 0                 4194303    4194303
band error, pilots at 25 and 26, angle LSB                114        92
band error, pilots at ±7 and ±21, angle LSB               54         49
=======================================================  =========  =========

The small build runs at N = 128, where 40 ppm moves the timing by 0.64 sample in
100 symbols, so one slip of each sign is all there is to see.
