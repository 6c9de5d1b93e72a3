Front end (fgr_fe)
==================

The front end is one datapath shared by the chains. Each chain has a small
alignment FIFO behind its ADC strobe, and once every enabled chain holds a sample,
one sample time is issued as NUM_CHAINS beats on consecutive clocks. Each beat
then passes a fixed pipeline that scales the code, removes DC, gates and updates
the moment estimates, adapts the IQ coefficient w and applies it. Every piece of
per-chain state is a register indexed by the beat's chain. Beats of one chain are
at least four clocks apart, and every per-chain loop closes in at most two clocks.
The FIFOs, the issue logic and the blanking counters are in ``fgr_fe_align``, and
``fgr_fe`` holds the datapath.

Ports
-----

=================  =========  =====================================================
port               direction  use
=================  =========  =====================================================
i_adc_stb[c]       in         ADC strobe of chain c, one per 20 Msps sample
i_adc_i/q[c]       in         12-bit two's complement codes, valid with the strobe
i_agc_gain[c]      in         7-bit AGC gain of chain c, any change is a gain step
i_hold             in         AGC hold request from ctl
i_iq_freeze        in         hold the applied IQ coefficient
o_agc_hold         out        i_hold registered once
o_cs_vld, o_cs     out        chain-sample stream (``fgr_cs_t``)
o_adc_ovr[c]       out        one-clock pulse per sample lost to an overrun
o_gain_step[c]     out        one-clock pulse per gain change
o_iq_w[c]          out        applied w of chain c, re and im in signed Q1.15
=================  =========  =====================================================

Alignment and issue
-------------------

Each chain of the build has an ALIGN_DEPTH = 4 entry FIFO, and every strobe of
the chain pushes its I and Q codes, whether the chain is enabled or not. The issue
logic uses an active mask, a registered copy of ``chain_mask``, and a chain is
enabled when its bit in the active mask is set. A push of an enabled chain that
finds the FIFO full, with no pop in the same clock, drops the sample and pulses
``o_adc_ovr[c]``. A disabled chain drops such a sample without a pulse.

A new ``chain_mask`` is taken in the first clock in which it differs from the
active mask and no sample time is in issue. The FIFOs are not emptied, and a
sample time may start in that clock with the new mask. Because every chain keeps
capturing in step with the others, a mask change drops no sample time, ``sidx``
keeps counting ADC sample periods, and a newly enabled chain issues its own sample
of the first sample time that starts with it. The active mask is reset to zero,
so the first clock after reset takes the configured mask in this way.

A sample time is issued when every enabled chain's FIFO holds a sample and at
least four clocks have passed since the previous issue. It always completes with
the mask it started with. The beats follow on consecutive
clocks, chain 0 first, and each chain pops its FIFO on its own beat, a disabled
chain only when its FIFO holds a sample. A
sample time therefore takes NUM_CHAINS clocks, and issues are four clocks apart at
the steady 20 Msps rate. ``sidx`` starts at 0 after reset and counts issued sample
times. Nothing is issued while the active mask selects no chain of the build.

Output format
-------------

A beat issued in clock t is on ``o_cs`` in clock t + 12.

==========  ==================================================================
field       value
==========  ==================================================================
sidx        sample time, 32 bits, wraps
chain       beat index c, 0 to NUM_CHAINS-1
first       c = 0
last        c = NUM_CHAINS-1
en          bit c of the active mask
sat         I or Q code is -2048 or 2047
clip        abs(I) or abs(Q) is at least CLIP_CODE = 1792 (7/8 of full scale)
blank       the beat is inside gain-step blanking
x           corrected sample z, signed 16 bits, or 0 when blanked or not enabled
==========  ==================================================================

A beat with ``en`` clear has every flag and ``x`` zero. A blanked beat has
``blank`` set and ``x`` zero, and still carries ``sat`` and ``clip`` from its
codes.

Arithmetic per beat
-------------------

The steps below run for each beat of an enabled chain. Shifts of signed values are
arithmetic, so ``>>`` rounds towards minus infinity unless rounding is stated.
State is read as it was after the previous beat of the same chain. Every register
is reset to the value in the state table.

1. Scaling. ``s = code << 3`` for I and Q, so s lies in [-16384, 16376].
2. DC removal with the DC estimate before this sample:
   ``y = s - ((dc + 2^14) >> 15)``, where dc has 15 fraction bits. The result
   always fits 16 bits.
3. DC update, skipped on a blanked beat:
   ``dc = dc + (((s << 15) - dc) >> dc_shift)``.
4. Sample power ``p = yI² + yQ²`` (unsigned 31 bits) and its short average
   ``pw = pw + ((p - pw) >> 4)`` (unsigned 32 bits).
5. Signal gate, using the floor before this sample: ``gate = pw > 8·fl``, where fl
   has 16 fraction bits (so the test is ``pw << 16 > fl << 3``).
