CFO estimation and derotation (fgr_cfo)
=======================================

All chains share one local oscillator, so we keep one 24-bit NCO and turn every
beat of a sample time by the same phase. The rotator is a pipelined fgr_cordic in
rotation mode. An iterative fgr_cordic_iter in vectoring mode gives the angles of
R16 (coarse CFO, from det) and of the prefix correlation sum (fine CFO, from sync). The coarse
load resets the NCO and hands it to the slot that det's trigger belongs to. The fine
estimate is collected during the training symbols, reported at once for every
training symbol, and applied to the NCO only when sync commits it at a prefix start,
so every training and data window sees a constant increment.

Every value below is an exact integer. Shifts of signed values round towards minus
infinity unless ``round`` is written. Both CORDICs use DATA_W = 18, ANGLE_W = 16
and ITER = 14, and their arithmetic is the one given for fgr_cordic in the library
section. An angle is signed 16 bits with
a full turn of 2^16. NCO values are 24-bit two's complement and wrap.

Ports
-----

====================  =========  ======================================================
port                  direction  use
====================  =========  ======================================================
i_cs_vld, i_cs        in         chain-sample stream from fgr_fe
i_r16_vld, i_r16      in         R16 from det, with its qualification
i_trig_slot           in         slot that the coarse load hands the NCO to
i_cpc_vld, i_cpc      in         prefix correlation of a training symbol, or a commit
i_cpc_slot            in         slot of the correlation
i_cpc_idx             in         training index 0 to 6, or CPC_COMMIT = 7
i_ncorr_vld, i_ncorr  in         pilot loop phase step and increment trim
i_win_vld, i_win      in         symbol windows of sync, for the correction sample
o_cs_vld, o_cs        out        derotated stream, ROT_LAT = 19 clocks after i_cs
o_load, o_load_slot   out        coarse load marker with the new owner slot
o_cfo_vld, o_cfo_inc  out        fine estimate after every training symbol, and the
                                 increment after every pilot correction
o_cfo_slot            out        slot of that estimate or correction
o_nco_inc             out        increment of the last sample time that reached the NCO
o_tph_vld, o_tph_idx  out        residual phase of a training symbol, with o_cfo_vld
o_tph                 out        that phase in angle units
o_cph_vld, o_cph      out        phase that the fine residual gathered up to the
                                 commit, in angle units
o_cph_slot            out        slot of that phase
====================  =========  ======================================================

i_trig_slot is read in the clock of i_r16_vld. o_load is asserted with the first
beat on o_cs of the first sample time that the loaded NCO turns.

NCO and derotation
------------------

The NCO holds a phase φ(s) and an increment inc(s) for each sample time s. Without
an event, ``φ(s+1) = φ(s) + inc(s)`` and ``inc(s+1) = inc(s)``. A CFO of f Hz
corresponds to ``inc = round(f / 20e6 · 2^24)``, so 625 kHz is 2^19.

Every beat of sample time s is turned by minus the top 16 phase bits:

1. ``z = -(φ(s) >> 8)``, taken modulo 2^16.
2. fgr_cordic in rotation mode with ``i_x = x.re``, ``i_y = x.im`` (sign-extended to
   18 bits) and ``i_z = z``.
3. ``o_cs.x.re = sat_16(o_x)`` and ``o_cs.x.im = sat_16(o_y)``.

Every other field of the beat is passed unchanged. Beats of disabled chains are
rotated like the others (their zero sample stays zero). The output beat leaves
ROT_LAT = 19 clocks after it arrived (one input register, 10 CORDIC clocks, 7
delay registers and one output register), so o_cs keeps the clock spacing of
i_cs.

The rotator is the only CORDIC here that takes a beat every clock, so it stays
pipelined. We register it after every second micro-rotation
(ROTATIONS_PER_STAGE = 2). In rotation mode a micro-rotation is a 20-bit angle
add, whose sign selects add or subtract in two 24-bit adders with fixed shifts.
With one micro-rotation per stage, ``make synth BUILD=small`` left 7.5 ns of
slack on the CORDIC paths (doc/implementation.rst), so a micro-rotation with its
register takes at most 5 ns. Two in series fit the 12.5 ns clock, and three
would not. The delay registers sit on the 16-bit output and keep ROT_LAT
at 19, because sync's timing and the reference model's clock rules count from
it. Only the low 5 bits of sidx pass through the rotator. Consecutive input beats
differ in sidx by 0 or 1, so the output beat is 0 to 19 sample times behind the
latest input beat, and sidx is rebuilt exactly from the latest input sidx and
those bits.

