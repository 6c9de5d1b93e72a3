Burst detection (fgr_det)
=========================

The detector looks for the 16-sample periodicity of the short training field. For
every sample time n it forms the lag-16 autocorrelation C(n) and the power P(n)
over a 16-sample sliding window, summed over the enabled chains, and compares
|C(n)| with a tracked noise floor and with the window powers. The first sample time
above both thresholds while armed is the trigger. The detector then watches the
next DET_Q = 48 sample times and either qualifies the trigger, handing R16 to the
coarse CFO estimator, or rejects it. After a qualification it reports the end of
the plateau as a later event.

Every value below is an exact integer. Shifts of signed values round towards minus
infinity. The detector works on 12-bit samples from which a first-order blocker has
removed the offset of each chain. With v the 16-bit ``x`` of chain c at sample time n
as delivered by fgr_fe, and D_c the offset accumulator of chain c (signed 15 bits per
component, cleared by reset), the beat of chain c does the following per component:

- ``u_c(n) = min(max((v + 8) >> 4, -2047), 2047)``
- ``x_c(n) = min(max(u_c(n) - (D_c >> 3), -2047), 2047)``
- then ``D_c = D_c + x_c(n)``

A beat with ``blank`` set gives ``x_c(n) = 0`` and clears D_c instead, because the
offset before a gain step does not hold after it. D_c runs on every beat of the
chain whether enabled or not. fe's ``x`` carries three fraction bits below the ADC
code, so u_c keeps one, and the rounding leaves no offset. The ``sat`` flag of the
stream is not used.

Ports
-----

=================  =========  ====================================================
port               direction  use
=================  =========  ====================================================
i_cs_vld, i_cs     in         chain-sample stream from fgr_fe
i_arm              in         triggers are allowed while high
i_hold             in         a burst holds the AGC (``o_hold`` of fgr_ctl)
o_trig             out        trigger event
o_trig_start       out        trigger sample time - DET_LAG (DET_LAG = 32)
o_qual, o_rej      out        outcome, DET_Q = 48 sample times after the trigger
o_r16_vld, o_r16   out        R16 with o_qual, signed 24-bit re and im
o_stf_end_vld      out        plateau-end event after a qualification
o_stf_end          out        estimated first sample time after the STF
o_qual_energy      out        S of the qualified stretch, zero-extended to 40
                              bits, with o_qual
o_floor[c]         out        idle noise floor of chain c, unsigned 16 bits
=================  =========  ====================================================

Metric
------

Per chain and sample time:

- ``c_c(n) = x_c(n)·conj(x_c(n-16))``, signed 24 bits per component
- ``l_c(n) = x_c(n)·conj(x_c(n-8))``, signed 24 bits per component
- ``h_c(n) = x_c(n)·conj(x_c(n-6))``, signed 24 bits per component
- ``f_c(n) = x_c(n)·conj(x_c(n-4))``, signed 24 bits per component
- ``p_c(n) = |x_c(n)|²``, unsigned 23 bits
- ``P_c(n) = sum of p_c(m) for m = n-15 to n``, unsigned 27 bits

Samples before reset count as zero, and P_c runs on every chain whether enabled or
not. Summed over the chains whose beat of sample time n has ``en`` set:

- ``cs(n)``, ``ls(n)``, ``hs(n)``, ``fs(n)``, ``ps(n)``: sums of c_c, l_c, h_c, f_c
  and p_c
- ``C(n) = sum of cs(m) for m = n-15 to n``, signed 30 bits per component
- ``P(n) = sum of P_c(n)``, unsigned 29 bits
- ``Λ(n) = sum of (F_c >> 8)`` with the floors before the update at n (below),
  unsigned 29 bits

The magnitude is approximated by ``mag(v) = max(|re|, |im|) + (min(|re|, |im|) >> 1)``,
which overestimates |v| by at most 11.8 %. Sample time n is above threshold when
both hold:

- ``32·mag(C(n)) > det_thresh·lead(Λ(n))``, so |C| exceeds det_thresh (u4.4) times
  half the summed floor
- ``4·mag(C(n)) > P(n) + P(n-16)``, so at least half the mean power of the two
  windows is periodic

A product never takes an operand wider than 18 bits, so a wider value enters it
through its 18 leading bits. With w the number of bits of the unsigned value v,
``lead(v) = (v >> e) << e`` with ``e = max(0, w - 18)``. The error is below 2^-17 of
the value.

The second rule uses both windows that C pairs. With P(n) alone, the falling edge
of a strong burst triggered: C(n) then pairs weak new samples with strong ones 16
samples older, while P(n) holds only the weak ones. During the STF at an SNR of s
the ratio |C| / P is s/(1+s), so the second rule needs about 0 dB. With the floor at
about 0.6 of the noise window power (below), the default det_thresh of 3.0 puts the
first rule near -0.5 dB, so a full STF window triggers from about 0 dB.

Offset blocker
--------------

We remove each chain's offset ahead of the delay lines because a constant is
periodic at every lag. Under a strong CW it would raise C, P and the floors, and a
tone with a constant of similar power defeats the lag-8 term (see States and
events). fe's DC tracker does not step under a strong CW, so a constant that
appears under a CW stays in fe's output.

The blocker of the first section is the linear, time-invariant filter
``H(z) = (1 - z^-1) / (1 - (7/8)·z^-1)`` with a time constant of 8 samples, and
every lag product, square and window of the detector takes its output. Therefore:

- a tone stays a tone of the same frequency, and its lag-16, lag-8, lag-6 and
  lag-4 sums keep equal magnitudes;
- a constant decays by a factor of 0.12 every 16 samples;
- the STF under a CFO stays a 16-periodic signal times the CFO phasor once the
  filter's transient has died away, so the angle of R16 is unbiased apart from
  that transient.

The time constant is bounded from above by the end of a strong burst. When the
input falls, the blocker's output is a decaying constant of about the mean of the
last samples before the fall, and its samples 16 apart differ by the factor
``a^16`` with a the pole. The lag-16 products pair such a tail with itself, so
|C| is ``a^16·P(n-16)`` and P(n) is ``a^32·P(n-16)``, and the second threshold rule
holds when ``4·a^16 > 1 + a^32``, that is for ``a^16`` above 0.27 or a time constant
above about 12 samples. With 16 samples (``a^16`` = 0.36) the tail of every strong
burst met both rules, and the trigger it caused kept the detector from a burst
that followed closely. With 8 samples (``a^16`` = 0.12) the tail gives ``4·|C|``
of at most 0.47 of ``P(n) + P(n-16)``. The same tail follows a tone that steps
down in level and frequency, from the old tone's content near DC, and with 16
samples it carried a stretch across such a step past the qualification rules.

