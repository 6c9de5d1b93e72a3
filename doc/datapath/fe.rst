Front end (fgr_fe)
==================

The front end is one datapath shared by the chains. Each chain has a small
alignment FIFO behind its ADC strobe, and once every enabled chain holds a sample,
one sample time is issued as NUM_CHAINS beats on consecutive clocks. Each beat
then passes a fixed pipeline that scales the code, removes DC, gates and updates
the moment estimates, adapts the IQ coefficient w and applies it. Every piece of
per-chain state is a register indexed by the beat's chain. Beats of one chain are
at least four clocks apart, and every per-chain value is written back at most
three clocks after the stage that reads it, so a beat always sees the writes of
the previous beat of its chain and never its own. The FIFOs, the issue logic and
the blanking counters are in ``fgr_fe_align``, and ``fgr_fe`` holds the datapath.

Ports
-----

=================  =========  =====================================================
port               direction  use
=================  =========  =====================================================
i_adc_stb[c]       in         ADC strobe of chain c, one per 20 Msps sample
i_adc_i/q[c]       in         12-bit two's complement codes, valid with the strobe
i_agc_gain[c]      in         7-bit AGC gain of chain c, any change is a gain step
i_hold             in         AGC hold request from ctl, also holds the DC estimate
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
capturing in step with the others, a mask change drops no sample time and ``sidx``
keeps counting ADC sample periods. A newly enabled chain issues its own sample of
the first sample time that starts with it only when its strobe comes no later in
the four-clock period than its beat. A disabled chain pops only when its FIFO
holds a sample on its beat, so a chain that strobes later is popped one period
late and, once enabled, carries the previous period's sample until the next
reset. The active mask is reset to zero, so the first clock after reset takes the
configured mask in this way.

A sample time is issued when every enabled chain's FIFO holds a sample and at
least four clocks have passed since the previous issue. It always completes with
the mask it started with. The beats follow on consecutive
clocks, chain 0 first, and each chain pops its FIFO on its own beat, a disabled
chain only when its FIFO holds a sample. A disabled chain's popped sample still
feeds that chain's DC tracker (see DC hold), but nothing else. A
sample time therefore takes NUM_CHAINS clocks, and issues are four clocks apart at
the steady 20 Msps rate. ``sidx`` starts at 0 after reset and counts issued sample
times. Nothing is issued while the active mask selects no chain of the build.

The FIFOs pair the chains' samples by order of arrival and never realign them.
After an overrun they keep their oldest samples, and the chains then carry air
samples up to three sample periods apart until the next reset. An ADC that
starts strobing after the others once reset has ended does the same, without a
pulse. Later bursts then lose EVM and CFO accuracy, and no register shows it.
Every chain's ADC must therefore strobe from the clock in which the reset ends,
and after an ``adc_ovr`` interrupt firmware must reset the block, because the
chains stay out of step until then.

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

Steps 1 to 3 run for every beat that pops a sample, which is every beat of an
enabled chain and every beat of a disabled chain whose FIFO holds a sample. Steps
4 to 11 run for beats of enabled chains only. Shifts of signed values are
arithmetic, so ``>>`` rounds towards minus infinity unless rounding is stated.
State is read as it was after the previous beat of the same chain. Every register
is reset to the value in the state table.

A beat reads ``dc_shift`` in the clock after its issue for the settled test of the
DC hold and two clocks after its issue for the tracker step that it takes (step 3).
It reads ``iq_mu`` seven clocks after its issue, in the stage that writes wa. After
a bank swap each field applies from the first read in or after the clock after the
swap, so the tracker step of a beat issued in the clock before the swap already
uses the new dc_shift.
``blank_len`` is read in the clock in which a gain change is first on
``i_agc_gain`` (see Gain steps and blanking).

For the DC state (steps 2 and 3 and the DC hold) a beat is blanked when its
chain's blank_cnt is non-zero in the issue clock. This can also hold for a beat of
a disabled chain in the few clocks before a new mask is taken, although that
beat's output flags stay zero.

1. Scaling. ``s = code << 3`` for I and Q, so s lies in [-16384, 16376].
2. DC removal with r, the held estimate dh on a held beat and the tracker dc on
   any other beat, both as left by steps a to c of the DC hold (below):
   ``y = s - ((r + 2^14) >> 15)``, where r has 15 fraction bits. The result
   always fits 16 bits.