Events reach the NCO at sample-time boundaries only. An event that is pending when
the first beat of sample time s arrives takes effect at s as below, in this order:

==================  ========================================================================
event               effect at sample time s
==================  ========================================================================
coarse load         ``φ(s) = 0``, ``inc(s) = coarse``. Every pending trim, phase step and
                    commit is dropped, the fine sums are cleared, and the owner slot
                    becomes the slot read with i_r16_vld.
commit              ``inc(s) = inc(s-1) + r``, with r the residual of the latest fine
                    estimate (zero if none). Applied at the first sample time s with
                    ``s - target >= 0`` (signed 32-bit difference). φ(s) still
                    advances by inc(s-1), so s + 1 is the first sample turned by
                    the new step.
pilot correction    ``φ(s) = φ(s-1) + inc(s-1) + (dphase << 8)`` and ``inc(s) += dinc``.
                    Applied at the first sample time s with ``s - target >= 0``, so s
                    is the first sample turned by the new phase and s + 1 the first
                    that also advances by the new increment.
==================  ========================================================================

o_nco_inc shows inc of the last sample time whose first beat reached the NCO. It is
zero after reset.

Coarse CFO
----------

On i_r16_vld the increment is taken from the R16 angle, with the ±625 kHz ambiguity
resolved from the empty bins of the short training spectrum (bins 0, 7, 8 and 9).

Angle
~~~~~

R16 goes through the vectoring CORDIC after the normalization that we use for every
vectoring input: with w the number of bits that the larger component needs as a
signed value, both components are shifted right by
``max(0, w - 16)``, which leaves them within 16 signed bits, and sign-extended to 18
bits (``i_x = re``, ``i_y = im``). θ is o_z, the angle of R16.

Because ``R16 = sum of x(n)·conj(x(n-16))``, θ is 16 times the phase step per
sample, and in NCO units ``inc = 16·θ``. The NCO follows the signal and the rotator
turns by minus its phase.

Ambiguity
~~~~~~~~~

θ is in the ambiguity zone when ``θ >= AMB_ZONE`` or ``θ <= -AMB_ZONE`` with
AMB_ZONE = 28672 (7/8 of a half turn, a CFO beyond ±546.875 kHz). In the zone the
empty-bin test (below) decides between the two candidates, which differ by a full
turn of θ:

=========================  ======================  =========================
θ                           test says               θx (signed 18 bits)
=========================  ======================  =========================
θ >= AMB_ZONE               negative                θ - 65536
θ <= -AMB_ZONE              positive                θ + 65536
anything else                                       θ
=========================  ======================  =========================

``coarse = 16·θx``, a 24-bit signed increment. The coarse range is therefore
±(2^19 + 4096·16) = ±589824, about ±703 kHz.

Empty-bin test
~~~~~~~~~~~~~~

The test (fgr_cfo_bins) runs on every aligned block of 16 sample times (sidx from
16j to 16j+15) as the samples arrive, on the fe stream before derotation. It turns each block by
+625 kHz (half a bin of the 16-point spectrum) and evaluates four bins. If the CFO
is near +625 kHz the empty bins of the block are 0, 7, 8 and 9. If it is near -625
kHz the spectrum moves down one bin, and the empty bins are 15, 6, 7 and 8. Bins 7
and 8 are empty in both, so only bins 0 and 9 are compared with bins 15 and 6.

With n = sidx mod 16, W = e^(-j2π/32) and the twiddle table

- ``C(m) = round(256·cos(2πm/32))``, ``S(m) = round(256·sin(2πm/32))``, m = 0 to 31
  (the first quadrant is 256, 251, 237, 213, 181, 142, 98, 50, 0)
- ``m1 = n`` and ``m13 = (13·n) mod 32``

each beat with ``en`` set (a = x.re, b = x.im) gives the four terms:

========  ============================  =======================  =======================
bin       turn                          real part                imaginary part
========  ============================  =======================  =======================
Y0        x·W^n                         (a·C1 + b·S1) >> 8       (b·C1 - a·S1) >> 8
Y15       x·W^-n                        (a·C1 - b·S1) >> 8       (b·C1 + a·S1) >> 8
Y6        x·W^13n                       (a·C13 + b·S13) >> 8     (b·C13 - a·S13) >> 8
Y9        x·W^-13n                      (a·C13 - b·S13) >> 8     (b·C13 + a·S13) >> 8
========  ============================  =======================  =======================

with C1 = C(m1), S1 = S(m1), C13 = C(m13) and S13 = S(m13). Per chain each bin sums
its 16 terms (signed 21 bits, exact). Then, per chain and bin, ``y = Y >> 6`` (15
bits) and ``e = y.re² + y.im²``. Over the enabled chains of the block:

- ``Pe = sum of e(Y0) + e(Y9)``, empty if the CFO is near +625 kHz
- ``Me = sum of e(Y15) + e(Y6)``, empty if the CFO is near -625 kHz

The test says positive when ``Pe < Me``, negative when ``Pe > Me``, and nothing on a
tie. Only the sign of Pe - Me is used, so the RTL forms it per chain from
differences of squares, e(Y0) - e(Y15) = (y0.re + y15.re)(y0.re - y15.re) +
(y0.im + y15.im)(y0.im - y15.im) and likewise for Y9 against Y6. The decision is the
same, with four multiplies per chain in place of eight.

The widths follow from the ranges. With 16-bit a and b the largest ``|a·C ± b·S|``
over the table is 32768·(181 + 181) = 11,862,016, so every term lies within
±46,336, a bin within ±741,376 and y within ±11,584. A sum or difference of two y
values therefore fits 16 bits, and each multiply of the energy test is 16 by 16
bits.

The turns need no multiplier. The table has eight non-zero magnitudes, so each beat
forms the eight multiples of a and of b from 3a, 5a and 7a with 13 adders per
operand, selects one multiple for each of the eight products and applies the
twiddle's sign. The products are the exact ``a·C`` and ``b·S`` of the table above.

A block's result is kept from BIN_LAT = 6 clocks after its last beat (sample time
16j+15, ``last`` set) until the next block replaces it, and i_r16_vld uses the
result held in its clock. With det's event latency of 8 clocks this is the last
block that ends at or before the qualification sample time t+48, which lies
inside the STF.

Load timing
~~~~~~~~~~~

R16 and the prefix correlations share one vectoring CORDIC, fgr_cordic_iter
with two micro-rotations per clock (10 clocks from input to angle, a new input
every 8 clocks). A request is the normalized pair registered for the CORDIC, and
its angle is used exactly 17 clocks later, as with a pipelined CORDIC. When the
CORDIC is busy the request waits in one holding register, so an R16 and a
training event in consecutive clocks give their angles in clocks 17 and 18 after
the first, each from the CORDIC's output register. No other pair of requests
comes closer than a symbol, and assertions check that every angle is ready and
still held when it is used. The empty-bin test and the residual phase need no
angle, so they do not use the CORDIC.

i_r16_vld in clock k is registered, normalized in clock k+1 and vectored in clocks
k+2 to k+18, and the coarse increment is computed in clock k+19. The load is pending
from clock k+20, and it takes effect at the first sample time whose first beat
reaches the NCO in clock k+20 or later. o_load and o_load_slot are asserted with
o_cs_vld on that beat at the output 19 clocks later. With sample times four clocks
apart o_load follows i_r16_vld by at most 42 clocks, 11 sample times, against the
requirement of 24.

For stf_reps = 8 and an STF starting at s0 the timeline is:

=========================================  ===============================
event                                      sample time
=========================================  ===============================
trigger t (det)                            s0+17 to s0+31
qualification and R16, t+48                at most s0+79
coarse load takes effect                   at most s0+90
first LTF prefix sample                    s0+128
=========================================  ===============================

Fine CFO
--------

sync sends one prefix correlation per training symbol t (``cpc_t``, over samples
derotated after the coarse load) and later one commit event. Only events whose slot
equals the owner slot are used, and only after a coarse load.

For each training event (i_cpc_idx = t, 0 to 6):