The bound from below is the start transient of the STF, which biases R16 and
grows as the time constant shrinks. In the unit test the noise-free coarse CFO
error stays below 0.75 kHz (see Results).

For white noise the blocker raises the noise power by 1/15 and leaves a
correlation of about -0.008 of its output noise power at lag 16, -0.025 at lag 8,
-0.032 at lag 6 and -0.042 at lag 4. Its gain at the STF's bins lies between
0.88 and 1.07 over the CFO range.

At the end of a strong burst the falling edge of the second threshold rule
remains (see Metric). With one chain the lag-16 sum over a window that still holds
a few samples of a noise-like burst exceeds the rule by chance, in the first 15
samples after the last one, as it does without a blocker. A floating-point
evaluation of the rules, made outside the project, found such a trigger after 5 to
8 % of noise-like bursts of 800 codes rms over noise of 7 codes rms. The trigger's
estimated start then lies at least 17 samples before the end of the burst, and the
detector is back in search 64 samples after that end at the latest.

P_c and the floors also take the blocked x_c. The power rules then compare C with
the power of the same signal, and an offset left by fe does not raise the floor.
Keeping them on u_c would need a second 16-sample line of u_c per chain.

Noise floor
-----------

Each chain has a floor F_c (unsigned 35 bits, reset to 2^35 - 1), kept in the units
of P_c with 8 fraction bits, that is 4096 times the mean power of x_c. It is updated
at sample time n, after Λ(n) has been formed, when the detector was in search after
sample time n-1. With ``G = 256·P_c(n)``:

- if ``G < F_c``: ``F_c = F_c - ((F_c - G) >> 4)``
- otherwise: ``F_c = F_c + ((min(G, 4·F_c) - F_c) >> 12)``
- then ``F_c = max(F_c, FLOOR_MIN)``, FLOOR_MIN = 4096

The fraction bits keep the slow rise resolved at low noise levels. Since fe's x is
16 times x_c, F_c is in the units of the window power of fe's x, as o_floor and the
signal-loss check expect.

The floor falls within tens of samples and rises by at most a factor of four in
about 1,900 samples, so it settles on a low quantile of the noise window power and a
short burst barely moves it. In white noise the unit test measures F_c at 0.56 to
0.68 of the mean window power (default and long runs of both builds).

Note that a blanked beat is a zero sample, so gain-step blanking pulls
the floor down within tens of samples, and it rises again by at most a factor of
four in about 1,900 samples. Until it has, the first trigger rule sits lower than
the noise calls for. F_c is not held over blanked beats.

Idle floor
----------

fgr_ctl takes the signal-loss threshold of a burst from ``o_floor`` at its
qualification, and F_c is not fit for that in two cases:

- Once the detector is back in search, F_c rises under a long burst towards the
  burst's own level, so a burst that follows it closely would be checked against
  the first burst's power.
- After a gain step that raises the noise, F_c needs about 1,900 samples per 6 dB
  to reach the new noise, and the loss check cannot fire meanwhile.

Each chain therefore has a second floor H_c (unsigned 35 bits, reset to 2^35 - 1)
with a settle count K_c (unsigned 9 bits, reset to SETTLE = 320). At sample time n,
in the same place as F_c:

- if the beat of chain c has ``blank`` set: ``H_c = 2^35 - 1`` and ``K_c = SETTLE``,
  in any state;
- otherwise, if the detector was in search after sample time n-1 and i_hold is low
  for n: H_c takes the update rule of F_c with the same G, and K_c is decremented
  when it is not zero;
- otherwise H_c and K_c keep their values.

i_hold is taken with the first beat of n in the same clock as i_arm (see States and
events). With ``h = min(H_c >> 8, 65535)`` and ``f = min(F_c >> 8, 65535)``:

- ``o_floor[c] = h`` when K_c = 0
- ``o_floor[c] = min(h, f)`` otherwise

One unit of o_floor is 16 units of the mean power of fe's x per sample. H_c holds from
the trigger of a burst to its end, because fgr_ctl keeps ``o_hold`` high over that
time, so no burst lifts it. After a blanked stretch H_c falls from its maximum onto
the new noise as it does after reset, which takes about
``16·ln(2^35 / (256·P_c)) + 16`` sample times, about 270 for a floor at
FLOOR_MIN. A burst that qualifies after K_c has reached zero is therefore checked
against the noise at its own gain.

Until then H_c may still lie far above the noise, for example on the short training
of a burst that the step came in, and o_floor gives the lower of the two floors. We
do not restart F_c in the same way, because a floor at its maximum blocks the first
trigger rule. By the fall rate, a burst whose short training follows the step would
then trigger about 50 to 100 samples late at the levels of the top-level tests, and a
step 12 samples into the STF would cost the burst. This is estimated and was not run.

Note that a burst that qualifies within SETTLE updates after a gain increase gets
its threshold from F_c, which still lies below the new noise, so its signal-loss
check stays weak as before.

States and events
-----------------

=======  ===================================================================
state    behaviour at sample time n
=======  ===================================================================
SEARCH   if i_arm is high and n is above threshold, n is the trigger t:
         pulse o_trig with ``o_trig_start = t - 32`` and go to QUAL
QUAL     accumulate over n = t+1 to t+48, and at n = t+48 pulse o_qual (go to
         PLATEAU) or o_rej (go to SEARCH)
PLATEAU  at the first n that is not above threshold, or at n = t+48+256,
         pulse o_stf_end_vld with ``o_stf_end = n - 8`` and go to SEARCH
=======  ===================================================================

i_arm is used only in SEARCH. The value that applies to sample time n is the one in
the clock two clocks after the first beat of n is on i_cs. fgr_ctl sets it from the
sample index of the same beats. It arms the detector for n only while it searches
for a head and n - 32, the estimated start of a trigger at n, lies inside the
head's arrival window. Every trigger is therefore one that fgr_ctl takes, unless a
flush comes during its qualification, and a trigger whose estimated start would lie
before the window cannot occur. A rejected trigger is back in search at t+49, so a new trigger can come one sample
time after o_rej, well inside REARM_MAX = 64. Only one
trigger is open at a time. The floors F_c hold from the trigger until the detector
is back in search, and the idle floors also while i_hold is high.