3. Tracker step. The beat takes the step of the chain's previous popped beat p,
   with p's scaled sample s_p, and not its own:
   ``dc = dc + (((s_p << 15) - dc) >> dc_shift)``. The step is taken when p was
   not blanked and at least one of these holds:

   - p's chain was disabled at p;
   - the gate of p (step 5) was clear;
   - p was not held and the tracker was disarmed.

   The copy, age and DC window of the DC hold follow the step.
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
8. Normalization, from the moments as they were before step 7 of this beat (no
   update when mII + mQQ is zero): ``P = mII + mQQ``, ``M2r = mII - mQQ``, ``M2i = 2·mIQ``. With b the position of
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
11. Correction with wp as the previous beat of the chain left it, that is before
    step 10 of this beat:
    ``zI = sat16(yI + ((wpI·yI + wpQ·yQ + 2^14) >> 15))`` and
    ``zQ = sat16(yQ + ((wpQ·yI - wpI·yQ + 2^14) >> 15))``, where sat16 clamps to
    [-32768, 32767]. This is z = y + w·conj(y) rounded half up.

Step 11 therefore uses the coefficient set by the previous beat of the chain, whose
update used the moments of the samples before that beat. This lag of two samples is
far below the loop's time constant. The fixed point of step 9 is w = -M2/(2P) for the current moments, the first-order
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

DC hold
-------

The DC tracker is a one-pole high-pass filter with its corner near
20 MHz / (2π·2^dc_shift), 12 kHz at the reset value of dc_shift = 8. It runs
before the derotator, so within a burst it would notch the tone that the
derotator later moves to minus the CFO, and the DC null would carry the
tracker's ripple. We therefore hold the estimate through every burst. The gain
of the RF is constant while the AGC holds, and so is its DC offset, so the hold
uses ``i_hold``, the AGC hold that fgr_ctl drives. The control section gives its
clocks. In short, it rises in the clock after a trigger that ctl takes, stays
high while the trigger is pending and while either slot acquires or runs a
burst, and falls in the clock after the burst's last data window has arrived
or the burst has ended. We did not use ``i_iq_freeze``, because it stays high
until the record is ready, which depends on the back end.

A beat is held when ``i_hold`` was high in the clock in which the beat was
issued, which is the clock in which ``i_iq_freeze`` is sampled. Seen at the
block's ports, sample time n of a chain is held when ``o_agc_hold`` is high in
the clock after fe issues its beat.

The tracker dc is never written by a hold. A hold removes the held estimate dh
instead, which is fixed from the hold's start, so the tracker's ripple never
reaches a burst.

Each chain keeps two snapshots of the tracker (snap0, the newer, and snap1), the
held flag of its previous popped beat, a count of the held beats of the current
hold, and an age that counts the beats since the chain's last blanked beat that
were neither held nor blanked. The chain is settled when its age is at least
2^dc_shift, one time constant of the tracker (256 at the reset value). For every
popped beat of a chain at sample time n these steps come before step 2 of the
arithmetic:

a. If the beat is held and the previous popped beat of the chain was not, the
   hold starts and the count is set to 0. A settled chain restores
   ``dh = snap1``, then ``snap0 = dh``. A chain that is not settled sets
   ``dh = dc``, keeps both snapshots, and opens its DC window unless the beat is
   blanked.
b. Otherwise, if the beat is not held and n mod 64 = 0: ``snap1 = snap0``, then
   ``snap0 = dc``.
c. The beat's held flag becomes the chain's previous flag.

After step 3 these follow:

d. On a held beat whose count is 63, a disarmed tracker takes the held
   estimate, ``dc = dh``. Every held beat then adds one to the count, up to 64.
e. A blanked beat sets the age to 0. A beat that is neither held nor blanked adds
   one to it, up to 2^16 - 1.
f. The beat that opens the window is its first sample, and every later beat that
   is held and not blanked adds the next sample while the window is open. Any
   other popped beat closes the window and nothing is loaded. The beat that adds
   the 46th sample closes the window, and then dh, snap0 and snap1 are all set
   to the window's mean and the age to 2^16 - 1. The next beat of the chain
   removes the mean.