1. ``Σ = Σ + cpc_t``, per component, signed 27 bits (cleared by the coarse load).
2. φ = angle of Σ from the vectoring CORDIC, normalized as for R16.
3. ``r = (256·φ + 2^(L-1)) >> L`` with L = fft_log2. r is the residual increment,
   because φ is the phase that the residual turns the signal by in N samples.
4. ``o_cfo_inc = coarse + r``.
5. ``o_tph = ((t·(N+cp))·r + 128) >> 8``, modulo 2^16, with o_tph_idx = t.

o_cfo_vld and o_tph_vld pulse together 21 clocks after i_cpc_vld (the sum register,
the normalization register, 17 CORDIC clocks, one clock for r and one for o_tph). A
training event that meets an R16 in the same clock waits one clock, because R16 is
served first.

o_tph is the phase that the residual r accumulates between the centre of training
window 0 and the centre of training window t, whose centres are (N+cp)·t apart. The
NCO increment does not change during the training symbols, so this is the common
phase of training symbol t relative to training symbol 0 (o_tph is 0 for t = 0).
est removes it by turning symbol t by -o_tph. Each o_tph uses the estimate
available at its symbol, so the first symbols see a less averaged r than the last.

The commit event (i_cpc_idx = CPC_COMMIT = 7, the correlation is ignored) sets
``target = q + FINE_LAG`` with FINE_LAG = 16, where q is the sidx of the beat with
``last`` set that was on o_cs two clocks before i_cpc_vld. sync sends the commit in
exactly that clock (the clock after the end of sample time q), and beats with
``last`` set are at least four clocks apart, so q is the same sample time in both
builds. The target is then the first prefix sample P_u of a data symbol, and
inc(P_u) is the first increment that contains r of the latest training event.
The NCO input runs 19 clocks ahead of o_cs, so the commit is pending well before
the first beat of P_u arrives.

Commit phase
~~~~~~~~~~~~