Over the qualification stretch n = t+1 to t+48 the detector sums over the three
parts n = t+1 to t+16, t+17 to t+32 and t+33 to t+48 (parts 1, 2 and 3):

- ``R1``, ``R2``, ``R3``: sums of cs(n) over the parts, and ``R = R1 + R2 + R3``,
  signed 32 bits each
- ``L1``, ``L2``, ``L3``: sums of ls(n) over the parts, signed 32 bits each
- ``M1``, ``M2``, ``M3``: sums of fs(n) over the parts, signed 32 bits each
- ``N1``, ``N2``, ``N3``: sums of hs(n) over the parts, signed 32 bits each
- ``S = sum of ps(n)``, unsigned 31 bits
- ``A``, the number of sample times above threshold, and ``A1``, the number among
  t+1 to t+16
- ``K``, set when any enabled chain's beat has ``clip`` set
- ``B``, set when any enabled chain's beat has ``blank`` set in one of the sample
  times t-15 to t+48
- ``E1``, ``E2``, ``E3``: set when the part is clean, that is when no sample time n
  of the part has a blanked beat of an enabled chain at any of n-6 to n

The trigger qualifies when all four hold:

- plateau: ``A >= det_plateau`` (a value above 48 never qualifies)
- periodic and not CW:
  ``256·mag(R) > 64·W + 2·det_cw·(lead(mag(L1)) + lead(mag(L2)) + lead(mag(L3)))``,
  with det_cw (u1.7) the weight of the lag-8 term
- not CW at lags 4 and 6, by the parts rule when at least one part is clean and
  by the whole rule otherwise
- no clipping: K is clear

With RC the sum of Ri and Q the sum of ``mag8(Mi) + mag8(Ni)``, both over the
clean parts i, and every magnitude unsigned 33 bits:

- parts rule: ``7·mag8(RC) > 8·Q``, exact
- whole rule: ``5·mag(R) > 8·mag(M1 + M2 + M3)``, exact

The parts rule alone takes a closer magnitude,
``mag8(v) = max(a, a - (a >> 3) + (b >> 1))`` with ``a = max(|re|, |im|)`` and
``b = min(|re|, |im|)``, unsigned, whose error lies between -3.0 % and +0.8 %. The
other rules keep mag().

The detector finds E1 to E3 from the count behind B (see Products and sharing), the
number of sample times since the last one with a blanked beat of an enabled chain,
saturating at 16. A stretch sample n makes its part unclean when n itself has such
a beat or when the count before the update at n is below 6.

The power term is ``W = 2·S + max(0, P(t) - P(t+48))``, unsigned 33 bits, with P the
window power of the metric at the trigger t and at the last stretch sample t+48.
When B is set, ``W = 2·S``.

R pairs the stretch with the 48 samples 16 sample times earlier (t-15 to t+32), whose
power is S + P(t) - P(t+48) while the chain enables stay the same. W is therefore S
plus the larger of S and that power, and for a signal of steady level it is 2·S.
|R| exceeds S mainly where the earlier samples are the stronger, for example a CW
that steps down in level just before the stretch. Its lag-16 products then pair the
weak new tone with the strong old one. A step from 388 to 164 codes rms and from
1.63 to 1.44 MHz gives |R| of about 1.4·S, and with 128·S in place of 64·W such a
stretch passed.

B marks a stretch that a gain step reaches. Blanking puts at least one zero
sample between the two gains, and with a blanking length of 16 or more no lag-16
product pairs a sample before the step with one after it. The excess of P(t) over
P(t+48) then measures only the change of gain, and for an STF with a step down
inside the stretch it would reject a stretch whose lag-16 products are all
coherent. A step of 6 dB down 26 to 34 samples into the STF did so, and the next
trigger came 49 sample times later. With a blanking length below 16, a CW whose
gain steps down inside the stretch gets no protection from W.

Without the lag-8 term the second rule asks that the lag-16 sum over the stretch
holds at least half of its power. The STF gives s/(1+s) at an SNR of s, while
noise that held the window metric up by chance gives about 0.15. A tone is
periodic at every lag, so its lag-8 and lag-16 sums have the same magnitude, and
with the default det_cw of 0.75 the rule then needs 2·|R| > S + 1.5·|R|, which no
tone meets at any level. The STF has no lag-8 periodicity (its 16-point spectrum
puts equal energy on even and odd bins), and a four-tap channel leaves its lag-8
ratio small, so the term costs the STF little.

We use lag 8 rather than lag 1 because a channel with taps one sample apart
raises the lag-1 ratio of the STF from 0.15 to as much as 0.75, while the lag-8
ratio only mixes in the STF's lag-5 to lag-11 values, which are all below 0.16.
A ratio test on its own (|L| against |R| or S) cannot tell a tone 0 to 5 dB above
the noise from a faded STF over a 48-sample stretch of one chain, and such tones
passed the earlier lag-1 rule. Weighting |L| against the margin of |R| over S/2
rejects them, because the noise that lets a weak tone pass the periodic part
leaves its lag-8 sum as large as its lag-16 sum.

The lag-8 term sums the magnitudes of three 16-sample parts rather than taking
the magnitude of one sum, because a CW whose frequency changes inside the stretch
would otherwise pass. Two tones a multiple of 1.25 MHz apart that follow each
other have lag-16 sums in phase and lag-8 sums in opposite phase, so one lag-8 sum
over the stretch cancels while R adds up. Every part that holds one tone keeps
its own lag-8 magnitude, as large as its lag-16 one. For the STF the three parts
are equal, because the STF repeats every 16 samples, so only the noise adds to the
term. The cost shows at 6 dB (see Results).

The lag-4 and lag-6 rule rejects pairs of tones that the lag-8 term misses. A
tone at m times 1.25 MHz turns by m·π/2 over 4 samples, by 3m·π/4 over 6 and by
m·π over 8. Two tones of similar power, one at an odd and one at an even multiple
of 1.25 MHz, are periodic at lag 16, and their lag-8 products cancel in every
part. Their lag-4 products are a quarter turn apart and their lag-6 products π/4
or 3π/4 apart, so while both stay steady each part keeps a lag-4 sum of at least
0.71 and a lag-6 sum of at least 0.38 of its lag-16 sum. Two tones whose lag-4
products cancel (m1 - m2 = 2 mod 4) have lag-8 products in phase, which the lag-8
term rejects, and a single tone keeps every sum as large as |R|. A constant is a
tone at m = 0, so a tone with a constant that the blocker has not yet removed is
one of these pairs.