Step 3 uses the held flag, blanked flag and chain enable of p, which each chain
keeps with s_p, and the gate flag, which the chain's last enabled, unblanked beat
left in step 5. After reset there is no p, and the first popped beat takes no
step.

Gating of the tracker
~~~~~~~~~~~~~~~~~~~~~

A tracker that follows a burst keeps an error of about 1/sqrt(2^(dc_shift+1)) of
the burst's amplitude when it ends, and the error decays over hundreds of
samples. A hold that starts within two snapshot periods would restore it into the
next burst. The tracker therefore steps on quiet beats,
those whose signal gate of step 5 is clear, which keeps it on the noise between
bursts. A beat takes the step of the previous sample because the gate of the
previous sample is known by then, so even the first sample of a strong burst
stays out.

Quiet beats step whether held or not. A run of rejected triggers holds a chain
for 48 of every 49 sample times, and a hold that froze the tracker would keep
whatever error it had.

Each chain has an armed flag, which is cleared by reset and by a blanked beat
(in step 3, after the beat's step decision) and set by every enabled, unblanked
beat whose gate is clear (in step 5). A disarmed tracker also steps on loud free
beats. After a gain step the offset can jump by more than the gate's margin, and
a tracker that waited for a quiet beat would then wait until fe's floor had
risen to the offset. The disarmed tracker follows whatever comes until the
chain is quiet, so it also takes the training samples ahead of the hold of a
burst that caused the step. Step d puts the held estimate into it at the 64th
sample of a hold. A rejected trigger holds for about 48 sample times and never
gets there, so the window's mean of a trigger late in another burst's training,
which can average samples past that training, stays in that hold and in the
snapshots until two snapshot periods of free beats have replaced it.

After a stretch of free beats, snap1 is the estimate as it was before the beat of
sample time 64·ceil(h/64) - 128, where h is the first held sample time, so the
restored estimate is 65 to 128 sample times old. The detector triggers 19 to 32
sample times into the short training, and the first held beat follows the
trigger sample by about six sample times. A burst less than about 9 dB above
fe's floor leaves the gate shut, so without the restore the tracker's 25 to 38
training samples would be held for the whole burst. The unit test measures both
estimates (see Results).

DC window after a gain step
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An RF offset ahead of the AGC gain changes with every gain step, and the tracker
needs several time constants to follow it. Within the first time constant both
snapshots still hold most of the offset of the old gain, so a hold that starts
on an unsettled chain takes its estimate from the short training instead. The
window's mean is

``mean = 64 · Σ w(j)·code(j)`` for j = 0 to 45,

where code(j) is the signed 12-bit I or Q code of the window's sample j and w is
the convolution of three runs of 16 ones (w(0) = 1, w(1) = 3, w(2) = 6, up to
w(22) = w(23) = 192, symmetric, summing to 4096). The result is exact, with the
15 fraction bits of dh. The short training has no power in bin 0, so any whole
number of its 16-sample periods sums to the offset alone. Three boxes in series
also suppress the training's tones when CFO moves them off their nulls. For the
16-sample training of the testbench, the worst case over the window's start
gives this error of the mean relative to the training's power, from a NumPy
calculation with these weights:

=========  ===========
CFO        error
=========  ===========
100 kHz    -70.8 dB
200 kHz    -52.4 dB
300 kHz    -41.5 dB
625 kHz    -22.1 dB
=========  ===========

The window's noise gain is -14.6 dB, so at 40 dB SNR its error has a mean of
-54.6 dB. The hold starts 25 to 38 sample times into the short training, so the
window ends inside it for every stf_reps of 8 or more. Until the window is
loaded, the held estimate is the tracker at the hold's start, which carries the
old gain's offset into the training samples ahead of the hold. The detector
removes offsets from its own samples with its offset blocker (Burst detection,
section Offset blocker), so that offset does not reach R16.

``make test TEST=dc_agc_step`` (an offset of (120, -90) ahead of the gain and a
step of -6 dB 8 samples before the short training, seed 1) gives an EVM of
-34.0 dB after the step in the large build and -30.9 dB in the small build, the
same as a copy of the scene without the offset, run outside the suite. Before the
step the EVM is -41.2 and -34.4 dB, so the test still fails its margin of 1 dB,
which the step alone exceeds.

The cases where bursts meet, end early or do not qualify all reach fe through
``i_hold`` alone:

- a rejected trigger holds dh from the trigger to the rejection, while the
  tracker keeps stepping on quiet beats;
- a gap in the hold restores the value of the first restore again, because both
  snapshots hold it from the hold's start and a free beat at a multiple of 64
  only moves snap0 into snap1. After a loaded window the same holds for the
  mean, and a gap in an unfinished window closes it, so the next hold start
  opens a new one;
- a preamble that truncates a running burst, or a second burst that qualifies
  while the first is still in flight, keeps the hold high without a gap, so no
  restore takes place and the second burst uses the estimate held since the
  first one started;
- an abort, flush, signal loss, saturation, gain step or watchdog ends the hold
  in the clock after ctl decides it;
- after the fall the tracker, which kept stepping on quiet beats, is removed
  again. A burst holds about 48 sample times longer than its trigger's rejection
  would, so step d reaches every burst that qualified.

Every chain of the build runs steps 1 to 3 and the DC hold, enabled or not, so a
chain that a bank swap enables starts with a settled estimate and snapshots
of its own input. This relies on every chain strobing, as the interface section
requires.

A DC step of the RF inside a burst is not followed. Neither is a gain step with
``blank_len`` = 0, because the age and the armed flag only restart on a blanked
beat. A DC step of the RF between bursts on an armed chain is followed only if it
leaves the chain quiet. A larger step makes every beat loud, and the tracker then
waits until fe's floor has risen to eight times below the step's power, which
takes tens of thousands of samples. A disarmed tracker steps on loud beats only
when they are free, so under a CW whose rejected triggers hold the chain for 48 of
every 49 sample times it follows an offset jump at a gain step 49 times slower
than its time constant. A hold that
starts one to four time constants after a gain step restores a snapshot that has
followed the step only in part. snap1 can be taken up to 128 updates before the
hold starts, so just past the threshold the restored estimate keeps about
e^-0.5 (60%) of the change of an offset ahead of the gain. An offset that the RF adds after
the gain does not change at a step, and the restore is then exact as before.

The estimate carries its state into every later sample time, so a model must place
both edges of the hold at the exact clock. A beat issued one clock late after the
fall differs by one tracker update, and the difference takes a few thousand
sample times to vanish.

Noise of the DONE record
~~~~~~~~~~~~~~~~~~~~~~~~

With the estimate held, the DC error of a burst is constant, so every symbol's
DC null carries the same power from it, in training and in data alike. The
whole-burst noise B of a DONE record and the training noise T of the same burst
(est's ``o_noise``) then differ only by the statistics of their null tones. With
M = nulls·n_train training null tones and M_D = nulls·n_sym data null tones,
each an exponential power of the same mean, 10·log10(B/T) has a small positive
mean, because T averages fewer tones. We give the bounds below as quantiles of a
Monte Carlo run of that model, for a failure rate of 10^-4 per check. They apply
to a single (burst, chain) pair and to the mean of 10·log10(B/T) over K pairs.

=======  ===  ===  ======  =====  ================  ===============  ================
n_train  M    M_D  mean    std    single pair       mean of K = 8    mean of K = 40
=======  ===  ===  ======  =====  ================  ===============  ================
1        4    120  0.54    2.28   -6.0 to +13.0     -2.3 to +4.1     -0.7 to +2.0
2        8    120  0.26    1.54   -4.5 to +7.9      -1.7 to +2.6     -0.6 to +1.2
3        12   120  0.17    1.22   -3.7 to +6.0      -1.4 to +2.0     -0.6 to +0.9
4        16   120  0.12    1.04   -3.3 to +5.0      -1.2 to +1.6     -0.5 to +0.8
=======  ===  ===  ======  =====  ================  ===============  ================

The figures are in dB for four null tones and 30 data symbols, the geometry of the
smallest tone map. The rounding of the 16-bit noise fields and the image of a
data mirror on a null tone are common to B and T and are left out. With eight
training null tones T alone has a spread of 1.5 dB, so a single pair cannot
tell the DC tracker's old excess of 1.1 to 3.6 dB from chance. A check that
should catch it needs the mean over about 40 pairs.

Pipeline
--------

The datapath is a pipeline of twelve register stages from issue to ``o_cs``, with
at most one multiply per stage. The products and the stages they land in are:

=====  ===================================  ==================
stage  product                              operands
=====  ===================================  ==================
3      yI²                                  16 x 17 bits
4      yQ²                                  16 x 17 bits
5      yI·yQ                                16 x 17 bits
6      wqI·Pn                               16 x 17 bits
7      wqQ·Pn                               16 x 17 bits
8      wpI·(yI - yQ)                        16 x 17 bits
9      yQ·(wpI + wpQ)                       16 x 17 bits
10     yI·(wpQ - wpI)                       16 x 17 bits
=====  ===================================  ==================

Stage 11 rounds and saturates z, and stage 12 is ``o_cs``. The DC window keeps
three running sums of the codes (a cubic CIC over 46 samples) with taps after its
14th and 30th samples. They are written in stages 1, 2 and 3, and stage 4 loads
the mean into dh and both snapshots, before the chain's next beat reads them.
The tracker step and the copy of step d are written in stage 2. There the gate of
the previous beat, which stage 5 wrote at least one clock earlier, decides the
step, and stage 2 clears the armed flag on a blanked beat.
The sums wrap at 24 bits, which is exact because the mean fits. The coefficient update
reads the moments in stage 2 and writes them in stage 5, and reads wa in stage 4
and writes it in stage 7, which is how step 8 comes to use the moments before this
beat. The correction reads wp in stage 6, and wp is written in stage 9, which is
how step 11 comes to use the previous beat's wp. ``o_iq_w`` therefore changes 10
clocks after the issue of the beat that set it.

The small build has one chain and issues a beat at most every four clocks, so
stages 2 to 5 and stages 6 to 9 never hold two beats at once. There the four
products computed in stages 2 to 5 share one multiplier, and the four computed in
stages 6 to 9 share a second. Assertions check that each group holds at most one
beat. The large build has one multiplier per product. The results are the same in
both builds.

``sidx`` is not carried down the pipeline. The output counts sample times from
zero after reset and advances after every beat with ``last`` set, which gives the
issued sidx because beats leave in issue order. An assertion checks it against a
delayed copy in simulation.

State per chain
---------------

==========  ===========================  =====================
register    format                       reset
==========  ===========================  =====================
dc          signed 31 bits, 15 fraction  0
dh          2 x signed 31, 15 fraction   0
pw          unsigned 32 bits             0
fl          unsigned 48 bits, 16 frac.   2^48 - 1
mII, mQQ    unsigned 46 bits, 14 frac.   0
mIQ         signed 46 bits, 14 frac.     0
wa          2 x signed 32, 30 fraction   0
wp          2 x signed 16, Q1.15         0
snap0       2 x signed 31, 15 fraction   0
snap1       2 x signed 31, 15 fraction   0
held flag   1 bit, previous beat         0
held count  unsigned 7 bits              0
previous    s_p, 2 x signed 16           0
p flags     blanked, held, enabled       1, 0, 0
gate flag   1 bit, gate of last step 5   0
armed       1 bit                        0
age         unsigned 16 bits             0
window      open flag and 6-bit count    closed, 0
sums        3 + 2 taps, 2 x signed 24    0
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
the alignment FIFOs, drops the beats in flight and restarts ``sidx`` at 0. The
FIFOs pair the chains' first samples after the release by arrival, so a release
that falls between one chain's strobe of a sample period and another chain's
leaves them a period apart until the next reset. The reset must therefore be
released in a clock in which no chain has strobed a sample period that another
chain has not yet strobed. A strobe in the first clock after the reset is
accepted. ``o_agc_hold`` is the registered ``i_hold`` gated with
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
OFDM-like run below converges after 29,901 samples, and ``corrector_runin`` gives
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
i_hold sampled for the DC hold        in the issue clock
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
clocks and o_iq_w). The run covers the freeze window, a hold window on the
tone, a disabled chain, an overrun, 16 changes from one chain to all chains at
every clock phase, 80 random mask changes, a reset in mid-traffic and
``o_agc_hold`` in every reset clock. A chain that a mask change enables is
checked with the DC state that its disabled beats left.

After a second reset the chains get OFDM-like input for 200,000 sample times:
complex Gaussian bursts of 4,000 samples at 400 codes rms with 400-sample noise
gaps, the same imbalance, 40 dB SNR and DC offsets, after 2,000 samples of noise.
``i_hold`` rises 20 to 59 sample times into each burst and 0 to 3 clocks after
chain 0's strobe, as a trigger would raise it, and falls 0 to 15 sample times
after the burst. Every second burst has a gap of four clocks in its hold 48
sample times after the rise. The hold therefore starts at every phase of the
64-sample snapshot period, including its first sample. Every third burst has a
gain step 8 sample times before it and begins with 160 samples of a 16-periodic
preamble at the burst's power with bin 0 empty, so its hold opens the DC window.
Bursts 3, 6, 9 and so on, which follow a burst without a gain step, each have
another station's burst ahead of them, 100 samples at twice the amplitude with no
hold, which ends 24 to 256 samples before them.

Two phases near the end, each from a reset, check the tracker under holds. The
first drives noise of 2.83 codes rms on the offsets of the tone phase and steps
the input offset by (4, -3) codes at sample 3,000. From there to sample 13,000 ``i_hold`` is high for 48 sample times and low for one, as
a run of rejected triggers drives it. The mean output over samples 13,100 to
13,400, with the hold low, must lie within 6 LSBs of zero on I and Q, where a
tracker that moved only on the free beats would still hold about 45 % of the
step (14 and 11 LSBs).

The second starts with the same noise, then 4,000 samples of a clipped stretch (a
CW of 3,000 codes under Gaussian noise of 4,000 codes rms) and from sample 7,000
a CW of 426 codes at 8.545 MHz with holds of the same pattern. The estimate
removed at every beat under the CW must lie within 16 LSBs (2 codes) of the input
offset on I and Q.

The DC error of a held burst is the model's held estimate against the known input
offset, relative to the burst's power. Its limit of -51 dB keeps the EVM loss
below 0.1 dB at 35 dB SNR, the top of the EVM target's range. Bursts with a gain
step are measured after the window's load against a limit of -45 dB, which is
9.6 dB above the window's mean error at 40 dB SNR (a rate of 10^-4 per window).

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
0      +1 dB, +2 deg    70.4 dB    7,168        48.8 / 49.6 dB     44,165       -0.3, 2.2 LSB
1      -1 dB, +2 deg    68.9 dB    6,903        50.3 / 52.5 dB     10,457       1.1, -0.6 LSB
2      +1 dB, -2 deg    64.6 dB    6,867        52.4 / 55.3 dB     6,421        -0.1, -0.1 LSB
3      -1 dB, -2 deg    68.8 dB    6,990        53.1 / 57.3 dB     23,293       -1.3, -1.1 LSB
=====  ===============  =========  ===========  =================  ===========  ==============

Convergence is in samples. The uncorrected image is 24.4 dB down on every chain. DC
residuals are in 16-bit output LSBs against input offsets of 800 to 1520 LSBs.
``make test BUILD=small TEST=fe`` gives the same tone figures for chain 0 and
52.0 / 53.5 dB with a convergence of 5,041 samples on OFDM-like input, because
its random draws differ. Each chain blanked exactly 16 beats for each of its 18
gain steps.

=====================================  ======================  ======================
DC hold                                large build             small build
=====================================  ======================  ======================
hold starts per chain                  396                     396
window loads per chain                 15                      15
worst DC error of a held burst         -58.6 dB                -57.0 dB
worst error after a window load        -48.2 dB                -52.3 dB
worst live estimate at a hold's start  -37.6 dB                -39.5 dB
output after the held DC step, worst   -1.7, -1.0 LSB          0.6, 1.3 LSB
removed estimate under the CW, worst   2.7 LSB                 1.5 LSB
=====================================  ======================  ======================

Of the hold starts, 204 are in the held DC step phase and 123 under the CW. The worst live estimate comes from
the second hold of a burst after a gain step, whose restore takes the window's
mean while the disarmed tracker still carries the training samples ahead of the
first hold. Step d removes them at the 64th held sample.