The commit changes the increment only. Every data symbol after it therefore keeps
the phase that r turned the signal by between the centre of training window 0,
to which est refers the channel, and P_u. With pilots the common phase measures
it. Without them eq applies it (doc/datapath/pilot.rst, "Symbols without
pilots"), and cfo reports it for that purpose.

cfo keeps wend_0, the wend of the latest window of the owner slot with
``tag.train`` set and ``tag.idx`` = 0 (``i_win_vld``) since the coarse load. In
the clock in which a commit takes effect at sample time s (the first beat of s
reaches the NCO):

1. D2 = 2·(target - wend_0) + N - 1, from the signed 32-bit difference, limited
   to 0 to 2^14 - 1, and 0 when no such window has been seen. D2 is twice the
   distance from the window's centre wend_0 - (N - 1)/2 to the target.
2. In the next clock, the product r · D2 with the r that the commit added, and
   ``o_cph = ((r·D2 + 256) >>> 9)`` modulo 2^16, which is r·D2/2 NCO units in
   angle units.

o_cph_vld pulses with ``o_cph_slot`` = owner two clocks after the commit took
effect, unless a coarse load takes effect in that clock. The product shares the
o_tph multiplier, with r taken as 18 bits (|r| <= 2^17 at N >= 64). Every
training estimate has long left the multiplier by then, and an assertion checks
that the two never meet.

Residual before the commit
~~~~~~~~~~~~~~~~~~~~~~~~~~

The training symbols and the data symbols before the commit are derotated at
the coarse increment. Their common phase is removed downstream, but inside each
window the coarse error r still turns the samples, and every tone leaks into its
neighbours by about (π·ε)²/3 of its power, with ε = r·N/2^24 the offset in tone
spacings. A coarse error of 770 Hz (r = 646) gives -47 dB at N = 64 and -29 dB at
N = 512, where it lies above the noise of a burst at 35 dB SNR. est's channel
terms carry the leakage of the training symbols into every data symbol, so at
large N and high SNR the coarse error limits the EVM with or without pilots. A
commit before data symbol 0 would remove the leakage from that symbol only.

Pilot corrections and ownership
-------------------------------

cfo keeps the wend of the latest window that sync has taken for each slot
(``i_win_vld``). i_ncorr is taken only when all of these hold:

- ``i_ncorr.slot`` equals the owner slot, and a coarse load has happened since reset
- no coarse load is in progress, which is the stretch from the clock of i_r16_vld
  until the load takes effect

A taken correction gets ``target = wend + LOOP_LAG`` with LOOP_LAG = 8, where wend
is the latest window of its slot. fgr_pilot sends a correction in the clock after
that window, so the target is 8 sample times after the window's last sample. The
NCO input runs 19 clocks ahead of o_cs, so the correction is pending well before
the first beat of the target arrives. cp is at least 8, so the target lies in the
gap before the next window or at its first sample, and no window contains the
change. At most one correction is pending, because windows of a slot are at least
N + cp sample times apart. A correction and a commit that meet at one sample time
both apply, the increment then being ``inc(s-1) + r + dinc``.

The summed correction of a burst's last three data symbols is the exception
(doc/datapath/pilot.rst, "Release"). fgr_pilot sends it after the pilots of the
burst's last data symbol, well after that symbol's window, so its target is
already past and it takes effect at the first sample time whose first beat
reaches the NCO after it was taken. It changes the NCO only after the burst's
last window. It leaves after the last symbol has passed the FFT and eq, long after
the target of the correction released at the last window, so at most one
correction is still pending.

When a correction takes effect at sample time s, o_cfo_vld pulses with
``o_cfo_inc = inc(s)``, without o_tph_vld. o_cfo_slot gives the owner slot with
a fine estimate and the correction's own slot with a correction. A coarse load
drops a pending correction. ctl builds the record's CFO from the fine estimates
(o_cfo_vld with o_tph_vld) and from fgr_pilot's corrections directly, so a
correction that cfo drops still reaches the record of its burst
(doc/interface.rst, "Status records").

Corrections of another slot are dropped, so a burst that is still draining cannot
move the NCO after the next burst has loaded it. Corrections that arrive while a
load is in progress are dropped as well, because the load would clear them and
the drained burst has no window left that they could reach. The same ownership
rule applies to sync's events.

Reset
-----

Reset clears the NCO (φ = 0, inc = 0), every pending event, the fine sums, the
window ends and the owner, and empties both CORDIC pipelines. Until the first coarse load the stream is
turned by zero, so it passes unchanged apart from the 19-clock delay.

Results
-------

The unit testbench (dv/unit/cfo) sends the short training sequence at a given CFO
on every chain (each with its own gain and phase) and forms R16 as det does. It
checks the load sample, the slot, the coarse increment against the angle of R16
and against the true CFO, and every derotated beat against a floating-point
rotation by the NCO phase of the specification. Expected values come from the
testbench, never from the design.

=========================================  ======================  ======================
measured                                   make test BUILD=large   make test BUILD=small
                                           TEST=cfo                TEST=cfo
=========================================  ======================  ======================
load after the qualification sample        8 sample times          7 sample times
coarse error, 40 dB SNR, 12 CFOs           471 Hz at most          366 Hz at most
derotation error over input magnitude      4.9e-4 at most          3.4e-4 at most
right side at 6 dB, ±610 to ±640 kHz       16 of 16                16 of 16
fine residual for φ = 300 at N = 64        1204 (1200 ideal)       1204 (1200 ideal)
commit phase for that residual             332 (331.6 ideal)       336 (336.3 ideal)
=========================================  ======================  ======================

The twelve CFOs are 0, ±200, 480, -560, ±600, ±625, ±650 and 150 kHz. A commit sent
with sync's timing took effect at exactly q + 16, and corrections and correlations
of the slot that does not own the NCO were dropped, in both builds. After a
training window 0 of the owner, the commit gave one o_cph within one angle LSB
of the testbench's r·(target - wend_0 + 31.5)/256, in both builds. A pilot
correction sent in the clock after a window of the owner slot took effect at
exactly wend + 8, with one o_cfo_vld carrying the new increment, and every beat
from the load on matched the rotation with the commit, the phase step and the trim
at their samples. A correction sent in the clock after i_r16_vld, with its target
already passed, was dropped. A training event sent alone, in the same clock as an
R16, and one clock before an R16 gave its estimate in the clocks that the Fine CFO
section states (the second one clock later, the third on time), in both builds.
The pilot corrections come from injected events
here, and the pilot testbench checks the side that sends them. The fine estimate also runs
from real prefix correlations in the sync testbench, which places fgr_cfo in front
of fgr_sync (see the sync results).