The sums are kept in three parts for the reason given for the lag-8 term. An even
tone that moves between the classes 0 and 2 of m modulo 4 inside the stretch turns
its lag-4 products over, so a lag-4 sum over the whole stretch would cancel across
the change while R adds up. A change of either tone, or of both at once, lies in
at most one part, and every other part keeps the magnitudes above. The lag-6 sums
are added because two parts of lag-4 sums alone leave too little margin over the
STF.

A part that a blank reaches is left out. A blank zeroes the products of R that
touch it, while the part keeps pieces of STF periods whose lag-4 and lag-6 sums do
not cancel. With every part counted, a 6 dB gain step 26 samples into an STF at 15
dB failed the rule on 17 of 60 first triggers in a floating-point evaluation made
outside the project. The clean parts are compared with the lag-16 sum of the same
parts, because R keeps the products before a gain step at the old gain. Against
the whole R, a steady tone pair with a 6 dB step down inside the stretch kept
only 0.41 of its ratio in the one clean part after the step, and passed.

The rule therefore rejects one or two tones, steady or with one or both of them
changing once inside the stretch, as long as a clean part is left. What it leaves:

- A blank of 16 sample times or more can reach all three parts, because each
  part's products reach 6 sample times back. Such a stretch is judged by the whole
  rule, which rejects a steady pair but not one whose even tone moves between the
  classes 0 and 2 of m modulo 4 inside the stretch.
- It does not reject every set of three or more tones. Three tones of equal power
  at +5, -2.5 and -3.75 MHz have lag-4 and lag-8 sums of 1/3 and a lag-6 sum of
  0.14 of |R| and pass every rule. Four tones of equal power, one in each class of
  m modulo 4, have lag-4 and lag-8 sums of zero and a lag-6 sum of 0.27 or 0.65 of
  |R|. Any tone set shaped like the STF passes as well, because no rule can tell
  it from the short training.

The STF's twelve tones (±1 to ±6 times 1.25 MHz, equal power) give a lag-8 sum of
zero, a lag-4 sum of 1/6 and a lag-6 sum of 0.05 of |R|. Noise and a multipath
channel raise these, and the noise adds to each of the six magnitudes, so the
parts rule sets its limit at 7/8 and the whole rule at 5/8. The same evaluation, on one chain with the blocker, found a
ratio of the six magnitudes to mag8(R) of at least 0.93 for tone pairs within
1.5 dB at 100 to 400 codes over noise of 4 codes rms, steady or with one or both
tones changing anywhere in the stretch. For the STF with a CFO within ±200 kHz
and no blank, the parts rule rejected these first triggers that every other rule
passed (3,000 bursts per line, four-tap channels of exponential profile). The
whole rule rejected 2 of the same 2,483 first triggers at 6 dB, so the parts rule
costs the STF about 0.5 % of first triggers there.

===========================================================  =======================
input                                                        rejected
===========================================================  =======================
STF, four-tap Rayleigh channel, 6 dB                         15 of 2,483
STF, flat channel, 6 dB                                      0 of 2,981
STF, four-tap Rayleigh channel, 15 dB                        2 of 2,990
===========================================================  =======================

The lag-4 and lag-6 rule is a ratio test of its own rather than a further term in
the margin of |R| over W/4. As such a term the STF's own lag-4 and lag-6 sums and
their noise would take most of the margin that the lag-8 term leaves at 6 dB.

A tone that holds both threshold rules true on its own triggers the detector every
49 sample times, and the second rule rejects each of these triggers. When a burst starts
under such a tone, the stretch that reaches into the STF holds mostly STF power, so
it passes the plateau rule and the lag-8 term although its trigger came from the
tone. Only the lag-16 part of the rule then limits how early the trigger can be.
It needs more than about 32 STF samples in the stretch, so the trigger can come up to about 16 sample
times before the STF and its estimated start up to about 48 sample times before it.
The rules look only at the stretch after the trigger and do not reject this
case. The tone also keeps part 1 above threshold, so A1 can be 16. For a trigger
at s0-16, 31 of the 48 products pair the STF with the tone, and the coherence test
below normally drops R1 for them.

R16 takes the parts of the stretch whose products pair the short training with
itself. The products of R1 pair part 1 with t-15 to t, those of R2 pair part 2 with
part 1 and those of R3 pair part 3 with part 2. Two tests decide which parts are
kept. The plateau count shows whether a part's older samples lie inside the burst,
and a coherence test shows whether the part's products all share one angle.

The window powers of the newer and the older samples of part i are values of the
metric's P, and the test uses a magnitude of its own:

- ``Pn_i = P(t + 16·i)`` and ``Po_i = P(t + 16·(i - 1))``, so ``Po_1 = P(t)``,
  ``Pn_1 = Po_2 = P(t+16)``, ``Pn_2 = Po_3 = P(t+32)`` and ``Pn_3 = P(t+48)``
- ``X_i = Pn_i + Po_i`` and ``Y_i = X_i + (X_i >> 3) + (X_i >> 5) + (X_i >> 7)``
- ``magc(v)``: with a and b the larger and the smaller of ``|re|`` and ``|im|``,
  start from x = a and y = b and take four vectoring steps, k = 1 to 4: when
  y >= 0, ``x' = x + (y >> k)`` and ``y' = y - (x >> k)``, otherwise
  ``x' = x - (y >> k)`` and ``y' = y + (x >> k)``; magc is the last x
- the deficit ``Ds_i = Y_i - 2·magc(R_i)``, signed
- part i is coherent (G_i) when ``64·Ds_i <= Y_i + 64·CK·Λ(t)``, exact, with CK = 16
- part 1 is foreign (H_1) when ``4·Ds_1 > Y_1 + 4·CK·Λ(t)``, exact

Λ(t) is the summed floor that the trigger rule used at the trigger. The floors hold
from the trigger, so it stands for the noise over the whole stretch. magc is
1.16368 times ``|v|`` times the cosine of a residual angle of at most 3.58 degrees,
so it errs by -0.2 % to 0 apart from the floors of the shifts, and Y_i carries the
same gain (1.1640625) on the power side.

The plateau gives K_1 when A1 = 16 and
``16·mag(R1 + R2 + R3) >= 15·(mag(R1) + mag(R2 + R3))``, and K_2 when A1 >= 8. The
source of R16 is