6. Floor update with the new pw:

   - if ``(pw << 16) < fl``: ``fl = fl - ((fl - (pw << 16)) >> 6)``
   - otherwise: ``fl = fl + (((min(pw, 4·fl_int) << 16) - fl) >> 16)``, with
     ``fl_int = fl >> 16``
   - then ``fl = max(fl, FE_FLOOR_MIN << 16)``, FE_FLOOR_MIN = 256.

7. Moments, only when gate is set and the beat is not blanked, with 14 fraction
   bits: ``mII = mII + (((yI² << 14) - mII) >> 18)``, likewise mQQ from yQ² and
   mIQ from yI·yQ. mII and mQQ are unsigned 46 bits, mIQ signed 46 bits.
8. Normalization (no update when mII + mQQ is zero):
   ``P = mII + mQQ``, ``M2r = mII - mQQ``, ``M2i = 2·mIQ``. With b the position of
   the leading one of P (bit 0 is position 0), ``Pn = P >> (b - 15)`` and
   ``M2n = M2 >> (b - 15)`` when b >= 15, or the same shifted left by 15 - b when
   b < 15. Pn is then in [2^15, 2^16).
9. Coefficient update. wa is the adapted coefficient, signed 32 bits with 30
   fraction bits per component, and ``wq = wa >> 15`` (signed Q1.15).
   ``g = (M2n << 15) + ((wq·Pn) << 1)`` per component (signed 35 bits, the
   product being a real times complex multiply) and
   ``wa = sat(wa - (g >> (iq_mu + 9)))``, where sat clamps each component to
   [-2^30, 2^30 - 1].
10. Applied coefficient. When i_iq_freeze was low in the clock the beat was issued,
    ``wp = wa >> 15`` using wa after step 9. Otherwise wp keeps its value. wp is
    ``o_iq_w[c]``.
11. Correction with wp:
    ``zI = sat16(yI + ((wpI·yI + wpQ·yQ + 2^14) >> 15))`` and
    ``zQ = sat16(yQ + ((wpQ·yI - wpI·yQ + 2^14) >> 15))``, where sat16 clamps to
    [-32768, 32767]. This is z = y + w·conj(y) rounded half up.

The sample of step 11 therefore uses the coefficient updated with its own moments.
The fixed point of step 9 is w = -M2/(2P) for the current moments, the first-order
solution of E[z²] = 0. With the model y = αx + βx* of the reference thesis on IQ
imbalance in OFDM receivers (section 3.2), the residual image left by that fixed
point is β·|β|²/(|α|²+|β|²), which is about -73 dB at 1 dB and 2 degrees.

The gate keeps the moments on signal only. A sample updates them when its short
power average exceeds eight times (9 dB above) the tracked floor. The floor falls
with a time constant of 64 samples and rises with a time constant of 65536 samples,
at most a factor of four at a time, so a long gap of noise leaves the moments and
the coefficient where the last signal put them. The coefficient keeps iterating on
held moments, which does not move its fixed point. The floor is reset to its
maximum, so the gate stays shut until the floor has settled on the input's noise.

State per chain
---------------

==========  ===========================  =====================
register    format                       reset
==========  ===========================  =====================
dc          signed 31 bits, 15 fraction  0
pw          unsigned 32 bits             0
fl          unsigned 48 bits, 16 frac.   2^48 - 1
mII, mQQ    unsigned 46 bits, 14 frac.   0
mIQ         signed 46 bits, 14 frac.     0
wa          2 x signed 32, 30 fraction   0
wp          2 x signed 16, Q1.15         0
blank_cnt   unsigned 8 bits              0
==========  ===========================  =====================

Gain steps and blanking
-----------------------

``i_agc_gain[c]`` is compared every clock with its value in the previous clock. For
an enabled chain a difference pulses ``o_gain_step[c]`` in the next clock and loads
blank_cnt with ``blank_len``. The first clock after reset only captures the gain,
and a disabled chain keeps blank_cnt at zero. A beat issued
while blank_cnt is non-zero is blanked and decrements blank_cnt, so the
``blank_len`` sample times issued after the clock in which the change is seen are
blanked. Gain steps and the clearing of blank_cnt use ``chain_mask`` as configured,
not the active mask. A blanked beat
holds dc, pw, fl and the moments, and the coefficient keeps iterating on the held
moments. A second step during blanking restarts the count.

Reset
-----

The reset is synchronous and returns every register to the state table. It empties
the alignment FIFOs, drops the beats in flight and restarts ``sidx`` at 0, so the
first sample time after a reset is aligned afresh. A strobe in the first clock
after the reset is accepted. ``o_agc_hold`` is the registered ``i_hold`` gated with
``i_rst_n``, so it is low in every clock in which ``i_rst_n`` is low, including the
first. The corrector starts again from w = 0 and the floor
from its maximum, so the gate stays shut until the floor has settled (about 900
samples for noise 50 dB below full scale). The unit test resets the block in
mid-traffic with strobes running and checks every beat after it.