- when B is set: ``R1 + R2 + R3`` if K_1, otherwise ``R2 + R3`` if K_2, otherwise
  ``R3``;
- when B is clear: ``R1 + R2 + R3`` if K_1, G_1, G_2 and G_3, otherwise ``R2 + R3``
  if K_2, G_2 and G_3 and not H_1, otherwise ``R3``.

R16 is the source scaled to 24 bits by the smallest right shift that makes both
components fit. With w the number of bits that the wider of the two needs as a
signed value, ``o_r16 = source >> max(0, w - 24)`` per component. The qualification
rules keep R, so the choice of source changes only the coarse CFO of a qualified
burst, never whether it qualifies.

A sample time of part 1 is above threshold only when its lag-16 window is
periodic, which in the STF needs about s0+21 and later. A1 >= 8 therefore comes
with t at about s0+12 or later and A1 = 16 with t at about s0+20 or later, with
some margin at low SNR. The test on R1 keeps it only when it points within about
45 degrees of R2 + R3, because for the STF the two share their angle and mag()
errs by the same factor on both sides.

A1 counts sample times above threshold whatever made them so. A strong signal just
before the STF (the end of a truncated burst, or another station's burst) makes a
trigger in the first 16 samples of the STF likely and can keep part 1 above
threshold on the products that pair it with the STF. A few such products turn R1
by a few degrees only, which the test on R1 cannot see, while they move the coarse
CFO by kilohertz. The coherence test catches them. With exact magnitudes,
``X_i - 2·|R_i|`` is the least energy of the difference between the part's newer samples and its older
samples turned by one common angle. The STF under a CFO repeats every 16 samples up
to that turn, so its parts leave only the noise, about twice the noise window power
or 3.3·Λ, and the blocker's start transient. A product that pairs the STF with a
foreign sample costs at least the power of the STF product that it replaces, that
is 1/32 of X_i, and adds the foreign sample's power. The limit of 1/64 of X_i
therefore catches one foreign product at high SNR, while magc's error takes at most
0.4 % of X_i. CK·Λ covers the mean deficit of the noise and its spread at low SNR,
where a foreign product that passes turns R16 by about as much as the noise does.

A foreign signal in the older samples of part 1 leaves the blocker's decaying
offset on the first STF samples, the older samples of part 2, where it turns R2 by
up to several kilohertz with a deficit inside the limit. It decays by a factor of
0.12 every 16 samples. R2 is therefore left out with R1 when part 1's deficit
exceeds a quarter of its power, which no part of the STF reaches above about 0 dB.
A stretch whose third part fails the test takes R3 alone, because every other
part's older samples lie before part 3's.

A blank (B set) zeroes the products that touch it and leaves the other side's
samples unpaired, so the test fails on a part that holds the STF. With part 2
blanked every product of R3 has a zero older sample and R3 is near zero. Such a
stretch therefore keeps the plateau's choice, whose zero products add no angle.

What the coherence test does not catch:

- A foreign signal whose products pass within the noise term at low SNR, and a
  foreign signal well below the STF. These add about as much error as the noise.
- Foreign products that keep the STF's angle, such as another STF at nearly the
  same CFO. These do not bias R16.
- A very early trigger, whose three parts all hold foreign products, takes R3 with
  its foreign products (for example t at s0-18 after another station, 6 kHz in a
  floating-point evaluation made outside the project).
- A stretch with a blank keeps the plateau's choice, with the weakness of the test
  on R1 described above.
- The blocker's offset on part 3's older samples when the foreign signal ends
  inside part 1, about 0.05 of its level at most.
- Ds_i assumes that the chain enables stay the same from t-15 to t+48, as W does.

Event timing
------------

Every event of sample time n appears on the outputs DET_LATENCY = 8 clocks after
the clock in which the last beat of n is on i_cs. Events therefore keep the
spacing of their sample times. The floors of sample time n are on o_floor three
clocks earlier, 5 clocks after that clock, and CHAIN_NF shows them one clock
after o_floor. o_qual or o_rej come exactly 48 sample
times after o_trig, and o_r16_vld is in the same clock as o_qual.

Products and sharing
--------------------

No product has an operand wider than 18 bits, and every product is registered.
The sharing below changes no value of the sections above.

- Each lag product takes three multiplies, ``k = x.re·(v.re - v.im)``,
  ``Re = k + v.im·(x.re + x.im)`` and ``Im = k + v.re·(x.im - x.re)``, on 12 by 13
  bits. The partial products are kept modulo 2^24, which is exact because every
  component fits in 24 bits.
- The four-chain build takes one beat per clock, so it has sixteen multipliers
  per beat: four lag products and the squares of x(n) and x(n-16).
- The one-chain build gets a beat at most every fourth clock (fe issues sample
  times at least four clocks apart), so four multipliers serve it. The clock
  after the input register forms the lag-16 terms and x.re², the next one the
  lag-8 terms and x.im². The two spare clocks before the next beat form
  |x(n-16)|², |x(n-32)|² and x(n-16)·conj(x(n-32)) for the coming beat from a
  32-sample line. cs(n-16) and P(n-16) then come from these terms (P(n-16) as a
  second running window beside P_c), and the 16-deep histories of cs and P that
  the four-chain build keeps are not needed. An assertion checks the spacing.
  Three more multipliers form the lag-4 terms from x(n) and x(n-4) in the clock
  after the input register and the lag-6 terms from x(n) and x(n-6) in the next.
- One 8 by 18 multiplier forms ``det_thresh·(Λ >> e)`` in the t2 clock of a
  sample time and ``det_cw·(mag(L) >> e)`` in its t3 clock, and the products are
  shifted back by e at the compare. This is the lead() of the rules. The lag-8
  products of the first two parts, formed at their last sample, are added into
  one register, and the third part's product joins them at the compare.
- One magnitude circuit serves L (the running part sum) in the t2 clock and R in
  the t3 clock.
- Three mag8 circuits serve the running parts of M and N and RC. Each forms the
  absolute values and their order in the t2 clock and the rest in the t3 clock.
  At the last sample of each clean part the decision clock adds mag8 of the M and
  N parts into one register. At the last stretch sample it compares
  ``7·mag8(RC)`` (a shift and a subtract) with 8 times the sum of that register
  and the third part's two magnitudes if that part is clean.
- One flag holds the cleanness of the running part. Its first sample sets it from
  its own test, every later sample can only clear it, and both happen in the t1
  clock with the count behind B. The t1 clock also keeps the lag-16 sum of the
  running part and of the finished clean parts, and RC as their sum while the
  running part is clean.
- The whole rule keeps M1 + M2 + M3 in an accumulator of its own. Its mag() is
  formed in the t3 clock, and the decision clock selects between the two rules.
- R2 + R3 and R3 have accumulators of their own beside R, which start at t+17 and
  t+33, and R1 is taken from R at t+16. A1 is taken from the plateau count at
  t+16. The t2 clock forms mag() of R, R1 and R2 + R3, and the t3 clock of the last
  stretch sample makes the test on R1, chooses the source by the plateau and finds
  the shifts of all three sources. The decision clock scales all three and selects
  one by the plateau's choice, the flags and the test of part 3, which comes late in
  that clock.
- The coherence test shares no circuit with the rules and takes no product. It
  keeps Λ(t) and P of the running part's older window, taken in the decision clock
  of the trigger and of the last samples of parts 1 and 2. The t2 clock of every
  sample time takes the running part's sum (R in part 1, R2 + R3 in part 2, R3 in
  part 3), forms its absolute values and their order, and adds the two window
  powers. The t3 clock takes the first two vectoring steps and forms Y,
  ``64·CK·Λ - 63·Y`` and ``4·CK·Λ - 3·Y`` through carry-save sums, and the decision
  clock takes the third step and folds the fourth into both compares, each formed
  for either sign of y. At the last samples of parts 1 and 2 the results
  go into the flags G_1, H_1 and G_2.
- One adder pair updates the offset accumulator of the beat's chain in the clock
  after the input register, with the shift of the delay line. The input register's
  clock forms u_c, subtracts ``D_c >> 3`` of the beat's chain with its clamp and then
  forms the operand sums of the lag products, three carry chains of 13 to 17 bits in
  series. This path has not been timed.
- B comes from a count of the sample times since the last one with a blanked beat
  of an enabled chain, saturating at 16. At the trigger B is set when the count is
  at most 15, and every stretch sample with a blanked beat sets it. The excess of
  P(t) over P(t+48) is taken as zero when B is set.
- W is formed before the decision clock. The excess of P(t) over P(t+48) is
  registered in the t2 clock of the last stretch sample and 2·S is added to it in
  the t3 clock, so the decision clock keeps its three-operand sum and compare. With
  P(t) captured at the trigger this costs 62 flop bits, a 30-bit subtractor and a
  33-bit adder in both builds, and no product (quick Yosys count of fgr_det alone,
  ``read_slang``, ``proc``, ``opt``, ``wreduce``, ``stat``).

The same count for the whole detector, with the lag-4 rule over one sum and R16
over all 48 products, and with the rules of this document. Flop bits are the
widths of the flip-flop cells that ``stat -width`` lists, after ``read_slang -G
NUM_CHAINS=1`` or ``4`` of the two packages and ``fgr_det.sv``, ``proc``, ``opt``,
``wreduce`` and ``opt_clean``.

==========================================  ==============  ==============
figure                                      one chain       four chains
==========================================  ==============  ==============
flop bits, lag-4 rule over one sum          3,155           5,472
flop bits, this document                    4,628           6,945
adders and subtractors, lag-4 over one sum  72              106
adders and subtractors, this document       245             477
compares, lag-4 over one sum                26              47
compares, this document                     42              51
products, lag-4 over one sum                8               14
products, this document                     8               17
==========================================  ==============  ==============

The lag-4 and lag-6 rule and the choice of R16 add 1,157 flop bits in both
builds: the lag-6 product and operand registers (109), the sums of hs in the beat
and sample stages (104), N (64), the whole lag-4 sum beside the parts (64), R1,
R2 + R3 and R3 (192), the lag-16 sums of the running part, of the finished clean
parts and RC (192), the mag8 stages of M, N and RC (291), the sum of the clean
parts (36), the three mag() of the test on R1 (99), and two flags and two sources
of R16 (6). Of the other flop bits B takes six, the blocker 30 per chain and W 62.
The coherence test of R16 adds 316 flop bits in both builds (the window power of the
older part, Λ(t), the absolute values and Y of the running part, the two vectoring steps
of the t3 clock, the two thresholds, three flags and the shifts of all three sources),
and no product. Its vectoring steps and compares and the floor updates are carry-select
sums of 12-bit segments with two adders each, because with ripple carries both missed
the clock in ``make synth BUILD=small``. That raised the adders and subtractors of the
table from 127 to 245 (one chain) and from 164 to 477 (four chains), and the floor rule's
compares became sign bits of its sums. The values are unchanged.

The rebuild was measured with the quick Yosys count of the implementation
document (section Products) and with a synthesis of fgr_det alone. That synthesis
ran the flow's own Yosys step (``synth`` of the stock flow) on a copy of
``syn/config.mk`` set to DESIGN_NAME = fgr_det, the package and ``fgr_det.sv`` as
sources and NUM_CHAINS = 1, and its cells are counted without mapping buffers as
``syn/synth_units.py`` counts them. It is not a make target. Before the rebuild
the same run gave 53,525 cells, where ``make synth BUILD=small`` reported 52,968
for the unit.

==========================================  ==============  ==============
figure                                      before          after
==========================================  ==============  ==============
bit-products, one-chain build               3,288           756
bit-products, four-chain build              3,288           1,656
widest product operand                      41 bits         18 bits
flop bits, one-chain build                  3,908           2,590
cells of fgr_det alone, one-chain build     53,525          26,384
==========================================  ==============  ==============