Convergence of the corrector
----------------------------

The moments average over 2^18 gated samples. They start from zero, and P and M2
carry the same weights, so M2/P is a plain running mean from the first gated
sample and the coefficient does not wait for the moments to fill. Near its fixed
point the coefficient error decays by ``2·Pn·2^-(iq_mu+8)`` per sample, with Pn in
[1/2, 1) depending on the signal power, which is a time constant of 2,048 to 4,096
samples at iq_mu = 4.

On a tone the moments hardly fluctuate, so convergence is set by the coefficient
loop. From w = 0 the image at 1 dB and 2 degrees starts 24.4 dB below the wanted
tone, and 45 dB needs the error to fall by a factor of 10.7 (2.37 time constants).

On OFDM-like input the moments fluctuate. For a complex Gaussian signal averaged
over M samples the error of w has a variance of about 1/(2M), so the image
rejection is about 2M and changes slowly, with the time constant of the averaging.
After reset the rejection therefore grows with the number of gated samples, and
45 dB needs about 16,000 of them on average and several times that on an unlucky
chain. We expect about 60 dB once the moments have settled (after about 2^18 gated
samples, 13 ms of signal at 20 Msps). The averaging was lengthened from 2^10 to
2^18 samples because 2^10 left 36 to 38 dB on OFDM input.

The corrector's convergence time is 2^17 signal samples after reset. From then
on it holds 45 dB of image rejection on every chain at 1 dB and 2 degrees of
imbalance, at any CFO, on OFDM input at 40 dB SNR. The worst chain of the
OFDM-like run below converges after 104,245 samples, and ``corrector_runin`` gives
27,200 at 200 kHz (both from seed 1).

``iq_mu`` keeps its reset value of 4. The update uses the Q1.15 copy of wa, so it
stops moving when the error is below about 2^(iq_mu-22). Values of iq_mu above 10
can therefore leave a residual image above -70 dB.

Timing
------

====================================  ======================
path                                  clocks
====================================  ======================
issue clock to the clock on o_cs       12
i_iq_freeze sampled                   in the issue clock
i_agc_gain change to o_gain_step      1
i_hold to o_agc_hold                  1
strobe to issue (FIFO empty before)   1 at the least
====================================  ======================

Results
-------

The testbench drives every chain with skewed strobes (chain 2 a sample and a clock
behind), DC offsets, a gain step per chain and, from sample 3000, a tone at bin 200
of 4096 with 1 dB and 2 degrees of imbalance (signs differing per chain) and about
40 dB SNR. A model written from this document, including the alignment and issue
rules clock by clock, checks every beat bit-exactly (x, flags, issue-to-output
clocks and o_iq_w). The run covers the freeze window, a disabled chain, an
overrun, 16 changes from one chain to all chains at every clock phase, 80 random
mask changes, a reset in mid-traffic and ``o_agc_hold`` in every reset clock.

After a second reset the chains get OFDM-like input for 200,000 sample times:
complex Gaussian bursts of 4,000 samples at 400 codes rms with 400-sample noise
gaps, the same imbalance, 40 dB SNR and DC offsets, after 2,000 samples of noise.

Image rejection on the tone is the ratio of the tone to its image in a
Hann-windowed 4096-point FFT of the last 4096 output samples. Elsewhere it is
computed from the applied w and the known imbalance as
``|α + w·conj(β)|² / |β + w·conj(α)|²``. Convergence is the last sample, counted
from the start of the signal, after which that rejection stays at 45 dB or more.
On OFDM-like input the minimum and the mean are taken over sample times 120,000 to
200,000. ``check.py`` computes all of them in NumPy. The requirement is 45 dB per
chain.

Figures from ``make test BUILD=large TEST=fe`` (seed 1):

=====  ===============  =========  ===========  =================  ===========  ==============
chain  imbalance        tone IRR   tone conv.   OFDM IRR min/mean  OFDM conv.   DC residual
=====  ===============  =========  ===========  =================  ===========  ==============
0      +1 dB, +2 deg    70.3 dB    7,167        51.0 / 52.1 dB     12,613       -0.3, 2.2 LSB
1      -1 dB, +2 deg    68.9 dB    6,904        61.0 / 65.9 dB     8,209        1.1, -0.6 LSB
2      +1 dB, -2 deg    64.6 dB    6,867        48.4 / 55.7 dB     104,245      -0.1, -0.1 LSB
3      -1 dB, -2 deg    68.8 dB    6,993        53.9 / 57.9 dB     13,417       -1.2, -1.1 LSB
=====  ===============  =========  ===========  =================  ===========  ==============

Convergence is in samples. The uncorrected image is 24.4 dB down on every chain. DC
residuals are in 16-bit output LSBs against input offsets of 800 to 1520 LSBs.
``make test BUILD=small TEST=fe`` gives the chain 0 figures. Each chain blanked
exactly 16 beats for its one gain step.