The flop bits before the rebuild are the 2,139 that the count lists and the 1,769
bits of arrays that it leaves as memories. The idle floors came later and add 46 flop
bits per chain (H_c, K_c and two stages of the blank flag) and four shared by the
chains (i_hold and the beat's blank flag in the pipeline), which the table does not
include. This is counted from the RTL and was not synthesized. The unit is still over its limit of
18,000 cells. What remains is mostly the wide arithmetic of the sample stages
(window sums, floors, magnitudes, the shifts of lead() and of R16), which runs
once per sample time but has its own adders and compares in every stage, and the
flops of the pipeline. Sharing that arithmetic over the four clocks of a sample
time is not built.

Reset
-----

The reset is synchronous. It clears the delay lines, window sums and stretch sums,
clears the offset accumulators D_c, sets the count behind B to 16, returns to
SEARCH, sets every floor F_c and H_c to its maximum and every K_c to
SETTLE, and drops the events in flight,
including the outcome of an open trigger. A beat in the first clock after the reset
is taken. No trigger can come until the floors have fallen to the noise, which takes
about 16·ln(2^35 / 256·P_c) samples (about 190 for noise 40 dB below full scale). The
unit test resets the block during a qualification and checks every event after it.

Timeline for stf_reps = 8
-------------------------

Let s0 be the first STF sample, so the STF ends at s0+127. The lag-16 products lie
wholly inside the STF from s0+16, and the window is full of them from s0+31. The
figures are the range over the 2,000-burst runs at 6 dB and the default runs at 10
and 30 dB in both builds, with CFO up to ±200 kHz.

===========================  ==========================  ============================
event                        sample time                 note
===========================  ==========================  ============================
trigger t                    s0+19 to s0+32              s0+21 at 30 dB
estimated start t - 32       s0-13 to s0                 before the STF
qualification and R16        t+48, at most s0+80         R16 spans t+1 to t+48
NCO loaded by fgr_cfo        at most s0+104              24 sample times later
last STF sample              s0+127
o_stf_end                    s0+121 to s0+144            estimate of s0+128
===========================  ==========================  ============================

R16 therefore closes at least 47 sample times before the STF ends. Every product
in it comes from two STF samples when the trigger lies at s0+79 at the latest and
at s0+15, s0-1 or s0-17 at the earliest for the sources R1 + R2 + R3, R2 + R3 and
R3.
The bound Q between a trigger and its outcome is DET_Q = 48 sample times.

At low SNR the trigger can come early, because while the STF enters the window the
signal-by-noise products make |C| fluctuate. With the lag-1 rule, one burst of the
single-chain default run at 6 dB triggered at s0-4 and qualified, with its
estimated start 36 samples early. With the lag-8 term over three parts the
qualifying triggers of the single-chain 2,000-burst run at 6 dB lie between s0+3
and s0+53 (s0+19 to s0+27 with four chains). A trigger as late as s0+53 qualifies
at s0+101, later than the s0+80 of the table, and its NCO load at s0+125 comes 2
sample times before the end of an 8-period STF. Such a trigger most likely follows
a rejection on the same burst. We did not trace those bursts or count how many
qualified that late, and the table above still gives the lag-1 ranges.

Results
-------

The testbench drives the stream directly, four clocks per sample time, and checks
every event (clock, kind, o_trig_start, o_r16, o_stf_end) and every floor against
a model written from this document. Bursts are 8 STF periods at 2000 LSB rms,
400 samples of non-periodic signal and 700 samples of noise, with a random carrier
phase per chain. A burst counts as detected when a trigger between s0-16 and s0+79
qualifies.

Figures from ``make test TEST=det`` (seed 1) for both builds, with the rules of
this document.

====================================================  ==============  ==============
check                                                 large           small
====================================================  ==============  ==============
detected at 30 dB                                     10 of 10        10 of 10
detected at 10 dB                                     20 of 20        20 of 20
detected at 6 dB                                      100 of 100      100 of 100
trigger offset t - s0 at 6 dB                         21 to 25        11 to 27
o_stf_end - (s0+128) at 6 dB                          -5 to 2         -6 to 9
A of the detected bursts at 6 dB, least / mean        48 / 48.0       35 / 47.8
CW, 20,000 samples: qualified                         0               0
CW: rejection to next trigger                         1 sample        1 sample
CW, i_arm rising at each clock phase: triggers        8 of 8          8 of 8
clipped bursts (18000 LSB rms): qualified             0 of 5          0 of 5
reset during a qualification, next burst              qualified       qualified
tones -3 to 6 dB over noise: qualified                0               0
hopping CW, 100,000 samples: qualified                0               0
stepping CW, 6 trials: qualified                      0               0
tone with a constant, 20,000 samples: qualified       0               0
tone pair, 30,000 samples: qualified                  0               0
tone pair, moving even tone, 48 changes               0               0
tone pair, both tones moving, 16 changes              0               0
tone pair with a gain step, 16 trials                 0               0
deep tone step, 52 trials: qualified                  0               0
burst 40 samples after another: found                 6 of 6          6 of 6
burst 20 samples after another: found                 6 of 6          6 of 6
triggers 16 or more samples after a burst's end       0               0
burst after a station: found                          32 of 32        32 of 32
same: triggers from s0 to s0+15                       14              20
same: coarse CFO error, at most                       0.62 kHz        1.15 kHz
signal before the STF: coarse CFO error, at most      0.45 kHz        1.12 kHz
same, our cut burst on chain 0 alone, at most         0.70 kHz        0.58 kHz
gain step in the stretch: first trigger qualified     5 of 5          5 of 5
gain step under a CFO: coarse CFO error, at most      1.04 kHz        1.06 kHz
coarse CFO error at 30 and 35 dB, at most             1.23 kHz        1.36 kHz
full-scale offset steps: qualified                    0               0
burst with a tone 20 dB below: qualified              5 of 5          5 of 5
burst under a tone 10 dB above: qualified             0 of 5          0 of 5
detected at 6 dB with det_cw = 0xFF                   20 of 20        17 of 20
false detections in 240,000 samples                   0               0
coarse CFO error, noise-free, at most                 0.63 kHz        0.72 kHz
====================================================  ==============  ==============

The testbench ties i_hold low. Only the gain step case drives blanked beats, and
the model keeps H_c and K_c by the rules of the idle floor, so o_floor is checked
in every sample time. The idle floor with i_hold high is exercised only by the
top-level tests (``loss_after_gain_up``, ``loss_after_long`` and the gain step
tests).

The tone sweep steps a tone from 3 dB below to 6 dB above the noise in 1 dB
steps of 20,000 samples each, the range where a tone holds the lag-16 part of the
qualification rule by itself and where the earlier lag-1 rule let it through.

The hopping CW is a tone over noise of 4 codes rms (32 LSB of fe's x) whose
frequency (uniform within ±9.5 MHz), amplitude (uniform from 100 to 600 codes) and
phase are drawn again every 1,000 samples, 100 times.

The stepping CW is the step above over noise of 4 codes rms. i_arm rises one sample
time before, at or after the step, so that the trigger falls there, and the new tone
starts at two phases that let the stretch pass a rule with 128·S. Each of the six
trials qualified with that rule.

The tone with a constant is a tone of 300 codes at 1.25 MHz and then at -3.75 MHz,
10,000 samples each, over noise of 4 codes rms, with a constant of about the
tone's power that differs per chain. Without the offset blocker it qualified 66
times in both builds.

The tone pair is six segments of 5,000 samples, each with a tone at an odd and one
at an even multiple of 1.25 MHz (the first at +3.75 and -2.5 MHz, the others
drawn), the first at 150 to 400 codes and the second within 1.5 dB of it, over
noise of 4 codes rms.

The moving even tone is a steady tone at -8.75 MHz and a second tone within 0.75
dB of it that moves to another even multiple of 1.25 MHz every 1,000 samples,
over noise of 4 codes rms. Every frequency keeps the phase it would have had from
the first sample. In the case with both tones moving, both move to a new odd and
a new even multiple at once, the first at 150 to 400 codes and the second within
1.5 dB of it.

The deep tone step is a tone of 495 codes at -264.65 kHz that steps to 107 codes
at -1.245035 MHz over noise of 4 codes rms. i_arm rises 0 to 24 sample times after
the step in steps of two, so that the trigger falls at each place against the
step, and the new tone starts at four phases.

The burst after another is a noise-like burst of 500 to 900 samples at 400, 800
or 1,600 codes rms over noise of 7 codes rms, and then an STF burst of 400 codes
rms with a CFO of 30 to 80 kHz that starts 40 or 20 samples after the first
burst's last sample. i_arm follows the window that fgr_ctl opens for the second
burst, from 36 samples before its start for 96 samples or from 40 samples before
it for 120 samples. The second burst counts as found when a trigger whose
estimated start lies in that window qualifies by s0+79+48, because fgr_ctl takes no
other trigger. Any trigger from 16 samples after the first burst's end until s0+8
counts as a tail trigger.

The burst after a station is another station's noise-like burst of 400 or 600
codes rms, seen by every chain with its own phase, that ends 0 to 15 samples
before an STF burst of 400 codes rms, with no other noise. i_arm rises at s0. The
last 32 samples of the other burst are drawn again until a floating-point copy of
the blocker and of the second threshold rule triggers before s0+12, so that the
trigger pairs the STF with that burst. The coarse CFO error must stay below 5 kHz.

The signal before the STF is another station's burst, noise-like or OFDM-like (random
16-QAM on 64 points with a 16-sample prefix), at 400, 798 and 1,592 codes rms (0, +6 and
+12 dB against the STF), 48 rounds each, and our own burst of 400 codes rms cut inside a
data symbol, 96 rounds, each ending 0 to 15 samples before s0 over noise of 1.5 codes
rms. The endings are drawn again as for the burst after a station. In the large build our
cut burst also runs with chain 0 alone. The coarse CFO error must stay below 5 kHz.

The gain step under a CFO is the gain step below placed 30, 34, 38 and 42 samples into
the STF, three bursts each with a CFO within ±200 kHz. The first qualification must have
a coarse CFO error below 5 kHz. The high-SNR case sends 16 bursts per CFO of the coarse
CFO case at 30 and 35 dB, whose error must stay below 3 kHz, and the coherence test must
narrow no source there.

The tone pair with a gain step is a steady pair at +3.75 and -2.5 MHz, 300 codes
each over noise of 4 codes rms, whose gain falls by 6 dB with 16 blanked beats.
i_arm rises 0 to 45 sample times before the step in steps of three, so that the
blank falls in every part of the stretch.

The case with det_cw = 0xFF runs after the new cases of this table, which change
its random draws. Without them it finds 20 of 20 bursts in both builds.

The gain step is an STF of 10 periods at 40 dB whose gain falls by 6 dB at 26,
28, 30, 32 or 34 samples into it, with 16 blanked beats at the step and the noise
following the gain. The first trigger (at s0+21 in every case) must qualify.

The offset steps hold every chain at full scale for 300 samples, then at the
opposite full scale and back, so that the blocked sample reaches both clamps.

The coarse CFO case sends bursts at 0, ±200 and ±625 kHz and takes the CFO from the
angle of R16 as ``angle(R16)·20 MHz / (2π·16)``, folded into ±625 kHz. Noise-free,
four bursts per CFO must qualify with an error below 1 kHz, and at 6 dB 40 bursts
per CFO are measured without a limit. The table gives the largest error noise-free
and the rms error at 6 dB in kHz (make test TEST=det, seed 1).

=========  =================  =================  =================  =================
CFO        noise-free, large  noise-free, small  6 dB rms, large    6 dB rms, small
=========  =================  =================  =================  =================
0          0.12               0.11               8.6                14.6
+200 kHz   0.24               0.24               5.1                12.6
-200 kHz   0.15               0.18               4.0                10.5
+625 kHz   0.37               0.39               5.4                7.4
-625 kHz   0.63               0.72               5.1                10.7
=========  =================  =================  =================  =================

The 40 bursts per CFO give the rms errors at 6 dB to about ±11 %. The coherence test
narrowed the source of 7 of the 200 bursts at 6 dB (large build), which raised the rms
error at 0 kHz from 5.1 to 8.6 kHz (10.7 to 14.6 kHz in the small build) on the same
draws. Without a
blocker the noise-free error stayed below 0.2 kHz on the same draws, so most of
the noise-free error is the blocker's start transient.

The i_arm case raises i_arm under a CW eight times, each round one clock later
against the sample times, so every clock of the four-clock sample period is met
twice. The model places each trigger at the first sample time that is armed by the
i_arm rule given with the states.

The false-detection run is 200,000 samples of noise, 20,000 of CW and 20,000 of
noise clipped at the rails. Two longer runs were made once with plusargs. The
requirement is at most one false detection in 4 million samples and at least 99 %
of 2,000 bursts detected at 6 dB.

======================================================================  ==============  ==============
run, ``make test TEST=det`` with                                        large           small
======================================================================  ==============  ==============
``PLUSARGS="+fa_samples=4000000 +bursts_6db=2000"``: false detections   0 in 4.8 M      0 in 4.8 M
same run: detected at 6 dB                                              2000 of 2000    2000 of 2000
same run: trigger offset t - s0 at 6 dB                                 19 to 27        3 to 53
same run: o_stf_end - (s0+128) at 6 dB                                  -5 to 4         -7 to 27
same run: detected at 6 dB with det_cw = 0xFF                           20 of 20        17 of 20
same run: burst after a station, coarse CFO error at most               0.44 kHz        0.69 kHz
======================================================================  ==============  ==============
