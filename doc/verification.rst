Verification
============

The receiver is verified at the top level by one class-based SystemVerilog
testbench (``dv/tb``) that drives ``fgr_top`` through its ports only and checks every
beat of the output stream against a transaction-level model. The model and the tests
are written from the interface and datapath documents, never from the RTL. Unit
testbenches for the hardest units live in ``dv/unit`` and are described by their
owners.

Testbench
---------

``tb_top`` instantiates ``fgr_top`` with the build's NUM_CHAINS and FFT_LOG2_MAX,
an 80 MHz clock and the synchronous active-low reset. The interfaces are four chains
wide in both builds, and ``tb_top`` connects the chains that the build has. A cycle
watchdog (``+max_cycles``, two million clocks by default) ends any test that hangs
with ``RESULT FAIL``.

=====================  ==========================================================
class                  role
=====================  ==========================================================
``fgr_rng``            private random stream seeded from ``+seed``, so that a
                       scene is the same on every simulator run
``fgr_tb_cfg``         numerology, detector and tracking fields, tone map and
                       template of one bank, with its register image
``fgr_burst``          one descriptor and the burst sent for it (placement, CFO,
                       SNR, four-tap channel, cut point)
``fgr_tx``             STF, LTF with the cover, Gray QAM data and pilots
``fgr_scene``          per-chain receiver impairments and the 12-bit ADC samples
                       of the whole test
``fgr_adc_drv``        one strobe per chain every four clocks, AGC gain changes
                       between strobes
``fgr_apb_drv``        APB4 transfers with PSLVERR checks
``fgr_fw``             firmware sequences (bank, commit, descriptors, counters)
``fgr_axis_sink``      TREADY (random, or held low) and stream protocol checks
``fgr_scoreboard``     compares every LLR beat and record with the model
``fgr_model``          front-end and control model, with one back-end model
                       (``fgr_model_be``) per burst
``fgr_env``            the tests
=====================  ==========================================================

The flow of a test is: reset, build the scene, run the model over the whole scene,
load and commit the bank, post the descriptors, then play the ADC samples from
sample time 0 and wait for every expected record. The first strobe comes 64 clocks
after the last post, and later when STATUS still shows the commit pending. The swap
waits for the pair schedule, which takes N + 2 clocks, so without the poll a chain
mask change could reach fe after sample 0 for N >= 128. The bank swap therefore
happens before the first strobe, and the model sees one configuration from sample 0
on. Every test
ends with ``RESULT PASS`` only when the scoreboard, the APB driver and the stream
checks found nothing.

Stimulus
~~~~~~~~

The transmitter builds the air interface exactly as ``doc/interface.rst`` gives it.
Every symbol has unit average power before scaling, and a burst is scaled to an RMS
of 400 ADC steps. Three tone maps are used:

- default: tones ±1 to ±26·N/64 used, pilots at ±7, ±21 and every 14 tones on;
- full: every tone used except four null tones in four different pairs, which is the
  largest legal schedule (31 pairs plus DC and N/2 at N = 64);
- random: a random band with 8 % pilots and 6 % nulls on each side drawn
  independently, so data tones meet pilot and null mirrors.

The channel model applies, per chain and in this order: the four-tap channel, the
CFO (one LO for every chain), noise at the burst's SNR, background noise of 4 ADC
steps RMS, CW interferers (each with its own phase on every chain), the IQ imbalance
y = αx + βx* with α = (1 + g·e^(-jφ))/2 and β = (1 - g·e^(jφ))/2 (the reference
thesis on IQ imbalance in OFDM receivers, section 3.2), the AGC gain (1 dB per
code), the DC offset, and rounding and clipping to 12 bits. A gain step is seen by
the AGC input two clocks after the previous strobe of that chain.

Image rejection is measured from the w of the chain's DONE record and the true α
and β as ``|α + w·conj(β)|² / |β + w·conj(α)|²``, which is the rejection of the
time-domain corrector alone. The total figure then subtracts the residual ratio
that est reports from the true residual β'/conj(α') of the corrected signal, which
assumes that the mirror-tone stage removes exactly that ratio (flat channel, image
columns on). With the rotated LS weights that ratio belongs to the image phase of
data symbol 0, which turns with the CFO, so the total only holds near CFO 0. The
image tests (see "Image rejection tests") measure the image in the equalized tones
instead.

Two impairments act on the transmitted burst before its channel, for the loop
tests:

- A carrier step turns the burst by 2π·Δf·(i - i_step)/fs from sample i_step on,
  with the phase continuous at the step.
- A sampling offset resamples the burst, so that received sample m is the
  transmitted signal at m·(1 + ε) transmitter samples from the burst start, with
  ε = clock_ppm·10^-6. Positive ε is a transmitter clock that runs fast against
  the receiver's, so the symbols arrive early and the windows must slip earlier.
  The samples between are read with a Kaiser-windowed sinc of 64 taps and
  β = 8.6, the windowed design of fractional delay in "Splitting the unit delay".
  Its frequency response is within -87 dB of the ideal delay up to 0.41·fs, where
  the used band ends, and within -82 dB up to 0.45·fs.

The resampler checks itself on every burst it resamples: over up to 4,096 samples
in the middle of the burst it compares its output with a kernel of 512 taps and
prints the error in the used band and over the whole band as ``MEASURE
resample_error_tagN``. The error lies almost wholly between the used band and
half the sample rate, where only null tones sit. The test fails when the error in
the used band is above -60 dB.

Channel scenarios
~~~~~~~~~~~~~~~~~

The per-modulation bursts and ``burst_rand`` draw a full channel for every burst:

- a four-tap Rayleigh channel per chain with an exponential power profile
  (e^-t for tap t, unit total power);
- CFO uniform over ±200 kHz;
- SNR from 25 to 35 dB for the per-modulation bursts and from 15 to 35 dB in
  ``burst_rand``;
- an imbalance of 0.8 to 1.0 dB and 1.6 to 2.0° on every chain, each with its own
  signs, and a DC offset of up to ±120 ADC steps per component;
- sometimes a CW interferer 20 to 26 dB below the burst at 0.3 to 6 MHz either
  side, from 200 samples before the burst to its end (25 % of the per-modulation
  bursts, 20 % of the bursts in ``burst_rand``);
- sometimes clipping, with the burst sent at 900 to 1,600 ADC steps RMS (15 %);
- gain steps of one to three codes either way, placed only where the interface
  document gives the outcome. A step in the gap before a burst, at least 300
  samples from any burst, only blanks. A step inside the data of a burst ends it
  ABORTED with cause GAIN_STEP when the chain is enabled and does nothing when it
  is not. ``burst_rand`` draws the first kind for 30 % of the bursts and the second
  for 25 %, and the per-modulation bursts draw only the first, for about half of the seeds.

The model predicts every LLR and record of these scenes, whatever the outcome
(DONE, TIMEOUT after a rejected clipped plateau, SATURATED, ABORTED), and the
scoreboard checks them all bit-exactly. Each test prints its draws as ``scene:``
lines. Each per-modulation test draws its own channel from the seed.

The directed scenario tests check the outcome that the documents give
independently of the model:

- A CW alone triggers the detector and fails the second rule of the qualification,
  because its lag-16 and lag-8 sums have the same magnitude, so ``cw_only`` must end
  with TIMEOUT and with every trigger rejected
  (``CNT_TRIG`` equal to ``CNT_REJECT``, which is not zero).
- A plateau with a clipped sample is never qualified, so ``clip_only`` requires the
  same for a clipped burst and for clipped OFDM data without short training.
- ``cw_burst`` checks the rule 256·mag(R) > 64·W + 2·det_cw·mag(L) both ways, where
  W is 2·S for a signal of steady level. A tone 20 dB below the burst gives mag(R)
  of at least 0.78·S (the STF, less the tone's 0.01 and cross terms of at most
  0.2). The STF's lag-8 sum is zero on the
  flat channel of this burst, so mag(L) is at most 0.24·S (the tone, the cross terms
  and the 11.8 % that mag() adds), the right side is at most 0.68·S, and the burst
  must end DONE. A tone 20 dB above the burst has lag-16 and lag-8 sums of nearly the
  same magnitude, so the rule rejects every trigger and the window must end in
  TIMEOUT. Here the bound of 0.2 on the cross terms is too coarse to decide the rule
  on paper, and the test's run decides it. The burst is sent at 100 ADC steps RMS, so
  the tone of 1,000 steps stays below CLIP_CODE and the clipping rule plays no part.
- A gain step counts from the timing point to the last data window. ``gain_step``
  (third training symbol), ``gain_step_ltf0`` (24 samples into the body of training
  symbol 0, after the timing point but before fine timing announces it) and
  ``gain_step_data`` (third data symbol) must end ABORTED with cause GAIN_STEP.
  ``gain_step_ltf0`` and ``gain_step_data`` also require the step's sample time
  minus 4 as the sample index and exactly the data symbols whose windows end before
  the step delivered (none and two). ``gain_step_prefix``
  steps at the second sample of the prefix of training symbol 0, 7 sample times
  before the timing point of a flat channel, and must not end ABORTED.

Fine CFO at 6 dB
~~~~~~~~~~~~~~~~

``stf8_cfo`` sends two bursts with stf_reps = 8 at 6 dB SNR, +200 kHz and then
-200 kHz, with four training symbols, and requires DONE and a bounded error of
the record's CFO. The fine estimate is the angle of the prefix correlation over
M = (cp - D)·n_train·C sample pairs, with C enabled chains and D = cp/4, the
floor of the sync section's rule, which the flat channel of this test gives.
With a per-sample SNR ρ, the angle has a standard deviation of
√((1/ρ + 1/(2ρ²))/M) rad, which is divided by 2π·N/fs to give Hz. The bound is
four standard deviations plus 200 Hz for the CORDIC and the NCO step:

=============  =====  ==========  ==========
build          M      deviation   bound
=============  =====  ==========  ==========
large          192    1.91 kHz    7.8 kHz
small          48     3.82 kHz    15.5 kHz
=============  =====  ==========  ==========

A coarse load after the first LTF prefix sample biases the estimate by 9 to
21 kHz at 100 kHz in the review case, and the bias grows with the CFO. The test
also requires the coarse load before s0 + 128. The load is not seen at a port, so this reads the
model's load sample, which the design must then match for the record's CFO and
every training tone to agree.

With the floor of cp/4, seed 1 gives -1,074 and -1,457 Hz (large) and -700 and
1,167 Hz (small). A floor of cp/2 put the -200 kHz burst of the small build 25.2 kHz
off (5.4 deviations), while the model with D = 0 gave 0.8 kHz on the same samples,
which is why the sync section keeps the floor at cp/4.

Model
~~~~~

The front-end and control model steps once per sample time, in the order of the
datapath: fe (scaling, DC tracker and held estimate, gate, floor, moments,
corrector), det (metric, floors, trigger, qualification, R16), cfo (coarse angle
with the empty-bin test, NCO, rotation through a bit-exact model of
``fgr_cordic``), sync (template metric, search, first path, windows with their
leads, prefix correlation and commit) and the ctl rules of the interface document. Clock-level timing enters only where the
documents tie it to sample times:

- the coarse load takes effect ceil((NUM_CHAINS + 26)/4) sample times after the
  qualification sample;
- ``i_iq_freeze`` is seen per beat, from the first beat issued NUM_CHAINS + 20
  clocks or more after the first beat of the trigger sample (the ctl section), until
  the same lag after a rejection, NUM_CHAINS + 32 clocks after the first beat of
  sample time U when the timing fails, or until the burst's record is ready (see
  the readings below). After CTRL.abort or CTRL.flush in acquisition the record is
  ready in the clock in which SAMPLE_CNT changes to n + 16, which is NUM_CHAINS +
  12 clocks after the first beat of sample time n + 16, with n the count at the
  write;
- fe's DC hold is seen per beat in the same way. It starts with the freeze and
  ends with it after a rejection or a failed timing search. For a burst it ends in
  the clock after ctl receives the last data window, which is NUM_CHAINS + 34
  clocks after the first beat of that window's last sample when the window is not
  overdue (ROT_LAT of 19 clocks through the derotator, the end of the sample time
  at sync, and o_win_vld two clocks after the window is taken). A burst that ends
  earlier releases it in the clock after ctl decides the outcome. The model places
  that clock NUM_CHAINS + 13 clocks after the first beat of the deciding sample time
  for signal loss and saturation, and of sample time n for an abort or a flush,
  whose write it takes in the first clock in which SAMPLE_CNT shows n. A preamble
  releases it at the freeze's lag;
- gain steps and saturated beats count from the timing point until the last data
  window reaches ctl. ctl sees the beat of chain c of sample time n in clock
  4n + c + 12, a gain step of sample time n in clock 4n - 2 and the timing report
  NUM_CHAINS + 31 clocks after the first beat of U, all counted from the first beat
  of sample time 0. The saturated beats up to the report's clock are counted once
  that clock has passed, from the latest of T, S - (N + cp - 1) and S - 254, with S
  the report's SAMPLE_CNT (NUM_CHAINS + 31 clocks after the first beat of U gives
  S = U + 4). The beats of S + 1 that have reached ctl by then are counted too. More than
  sat_limit of them end the burst SATURATED at T, and hold and freeze fall two
  clocks after the report. Otherwise they seed the running count, which each window
  restarts for the beats after the clock in which it reaches ctl;
- det is armed for sample time n only while ctl searches for the head and
  (n - DET_LAG - window_start) mod 2^32 < window_len, that is from window_start + 32
  to window_start + window_len + 31, so every trigger it gives has its estimated
  start inside the window. The arm points below are therefore the later of their
  own sample time and window_start + 32;
- after a failed timing search det is armed again from sample time
  U + ceil((NUM_CHAINS + 18)/4), because ctl arms it in the clock after
  ``i_tim_fail`` and det reads ``i_arm`` for sample time n two clocks after the
  first beat of n. A tone that holds det above its thresholds triggers at exactly
  that sample time, as in ``cw_before_burst``;
- after a timing report the next head is armed from sample time
  U + ceil((NUM_CHAINS + 20)/4), because ctl takes it up two clocks after the clock
  of ``i_tim_vld`` (the bank swap rule), shows WAIT in that clock and arms det in the
  next one. A burst whose short training holds det above its thresholds then
  triggers at exactly that sample time, as in ``timing_truncated_next``;
- the summed corrections of a burst's last three data symbols reach cfo at the
  sample time after the last symbol's loop update, which the model places from
  the latency budget's bounds up to the eq pass, the pilot entries at their beat
  rate, 20 clocks of eq and pilot's 44 (small) or 52 (large) clocks after its last
  pilot. cfo takes the sum when the burst's slot owns the NCO and no coarse load is
  in progress. This placement is not exact to the clock, but it no longer acts on
  any record, because the record's CFO is the burst's last fine estimate plus every
  trim that pilot sends for the burst's slot, whether cfo applies it or not
  (``doc/interface.rst``);
- SAMPLE_CNT at a gain step is the sample after the step minus 4, because the ADC
  driver changes the gain two clocks after a strobe and fe issues a sample one clock
  after its strobe;
- the timing result is known at U = L + 65, and window s is taken in the first clock
  at or after the end of wend_s, after the timing clock and after the slot's previous
  window, with slot 1 giving way to slot 0. The model counts four clocks per sample
  time from the end of each sample time, so overdue windows are taken one per clock
  and their leads stop at the sample time that has ended by that clock;
- the signal-loss decision of data window s falls at sample time wend_s + 16, or in
  the fourth clock after an overdue window is taken.

The timing search follows the Search and Timing result and withdrawal sections of the
sync notes. For each of its two windows the model forms P, sp and ΣM, the prior P0
over the starts from L1 - 127 to L - 64, the repeat R at N = 64 as the largest M of
the three starts around sp - N - cp, and the energy Q(sp) of the reduced samples of
the chains enabled in the active bank. A start before sample time 0 has M = 0 and
adds nothing to Q. The early window is checked at L + 65 for every decision point L
from L1 - 23 to L1 - 1, over the starts L1 - 63 to L, and reported at the first one
where it is good with sp at least min(cp, 16) starts before L. Otherwise it is decided
at L1 + 65 and reported there when it is good, and its Pe, sp, coherence and whether
it passed step 2 and was clear are kept. The late decision at L2 + 65 then reports the
late peak (second choice) or the early one (third choice), or the failure. Steps 3 to
5 and the prefix skip D use P and sp of the taken window, with the last path searched
from sp to the L of an early take, or to L1.

After a report the model runs the guard of the taken window over M as it is
produced:

- an early take checks sp + min(cp, 16) + 1 to sp + N + cp - 4 at N = 64, and to
  sp + 83 at larger N, against 3/2 of P;
- a late take checks L2 + 1 to L2 + 32, less the starts up to sp + 3, and a third
  choice the same starts without that gap, against 3/2 of P at N = 64 and 9/8 at
  larger N.

The first start s that trips withdraws the timing in clock 4·(s + 64), or in the
clock after the report when that is later, and one clock later when the next
search's result falls in that clock. From that clock the slot takes no window, the
prefix correlations stop and a commit that has not been sent is dropped. ctl
receives the withdrawal NUM_CHAINS + 31 clocks later, as it does the timing report,
and a burst without an outcome ends there as TIMEOUT with cause NO_TIMING and
sample index window_start + window_len - 1. Its cut is SAMPLE_CNT + 1 of that clock
and the hold falls in the next clock. A burst that already has an outcome keeps it,
but its windows stop all the same.

The prefix correlation of training symbol t is formed at the first sample time that
is later than U and not earlier than e_t, the last sample of its body. A correlation
whose tail ends before the timing is known therefore waits for it. The model keeps
the sample time of each correlation and not its clock.

Four points of the rules are read literally:

- The late window is ruled out by a coherent early peak ahead of it that reaches 8/9
  of Pl, also when that early window failed step 2 or was not clear. The notes name
  only coherence, position and height for this test, and the third choice checks
  step 2 and clearness again before the early window is taken.
- Pl in the third choice is the late window's peak whether or not that window passed
  step 2, because the notes compare the two peaks without a condition.
- A window that sync would take in the clock of a withdrawal is not taken, because
  the withdrawal acts as a flush in its own clock.
- A withdrawal that comes after the burst has an outcome but before its flush still
  stops the windows that the cut would have let through.

Signal loss follows the ctl section exactly. The block energies are summed from the
fe output of the enabled chains (``q = x >>> 4``), Θ is 16 times the sum of the
enabled chains' det floors (``F_c >> 8``, at most 65535) held at the qualification
that started the burst, and the first data window with E below Θ ends a burst that
has no outcome yet as TRUNCATED with cause LOST at wend_s - N + 1. Windows ending
before that sample time are delivered, and later windows are dropped as for a
preamble truncation.

Each descriptor carries the bank it was posted with. When the head holds a bank
other than the active one, the model keeps the detector disarmed and swaps banks
at the first sample time with both slots free, then takes the new numerology, tone
map, template and chain_mask from there. A swap never changes the sample count. A
chain runs its DC tracker, snapshots and held estimate on every sample while it is
disabled, so a chain that a swap enables starts with them settled on its own input
and resumes its corrector, floor and moments from the state it held when it was
disabled, as the fe section gives it.

The front watchdog is modelled for the two states that wait on det and sync. A taken
trigger still pending W sample times after its trigger sample counts as rejected,
and an acquisition still without a timing result W sample times after its
qualification counts as a timing failure. The watchdog of a burst in flight is not
modelled, because its events are clock-level events of units inside the design.

A test can give the model CTRL.abort and CTRL.flush at a sample time, and a
descriptor posted at a sample time while samples flow. The records of the ended
bursts then carry that sample time, and the head moves on in the next one.

The model keeps the LLR buffer's room only when a test holds TREADY low from the
start up to a sample time that it gives (``stream_from``). Every admitted data
symbol then reserves its data tones, and from that sample time the stream takes
four beats per sample time. Without ``stream_from`` the stream is taken to keep up
and every symbol finds room. A data symbol without room is dropped:

- a burst with no outcome ends ABORTED OVERFLOW at the sample time of the
  admission, with its cut at the symbol's window end;
- an ended burst keeps its outcome and sample index, and its cut moves back to
  the symbol's window end.

Either way the burst's later windows are dropped at once instead of at their
admission, so the record is closed with the drop, as its readiness follows the
moved cut.

Every window is handed to the burst's own ``fgr_model_be``, training windows with
their residual phase, and a data window that ctl drops is announced with
``drop_symbol``. The record takes w at the timing point, the CFO of the last
training estimate, EVM, noise and ratio from ``finish_burst``, and img_off from
the est rule.

The carrier loop runs in the back end's pilot class, and the front model applies
its results (``doc/verification_model.rst``, Carrier loop and drift). The
corrections and slips of data symbol d are read when the window of data symbol
d + 3 is taken. A correction that cfo takes lands at wend + 8 of that window, with
its phase step on that sample time and its trim from there on, and the record's
CFO follows the increment after each correction. A slip that sync takes moves the
windows from data symbol d + 4 on, and every later window, the record's sample
index and the latency figure follow the moved windows.

The model is checked without the design by ``dv/tb/selftest`` (see Self-test).

fe's gated DC tracker with its held estimate and det's lag-8 term over three parts
were compared with the design in a subset of the lists only (seed 1):

- small build: ``cw_burst``, ``cw_before_burst``, ``dc_hold_evm``,
  ``dc_hold_noise``, ``cw_only``, ``clip_only``, ``false_detect``, ``burst_qam64``,
  ``gain_step``, ``dc_agc_step`` and ``detect_6db``
- large build: ``gain_step_stf``, ``dc_hold_evm``, ``cw_burst``, ``burst_rand``,
  ``mask_swap``, ``dc_mask_swap`` and ``dc_agc_step``

Every LLR beat and record field matched except in ``dc_mask_swap``, whose bank
swap the model places late (see the readings below). ``dc_agc_step`` and
``detect_6db`` still miss their targets with design and model equal. The rest of
the lists was not run on these rules.

det's power term W was compared with the design in the runs that the Tone tests
section lists, first with the mean-free current operand y_c that det's offset
blocker has since replaced, then in a few runs with the blocker. The rest of the
lists was not run on these rules.

Readings of the documents
~~~~~~~~~~~~~~~~~~~~~~~~~

Where the documents leave a choice, the model takes the reading below. Each one is
open until the documents settle it.

- A timing failure frees the slot without a record, and the ctl section does not
  say when the freeze falls then. The model lowers it in the clock after
  ``o_tim_fail``, as for a rejection.
- The freeze of a burst falls when its record is ready, and that clock is not given
  in sample times. For a complete burst the model takes the sum of the latency
  budget's steps (24 + C·N + N + 40 + entries·max(C, 2) + 40 clocks, with C the
  enabled chains) after the end of the last window, and for an ended burst two
  symbol periods after the sample at which it is closed. It only matters for the w
  of a later burst whose trigger comes before the design's record is ready. With
  two symbol periods for complete bursts as well, ``burst_rand`` seeds 2 and 8 of
  the large build failed on exactly this (the trigger of the third and of the fourth
  burst came inside that time at N = 512 and N = 256), and both pass with the
  budget. A release clock fixed in sample times, as ``o_hold`` has, would make the
  model exact here.
- The interface document counts a saturated sample toward the last window that
  arrived before it. The model therefore counts a beat in the clock of a window's
  arrival toward the window before, and it still counts a beat or a gain step in
  the last data window's clock. A beat on the front end's stream in the clock of
  the timing report is counted with the beats before the report.
- A burst that saturates before its timing report has no window before its cut,
  so its record is ready as soon as the burst has ended. The model lowers the
  freeze together with the hold, in the second clock after the report.
- The ctl section counts the gain-step sample from the strobe-to-issue delay, which
  fe gives only as at least one clock. The model takes one clock.
- The record's CFO is the burst's last fine estimate plus every trim that pilot
  sends for its slot (``doc/interface.rst``), and the model sums exactly those.
- The clock of a data symbol's admission is not given in sample times. The model
  admits a data window (24 + C·N + N + 40)/4 sample times after its end, the latency
  budget's bound for the FFT of C enabled chains.
- Slots are taken lowest first, and a slot is free again two symbol periods after
  its burst's last window.
- The watchdog count of an acquisition starts at its qualification sample time, and
  the model places the expiry exactly W sample times later. The interface document
  only says that each waiting state restarts its count at every event it receives.
- A burst in acquisition is in flight (the interface document says so for two
  bursts in flight), so ``abort_to_search`` expects CTRL.abort in ACQ to end it as
  ABORTED with cause FW_ABORT and no symbol, and the head to move on.
- cfo refuses a loop correction while a coarse load is in progress, from the clock
  of i_r16_vld. The model counts that stretch from the qualification sample time
  until the load takes effect, and a window taken in the qualification's own sample
  time already falls inside it.
- A result of fgr_pilot that is late for its release is never released, and the
  clock of a result is not given in sample times. The model takes a result as
  ready once its symbol has been admitted (see above), which is at least a
  symbol period before the window that releases it in every test of the lists.
- The bank swap is placed at the model's own slot-free estimate. Only the bursts after
  the swap see its sample time, through the state that a newly enabled chain resumes,
  and ``mask_swap`` puts the swap in a gap of more than 2,000 samples of noise.
  ``dc_mask_swap`` (large build) has a gap of 600 samples. The model swaps at
  sample time 3999, while the design had swapped when the test read SAMPLE_CNT as
  3707. fe's floor on the chains that the swap enables then starts to fall later,
  their gate opens later, and w and the noise of those chains differ in the next
  two records. A copy of the model forced to swap at sample time 3711 matched
  every LLR beat and record field of the test, and no other swap time from 3560
  to 3720 did.

Tests
-----

Every test is run by ``make test BUILD=large|small TEST=<name> SEED=<n>`` and is
listed in ``dv/tests/large.list`` and ``dv/tests/small.list``.

================  ===========================================================  ===============================
test              stimulus and checks                                          cover points
================  ===========================================================  ===============================
burst_bpsk        every chain, N = 64, cp = 16, 6 data symbols through a       each modulation, DONE record,
burst_qpsk        drawn channel (Channel scenarios); every LLR beat and        record fields of every chain,
burst_qam16       every record field equal to the model                        Rayleigh channel, CW, clipping
burst_qam64
burst_qam256
timeout           every chain, a 500-sample window with noise only; TIMEOUT    TIMEOUT, GRACE expiry
                  with sample index window_start + window_len - 1
backpressure      large: 64-QAM, every chain, TREADY high with probability     stalled beats held stable,
                  0.4; small: N = 128, 256-QAM, TREADY held low from the       LLR buffer filled without
                  first beat while the buffer fills to all but one symbol of   OVERFLOW
                  its 512 beats; every beat equal to the model
reset_mid         reset while LLR beats flow; no TVALID, PREADY, IRQ or AGC    reset in mid-traffic, access
                  hold in reset; an APB read of ID with its access phase and   and strobe in the first clock
                  an ADC strobe in the first clock after reset; then a full    after reset
                  burst counted from that strobe as sample 0
burst_rand        random numerology, cp, backoff, stf_reps, chain_mask, tone   random tone maps, n_train 1 to
                  map, modulation, n_train, n_sym and windows, with a drawn    4, bursts in sequence, gain
                  channel per burst (Channel scenarios); 2 to 4 bursts         steps in gaps and in data
latency           N = 64, cp = 8, every chain, full tone map; clocks from the  ``MEASURE latency``
                  strobe of each data symbol's last sample (window end plus
                  backoff) to its last LLR beat, against 8·(N+cp)
iq_sweep          1 dB and 2° by default (``+amp_db``, ``+phase_deg``,          ``MEASURE image_rejection_cN``
                  ``+cfo_hz``), set differently on each chain; 12,800
                  samples of OFDM without a descriptor let the corrector
                  converge, then a 64-QAM burst; total rejection per chain
                  against 45 dB when the imbalance is within 1 dB and 2°
reg_access        ID, reset values, unmapped and read-only addresses,          PSLVERR cases, queue full,
                  refused commits (illegal bank, pending commit), refused      flush of a full queue
                  table write, malformed and full-queue posts, CNT_REFUSED,
                  QSTAT, flush of eight queued descriptors (eight ABORTED
                  FLUSH records)
gain_step         AGC gain step on chain 0 inside the third of three training  ABORTED, cause GAIN_STEP
                  symbols; ABORTED with cause GAIN_STEP at the documented
                  sample count
window_edge       preamble starting 195 samples into a 200-sample window,      GRACE, adjacent windows
                  next descriptor's window adjacent with its own burst; both
                  DONE
back_to_back      a complete burst and the next preamble 24 samples after      two slots in flight
                  its end; both DONE
truncated         burst cut inside its last data symbol by the next            TRUNCATED, cause PREAMBLE,
                  preamble (random offset); first TRUNCATED at the new         dropped symbols
                  preamble's estimated start, second DONE
first_burst_cfo   first burst after reset at 200 kHz, 1 dB and 2° on every     ``MEASURE image_rejection_cN``,
                  chain, corrector from cold; total rejection per chain        ``MEASURE first_burst_bound_cN``
                  against 45 dB; the image fitted in the equalized tones of
                  every chain together and, per chain, the best rejection
                  that any mirror-tone stage can reach are printed
cfo_edge          every chain, +625 kHz then -625 kHz at 30 dB; both DONE,     empty-bin decision, both signs
                  CFO and every field equal to the model
abort_mid         CTRL.abort while the fifth data symbol of a 20-symbol        FW_ABORT at a symbol boundary
                  burst streams; ABORTED FW_ABORT, a whole number of
                  symbols, each beat equal to the model's, LLR count equal
                  to symbols × tones × bits, sample index within 2 of the
                  estimate; the queued descriptor behind it times out
flush_mid         as abort_mid with CTRL.flush; both descriptors ABORTED       FLUSH of a burst in flight and
                  FLUSH                                                        of a queued descriptor
cw_only           every chain, two 600-sample windows, each under a CW         CW rejection, CNT_TRIG,
                  alone (400 and 1,200 steps); both TIMEOUT, CNT_REJECT        CNT_REJECT, CNT_TIMEOUT
                  not zero and equal to CNT_TRIG
clip_only         every chain, clipped OFDM data without STF at 3,000 steps    clipped-plateau rejection
                  RMS in one window, a whole burst at 3,000 steps RMS in
                  the next; both TIMEOUT, counters as in cw_only
cw_burst          a 16-QAM burst under a tone 20 dB below it (DONE), then a    CW rule both ways
                  burst at 100 steps RMS under a tone 20 dB above it
                  (TIMEOUT); one more trigger than rejections
stf8_cfo          stf_reps = 8, 6 dB SNR, +200 kHz then -200 kHz, n_train      ``MEASURE fine_cfo_error_tagN``,
                  4, every chain; both DONE, record CFO within the bound of    ``MEASURE nco_load_tagN``
                  Fine CFO at 6 dB, coarse load before s0 + 128
gain_step_data    gain step on chain 0 in the third data symbol; ABORTED       GAIN_STEP in data
                  GAIN_STEP with the step's sample time minus 4 and the
                  two data symbols that end before the step
gain_step_ltf0    gain step on chain 0, 24 samples into training symbol 0;     GAIN_STEP between the timing
                  ABORTED GAIN_STEP as above                                   point and its announcement
gain_step_prefix  gain step on chain 0 in the first LTF prefix, before the     step before the timing point
                  timing point; not ABORTED
sat_in_acq        every chain, N = 64, cp = 16, sat_limit 3; five full-scale   SATURATED before the timing
                  samples on chain 0 at 52 to 71 sample times after the        report
                  timing point, before its report; SATURATED with the timing
                  point as sample index and no data symbol
================  ===========================================================  ===============================

Control tests
~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_ctl.svh``. Each record is compared with the
model, and the test also requires the outcome that the interface document demands.

==================  ==========================================================  ===============================
test                stimulus and checks                                         cover points
==================  ==========================================================  ===============================
truncated_lost      every chain, N = 64, eight 16-QAM data symbols, the         TRUNCATED with cause LOST,
                    transmitter stops at the prefix of data symbol 3; the       symbols before the loss
                    record equal to the model, TRUNCATED LOST, 3 or 4 symbols   delivered, next head armed
                    delivered (the stretches allow no other count), LLR count
                    equal to symbols × tones × bits; the next descriptor's
                    window is open through the loss and its burst ends DONE
mask_swap           three banks with chain_mask 1, every chain, then the even   chain_mask change at a swap,
                    chains (the same mask in the small build), one or two       sample count across swaps
                    bursts per bank; record sample indexes and LLRs equal to
                    the model, which drops no sample time, and SAMPLE_CNT read
                    in a fixed phase of the strobes keeps its offset to the
                    strobed sample times across both swaps
commit_queued       DR-6: two back-to-back bursts posted at N = 64, a commit    DR-6, commit pending behind
                    of N = 2^FFT_LOG2_MAX with cp 32 and another tone map       queued descriptors, bank swap
                    behind them, two more back-to-back bursts posted after it;  in the gap before the next
                    STATUS shows the commit pending, every record and LLR       window
                    equal to the model, all four DONE, the other bank active
                    at the end
reset_backpressure  reset while a 16-QAM burst is stalled with TREADY high      reset under backpressure,
                    with probability 0.3; TREADY toggles every clock through    access, strobe and TREADY
                    reset; in the first clock after reset a write of            change in the first clock
                    IRQ_ENABLE completes without PSLVERR, chain 0 strobes       after reset
                    sample 0 and TREADY changes; the write reads back, a
                    burst counted from that strobe equals the model under the
                    toggling TREADY, and the record raises ``o_irq``
abort_to_search     W = 64 sample times (watchdog 4), stf_reps 8; CTRL.abort    ``MEASURE abort_to_search``,
                    in ACQ, an acquisition that the watchdog ends, CTRL.flush   FW_ABORT and FLUSH in ACQ,
                    in ACQ followed by a post, then a second bank with the      TIMEOUT with cause NO_TIMING
                    reset watchdog and a burst that loses its signal; the       after a watchdog expiry,
                    sample times from each event to STATUS showing the head     STATUS.seq off IDLE while a
                    back in SEARCH, judged against 64, and STATUS.seq never     head is taken up
                    IDLE on the way, because a descriptor waits throughout
burst_rand_s2 to    ``test_burst_rand`` on the fixed seeds 2 to 9, the same     random numerology, tone maps
burst_rand_s9       scenes as ``TEST=burst_rand SEED=n``                        and burst sequences
==================  ==========================================================  ===============================

``abort_to_search`` observes the sequencer through STATUS.seq only, reading STATUS
back to back (one read every two clocks), so no internal signal is used. The
figure is counted in sample times, rounded up, from the clock of the CTRL write for
an abort or a flush, from W after the last read that still showed the acquisition
not started for the watchdog, and from the clock in which SAMPLE_CNT first shows the
model's decision sample time for the signal loss. The abort and the flush are
written eight sample times after the model's qualification of their burst, in the
clock in which SAMPLE_CNT shows that sample time, after a STATUS read has shown ACQ.
The model takes both as firmware events at that sample time (CTRL.abort ends the
bursts in flight, the one in acquisition included, and CTRL.flush also every
descriptor posted before it), together with the post that follows the flush, so
every later record is predicted exactly. The truncation of a burst by a preamble
is not in the figure, because the sequencer then goes on to acquire the new burst
and never leaves its work.

The same reads check that STATUS.seq never shows IDLE after each of the four
events, nor from the TIMEOUT of the empty second window to the acquisition of the
third burst, since a descriptor waits in the queue all that time. The interface
document allows IDLE only while no descriptor waits.

With the control rules of this revision (saturation counted before the timing
report, hold and freeze released after a firmware end in acquisition, STATUS.seq
off IDLE while a head is taken up) we ran the tests below with seed 1. In every
run each record's status, cause, sample index and symbol count equals the model.

=====  ================================================================  ==============================
build  tests                                                             result
=====  ================================================================  ==============================
small  ``sat_in_acq``, ``abort_to_search``, ``gain_step``                pass
small  ``abort_mid``, ``flush_mid``, ``gain_step_data``, ``truncated``,  fail on LLR beats and DONE
       ``back_to_back``, ``commit_queued``, ``burst_rand``               fields
large  ``sat_in_acq``, ``abort_to_search``, ``abort_mid``,               pass
       ``flush_mid``, ``gain_step_ltf0``
large  ``gain_step_prefix``, ``reset_mid``, ``burst_rand_s3``            fail on LLR beats and DONE
                                                                         fields
=====  ================================================================  ==============================

The failing runs differ from the model only in LLR beats and in the DONE fields
that the front-end and back-end models predict (w, ratio, noise, CFO and EVM). The
rest of the lists was not run on this revision.

Back-end tests
~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_be.svh``. Every LLR beat and record field is
compared with the model, and each test also checks a property that follows from the
documents or from the sent bits, without the model. Where a figure is taken from
equalized tones, it uses the model's equalized data tones (``eq_tone_q``), which
the design matches through every LLR and the record's EVM field. The checks on
LLR signs and sizes read the beats at the design's AXI4-Stream port.

============  =============================================================  ===============================
test          stimulus and checks                                            cover points
============  =============================================================  ===============================
lms_drift     24,576 samples of OFDM for the corrector, then two 16-QAM      LMS tracking, lms_mu = 0,
              bursts of 200 data symbols at N = 64, 20 kHz and 25 dB on a    bank swap between bursts
              four-tap draw with a direct path of 10 dB over the Rayleigh
              taps, whose taps turn by 0.3 rad towards a second such draw
              from the first data symbol to the end; the first bank has
              lms_mu = 4, the second lms_mu = 0, and the second burst has
              the first one's bits, taps and burst noise; with the LMS on
              the data-aided EVM of the last 20 symbols within 1.0 dB of
              the first 20, with it off the last 20 at least 3.0 dB worse
              than with it on (tones 6 dB or more below the mean channel
              at either end are left out)
lms_bound     a QPSK burst of 40 data symbols at 35 dB, flat channel per     W components at ±32767,
              chain, whose gain falls 2.5 dB (``+bound_fade_db``) within     update saturation, no
              the first data symbol, so every data symbol stays above the    signal loss
              signal-loss threshold; the burst level is the one of sixteen
              steps over an octave (RMS 400 to 766) whose solve in the
              model leaves the largest W component closest to the bound,
              and that component must lie 0.5 dB or more past the bound
              after the fade; the model's update must reach the bound
              (satB) and every W component stay inside it, the burst ends
              DONE, and every LLR of data symbols 10 to 39 must carry the
              sign of its sent bit
lms_bound12   ``lms_bound`` with a 12 dB fall, as in the reference           as lms_bound, at the
              simulations                                                    reference simulations' fade
fade_pair     16-QAM, 40 data symbols, 30 dB, four-tap Rayleigh, tones 5     DR-9, all chains faded on one
              and N-5 sent 40 dB down (at least 30 dB below the mean         pair
              channel on every chain), after 24,576 samples of OFDM; then
              a reset and the same scene without the fade; the pair's LLRs
              at most 8 in size and never ±31 with the wrong sign, the EVM
              of the data tones within two tones of the pair not more than
              0.5 dB worse than in the run without the fade
mirror_pilot  five bursts, BPSK to 256-QAM, 6 data symbols, 35 dB, CFO 0,    data tone with a pilot
              flat channel; pilots at 3, 10, 17, 24, 7 and 21 whose          mirror, every modulation
              mirrors carry data; every LLR on those six data tones with
              the sign of its sent bit
mirror_null   as mirror_pilot, with tones N-3, 12, N-17 and N-24 null and    data tone with a null mirror,
              their mirrors data                                             every modulation
iq_cfo        32,768 samples of OFDM for the corrector, a 64-QAM burst of    DR-1, ``MEASURE iq_cfo_cN``,
              40 data symbols at 40 dB on every chain, then on one chain     ``MEASURE iq_cfo_full_cN``
              at a time (the others get noise only, so no bank swap stops
              a corrector) at CFO 0, ±20 and ±50 kHz, 1 dB and 2° set
              differently per chain; per burst and symbol the model's
              equalized tones are fitted as g·X(k) + e·conj(X(N-k)), and
              the power of g over that of e less its noise share, summed
              over the last ten symbols, is judged against 45 dB for
              every one-chain burst; the burst fit of "Image rejection
              tests" over every data symbol (``iq_cfo_full``) is judged
              against 45 dB for the same bursts
noise_minmap  the smallest accepted map (null only at DC, N/2, 5 and N-11),  DR-11, MIN_NULL_TONES,
              24,576 samples of OFDM, then two 16-QAM bursts of 30 data      whole-burst noise in the
              symbols at 20 and 30 dB; the record noise equal to the         DONE record
              model's whole-burst noise, which counts 4·(n_train + n_sym)
              null tones per chain, and the 20 dB burst's noise field
              above the 30 dB burst's; the model's training noise is
              printed
pilots_many   N = 2^FFT_LOG2_MAX, a pilot on every third tone below N/2      more than 20 pilot entries,
              and every seventh above, most with a data mirror (90 pilot     most with a data tone
              entries at N = 512, 23 at N = 128); a 64-QAM and a QPSK
              burst through a drawn channel, both DONE
============  =============================================================  ===============================

The neighbours of a faded pair may come out better than without the fade, because
a faded tone also stops leaking into them through the residual CFO, so
``fade_pair`` only bounds the loss.

The noise field of a DONE record is est's whole-burst noise, which ctl waits for
before it sends the record. Every test compares it with the model, and a record
released by the watchdog with zero noise fails the comparison.

``lms_bound`` keeps a 2.5 dB fall. ``lms_bound12`` falls 12 dB. With the rule of
this revision, which judges signal loss against the held noise floors alone, its
data symbols stay 24.7 dB (large) and 27.2 dB (small) above the threshold and the
burst ends DONE, but 3 of 2,877 (large) and 22 of 2,878 (small) LLRs carry the
wrong sign while W sits at its bound, so the test fails and is listed. Under the
earlier rule, with the threshold 4.3 dB below the STF's level, the burst ended
TRUNCATED. The solve scales W so that its largest component lies in the top octave below the
bound, and where in that octave depends on the burst level through the block
exponents. The test therefore picks the level from a model run of each step
before the scene is played, and the fade only has to carry that component past
the bound.

A Rayleigh draw with one chain leaves many tones of N = 64 in deep fades, so
``lms_drift`` uses a direct path to judge tracking rather than noise enhancement.

In ``iq_cfo`` the noise share of the image term at 40 dB alone would read as about
50 dB of rejection, which is why it is taken off.
Under the conditioning rule the image columns are on in every burst of
``iq_cfo``. At ±50 kHz D/n_train² is 0.095, as at ±200 kHz, just above the reset
limit of 1/16, and at ±20 kHz it is 0.77.

We ran each back-end test once in each build with seed 1
(``make test BUILD=large|small TEST=<name>``), on the design with the whole-burst
noise in the DONE record and the image rotation by each data window's increment.
Every LLR beat and record field equalled the model in all sixteen runs. Those runs
came before the rotated LS weights in est and the conditioning rule were merged.

=============================  ==============================  ==============================
figure (test)                  large                           small
=============================  ==============================  ==============================
EVM, LMS on, first and last    -30.95 and -31.99 dB, pass      -24.78 and -26.13 dB, pass
20 symbols (``lms_drift``)
EVM, LMS off, last 20          -23.57 dB, 8.4 dB worse         -13.09 dB, 13.0 dB worse
symbols (``lms_drift``)
largest solved W component,    32,425 at RMS 436               32,763 at RMS 766
burst level (``lms_bound``)
updates limited to the bound   4,576, 155 components at the    738, 20 components at the
(``lms_bound``)                bound after the burst, pass     bound after the burst, pass
LLRs of data symbols 10 to 39  0 of 2,880                      0 of 2,880
with the wrong sign
(``lms_bound``)
lowest data-symbol energy      1.72 dB                         1.65 dB
over the loss threshold
(``lms_bound``)
faded pair, largest LLR        1, none ±31 with the wrong      0, pass
(``fade_pair``)                sign, pass
neighbour EVM, faded and not   -30.81 and -30.94 dB            -12.05 and -12.19 dB
(``fade_pair``)
wrong signs on mirror tones    0, both tests pass              0, both tests pass
(``mirror_pilot``,
``mirror_null``)
image rejection, worst         45.6 dB (chain 2, +20 kHz)      52.0 dB (CFO 0)
one-chain burst (``iq_cfo``)
noise fields 20 dB over 30 dB  4.39 to 5.17 dB, noise powers   5.16 dB
(``noise_minmap``)             9.29 dB apart
pilot entries                  90, pass                        23, pass
(``pilots_many``)
=============================  ==============================  ==============================

``lms_bound`` passes in both builds with the 2.5 dB fade. The seeds 2 to 5 also
pass in both builds, with 77 to 4,078 limited updates and at least 1.59 dB between
the lowest data symbol and the loss threshold. The earlier stimulus fell 12 dB,
which the loss rule now ends as TRUNCATED LOST. With it the small build gave 12
wrong LLR signs of 2,877 once the wanted terms of its one chain sat at the bound,
with the design equal to the model, so that case is the update as specified and
is no longer exercised.

The noise ratio of ``noise_minmap`` falls short of the 9.29 dB between the two
noise powers because the DC null holds the ripple of fe's DC tracker, which
depends on the signal and not on the SNR. At 30 dB the DC tone held about ten
times the power of the other three nulls in the model's training symbols. The
whole-burst noise in the record lies
1.1 to 3.6 dB above the model's training noise of the same burst, in both bursts
and builds. We did not trace which of the four nulls carries the difference.

``commit_queued`` passes in both builds. In the large build the fourth burst's
coarse load comes between the window of the third burst's data symbol 1 and the
go of that symbol, and eq now takes the increment of the window's last sample for
its image rotation, as the model does.

The review tests (gain_step, window_edge, back_to_back, truncated, first_burst_cfo,
cfo_edge) and the scenario tests (cw_only, clip_only, cw_burst, stf8_cfo and the
three gain-step tests) also check the outcome that the requirement or the review case demands,
independently of the model, so a model that shares a design fault cannot hide it.

Diagnosis plusargs: ``+trace_events`` prints the top-level events (trigger,
qualification, NCO load, timing, windows with their base, CFO, prefix correlations,
training phases, and the first and last tone of every training symbol with its
clock) next to the model's, ``+trace_tones`` prints every training tone,
``+diag_late_tph=K`` makes the back-end model rotate the first K tones of every
later training symbol by zero (see the back-end model note), ``+adc_gap=N``
sets the clocks between the last post and the first strobe (64 by default), and the
burst tests take ``+chain_mask``, ``+backoff`` and ``+fft_log2``. The burst tests and
``burst_rand`` take ``+drop_cw`` and ``+drop_steps``, which remove the drawn tones or
gain steps and leave the rest of the scene as it was. ``iq_sweep`` takes
``+preroll_pilots=0`` to send the pre-roll without fixed pilot values.

Image rejection tests
~~~~~~~~~~~~~~~~~~~~~

``iq_cfo_wide`` lives in ``dv/tb/fgr_env_img.svh`` together with the image figures
that ``first_burst_cfo`` and ``iq_cfo`` print. Every LLR beat and record field is
compared with the model as in the other tests.

============  ==========================================================  =============================
test          stimulus and checks                                         cover points
============  ==========================================================  =============================
iq_cfo_wide   32,768 samples of OFDM for the corrector, then 64-QAM       DR-1, image columns switched
              bursts of 80 data symbols at 40 dB on a flat channel, on    by the conditioning rule,
              one chain at a time (the others get noise only), at CFO     ``MEASURE iq_cfo_wide_cN``
              ±100, ±150 and ±200 kHz and at 187.5 and -62.5 kHz, with
              1 dB and 2° on every chain in four sign combinations;
              img_off of the record set at every CFO of the list, and
              the rejection of every burst over its data symbols at
              least 45 dB
============  ==========================================================  =============================

The derotator shifts the image by 2f against its mirror tone, 0.64 tone at 100 kHz
and 1.28 tones at 200 kHz for N = 64. Only the share ``|D(2f/Δf)|²`` of it stays
on the mirror tone, where D is the FFT's Dirichlet kernel (20 % at 100 kHz, 0.2 % at
150 kHz, 4 % at 200 kHz), so the mirror-tone fit of ``iq_cfo`` counts the rest as
noise and subtracts it. The image figure of these tests therefore has two parts:

- Over every data symbol of the burst at once, the model's equalized tones are
  fitted as (g(s) + t(s)·k)·c(k)·X(k) + Σ e_j·conj(X(N-k+j)) for j = -3 to 3. The
  seven terms hold at least 95 % of a shifted image up to 200 kHz. The image left
  by the derotator turns against the wanted term by -4π·f·(N + cp)/fs per symbol,
  with f the true CFO, so the regressors of symbol s are turned by s times that
  angle and one set of e_j holds the whole burst. g(s) and t(s) take the common
  phase and ramp that the pilot loop leaves on each symbol, and c(k) the error of
  each tone's own coefficients, which would otherwise count as noise. The three
  parts are fitted in turn, four times. The power of the e_j less their noise
  share (the diagonal of the inverse normal matrix times the residual variance) is
  the image that is the same on every tone.
- The mirror stage adds an image of its own wherever its estimate is off. That one
  differs from pair to pair and looks like noise to the fit, so for a burst on one
  chain we add the spread of est's smoothed ratio over the pair entries,
  ``mean |ρ(p) - mean ρ|²``, which is zero with the image columns off. It is taken
  before the LMS, which can reduce it during the burst.

The noise share of the burst fit is known to about 1/sqrt(7) of its value, and we
take twice that as the fit's resolution. A fitted image below the resolution is
taken at the resolution, so the figure is then a bound and not a measurement. At
40 dB SNR and N = 64 the resolution is 55.7 to 63.6 dB over 80 data symbols
(``iq_cfo_wide``) and 58.4 to 61.3 dB over 40 (``iq_cfo``), in both builds. It falls with the
EVM of the burst, which is worst at ±200 kHz, and rises by 3 dB for every
doubling of the data symbols.

An image that does not follow the derotator's rotation would escape the burst
fit, so the fit of each symbol on its own runs beside it, and its image is taken
instead when it is larger and lies more than twice its own resolution (43 to
52 dB) above zero. Each test prints both fits per burst. The earlier fit, symbol by
symbol only, resolved 24 to 43 dB at 40 dB SNR and could not tell a pass from a
fail against 45 dB. ``first_burst_cfo`` has every chain in one burst, so its
fitted figure is for every chain together. Per chain it prints the best rejection
that any mirror-tone stage can reach at its CFO, the corrector's image less its
share on the mirror tone.

We ran the three tests once in each build with seed 1 (``make test BUILD=large|small
TEST=<name>``) on the design with the rotated LS weights and ``img_cfo_limit`` at
0x1000, with the conditioning taken against n_train² (the image columns on while
D/n_train² is at least 1/16). Every LLR beat and record field equalled the model,
and img_off was set exactly at 187.5 and -62.5 kHz. The figures are the worst and
best burst of each group, over the chains of the build.

=====================================  ==============================  ==============================
figure (test)                          large                           small
=====================================  ==============================  ==============================
±100 and ±150 kHz, image columns on    40.5 to 44.6 dB, fail           40.5 to 45.1 dB, fail
(``iq_cfo_wide``)
±200 kHz, image columns on             29.8 to 33.6 dB, fail           33.5 and 36.1 dB, fail
(``iq_cfo_wide``)
187.5 and -62.5 kHz, image columns     42.8 to 47.3 dB, fail           44.5 and 49.1 dB, fail
off (``iq_cfo_wide``)
corrector alone in the same bursts     47.3 to 58.7 dB                 45.1 to 48.0 dB
(``iq_cfo_wide``)
0 and ±20 kHz, image over the          42.9 to 46.0 dB                 44.0 to 45.4 dB
neighbouring mirror tones and ratio
spread (``iq_cfo_full``)
±50 kHz, same (``iq_cfo_full``)        28.4 to 31.6 dB                 37.1 and 37.8 dB
first burst after reset, 200 kHz,      24.4 to 28.4 dB                 24.4 dB
best any mirror-tone stage can reach
per chain (``first_burst_bound``)
first burst after reset, fitted,       38.8 dB                         25.4 dB
every chain together
(``first_burst_image``)
=====================================  ==============================  ==============================

These runs show the following:

- With the image columns on, the mirror stage adds an image of its own, the spread
  of est's ratio over the pairs: 42.1 to 50.5 dB below the signal at ±100 and
  ±150 kHz, about as large as the corrector's residual (47.1 to 53.5 dB), and 32.6
  to 44.5 dB at ±200 kHz, well above it. This is the noise on the image columns of
  two training symbols at 40 dB. At ±200 and ±50 kHz D/n_train² is 0.095, only
  just above the reset limit of 1/16, so that noise is about 10 dB above that of a
  well-conditioned system. The requirement's 45 dB per chain is not met at any CFO
  of the test, and the architecture's rule that the stage never makes rejection
  worse does not hold at ±200 kHz.
- ``iq_cfo`` now fails in the large build at ±50 kHz with 31.3 to 36.3 dB on its
  own mirror-tone figure (46.0 to 56.1 dB before the rotated weights, with the
  columns off). In the small build it passes, worst 51.9 dB, but the image over
  the neighbouring tones and the ratio spread come to 37.1 and 37.8 dB at ±50 kHz.
- At 187.5 and -62.5 kHz, with the columns off, the figure is bounded by the
  resolution of the fit (noise share 35 to 42 dB) and not by the design.
- In ``first_burst_cfo`` the derotator moves 96 % of the image at 200 kHz off the
  mirror tone, so with the corrector from cold (24.3 to 28.3 dB) no mirror-tone
  stage can reach more than 24.4 to 28.4 dB per chain. The 45 dB of the first
  burst needs an estimate of the imbalance that is applied before the derotator.
  The combined figure of the large build is higher because the four chains'
  images partly cancel in the combiner, and it says nothing about one chain. The
  record-based total of ``image_rejection_total_cN`` (22.2 to 27.9 dB) does not
  hold under CFO, as given under "Stimulus".
- We also ran every other test of both lists once on this design. Every beat and
  field equalled the model except in ``commit_queued`` (large build, 23 mismatches
  in its third burst, the case given above). ``evm_float`` now fails in both builds
  (gap 3.50 dB large and 3.48 dB small, against 1.0 dB) and ``cfo_step`` in the
  large build (1.11 dB against 1.0 dB). We have not traced these two further. The
  Estimation section notes that a low conditioning limit costs channel noise.

These results led to the conditioning rule of the Estimation section, D against
its value at zero CFO, with the reset value 0xFC00, which keeps the image columns
on only within about 5 kHz at N = 64. With it, the list runs of "Results" give
``iq_cfo`` worst 45.6 dB (large) and 52.0 dB (small), both passing, and
``evm_float`` and ``cfo_step`` pass again in both builds. ``iq_cfo_wide`` has the
columns off at every CFO of its list, as it now requires, and still fails with
40.7 to 48.1 dB (large) and 41.1 to 49.1 dB (small), below the resolution of its
fit at ±200 and 187.5 kHz. ``first_burst_cfo`` is unchanged.

The figures of the two paragraphs above came from the symbol-by-symbol fit. We
then ran the three tests again with the burst fit, once in each build with seed 1
(``make test BUILD=large|small TEST=<name>``), on the design with the reset
img_cfo_limit of 0xFC00. ``iq_cfo_wide`` sent 80 data symbols per burst, where it
had sent 20. The figures are the worst and best one-chain burst over the chains of
the build. ``iq_sweep`` takes its figure from the record's w and residual ratio
(see "Stimulus") and not from a fit, so the fit does not change it.

=====================================  ==============================  ==============================
figure (test)                          large                           small
=====================================  ==============================  ==============================
±100 to ±200 kHz, 187.5 and            45.9 to 62.3 dB, pass           48.2 to 55.5 dB, pass
-62.5 kHz, image columns off
(``iq_cfo_wide``)
corrector alone in the same bursts     45.3 to 73.4 dB                 48.1 to 57.0 dB
(``iq_cfo_wide``)
resolution of the burst fit            55.7 to 62.7 dB                 57.3 to 63.6 dB
(``iq_cfo_wide``)
0 Hz, image columns on, burst fit      44.4 to 48.7 dB, fail           48.2 dB, pass
and ratio spread (``iq_cfo_full``)
±20 and ±50 kHz, image columns off,    45.0 to 53.1 dB, fail           53.1 to 54.8 dB, pass
burst fit (``iq_cfo_full``)
mirror-tone figure, last ten           45.7 to 55.6 dB, pass           51.9 to 56.8 dB, pass
symbols (``iq_cfo_cN``)
resolution of the burst fit            58.4 to 60.5 dB                 60.6 to 61.3 dB
(``iq_cfo_full``)
total with the record's ratio          53.9 to 63.0 dB, pass           54.1 dB, pass (see below)
(``iq_sweep``)
=====================================  ==============================  ==============================

These runs show the following:

- With the image columns off, the burst fit agrees with the corrector's own figure
  from w within 1.6 dB wherever the corrector leaves less than 57 dB, so at these
  CFOs the image that the receiver leaves is the corrector's residual. Where the
  corrector is better (chain 2 of the large build, 63 to 73 dB at ±200, 187.5 and
  -62.5 kHz), the fit reads 54.4 to 62.3 dB, at or within 1.3 dB of its
  resolution, so those figures are bounds.
- ``iq_cfo_wide`` now passes in both builds. The longer bursts also give the
  corrector more signal before each burst, so its own figure rose from 45.1 to
  58.7 dB to the values above, and part of the change comes from the stimulus
  and not from the fit.
- ``iq_cfo`` fails in the large build on its burst fit: chain 2 reads 44.4 dB at
  0 Hz, where est's ratio spread (46.2 dB) and the fitted image (48.9 dB) add up,
  and 45.0 dB at -20 kHz, where the corrector alone gives 44.6 dB. On the design
  whose eq turns the image by the carrier loop's steps as well, chain 2 reads
  43.6 dB at 0 Hz (fitted image 46.9 dB) and the other figures move by at most
  1.9 dB. With seeds 2 to 4 at 0 Hz (``+iq_cfo_list=1``) the steps leave the
  fitted image equal or smaller on all twelve chain bursts, by up to 13 dB, every
  chain reads 46.4 dB or more, and without the steps one chain reads 44.8 dB. The
  totals at 0 Hz are held by est's ratio spread, 46 to 51 dB. After the
  32,768 samples of pre-roll the corrector of chain 2 stays within about 1 dB of
  the target at these CFOs. The mirror-tone figure of the same test passes,
  because it sees only the image on the mirror tone over the last ten symbols.
- The small build's ``iq_sweep`` was run on the design with eq's image turned by
  the carrier loop's steps, where its image figure is unchanged and only the
  record's CFO field differs from the model (by 14 NCO units), because the front
  model of this revision does not yet count the loop's summed correction of the
  last three symbols.

Carrier loop tests
~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_loop.svh``. Every chain of the build is enabled,
with N = 2^FFT_LOG2_MAX, 16-QAM, 30 dB SNR, a flat channel and no imbalance, and
every LLR and record field is compared with the model. The EVM of a stretch of
symbols is data-aided, from the model's equalized tones of that stretch against the
transmitted points, with one real gain fitted over the stretch. The LLRs of those
symbols are the design's, so the figure is the design's as far as the LLRs show
it. Slips are not seen at a port, so a slip count is the model's. A slip at another
symbol moves the design's windows and then changes the LLRs and the record's
sample index, which the scoreboard catches.

============  ================================================================  ===============================
test          stimulus and checks                                               cover points
============  ================================================================  ===============================
cfo_step      a burst at 150 kHz whose carrier steps by 2 kHz at the prefix of  loop pull-in of a step, record
              data symbol 4, then the same burst without the step;              CFO with the loop's trims
              ``+loop_syms`` data symbols each (100); both DONE; the EVM of
              the last 20 symbols of the stepped burst within 1 dB of the
              same symbols without the step
clock_ppm     a burst at +40 ppm, then one at -40 ppm, at 60 and -90 kHz, with  slips both ways, drift filter
              enough data symbols for two slips (110 at N = 512, 312 at         over a long burst
              N = 128, ``+loop_syms``); both DONE; at least two slips each,
              all early at +40 ppm and all late at -40 ppm; the EVM of the
              last 20 symbols within 1 dB of the first 20
dr8_residual  DR-8: burst A at 100 kHz with a 5 kHz step at data symbol 1 and   corrections held at a burst's
              200 ppm, 24 data symbols; burst B 24 samples after A, so that     end, two slots, a slot taken
              A's last results come out during B's training; the samples of     again by a longer burst
              B then sent again, far from A, as B alone, which takes A's slot
              and has four more data symbols than A; all three DONE; B's
              timing point equal to B alone's, B's CFO within 64 NCO units of
              B alone's; A's last three results sent as one sum, which cfo
              may take only before B's qualification
============  ================================================================  ===============================

The pilot section sends the corrections of a burst's last three data symbols as one
sum after the burst, and cfo takes it only while the burst's slot owns the NCO and
no coarse load is in progress. In ``dr8_residual`` A's sum must therefore reach the
NCO before B's qualification or not at all, so none falls into B's training. The
test also covers the next burst on A's slot: B alone has windows with the data
indexes of A's last results, which would release them again if the slot kept them.
On the merge with the sum, the model put A's sum at sample 7412 against B's
qualification at 7413 in the small build (taken) and at 17984 against 17397 in the
large build (refused), and the design agreed in both.

The figures below come from ``make test BUILD=large|small TEST=<test>`` with seed 1
(N = 512 and cp = 32 in the large build, N = 128 and cp = 16 or 32 in the small
build). Every test passed in both builds, with every LLR and record field equal to
the model. Slips name the data symbol of the first window they moved.

==============================================  ==========================  ==========================
figure                                          large                       small
==============================================  ==========================  ==========================
``cfo_step``: EVM of the last 20 symbols,       -20.36 dB against           -24.37 dB against
with the step against without                   -20.42 dB                   -24.55 dB
``clock_ppm`` at +40 ppm: slips                 early at 29 and 72          early at 90 and 264
same, EVM of the last 20 against the first 20   -27.37 dB against           -27.26 dB against
                                                -17.56 dB                   -24.83 dB
``clock_ppm`` at -40 ppm: slips                 late at 29 and 72           late at 89 and 263
same, EVM of the last 20 against the first 20   -26.23 dB against           -25.88 dB against
                                                -17.30 dB                   -23.44 dB
resampler error in the used band, 40 ppm        -88.3 and -85.6 dB          -82.2 and -81.9 dB
``dr8_residual``: A's corrections applied,      21, 0, 3                    21, 0, 3
refused, never released
same, A's slips                                 early at 12 and 21          early at 22
same, B's CFO against B alone's (NCO units)     -67116 against -67114       -67092 against -67092
same, B's last window end from its start        16471, equal to B alone's   4951, equal to B alone's
==============================================  ==========================  ==========================

With the loop on at its reset values, every other top-level test of both lists was
run on the same RTL with seed 1. The tests that failed are exactly those of
``dv/tests/known_failures.txt``, with the causes given there, and every other test
passed. The gap of ``evm_float`` in the large build is 3.31 dB with the loop. The
unit testbenches were not part of these runs.

These runs also show the following, which the tests do not judge:

- At 40 ppm and N = 512 the first 20 data symbols are about 10 dB worse than the
  last 20. The drift filter starts each burst with tau and rate at zero, and its
  ramp lags the drift until the rate has settled. At N = 128 the gap is about
  2.4 dB.
- Burst A of ``dr8_residual`` ends with a record EVM of -11.0 dB in the large
  build and -14.8 dB in the small build. Until the loop has pulled the 5 kHz step
  in, its inter-carrier interference alone is about -12.7 dB at N = 512, and the
  drift filter lags at 200 ppm as well. We have not separated the two.

Prefix skip
~~~~~~~~~~~

The four-tap channels of the other tests put every path within three samples of
the first, so by the rule D is the larger of l - f and the floor cp/4 there, at most
4 at cp = 16. ``prefix_skip``, also in
``dv/tb/fgr_env_loop.svh``, reaches the other two terms of the rule. It sends three
64-QAM bursts with N = 64, cp = 16, backoff = 2, fp_frac = 6, two training symbols
and 10 data symbols at 35 dB SNR, on every chain of the build with 1 dB and 2° of
imbalance. Each burst has a flat main path and one echo, a copy of the burst sent
a few samples later without noise and with its own phase per chain.

=====  ==================  ========  ===========================
burst  echo                CFO       D the model must reach
=====  ==================  ========  ===========================
1      0.6 at 10 samples   150 kHz   10, the last path l - f
2      0.6 at 14 samples   -170 kHz  12, the limit cp - 4
3      0.15 at 3 samples   150 kHz   4, the floor cp/4
=====  ==================  ========  ===========================

Every burst must end DONE, and the model's D must equal the last column, so a
stimulus that misses its term fails the test. backoff = 2 keeps every echo out of
the symbol windows. Every LLR and record field is compared with the model.

With seed 1 the test passed in both builds (``make test BUILD=large|small
TEST=prefix_skip``), with these errors of the record's CFO:

=====  ======================  ======================
burst  large                   small
=====  ======================  ======================
1      -223 Hz                 -43 Hz
2      -4,994 Hz               -40,775 Hz
3      -10 Hz                  -357 Hz
=====  ======================  ======================

Burst 2 shows what the limit costs. The echo spoils pairs 0 to 13, and the limit
keeps pairs 12 and 13 in the correlation, so half of the pairs carry the previous
symbol. With one chain and seed 1 the record's CFO is then 41 kHz off and its EVM
field is -13.6 dB. Seeds 2 to 4 gave errors of -4.4, 2.6 and -8.7 kHz on the same
burst in the small build and -0.2, -1.6 and -3.9 kHz in the large build, and the
test passed with every one of them. The requirement's channel has four taps, so no
EVM target covers this case.

Front-end hold and timing tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_front.svh`` and are in both lists. The first
two follow the DC hold of the front-end section, and the other two cover the fine
timing cases of the known issues.

===============  ==========================================================  ===============================
test             stimulus and checks                                         cover points
===============  ==========================================================  ===============================
dc_hold_noise    the smallest accepted map (null only at DC, N/2, 5 and      DC hold, whole-burst noise
                 N-11), 24,576 samples of OFDM, then 16-QAM bursts of 30     against training noise
                 data symbols with n_train = 4 at 30 dB on a flat channel,
                 CFO drawn over ±200 kHz, as many bursts as make 40
                 (burst, chain) pairs; 10·log10 of the record's noise over
                 the model's training noise within -3.3 to +5.0 dB per
                 pair and -0.5 to +0.8 dB as the mean over the 40 pairs
                 (the front-end section's bounds for n_train = 4)
dc_hold_evm      131,072 samples of OFDM for the corrector, then 16-, 64-    EVM target at 149 to 190 kHz
                 and 256-QAM frames of 10 data symbols at 35 dB on a flat
                 channel, CFO of 149 to 190 kHz with a drawn sign, 1 dB
                 and 2°, DC offsets; every frame DONE and written for
                 ``float_rx.py --frames``, which judges each record's EVM
                 against the floating-point receiver within 1.0 dB
sync_cp8_4tap    N = 2^FFT_LOG2_MAX, cp = 8, backoff = 2, chains 1 and 3     fine timing at cp = 8 with
                 (chain 0 in the small build), three QPSK bursts at 30 dB    multipath, largest N
                 through their own four-tap Rayleigh draws, CFO within
                 ±100 kHz; each DONE with its timing point inside the
                 prefix
cw_before_burst  eight 16-QAM bursts at 30 dB, each under a tone 22.5 dB     trigger from a CW just ahead
                 below it from 2,000 samples before it to its end, window    of the STF
                 start moved by 6 samples per burst so that the detector's
                 49-sample cadence on the tone meets the STF at every
                 phase; each DONE with its timing point inside the prefix
===============  ==========================================================  ===============================

The timing point is taken from the record's sample index, as in ``detect_6db``, and
lies inside the prefix when it is 0 to cp samples before the first path's body of
training symbol 0. Every LLR and record field is also compared with the model.

We ran these tests with seed 1 on the design with this
model, in the small build unless stated. Every LLR beat and record field equalled
the model in each run listed as passing.

=======================================  ==================================  ==================================
figure (test)                            before the change                   after the change
=======================================  ==================================  ==================================
mean 10·log10(B/T) over 40 pairs         1.37 dB, fails (four pairs above    0.42 dB small, -0.08 dB large,
(``dc_hold_noise``)                      5.0 dB)                             pass
record EVM at 35 dB, 149 to 190 kHz      -29.78, -29.24, -29.41 dB           -31.73, -32.14, -32.04 dB small,
(``dc_hold_evm``, ideal -33.9 dB small,                                      -37.75, -38.16, -38.16 dB large
-39.8 dB large)
worst gap to the floating-point          -0.39 dB, pass                      -0.01 dB small, -0.28 dB large,
receiver (``dc_hold_evm``)                                                   pass
bursts DONE with timing inside the       6 of 8, two TIMEOUT NO_TIMING in    8 of 8, every one at -8, both
prefix (``cw_before_burst``)             both builds                         builds
timing offsets (``sync_cp8_4tap``)       -2, -2, -1 (N 128); -2, -2, -2      -2, -2, -1 (N 128); -2, -2, -2
                                         (N 512, large)                      (N 512, large)
=======================================  ==================================  ==================================

"Before" is the design before fe's DC hold (the first three rows, small build) or
before sync's later search window (the last two). The gap after the change comes
from the floating-point receiver of this revision, which runs fe's DC rules and so
shares their loss. It trails the ideal receiver by 1.7 to 2.2 dB on the
``dc_hold_evm`` frames, and only the record EVM shows the DC tracker's loss against
the ideal receiver. At N = 512 the three Rayleigh draws of ``sync_cp8_4tap`` all passed before
sync's change, so the top level did not reproduce the unit bench's peak to mean of
2.60.

On this revision the whole small list passes (82 tests) apart from
``first_burst_cfo``, ``detect_6db`` and ``lms_bound12``, and the whole large list
passes (77 tests) apart from ``latency``, ``latency_sweep``, ``back_to_back``,
``mask_swap``, ``burst_rand_s7``, ``first_burst_cfo``, ``iq_cfo`` and
``lms_bound12``, all listed in ``known_failures.txt`` (``make test``, both builds).
``latency`` takes 621 clocks against 576 (525 before), every field equal to the
model, which is the 96 clocks by which the later search window delays window 0.
``burst_rand_s7`` failed in both builds at first. In the small build the cause was
eq: est still streams a burst that is flushed during its divisions, and eq solved
it and kept W owned, so the slot's next burst walked its data symbol with the old
W. A solve of a flushed slot now leaves W unowned (``doc/datapath/eq.rst``), and
the small build passes. The large build's failure has another cause (est's ratio
and noise a few LSB off), which is not traced.

Area rebuild tests
~~~~~~~~~~~~~~~~~~

The area rebuild shares est's and eq's arithmetic and moves the tone map and the
pair schedule into RAM (design review, DR-13 to DR-17). These tests live in
``dv/tb/fgr_env_review.svh`` and reach the design through its ports and registers
only, so they run unchanged before and after the rebuild. Every LLR and record field
is compared with the model, and the random initial state of the RAMs comes from
``+verilator+rand+reset+2``, which ``make test`` always sets.

================  ==========================================================  ===============================
test              stimulus and checks                                         cover points
================  ==========================================================  ===============================
latency_sweep     every N of the build at cp = 8 and N/4, chain mask 1 and    ``MEASURE latency_<point>``,
                  every chain, full tone map, reset LMS settings, 3 QPSK      every data symbol, FFT overrun
                  data symbols (``+sweep_syms``); then 16 data symbols        at cp = 8, pilot-heavy maps
                  (``+long_syms``) at N = 2^FFT_LOG2_MAX, cp = 8 on every
                  chain; then, at N = 64, cp = 8 on every chain, the
                  pattern of ``pilots_many`` (12 pilot entries) and a pilot
                  in the first 24, 25 and 31 pairs of the full map; the
                  block is reset between points; each data symbol's
                  latency, measured as in ``latency``, against 8·(N+cp),
                  and CNT_BUF_OVR and CNT_ADC_OVR zero after each point
                  (``+sweep_log2`` keeps the points of one N)
back_to_back_512  N = 2^FFT_LOG2_MAX, cp = N/16 and at least 16, stf_reps     est's training reads beside
                  8, every chain, imbalance and DC per chain; 64-QAM burst    eq's last data pass, two slots
                  A at 40 kHz, 16-QAM burst B at -70 kHz 24 samples after
                  A; both DONE with every estimate equal to the model; A's
                  record must come after the strobe of the last sample of
                  B's first training body (one chain: of B's first sample)
reset_tables      a tone map in each bank, one committed and active, the      tone map reset in both banks,
                  other committed and pending; reset while LLR beats flow;    TMAP read in the first clock
                  a TMAP read with its access phase in the first clock        after reset, post before the
                  after reset returns 0 with PREADY; CFG0 to CFG5 read        first commit
                  their reset values and every TMAP word 0; a burst posted
                  before any commit is received with the reset bank, then a
                  committed bank and a second burst (DONE) 2·W sample times
                  of the reset watchdog later; after that swap every TMAP
                  word of the other bank reads 0 (``+cold=1`` leaves out
                  the traffic before the reset)
reset_tables_s3   ``test_reset_tables`` on the fixed seed 3, where the model  est on the reset tone map
                  finds timing for the burst posted before any commit
commit_below_n    fft_log2 = FFT_LOG2_MAX, tones 0 to 63 with three null      commit check and data-tone
                  tones (0, 10, 32), then fft_log2 = 6 in the same bank:      count tied to N
                  commit refused, CNT_REFUSED and the refused interrupt; a
                  fourth null tone (20): accepted, a burst DONE; in the
                  other bank fft_log2 = 7, no data tone below 64 and data
                  on every tone from 64 up, then fft_log2 = 6: refused; a
                  legal map below 64 beside the stale data: accepted, 12
                  16-QAM data symbols DONE with the data tones below N only
================  ==========================================================  ===============================

The burst posted before any commit meets the reset template, whose 64 taps are all
1 + j, so fine timing correlates with a plain sum of 64 samples. Whether it finds
timing then depends on the draw. With seeds 1, 2, 4 and 5 the model gives TIMEOUT
with cause NO_TIMING, and est never reads the reset tone map. With seeds 3 and 6
the model gives DONE with four symbols, no LLR beat and the noise field of an
all-null map (0xFFFF), which is the case where a stale tone map would show.
``reset_tables_s3`` keeps that case in the lists.

``latency_sweep`` covers the requirement's latency grid: every N of the build,
cp = 8 and N/4, one chain and every chain (four in the large build), in both
builds. It does not cover the following, which no other test times either:

- two and three chains (masks 3 and 7), and cp between 8 and N/4, which lie
  between the points that it runs
- n_train of 1, 3 and 4, which change when est's weights are ready for data
  symbol 0
- a burst whose symbols wait on a pending trigger of the next burst, the one extra
  wait that the architecture allows, and two bursts in flight
- CFO other than zero, a drawn channel and a modulation other than QPSK. One beat
  per data tone goes out whatever the modulation, so the beat count does not
  change with it.

We ran ``latency_sweep`` in both builds (``make test BUILD=large|small
TEST=latency_sweep``, seed 1) on the design with eq's image turned by the carrier
loop's steps and pilot's wide products formed from 17-bit limbs, which puts the
pilot phase 43 (small) and 51 (large) clocks after the last pilot. Every LLR beat
equalled the model, and only the record's CFO field differed (see "EVM against the
floating-point receiver").

=====================================  ==============================  ==============================
point                                  large                           small
=====================================  ==============================  ==============================
every N, cp 8 and N/4, one chain       291, 491, 886 and 1,676 clocks  305 and 565 clocks at N = 64
                                       at N = 64 to 512, pass          and 128, pass
every N, cp 8 and N/4, every chain     525 of 576 at N = 64, cp 8,     as above
                                       3,672 of 4,160 at N 512, pass
long burst at the largest N, cp 8      3,672 of 4,160 clocks, pass     565 of 1,088 clocks, pass
pilot in 24, 25 and 31 pairs, N 64,    596, 625 and 673 clocks, fail   385, 393 and 441 clocks, pass
cp 8
=====================================  ==============================  ==============================

Before the limb change the large build gave 548, 600 and 646 clocks for the
three pilot maps, so the map with 24 pilot entries, which passed, now fails by
20 clocks, and one chain is 27 clocks slower at every N.

DR-15 asks for ``cfo_step`` and ``clock_ppm`` at N = 512. Both already run at
N = 2^FFT_LOG2_MAX (see Carrier loop tests), so no variant was added.

We ran each test with seed 1 on the RTL of main before the area rebuild
(``make test BUILD=large|small TEST=<test>``). The latency figures are the worst
data symbol of each point. In every passing point the worst symbol is data symbol
0 on every chain and data symbol 1 on one chain. We also ran ``back_to_back_512``
and ``commit_below_n`` with seeds 2 and 3 and ``reset_tables`` with seeds 2 to 6
in both builds, and ``latency_sweep`` in the large build with ``+sweep_log2=6
+sweep_syms=8`` and ``+sweep_log2=9 +sweep_syms=6``. All of them passed except
``reset_tables`` with seeds 3 and 6, which fails as ``reset_tables_s3`` does.

=================================  ===================================  ===================================
figure                             large                                small
=================================  ===================================  ===================================
``latency_sweep``, one chain       276, 476, 871 and 1,661 clocks at    273 and 473 clocks at N = 64 and
                                   N = 64 to 512, either cp             128, either cp
``latency_sweep``, every chain,    562, 980, 1,897 and 3,729 clocks at  as above
cp = 8                             N = 64 to 512
``latency_sweep``, long burst      3,729 clocks at N = 512, no          473 clocks at N = 128, no overrun
                                   overrun
``latency_sweep``, pilot entries   fail: 633 and 637 clocks with 24     284, 316, 318 and 330 clocks with
at N = 64, cp = 8                  and 25 entries (558 with 12), and    12, 24, 25 and 31 entries
                                   with 31 the assertion
                                   ``a_error_order`` of ``fgr_eq_lms``
                                   stops the run
``back_to_back_512``               pass, A's record 763 clocks after    pass, A's record 378 clocks after
                                   B's first training body              B's first STF sample
``reset_tables``                   pass, first burst TIMEOUT            pass, first burst TIMEOUT
                                   NO_TIMING                            NO_TIMING
``reset_tables_s3``                fail: first burst ABORTED BUF_OVR    fail: first burst ABORTED BUF_OVR
                                   at sample 3591, model DONE           at sample 3590, model DONE
``commit_below_n``                 pass                                 pass
=================================  ===================================  ===================================

Early ends and rule tests
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cover bursts that end before their last data symbol with work left in
the back end, and the rules of the hold, STATUS, saturation, timing search, DC
estimate and common phase that the interface and datapath documents give. The
early-end tests live in ``dv/tb/fgr_env_early.svh``, the register tests in
``dv/tb/fgr_env_regs.svh`` and ``cut_no_room`` and ``sat_span`` in
``dv/tb/fgr_env_cut.svh``. All compare every LLR and record with the model, and
a firmware event is given to the model at its sample time, as in
``abort_to_search``. An assertion of the design that fires stops the simulation
with an error, so the test fails.

The early-end tests set iq_mu to 15, which keeps the corrector at w = 0 on their
scenes without imbalance. The model releases the corrector freeze of an ended
burst two symbol periods after the hand-over of its last window, later than the
design. With iq_mu at 4, burst B of ``early_loss_train`` (in its first form, B
right after A's end) matched the model in every LLR but not in w (0xff48ff8a
against 0xffd0fff6), CFO and EVM.

Every early-end test also checks that each descriptor has exactly one record, that
no record is ABORTED WATCHDOG, and that each DONE record delivers n_sym symbols and
n_sym × data tones × bits LLRs. The wait for the records is one watchdog period
longer than usual, so that a burst that hangs still shows its record.

====================  =====  =====================================================
test                  build  stimulus and checks
====================  =====  =====================================================
early_flush_busy      large  N = 512, cp 8, backoff 5; A with n_train 2 and one
                             QPSK symbol, B (n_train 4, 16-QAM) 20 samples after
                             A's end; CTRL written at B's qualification plus 8 and
                             at least 90 samples after A's end; A and B ABORTED, C
                             and D DONE; one run with CTRL.flush on chains 0, 1
                             and 3 and C and D posted after it, one with
                             CTRL.abort on every chain and C and D queued before
early_loss_train      large  N = 256, cp 8, every chain; A with n_train 4, two
                             256-QAM symbols, sent up to half of training symbol
                             2; B (n_train 1, one BPSK symbol) 160 samples after
                             A's first data window, then C; A TRUNCATED LOST, B
                             and C DONE
early_overflow        large  N = 512, cp 8, every chain, 434 data tones, 16-QAM; A
                             with n_train 1 and three symbols; TREADY low for
                             2,048 of every 8,192 clocks from A's first LLR beat
                             to A's record; B (one symbol) 400 samples after A,
                             then C; A ABORTED OVERFLOW with one symbol, B and C
                             DONE, CNT_BUF_OVR 0
early_flush_train     large  N = 256, cp 32, chains 0 to 2; A with n_train 2 and
                             three QPSK symbols, sent up to 12 samples past its
                             second training symbol, CTRL.flush then; B (n_train
                             4) 100 samples after the write, then C; A ABORTED
                             FLUSH, B and C DONE
early_preamble_train  both   N = 128, cp 16, chain 0; A with n_train 1 and three
                             QPSK symbols, sent up to 90 samples into its
                             training body; B (n_train 3) one sample later, then
                             C; A TRUNCATED PREAMBLE, B and C DONE
early_gain_swap       small  N = 128, cp 8, chain 0; A with n_train 4 and three
                             BPSK symbols, a gain step 40 samples into its third
                             training symbol; a bank with N = 64 committed behind
                             A, so the banks swap after A's record; A ABORTED
                             GAIN_STEP, B and C DONE on the new bank
early_preamble_512    large  N = 512, cp 8, every chain; A with n_train 1 and four
                             16-QAM symbols, sent up to 200 samples into data
                             symbol 1; B's preamble 8 samples after the stop; A
                             TRUNCATED PREAMBLE, B DONE (``+cp`` and
                             ``+stop_symbol`` change the prefix and the symbol)
cut_no_room           large  N = 128, cp 8, every chain, 88 data tones, 256-QAM,
                             ten symbols; TREADY low from the start, so symbols 0
                             to 4 take 440 entries; CTRL.abort 8 samples after data
                             window 6 ends and before symbol 5's request, TREADY
                             high half a symbol period after that request; A
                             ABORTED FW_ABORT with five symbols and no LLR of
                             symbol 6, B DONE
sat_span              both   N = 64, cp 16, every chain, flat, reset backoff,
                             sat_limit 8; the early search window is taken and its
                             report comes more than 80 samples after T; chain 0 at
                             full scale on one sample in every 10 from T on, none
                             at either end of the count seeded by the report;
                             DONE (``MEASURE sat_span_t_point`` and
                             ``sat_span_report``)
hold_abort_acq        both   N = 64, every chain, 1 dB and 2°; CTRL.abort at the
                             qualification plus 8 with TREADY low; ``o_agc_hold``
                             low from two clocks after the write for 400 clocks,
                             STATUS.hold clear, and CHAIN_W0 moving within 600
                             sample times of the record's ready time C + 16 while
                             TREADY stays low
seq_no_idle           both   N = 64, A and B queued, B 1,000 samples after A;
                             STATUS read back to back from A's STF to B's
                             qualification, never IDLE; the scene runs twice from
                             reset with the reads in the other clock phase
sat_before_report     both   N = 128, cp 16, chain 0, sat_limit 3; I at 2047 on
                             five samples from 52 samples after the timing point
                             (the first offset up to 67 at which the model keeps
                             the timing point); SATURATED at the timing point with
                             no symbol delivered, then a DONE burst
latency_pilots_half   large  N = 128, 256 and 512, cp 8, every chain, full map with
                             a pilot in every pair (59, 123 and 251 pilot entries),
                             four 16-QAM symbols, LMS on, TREADY high; every data
                             symbol's latency within 8·(N + cp)
llr_low_snr           both   N = 64, cp 16, chain 0, flat, QPSK, n_train 4, eight
                             symbols at 7, 10, 13 and 16 dB; the mean LLR size
                             within 1.5 dB of SNR/2, with the SNR of a used tone,
                             and the record noise below 65535
====================  =====  =====================================================

A QPSK LLR is a·SNR·M with a quarter of the max-log scale, so its mean size over
the tones is SNR/2 of the tone. The 1.5 dB allow for the MMSE scale, the estimate
and the clamp at 31, and a noise field at 65535 sits at its limit. With the stream
stalled, CHAIN_W0 stays frozen on this revision, and it moves within the 600 sample
times when TREADY is left high, so the check can see the freeze end.

The tests in ``dv/tb/fgr_env_timing.svh``, ``dv/tb/fgr_env_dc.svh`` and
``dv/tb/fgr_env_phase.svh`` do not ask the model, because each covers a case in
which the documented algorithm itself is at fault. Their expectations mark every
record outcome-free, so the scoreboard checks only that the LLR beats fit the
record's symbols and count. The test then judges each record from what was sent:
a DONE burst must deliver every symbol, every non-zero LLR must have the sign of its
sent bit, at most 1 % of the LLRs may be zero, and the record EVM must lie below the
test's limit.

====================  =====  =====================================================
test                  build  stimulus and checks
====================  =====  =====================================================
timing_gain_stf       both   N = 128, cp 16, 35 dB, four QPSK bursts with an AGC
                             step of ±3 codes 24, 40, 56 and 72 samples into the
                             STF (chain 0 only at 56, every chain otherwise); each
                             DONE with its own bits and an EVM below -20 dB, or
                             TIMEOUT
timing_arm_mid        both   N = 128, cp 16, 35 dB; A's record held by TREADY low
                             so that B's bank swap waits, TREADY back so that det
                             is armed about 60, 80, 100 and 120 samples into B's
                             STF (one run each); A DONE, B DONE with its own bits
                             or TIMEOUT
cw_after_clip         small  N = 64, six cycles of a clipped stretch (a CW of
                             3,000 steps at 40 to 400 kHz and noise of 4,000 steps
                             rms on for 5,000 of 7,000 samples), then a CW of 426
                             steps at 8.545 MHz with noise of 300 steps rms on for
                             2,500 of 5,000 samples; one window per cycle, each
                             TIMEOUT NONE
cw_hopping            both   N = 64, a CW changing frequency (within ±9.5 MHz) and
                             amplitude (100 to 600 steps) every 1,000 samples, 200
                             changes, eight windows in a row, each TIMEOUT NONE
after_foreign         both   N = 64, cp 16, 35 dB; a reference burst, then four
                             bursts of another station at twice our amplitude
                             with no descriptor, each followed by ours 24, 48, 96
                             and 256 samples after its end, the window opening 4
                             samples after that end; every burst of ours DONE with
                             its own bits, and its record noise within 1.5 dB of
                             the reference's on every chain
pilot_pair_far        both   N = 64, cp 16, every chain, a band of 28 tones each
                             side whose only pilots are p and p + 1 (p = 20, 24
                             and 27, one run each); six QPSK bursts of 11 symbols
                             at 50 dB; each DONE with its own bits and an EVM
                             below -30 dB
no_pilot_phase        both   N = 64, cp 16, chain 0, no pilot, 16 bursts of 64-QAM
                             with two data symbols at 35 dB, CFO 0 on every fourth
                             and drawn within ±100 kHz otherwise; each DONE with
                             its own bits, and ``float_rx.py --frames`` judges each
                             record EVM against the floating-point receiver within
                             1.0 dB (decision-directed on both sides)
no_pilot_512          large  N = 512, cp 64, chain 0, no pilot, 8 bursts of QPSK
                             with four data symbols at 25 dB, CFO 0, ±60, ±120,
                             -150 and ±200 kHz; checks as ``no_pilot_phase``.
                             ``+with_model=1`` (either test) compares every beat
                             with the model and gives its data-aided EVM per
                             data symbol
====================  =====  =====================================================

A qualification on input without a burst ends its window as TIMEOUT with cause
NO_TIMING (the timing search failed) or as a burst, so each of those counts as a
false detection. The requirement allows one in 4,000,000 samples, so one in a run
of 57,000 or 200,000 samples fails the test. ``no_pilot_phase`` and
``no_pilot_512`` call the script themselves with ``$system``, from the run folder
upwards.

We ran every test of this section once with seed 1 on the design before the mends
of the faults it covers (``make test BUILD=large|small TEST=<test>``), and the
table below gives those runs. Every run failed, each as its case describes. On
this revision every one of them passes in both builds except ``early_overflow``
(large build, one LSB of the corrector w of the next burst, see the known
failures), ``latency_pilots_half`` (large build, not mended) and ``no_pilot_512``
(below). ``cw_hopping`` passes in the small build since det weighs R against the
power of both stretches that it pairs (see Tone tests). A run stopped by an assertion of the
design ends with the assertion's error instead of a ``RESULT`` line. The largest
simulation time was 18 s (``cw_hopping``), and every other run took less than 10 s.

====================  ========================================  ========================================
test                  large                                     small
====================  ========================================  ========================================
early_flush_busy      fail: A and B ABORTED as required, no
                      record of C or D in 150,736 clocks,
                      after the flush and after the abort
early_loss_train      fail: B sends 388 LLR beats for 194,
                      none equal to the model, and no record
                      of B or C follows
early_overflow        fail: ``u_eq.a_lms_after_solve`` fires
                      during B
early_flush_train     fail: ``u_est.u_hold.a_hold_weights``
                      fires
early_preamble_train  fail: ``u_est.u_moment.a_wide_alone``     fail: ``u_est.u_moment.a_wide_alone``
                      fires                                     fires
early_gain_swap                                                 fail: ``u_est.u_acc.u_bank_hi``
                                                                ``a_b_write_collision`` fires
early_preamble_512    fail: ``u_sync.g_ring[3].u_ring``
                      ``a_a_write_collision`` fires
hold_abort_acq        fail: ``o_agc_hold`` and STATUS.hold      fail: as large
                      high after the abort, CHAIN_W0 frozen
                      600 sample times after C + 16
seq_no_idle           fail: IDLE between ACQ and WAIT in the    fail: as large, in the second run
                      first run
sat_before_report     fail: DONE with 4 symbols, EVM -8.0 dB    fail: as large
latency_pilots_half   fail: 1,210 of 1,088, 2,363 of 2,112 and
                      4,671 of 4,160 clocks at N = 128, 256
                      and 512
llr_low_snr           fail: mean 5.92 against 3.08 (2.8 dB) at  fail: as large
                      7 dB, noise 65535 at 7 and 10 dB, 0.3
                      to 0.8 dB at 13 and 16 dB
timing_gain_stf       fail: steps at 24 and 40 give DONE with   fail: steps at 24 and 40 give DONE
                      EVM -4.8 and 0.0 dB                       with EVM 0.0 dB
timing_arm_mid        fail: armed 59 samples into the STF, B    fail: as large
                      DONE with EVM 0.0 dB; TIMEOUT NO_TIMING
                      at 79, 99 and 119
cw_after_clip                                                   fail: 2 false detections in 114,000
                                                                samples, on the CW 625 samples after
                                                                the first clipped stretch
cw_hopping            fail: 2 false detections in 200,000       fail: as large
                      samples
after_foreign         fail: every burst DONE with its bits,     fail: noise 8.2 to 14.4 dB above
                      noise 7.4 to 14.8 dB above the reference
pilot_pair_far        fail: every burst DONE, EVM -6.3 to -9.3  fail: EVM -5.8 to -9.8 dB
                      dB, 20 to 50 % of the signs wrong
no_pilot_phase        fail: 4 of 16 frames more than 1.0 dB     fail: as large
                      behind the reference, worst 5.41 dB
no_pilot_512          fail: 4 of 8 frames more than 1.0 dB
                      behind the reference, worst 3.21 dB
====================  ========================================  ========================================

Three inputs needed more than their first form. ``cw_after_clip`` passed with one
clipped stretch, and with three whose clipped CW lay at 0.7 to 2.5 MHz, so it now
runs six with the clipped CW at 40 to 400 kHz, where the DC tracker follows much of
it. ``timing_arm_mid`` passed with det armed 1 sample before and 29 and 59 samples
into the STF, each on another noise draw than now, so its arm points were moved
later. The outcome at 59 samples therefore depends on the draw.
``latency_pilots_half`` passed (1,082 of 1,088 clocks at N = 128) with pilots on the
odd tones of both sides, which puts them in half of the pairs, and fails with a
pilot in every pair.

On the frames of ``no_pilot_phase`` the design's record now lies between 0.62 dB
better and 0.74 dB worse than the floating-point receiver in both builds, and the
test passes. The reference trails the ideal receiver by 1.5 to 11.3 dB on these
frames. The worst frame (tag 265) has a fine CFO error of 1.3 kHz in both receivers,
because the prefix pairs that the fine estimate uses carry little of the training
energy at this numerology.

``no_pilot_512`` fails on this revision. The record trails the reference by 0.12 to
3.21 dB, and the gap follows the burst's fine residual r. The model's trace
(``+trace_events``) gives r = 1067 and 1136 NCO units on the two worst frames and
139 to 180 on the two best. With ``+with_model=1`` every beat equals the model, and
the model's data-aided EVM of tag 256 is -19.4 dB in data symbol 0 and -20.9 to
-21.3 dB in symbols 1 to 3, against -23.5 to -24.0 dB for the reference. The
commit phase is applied as the sections give it, so we do not expect the phase to
be the cause. The NCO keeps the coarse increment through both training windows
and, at N = 512 and cp 64, through data symbol 0, because the commit takes effect
at the prefix of data symbol 1. Inside those windows r is a frequency error of
about 3 % of the tone spacing at r = 1100, whose inter-carrier interference
(about -25 dB) is of the order of the noise at 25 dB SNR. The reference derotates
every sample by its fine estimate and has no such loss. We ran the reference once
more on these frames with the design's r added inside those three windows, each
turned back at its centre, and it then gave the record EVM within 0.11 dB and the
model's per-symbol EVM within 0.2 dB on all eight frames.

With cp 16, 24 or 128 (and cp 24 with the stop in data symbol 2) no assertion fires
in ``early_preamble_512``, but B's LLRs and record differ from the model, and its
record EVM is -35.6 to -36.7 dB (-10.2 dB with the stop in data symbol 2) against
-38.2 dB in the model. With cp 8 and the stop in data symbol 2 the same assertion fires.

``sat_before_report`` judges its burst without the model, from the rule of the
interface, and ``sat_in_acq`` checks the same rule against the model.
``early_loss_train`` reported its failure on the scoreboard, because the model
predicts the rules of the documents there.

Tone tests
~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_tone.svh`` and send tones with no burst on
every chain of the build, with N = 64, cp 16 and background noise of 4 ADC steps
rms. Adjacent 2,000-sample windows cover the input and are posted in turn as
records come back, so the detector is armed throughout. A window whose record is
not TIMEOUT with cause NONE held at least one qualification. The requirement allows
one false detection in 4,000,000 samples, so a test fails when the number of such
windows times 4,000,000 exceeds its length. For the lengths in the lists that means
any qualification at all.

``cw_pair_change`` and ``cw_pair_both`` post one window over the whole input
instead, so the detector stays armed across every change of the tones.
``cw_dc``, ``cw_step_down``, ``cw_step_deep``, ``cw_pair``, ``cw_pair_change`` and
``cw_pair_both`` run the model over the whole scene, so the
scoreboard checks every record against it, and they print the model's count of
triggers and qualifications beside the windows. ``false_tones`` reads the stream
itself, as ``false_detect`` does, and ``+fa_samples`` sets its length.

====================  =====  =====================================================
test                  build  stimulus and checks
====================  =====  =====================================================
cw_dc                 both   twelve 20,000-sample segments, each a CW of 100 to
                             600 steps at an odd multiple of 1.25 MHz (±1.25 to
                             ±8.75 MHz) from its 1,000th to its 19,000th sample;
                             the DC on the air jumps twice while the tone is on,
                             to 0.7 to 1.4 times the tone's amplitude with a
                             phase of its own per chain, and ends with the tone;
                             120 windows, no qualification
cw_step_down          both   a step from 388 steps at 1.63 MHz to 164 steps at
                             1.44 MHz, 49 times with the step one sample later
                             each time, at each of four phase jumps (0, 90, 180
                             and 270°); then twelve ladders of five levels of
                             700 to 1,200 samples, starting at 300 to 600 steps,
                             each level 3.5 to 8 dB weaker and 0.05 to 0.6 MHz
                             away, drawn from case seeds 1 to 12; 136 windows, no
                             qualification
cw_step_deep          both   a step from 500 steps at 2.0 MHz to 150 steps at
                             1.95 MHz, swept as in ``cw_step_down``, once with the
                             weak tone right after the strong one and once 7
                             samples later; 196 windows, no qualification
cw_pair               both   five 20,000-sample segments, each with two CWs from
                             its 1,000th to its 19,000th sample, one at an odd and
                             one at an even non-zero multiple of 1.25 MHz, the
                             first at 100 to 600 steps and the second at 0.7 to
                             1.4 times that; 50 windows, no qualification
cw_pair_change        both   one 40,000-sample window; a CW of 210 steps at
                             -8.75 MHz and a second CW within 0.75 dB of it
                             whose frequency changes every 1,000 samples among
                             ±2.5, ±5.0 and ±7.5 MHz, three changes in four
                             between the classes 0 and 2 of the multiple modulo
                             4, every frequency with the same phase at sample 0;
                             40 changes, no qualification
cw_pair_both          both   one 30,000-sample window; a CW at an odd and one at
                             an even multiple of 1.25 MHz, both replaced every
                             2,500 samples by tones of the other class modulo 4,
                             the first at 150 to 400 steps and the second within
                             1.5 dB of it; 12 changes, no qualification
false_tones           both   20,000-sample segments in turn: noise at 4 to 1,000
                             steps rms, a steady CW of 10 to 1,600 steps over such
                             noise, a CW whose frequency (within ±9.5 MHz) and
                             amplitude (100 to 600 steps) change every 1,000
                             samples, a clipped stretch (a CW of 3,000 steps
                             within ±0.5 MHz, noise of 4,000 steps rms on for
                             2,500 of every 4,000 samples) followed by a CW of 50
                             to 450 steps under noise of 300 steps rms on for
                             2,000 of every 4,000 samples, and a CW stepping down
                             over five levels; 1 dB and 2° of imbalance; 100,000
                             samples in the lists
====================  =====  =====================================================

The inputs aim at the ways a tone can get past the qualification rule:

- A tone at an odd multiple of 1.25 MHz turns by π over 8 samples, so its lag-8
  products are negative while a constant's are positive. At similar power the two
  cancel in the lag-8 sums, while the lag-16 sums add. fe's tracker steps only on
  quiet beats, so a constant that appears under a strong CW stays in det's input.
- Just after a step down, the lag-16 products of the stretch pair the weak new tone
  with the strong old one, so ``|R|`` can exceed S. A trigger falls into that stretch
  only at some phases of the 49-sample rhythm of rejected triggers, and ``|R|`` is
  largest at some phase jumps of the tone, so ``cw_step_down`` sweeps both. W
  weighs R against the strong old tone as well, but for a step of more than about
  9 dB with little change of frequency it does not keep up with ``|R|`` when the
  trigger comes about 7 samples after the step, which ``cw_step_deep`` covers. A flat
  channel gives a step of the source the same phase jump on every chain, so every
  chain continues the old tone's phase turned by the jump. With a phase drawn per
  chain instead, the four chains' cross terms averaged out and the large build
  passed the first form of the test.
- A constant is a tone at 0 Hz, and every tone at an even multiple of 1.25 MHz has
  lag-8 products of the same sign as a constant's. A tone at an odd and one at an
  even multiple of 1.25 MHz therefore cancel in the lag-8 sums as a tone and a
  constant did. Neither sits at DC, so det's offset blocker passes both, and W is
  2·S at their steady level. ``cw_pair`` covers this case.
- An even tone that moves between the classes 0 and 2 of its multiple modulo 4
  turns its lag-4 products over, so a lag-4 sum over the whole stretch cancels
  across the change while R adds up. With the change near the middle of a stretch
  the odd tone's half is left, below the whole-stretch limit of 5/8. A change of
  the odd tone between the classes 1 and 3 does the same. ``cw_pair_change`` and
  ``cw_pair_both`` cover these cases. With free draws of both multiples seed 1 put
  no qualifying change into ``cw_pair_both``, so it moves both tones to the other
  class at every change.

We ran ``cw_dc`` and ``cw_step_down`` with seed 1 on the design before det's power
term W and offset blocker, and every test on this revision, by
``make test BUILD=large|small TEST=<test>``. ``cw_step_deep`` and ``cw_pair`` were
not run on the design before W and the blocker. The model followed the same rules
as the design in each run, and the scoreboard matched every record. The right
column is the revision with a blocker time constant of 16 samples and no lag-4
test. On the current revision ``cw_pair`` passes in both builds (Burst tail and
step tests).

====================  ==============================  ==============================
test                  before W and the blocker        with W and the blocker
====================  ==============================  ==============================
cw_dc, large          fail: 101 of 120 windows, 587   pass: no qualification in 4,428
                      qualifications                  triggers
cw_dc, small          fail: 101 of 120 windows, 586   pass: no qualification in 4,429
                      qualifications                  triggers
cw_step_down, large   fail: 5 of 136 windows, 9       pass: no qualification in 4,993
                      qualifications                  triggers
cw_step_down, small   fail: 5 of 136 windows, 9       pass: no qualification in 5,016
                      qualifications                  triggers
cw_step_deep, large   not run                         pass: no qualification in 7,516
                                                      triggers
cw_step_deep, small   not run                         pass: no qualification in 7,574
                                                      triggers
cw_pair, large        not run                         fail: 50 of 50 windows, 295 of
                                                      299 triggers qualified
cw_pair, small        not run                         fail: 50 of 50 windows, 295 of
                                                      299 triggers qualified
====================  ==============================  ==============================

We ran ``cw_pair_change`` and ``cw_pair_both`` with seed 1 on the design before
the lag-4 and lag-6 parts, with the model of that revision, and on the design with
the parts, R16 from the parts that the plateau admits and the narrower arming, with
the model that follows them, by ``make test BUILD=large|small TEST=<test>``. The
model matched the record in every run. The design's qualifications before the parts
were counted from its ``+trace_events`` lines. Each run simulated in at most 7 s.

======================  ================================  ================================
test, build             before the parts                  with the parts
======================  ================================  ================================
cw_pair_change, large   fail: 4 of 797 triggers           pass: no qualification in 817
                        qualified, TIMEOUT NO_TIMING      triggers
cw_pair_change, small   fail: 4 of 797 triggers           pass: no qualification in 817
                        qualified                         triggers
cw_pair_both, large     fail: 2 of 604 triggers           pass: no qualification in 613
                        qualified                         triggers
cw_pair_both, small     fail: 4 of 594 triggers           pass: no qualification in 613
                        qualified                         triggers
======================  ================================  ================================

Every qualification of ``cw_step_down`` before W lay in the first ten steps of the
sweep at a phase jump of 0. W does not reject every step of ``cw_step_deep`` by itself (a copy of the
detector with W and an earlier form of the offset removal, which took the mean of
the last 16 samples off the current operand, qualified once in each build, at the
first step with the 7-sample gap), and with the blocker it passes.
Why the blocker closes that case was not worked out.

The false-detection and detection figures were measured on this revision with seed
1, one build and run at a time:

========================================================================================  ==============  ==============
run                                                                                       large           small
========================================================================================  ==============  ==============
``make test TEST=false_tones PLUSARGS="+fa_samples=4000000 +max_cycles=20000000"``        0 in 4 M        0 in 4 M
same, triggers, each rejected or without timing                                           39,196          46,275
``make test TEST=false_detect PLUSARGS="+fa_samples=4000000 +max_cycles=20000000"``       0 in 4 M        0 in 4 M
same, triggers                                                                            12,064          19,565
``make test TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000"``, found         1,998 of 2,000  1,983 of 2,000
same, timing point inside the prefix                                                      1,998 of 1,998  1,982 of 1,983
========================================================================================  ==============  ==============

The same copy gave one false detection in
``false_tones`` in each build, in the same window (samples 3,683,000 to 3,684,999),
which holds the step of a CW stepping down from its first level to its second.
The scene is drawn from the seed alone and is the same in both builds, except that
the small build receives chain 0 only.

Early start tests
~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_start.svh`` and are in both lists. They make det
place a burst's start A early, by a trigger ahead of the short training that the
training then qualifies. The body of training symbol 0 then lies s0 - A samples after
the expected body ``E = A + 16·stf_reps + cp`` of the timing search, with s0 the first
STF sample. A DONE record must have its timing point inside the prefix, taken from
the record's sample index as in ``detect_6db``, and every other record must be TIMEOUT
with cause NO_TIMING. The scoreboard compares every LLR and record field with the
model as well.

A tone before the burst makes det trigger at the first armed sample of the window
and then at a fixed cadence, every 49 sample times with the reset det_cw, where each
trigger is rejected, and every 305 with det_cw = 0, where each qualifies and holds
the plateau for 256. The window start therefore sets a trigger t at a chosen lead
ahead of the STF, and A = t - 32. Each burst prints this planned A and the A of the
trigger that the model takes. The two agreed for every burst whose trigger ahead of
the STF qualified.

A trigger k samples ahead of the STF qualifies only while the lag-16 sum R over the
48-sample stretch reaches half of its power S. The stretch holds 32 - k products
inside the STF and 48 - k STF samples, so with a weak tone k stays below 16 and A at
most 47 samples early, inside the late search window. A tone with the training's own
lag-16 phase adds as much to R as to S and carries k to about 16/(1 - ρ), with ρ the
tone's power over the burst's, which is how ``timing_early_cw_strong`` puts the body
beyond the late window.

=======================  =====================================================
test                     stimulus and checks
=======================  =====================================================
timing_early_cw          N = 128, cp 16 and 31, every chain, eight QPSK bursts
                         per run at 30 dB through four-tap Rayleigh draws, CFO
                         within ±50 kHz, a tone 22.5 dB below the burst from
                         1,700 samples before it, triggers 0 to 15 samples
                         ahead of the STF (four runs); each DONE with its timing
                         point in the prefix, at most half of the LLRs zero and
                         a quarter of the others of wrong sign, and an EVM below
                         -10 dB, or TIMEOUT NO_TIMING
timing_early_cw_strong   as above with det_cw = 0 and the tone 4 dB below the
                         burst at ±8.75 MHz plus the burst's CFO, which gives it
                         the training's lag-16 phase and puts it on a null tone
                         after derotation, triggers 20 to 34 samples ahead of
                         the STF, cp 31 and 16 (one run each, draws from seed +
                         1); each DONE with its timing point in the prefix, or
                         TIMEOUT NO_TIMING
timing_early_noise       N = 64, cp 16, chain 0, 100 QPSK bursts at 8 dB through
                         four-tap channels of unit energy, CFO within ±100 kHz,
                         det_thresh 0x18, each window opening 60 to 130 samples
                         before the STF; each DONE with its timing point in the
                         prefix and an EVM below -3 dB, or TIMEOUT NO_TIMING
=======================  =====================================================

The strong tone enters est's noise on the null tones, so with one chain a burst
timed inside its prefix still has nearly every LLR at zero and an EVM of -2 to -5
dB. ``timing_early_cw_strong`` therefore judges only the timing point and the
outcome. At 8 dB a burst in a fade can have a fifth to half of its LLR signs wrong
with its timing in the prefix and every LLR equal to the model, so
``timing_early_noise`` reports the signs without judging them. A trigger on noise
needs one chain, because over four chains the noise never reaches the periodic half
of the second trigger rule, and at 0x18 only 5 of the 100 bursts got a start 20 or
more samples early (23 to 37).

We ran the three tests with seed 1 (``make test BUILD=large|small TEST=<test>``). All
three pass in both builds, and the scoreboard matched every record and LLR with the
model.

=======================  =========================================  =========================================
test                     make test BUILD=large                      make test BUILD=small
=======================  =========================================  =========================================
timing_early_cw          A 32 to 44 samples early, or 2 to 4 late   A 10 to 45 samples early or 2 to 16
                         where that trigger was rejected, every     late, every burst DONE with T 6 to 8
                         burst DONE with T = body - 8               samples before the body
timing_early_cw_strong   A 52 and 54 early DONE with T = body - 8,  A 52, 54 and (from a later trigger) 13
                         A 56 to 66 early TIMEOUT NO_TIMING         early DONE with T 7 or 8 samples before
                                                                    the body, 11 bursts TIMEOUT NO_TIMING
timing_early_noise       5 of 100 bursts 23 to 37 samples early,    as in the large build
                         each DONE in the prefix or TIMEOUT
                         NO_TIMING
=======================  =========================================  =========================================

In the small build's ``timing_early_cw_strong`` the body of the burst with A 62
samples early at cp 31 reaches 1.24 times a peak that the late window takes at its
first start, which the guard's margin of 9/8 turns down. Several bursts of that run
end TIMEOUT after det qualified again on the tone, which det_cw = 0 allows, with a
start up to 510 samples after s0. With +trace_events the model prints every
window's values and the highest metric among the guard's starts.

The longest run took 66 s (``timing_early_cw``, small build, with the testbench
build), and ``timing_early_cw_strong`` took 5 s in each build.

Burst tail and step tests
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_tail.svh`` and ``dv/tb/fgr_env_step.svh`` and are
in both lists. Their input ends or steps just before or inside det's qualification
stretch. The model checks every record and LLR, and each test also requires its own
outcome from the requirements, whatever the model predicts.

====================  =====  =====================================================
test                  build  stimulus and checks
====================  =====  =====================================================
after_foreign_near    both   N = 64, cp 16, backoff 4, every chain; eight rounds of
                             another station's burst with no descriptor (two
                             training and 6 to 11 data symbols of a random
                             modulation, CFO within ±50 kHz, 800 steps rms in four
                             rounds, 400 and 1,600 in two each), then ours (64-QAM,
                             two training and six data symbols, 400 steps, 35 dB,
                             CFO 30 to 80 kHz) 40 samples after its end (24, 96
                             and 256 in one round each), our window from 36
                             samples before our start and 96 long; every burst of
                             ours DONE
back_to_back_near     both   N = 64, cp 16, backoff 4, every chain, noise 52 dB
                             below the bursts; four pairs of 16-QAM bursts, A with
                             two to four data symbols, B's STF 20, 20, 40 and 48
                             samples after A's end, B's window from 40 samples
                             before its start and 120 long; A and B DONE
cw_step_wide          both   N = 64; a tone of 495 steps at -264.65 kHz for 250 to
                             298 samples, then 107 steps at -1.245035 MHz for 250,
                             over noise of 4 steps rms, 49 times with the step one
                             sample later each time, at phase jumps of 0 and 180°;
                             adjacent 2,000-sample windows, no qualification
stf_gain_down         both   N = 128, cp 16, every chain, 40 dB; four QPSK bursts,
                             each with an AGC step of 6 dB down on every chain 26,
                             29, 32 and 34 samples into the STF (blank_len 16) and
                             back 1,000 samples after the burst; each DONE with a
                             record EVM below -25 dB
====================  =====  =====================================================

Each input aims at one way in which det can lose a burst or pass a tone:

- When a strong burst stops, det's offset blocker leaves a decaying constant
  whose samples 16 apart differ by a fixed factor, so the lag-16 products can
  pair the tail with itself. At a gap of 40 samples a trigger on that tail has its
  estimated start a few samples before our window, so ctl ignores it, while its
  stretch reaches into our STF and qualifies. det then holds its plateau through
  our STF. At 20 samples our STF enters the windows before the tail can meet the
  second threshold rule, which is why ``back_to_back_near`` also sends pairs at 40
  and 48 samples.
- A tone that steps down in level and frequency leaves the same kind of tail from
  the old tone's content near DC. ``cw_step_wide`` sweeps the step over the
  49-sample rhythm of rejected triggers as ``cw_step_down`` does.
- A gain step inside the stretch leaves the stronger samples before the step in
  P(t) only, so the excess of P(t) over P(t+48) in W can reject a stretch whose
  lag-16 products are all coherent. The next trigger then comes 49 sample times
  later and places the start that much late.

We ran each test with seed 1 on the design before the mends, with the model that
followed the detector's rules of that revision, and on a merge with the detector's
mends (first-order blocker with a time constant of 8 samples, the lag-4 rule over
the whole stretch with its limit of 5/8, and W without the excess across a blanked
beat) and the model of this revision, by ``make test BUILD=large|small
TEST=<test>``. ``cw_pair`` is given in the second column only, as the Tone tests
section gives the first.

======================  ===========================================  ===========================================
test, build             before the mends                             with the mends
======================  ===========================================  ===========================================
after_foreign_near,     fail: rounds 0, 1, 2 (800 steps) and 4       pass
large                   (1,600 steps) at a gap of 40 end TIMEOUT
                        NONE
after_foreign_near,     fail: as large                               pass
small
back_to_back_near,      fail: B at a gap of 40 ends TIMEOUT NONE     pass
large
back_to_back_near,      fail: as large, and B at a gap of 48         fail: every burst DONE, B at a gap of 48
small                   differs from the model                       differs from the model (w, CFO, est
                                                                     ratio, LLRs)
cw_step_wide, large     fail: 3 windows                              pass: no qualification in 1,080 triggers
cw_step_wide, small     fail: 2 windows (3 of 1,095 triggers         pass: no qualification in 1,082 triggers
                        qualified)
stf_gain_down, large    fail: 4 of 4 TIMEOUT NO_TIMING               fail: the step at 26 ends TIMEOUT
                                                                     NO_TIMING, the step at 34 is DONE and
                                                                     differs from the model (CFO, est ratio)
stf_gain_down, small    fail: 4 of 4 TIMEOUT NO_TIMING               pass, EVM -28.3 to -34.7 dB
cw_pair, large          (Tone tests)                                 pass: no qualification in 1,840 triggers
cw_pair, small          (Tone tests)                                 pass: no qualification in 1,841 triggers
======================  ===========================================  ===========================================

In every run before the mends the model matched every record and LLR of the
design, except for B at a gap of 48 in the small build. On the merge it matched
every record and LLR except where the table says otherwise. In
``after_foreign_near`` before the mends det triggered 31 samples after the other
burst's end, with its estimated start 5 samples before our window. The longest
run took 8 s (``cw_step_wide``, large build). With eight phase jumps and 800-sample
segments ``cw_step_wide`` qualified in 15 windows of the large build before the
mends, at every phase jump, and took 90 s, so the list runs two.

In ``stf_gain_down`` of the large build det rejects the first trigger of the step
at 26 samples (s0 + 21) through the lag-8 term: 256·|R| is 292.5 M against 64·W
plus the lag-8 term of 235.1 M + 67.9 M, with W = 2·S. The lag-8 sums of a stretch
that a blanked gap cuts into parts are not those of whole STF periods. The
difference of the step at 34 samples from the model was not located. det's R16 is
not seen at the ports, and every LLR matched. A copy of the test with chains 0 and 1
alone showed it as well (record CFO -3 against -268 in the model), and one with
chains 2 and 3 alone, whose beats are blanked from one sample earlier, did not. The
record CFO of the design lies nearer the true CFO of zero in both.

An earlier form of the lag-4 rule, over three parts with ``16·mag(R) >
9·(mag(M1) + mag(M2) + mag(M3))``, still qualified ``cw_pair`` in every window
(295 of 295 triggers in the large build, model equal to the design), because it
passes a pair whose lag-4 sums hold 0.71 of |R|.

The other detector tests were run once on the same merge, seed 1:

==========================================================================  ======================================  ======================================
run                                                                         large                                   small
==========================================================================  ======================================  ======================================
``make test TEST=cw_dc``                                                    pass, 0 of 4,416 triggers qualified     pass, 0 of 4,417
``make test TEST=cw_step_down``                                             pass, 0 of 4,921                        pass, 0 of 4,926
``make test TEST=cw_step_deep``                                             pass, 0 of 7,482                        pass, 0 of 7,483
``make test TEST=false_tones``                                              pass, 0 in 100,000 samples, 776         pass, 0, 1,099 triggers
                                                                            triggers
``make test TEST=false_detect PLUSARGS=+fa_samples=400000``                 pass, 0 in 400,000 samples, 1,123       pass, 0, 1,736 triggers
                                                                            triggers
``make test TEST=detect_6db PLUSARGS="+bursts=300 +max_cycles=3000000"``    300 of 300, timing 7 to 8 samples       298 of 300 (2 TIMEOUT NO_TIMING, at
                                                                            before the body                         -573 and -171 kHz), timing 6 to 8
                                                                                                                    before the body
``make test TEST=detect_6db`` (40 bursts)                                   pass, 40 of 40                          39 of 40 (listed)
==========================================================================  ======================================  ======================================
Latency and slot tests
~~~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_lat.svh``. ``abort_both_slots`` and
``latency_det_offset`` are in both lists and run on chain 0 alone in the small build,
and ``latency_one_train`` and ``latency_one_train_rayleigh`` need four chains and
are in the large list only. They
compare every LLR and record with the model. In ``latency_one_train`` the latency of
every data symbol is measured as in ``latency``, from the clock that takes the last
strobe of its window (window end plus backoff) to the clock that takes its last LLR
beat. ``latency_det_offset`` starts from the strobe of the symbol's last sent sample
instead, as the timing search tests do, so its figure does not depend on the timing
point. With a flat channel and T at the body minus backoff the two are the same.
Maps with a pilot in every tone pair are covered by ``latency_pilots_half`` (Early
ends and rule tests).

``abort_both_slots`` places CTRL.abort at A2's qualification plus 8 from a model run,
as ``abort_to_search`` does, and gives the model the abort at that sample time. It
reads STATUS.slot_busy 12 clocks before the write, then polls STATUS back to back
from the write until seq shows SEARCH or GRACE and rounds the clocks up to whole
sample times.

``latency_one_train`` needs det to place the start A late. Where A lies depends on
where the lag-16 sum of the short training rises above the threshold, so we leave
out the first samples of the short training and A moves later by about one sample
for each sample left out. The count goes up in half samples, with the last sample
left out sent at half amplitude, because whole samples skip A = s0 + 8 on this
draw. For each count the scene is built again from the same seed and the model is
run, and the first count whose A is s0 + 3 (then s0 + 8) is played. The test
prints the count, A, the early window's peak against E and the timing point, and
fails when the model does not take the early window. With the flat channel the
peak lies at the body, so it is at E - 3 and E - 8, and the early window is taken
in both.

``latency_det_offset`` covers every start on the early path. det places A from 15
samples before to 8 samples after the first STF sample s0, one burst per sample, so
the body lies from 15 samples after E to 8 before it. Leaving out the first STF
samples moves A later, as in ``latency_one_train``. Sending the STF's own samples
from 16 later ahead of s0, turned back by the CFO, moves it earlier, because det sees
the repetition begin sooner. The shift is counted in 1/64 sample and its fraction
sets the amplitude of the outermost sample changed. A follows the shift by one sample
per sample, but the even offsets hold over about a quarter sample of shift only, so
whole or half samples miss some of them. The 24 bursts of a configuration share one
scene, 600 samples apart, and each burst's shift is found by bisection against the
model's A, with the scene built again from the same draws for each step (at most 14
builds, 9 on seed 1). A shift that worked for the same offset in an earlier
configuration is tried first. For every burst the test prints the shift, A, the
early window's sp against E and whether it is good, the window taken with the last
start L that its decision read (from the model's ``l_taken``), and the timing point.
The ``MEASURE latency_<configuration>_a<offset>`` line gives the worst data symbol,
the first LLR beat of data symbol 0 and the decision again. ``+det_offset=<a>``
keeps one offset.

==========================  =====  =====================================================
test                        build  stimulus and checks
==========================  =====  =====================================================
abort_both_slots            both   N = 128, cp 16, chains 0 to 2, default map, 52 dB; A
                                   (two training and six QPSK symbols), A2 (two QPSK
                                   symbols) 24 samples after A's end with its window
                                   around its start, B (four QPSK symbols) 200 samples
                                   after A2's end with its window open from 20 samples
                                   into A2; CTRL.abort at A2's qualification plus 8, at
                                   least 8 samples after A's last data window; both
                                   slots busy before the write, B armed within 64 sample
                                   times of it, A and A2 ABORTED FW_ABORT, A with six
                                   symbols delivered, B DONE; the scene runs twice from
                                   reset, with TREADY high and with TREADY low from 100
                                   sample times before the write to 200 after it
                                   (``MEASURE abort_both_slots_ready`` and ``_stalled``)
latency_one_train           large  N = 64, cp 8, every chain, one training symbol and
                                   eight BPSK symbols at 336 codes RMS and 614 Hz, flat
                                   channel, TREADY high, on the default map and on a
                                   full map, each with A at s0 + 3 and s0 + 8 (four runs
                                   from reset); DONE and every data symbol within 576
                                   clocks
latency_det_offset          both   A from s0 - 15 to s0 + 8 in steps of one sample (24
                                   bursts per run); one and two training symbols, N = 64
                                   with cp 8 and 16 and N = 128 with cp 8, default and
                                   full map (12 runs from reset); every chain, six QPSK
                                   symbols at 40 dB within ±20 kHz, flat channel, LMS
                                   on, TREADY high; each DONE and every data symbol
                                   within 8·(N + cp) clocks
latency_one_train_rayleigh  large  as ``latency_one_train`` on the full map with four
                                   BPSK symbols, 20 bursts, each through a new four-tap
                                   Rayleigh draw as in ``timing_rayleigh_latency``, 40 dB,
                                   det's start as it comes; each DONE and every data
                                   symbol within 576 clocks
==========================  =====  =====================================================

We ran ``abort_both_slots`` and ``latency_one_train`` with seed 1 on the revision
before the early decision (``make test BUILD=large|small TEST=<test>``), and every
run fails as listed in ``dv/tests/known_failures.txt``. The scoreboard matched every
LLR and record with the model in each of them.

=================  =======================================  ==============================
test               large                                    small
=================  =======================================  ==============================
abort_both_slots   fail: B armed 78 sample times after the  fail: B armed 27 sample times
                   write with TREADY high and 247 with the  after the write with TREADY
                   stall; A's last LLR beat 299 and 976     high (pass) and 224 with the
                   clocks after it; A, A2 and B end as      stall
                   required
latency_one_train  fail: data symbol 0 takes 588 and 608
                   clocks (default map, A at s0 + 3 and
                   s0 + 8) and 615 and 635 clocks (full
                   map); with the full map data symbol 1
                   takes 583 and 603 clocks
=================  =======================================  ==============================

Data symbol 0's first LLR beat comes 517 clocks after its last sample with A at
s0 + 3 and 537 with A at s0 + 8, on both maps, so the map changes only the length of
its walk. With the full map data symbol 1 is 32 clocks faster than data symbol 0,
which is the 4·cp clocks per symbol at which the FFT works off the backlog of the
overdue window 0. The simulations took at most 1.4 s (``abort_both_slots``) and 6 s
(``latency_one_train``) of wall time.

With the early decision (sync document, Search) ``latency_one_train`` passes in the
large build (``make test BUILD=large TEST=latency_one_train``, seed 1). Data symbol 0
takes 516 clocks on the default map and 543 on the full map, with A at s0 + 3 and at
s0 + 8 alike. ``abort_both_slots`` passes in ``make test BUILD=large`` and ``make cover
BUILD=small`` on this revision, and its figures were not taken again.

We ran ``latency_det_offset`` with seed 1 in both builds, on the revision before the
early decision and on the revision with it (``make test BUILD=large|small
TEST=latency_det_offset``). Every burst reached its planned A and ended DONE, and the
scoreboard matched every LLR and record with the model. The table gives the worst
data symbol over the 24 offsets of each run, in clocks.

===================  =====  ==================================  ===========  ==========
run                  limit  large, before the early decision    large, with  small, both
                                                                it           revisions
===================  =====  ==================================  ===========  ==========
t1_n64_cp8_default   576    516 to 608, over from A = s0 + 1    516          280
t1_n64_cp8_full      576    543 to 635, over from A = s0 - 6    543          307
t1_n64_cp16_default  640    516 to 608                          516          280
t1_n64_cp16_full     640    543 to 635                          543          307
t1_n128_cp8_default  1088   903                                 903          516
t1_n128_cp8_full     1088   954                                 954          567
t2_n64_cp8_default   576    484 to 576 (576 at A = s0 + 8)      484          280
t2_n64_cp8_full      576    511 to 603, over from A = s0 + 2    511          307
t2_n64_cp16_default  640    475 to 544                          475          280
t2_n64_cp16_full     640    502 to 571                          502          307
t2_n128_cp8_default  1088   903                                 903          516
t2_n128_cp8_full     1088   954                                 954          567
===================  =====  ==================================  ===========  ==========

Before the early decision the worst data symbol of every run at N = 64 in the large
build grows by up to 4 clocks per sample by which A lies later, because the timing is
reported at L1 whatever the peak's position. The fault is therefore wider than the two starts of
``latency_one_train``. With the full map and one training symbol it begins 6 samples
before s0, and with two training symbols it begins 2 samples after s0 (37 data
symbols over the limit in all). With the early decision the model takes every
burst's early window at L1 - 15 - (A - s0), which is min(cp, 16) starts after the
body, so the latency no longer depends on A and every run keeps the figure of
A = s0 - 15. In the runs at N = 128 and in the small build the figure does not
depend on A on either revision. The simulations took 120 and 109 s (large) and 83
and 68 s (small) of wall time.

``latency_one_train_rayleigh`` asks whether a four-tap body whose early peak is
coherent only at L1 (the stronger coherence before L1) still waits for window 0. For
each burst it prints L - L1 and sp - L from the model (``l_taken`` and ``early_sp``).
We ran it with seed 1 in the large build with the early decision only (``make test
BUILD=large TEST=latency_one_train_rayleigh``, 3.1 s of wall time). All 20 bursts
were DONE and took the early window before L1, at L1 - 3 to L1 - 6 with sp = L - 8, and
the worst data symbol took 543 or 547 clocks against 576. No burst of this draw was
decided at L1, so the case that the test is meant to catch did not occur.

Timing search tests
~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_search.svh``. They check what the timing search
costs a burst: the latency when its result comes after the early window, the arming
of the next descriptor, and a timing taken from another peak than the body of
training symbol 0. The latency of a data symbol runs from the strobe of its last
transmitted sample to the clock of its last LLR beat, and every data symbol of every
DONE burst is checked. A DONE record must have its timing point in the prefix, taken
from the record's sample index, its own bits (at most half of the LLRs zero and a
quarter of the others of wrong sign) and an EVM below -20 dB. Where a test allows it,
TIMEOUT with cause NO_TIMING is the other accepted outcome.

=========================  =======  ================================================
test                       builds   stimulus and checks
=========================  =======  ================================================
timing_rayleigh_latency    large    N = 64, cp 8, backoff 4, every chain, every tone
                                    used but DC, N/2 and two more, four pilots, 30
                                    bursts at 40 dB of two training and three QPSK or
                                    16-QAM symbols, CFO within ±100 kHz, each through
                                    a new four-tap Rayleigh draw whose tap powers fall
                                    by 1/e every two taps; each DONE in the prefix
                                    with every data symbol within 576 clocks
timing_late_latency        large    same numerology, flat channel, QPSK, two runs: AGC
                                    steps of -3 dB 8, 10 and 12 samples into the STF
                                    (A 13 to 17 samples late), and a tone 22.5 dB below
                                    the burst with triggers 0 to 14 samples ahead of
                                    the STF (A 32 to 46 early, eight bursts); each DONE
                                    in the prefix within 735 clocks, or TIMEOUT
                                    NO_TIMING, and each run with at least one burst
                                    off the early window
timing_truncated_next      both     N = 128, cp 16, chain 0, backoff 8, 52 dB; A of
                                    one training and three QPSK symbols stops 40
                                    samples into its training body, B of three
                                    training symbols starts one sample later with its
                                    window from 60 samples before it for 160; A
                                    TRUNCATED PREAMBLE, B DONE in the prefix
timing_late_swap           large    N = 64, cp 16, backoff 6, every chain, 16-QAM at
                                    450 codes and 45 dB, the long training of
                                    ``full_map`` drawn from seed 8; B 300 samples after
                                    A needs a bank swap, and TREADY stays low until 12
                                    to 52 samples into B's STF, so det is armed 57 to
                                    97 samples into it (six runs from reset); A DONE,
                                    B DONE in the prefix or TIMEOUT NO_TIMING
timing_step_late           both     N = 64, cp 16, every chain, 40 dB, the long
                                    training of ``full_map`` drawn from seed 1, 20
                                    QPSK bursts with an AGC step of -6 dB 26, 30 or 34
                                    samples or of -3 dB 24 or 28 samples into the STF
                                    (review findings R5-1 and R5-2); each DONE in the
                                    prefix or TIMEOUT (any cause)
timing_second_path         both     N = 64 with cp 8 and 16, N = 128 with cp 16,
                                    backoff cp/2, every chain, 40 dB, QPSK; each
                                    burst has a second path turned by 90 degrees
                                    from the first, min(cp, 16) + 1 to min(cp, 16) +
                                    12 samples later at 1.1, 1.3 or 1.6 times its
                                    amplitude, and A is placed 0, 6 or 12 samples
                                    before the STF (108 bursts per numerology, one
                                    run each); each DONE in the prefix of the first
                                    path or TIMEOUT NO_TIMING
timing_early_sidelobe      both     N = 64 with cp 8 and 16, backoff cp/2, every
                                    chain, 15 and 40 dB, 30 QPSK bursts per cp and
                                    SNR, each through a new four-tap Rayleigh draw as
                                    in ``timing_rayleigh_latency`` with A placed 10 to
                                    15 samples before the STF; each DONE in the
                                    prefix or TIMEOUT NO_TIMING
timing_far_early_decide    both     as ``timing_early_sidelobe``, at 15 and 35 dB, 27
                                    bursts per cp and SNR, with A placed 26 to 34
                                    samples before the STF, where the template meets
                                    the end of the short training, the prefix and the
                                    start of the body near b - cp - 24
timing_late_start          both     N = 64, cp 16, backoff 4, chain 0, the reset
                                    detection settings and the default map, 40 QPSK
                                    bursts of two training and one data symbol at 6
                                    dB (400 codes rms over noise of 200), each flat or
                                    through a new four-tap Rayleigh draw, 1 dB and 2
                                    degrees, CFO within ±200 kHz; STF samples 24 to 39
                                    are not sent, so det rejects its first trigger
                                    and the next one places A 29 to 49 samples late;
                                    each burst that det finds DONE in the prefix or
                                    TIMEOUT NO_TIMING
=========================  =======  ================================================

``timing_late_swap`` and ``timing_step_late`` judge the outcome and the LLRs against
the sent bits only, because the model does not place the bank swap to the sample
(``dc_mask_swap``) and the AGC steps inside the short training move det's trigger
by the power term, which the tests are not about. The others are also checked by the
scoreboard. Whether a late start gives a wrong peak depends on how well training
symbol 1 correlates with the template, so those two tests fix their long training,
with which the revision before the withdrawal gave DONE 71 and 73 samples after the
body. Each sample by which det places A late adds four clocks to the late path, so
``timing_late_latency`` keeps its late starts within the 17 samples of the 735-clock
figure. At 21 samples late the same path took 740 clocks.

The tests ran with seed 1 on the revised search with ctl's withdrawal (``make test
BUILD=large|small TEST=<test>``), and all pass.

=========================  ===========================================  ==================================
test                       make test BUILD=large                        make test BUILD=small
=========================  ===========================================  ==================================
timing_rayleigh_latency    30 of 30 DONE at -4 or -3, 508 to 524        not run (four chains)
                           clocks, 4.3 s
timing_late_latency        late starts 708, 716 and 724 clocks, early   not run (four chains)
                           starts 507 to 520 clocks, all DONE at -4,
                           3.4 s
timing_truncated_next      A TRUNCATED PREAMBLE, B DONE at -8, 0.5 s    as in the large build, 0.4 s
timing_late_swap           B DONE at -6 armed 57 and 65 samples into    not run (four chains)
                           the STF, TIMEOUT NO_TIMING from 73 on, 3.2 s
timing_step_late           20 of 20 TIMEOUT NO_TIMING, 6.8 s            20 of 20 TIMEOUT NO_TIMING, 5.0 s
=========================  ===========================================  ==================================

On the revision before the withdrawal all five fail: 5 of the 30 Rayleigh bursts took
676 to 744 clocks, the late starts 772 to 852, B of ``timing_truncated_next`` ended
TIMEOUT NO_TIMING after det placed its start 74 samples late, three runs of
``timing_late_swap`` ended DONE 73 samples after the body and two bursts of
``timing_step_late`` DONE 71 samples after it, with EVM 0 dB. In ``timing_step_late``
every burst now ends without timing, so the test shows no wrong timing but no
received burst either. The walltimes are those of the simulation alone.

The last three tests check the early decision before L1. The testbench places det's
start itself: it sends up to 32 samples of the short training's own period ahead of
s0, or blanks up to 16 samples from s0 on, and asks the model's det in up to five
passes which shift gives the planned lead. Det does not always follow, so every burst
prints the lead that it got, together with the model's decision point (L - L1, 24 for
the late window), its sp and its T, the last two from the body start of the first
path. In ``timing_second_path`` the leads came out 8 samples late to 13 early (43
early in four bursts), in ``timing_early_sidelobe`` 7 to 17 early and in
``timing_far_early_decide`` 24 to 36 early.

We ran the three tests with seed 1 (``make test BUILD=large|small TEST=<test>``) on
this revision and on the revision before the early decision.

=========================  ==============================  ==============================
test                       make test BUILD=large           make test BUILD=small
=========================  ==============================  ==============================
timing_second_path         228 of 324 DONE in the prefix,  226 DONE in the prefix, 48
                           44 TIMEOUT NO_TIMING, 52 DONE   TIMEOUT NO_TIMING, 50 DONE
                           outside it (fails)              outside it (fails)
timing_early_sidelobe      120 of 120 DONE in the prefix,  120 of 120 DONE in the prefix,
                           91 decided before L1            78 decided before L1
timing_far_early_decide    108 of 108 DONE in the prefix,  107 DONE in the prefix, 1
                           none decided before L1          TIMEOUT NO_TIMING, none
                                                           decided before L1
=========================  ==============================  ==============================

In ``timing_second_path`` every failing burst took the second path as sp, with T in
its prefix as step 4 keeps it, 5 to 20 samples after the first path's body. Most
were decided at L1, three before it and five (four in the small build) in the late
window. The Search section takes the strongest path to lie within min(cp, 16)
samples of the first, so it allows this outcome, and the test is listed as a known
failure. Why the first path was not good at any decision point in these bursts was
not traced. Every TIMEOUT NO_TIMING of the test was a withdrawal, 29 of them (32 in
the small build) with the second path at 1.6. With the second path at 1.1, 104 of
108 bursts (105) ended DONE in the prefix.

On the revision before the early decision ``timing_early_sidelobe`` and
``timing_far_early_decide`` gave the same outcome for every burst.
``timing_second_path`` gave 101 DONE in the prefix (102 in the small build), 24 TIMEOUT
NO_TIMING and 199 DONE outside the prefix (198), all of them on the second path at L1
or in the late window. Its scoreboard also reported records that the model withdrew
and the design did not, because that model tripped the early guard at 5/4 of P where
the Search section gives 3/2. Of the bursts that failed there, 147 (148) end DONE in
the prefix or TIMEOUT NO_TIMING now, and no burst that passed there fails now. The
scoreboard found no mismatch in any of the three tests on this revision.

``timing_late_start`` cuts STF samples 24 to 39 out of every burst. The stretch of
det's first trigger then has too few periodic products, det rejects it, and the next
trigger comes 49 sample times later. In seed 1 this placed A 29 to 49 samples late in
all 40 bursts of both builds, which puts the body of training symbol 0 among the
prior starts and training symbol 1 in the late window. In 17 of them (18 in the large
build) training symbol 1 reached 4/5 of the body's peak, which the prior test allows.
We ran it with seed 1 (``make test BUILD=large|small TEST=timing_late_start``) on this
revision and on the revision before the repeated test of the Search section.

=====================  ========================================  =================================
revision               make test BUILD=large                     make test BUILD=small
=====================  ========================================  ========================================
repeated test          2 DONE in the prefix, 38 TIMEOUT          as in the large build, 6.9 s
                       NO_TIMING, 7.4 s
before it              2 DONE in the prefix, 35 TIMEOUT          as in the large build, 3.1 s
                       NO_TIMING, 3 TRUNCATED LOST with T 75
                       samples after the body (fails), 3.9 s
=====================  ========================================  ========================================

Every wrong timing took training symbol 1 in the late window, and its single data
window then ran past the end of the burst into signal loss. One of them (large build,
A 38 samples late) had training symbol 1 at 1.26 times the body's peak, which only
the wide repeat at 3/4 of P turns down. The scoreboard found no mismatch in either
build. The walltimes are those of the
simulation alone.
=======
Adjacent burst tests
~~~~~~~~~~~~~~~~~~~~

These tests live in ``dv/tb/fgr_env_adjacent.svh`` and are in both lists. Each sends
pairs in which our burst B follows another signal closely, so that det can trigger on
the end of that signal and qualify on B's short training. Every pair draws its data,
channel phases, placement and noise from a seed of its own, and ``+pairs=COUNT`` runs
the pairs of seeds 1 to COUNT in place of the list. Every burst is sent at 400 steps
rms without noise of its own, through a flat channel with a random phase per chain,
and the noise is complex Gaussian with the rms given per sample. The model checks
every record and LLR, and every B must end DONE with all its symbols.

=====================  =====  =====================================================
test                   build  stimulus and checks
=====================  =====  =====================================================
coarse_after_cut       small  N = 128, cp 8, chain 0, pilots at ±7 and ±35 only,
                              16-QAM, noise of 1.5 steps; A of one training and
                              four data symbols stops inside data symbol 1 or 2, B
                              of one training and two data symbols follows after 0
                              to 15 idle samples, with its window from 60 samples
                              before its start and 120 long; 15 pairs; B's record
                              EVM at most -30 dB
coarse_after_cut       large  same with cp 16; A stops 32 to 127 samples into the
                              body of its training symbol, and B, with three
                              training symbols, follows after one idle sample; 19
                              pairs
coarse_after_station   both   numerology of ``coarse_after_cut`` in each build, B of
                              one training and two data symbols; another station
                              sends complex Gaussian noise for 200 to 600 samples or
                              an OFDM burst of the same numerology (random
                              modulation, one or two training and two to five data
                              symbols, CFO within ±50 kHz) at 400 steps with no
                              descriptor, and stops 0 to 15 idle samples before B,
                              so B's window opens while it is on the air; 12 pairs
                              (11 large); B's record EVM at most -30 dB
station_strong         both   as ``coarse_after_station`` with every chain of the
                              build, the station at 560 steps with its own phase
                              on each chain, and B 6 to 12 dB below it; 8 pairs
                              (5 large)
cut_four_chains        large  the large scene of ``coarse_after_cut`` with every
                              chain enabled, each chain with its own phase and
                              noise; 3 pairs
coarse_after_idle      both   the numerology and chains of ``station_strong`` with
                              no other station, B after 1,200 samples of noise at
                              30 to 35 dB SNR; 8 bursts; record EVM at most 6 dB
                              above -SNR
tail_before_window     both   N = 64, cp 16, every chain, reset detection settings,
                              iq_mu 15, noise of 1 step; A and B of two training
                              and three QPSK symbols, B's STF 20 to 48 samples
                              after A's last sample (20 to 24 in three pairs of
                              four), B's window from 40 samples before its start
                              and 120 long; 11 pairs; A and B DONE
=====================  =====  =====================================================

A trigger in the first 16 samples of B's STF, or on the end of the signal before it,
lets R16 pair B's first STF samples with that signal. The coarse CFO then carries the
angle of those products, and B's training symbol is transformed with that error before
the fine estimate corrects the record's CFO. At N = 128 a coarse error δ leaves about
(π·δ·N/fs)²/3 of each tone's power in its neighbours, and the least-squares estimate
takes that leakage into every data symbol. The limit of -30 dB is reached at a coarse
error of about 2.7 kHz, nearly four times det's noise-free bound of 0.72 kHz, while the
scene's noise alone gives about -49 dB on the data tones.

A trigger in the first 15 samples after A's last sample has its start before B's
window when B follows 20 to 24 samples later, and with 10 to 15 samples it reaches far
enough into B's STF to qualify. det then holds its plateau through B's STF, so B is
lost unless det is armed only for triggers that ctl would take.

A chance trigger depends on the last few samples of A to the code, so the lists are
fixed. In ``coarse_after_cut`` and ``coarse_after_station`` the corrector and the
floors carry over from the pairs before, and a pair of a search can behave otherwise in
the list. Their lists were taken from runs with ``+pairs=300`` (``+pairs=200`` for
``coarse_after_station``) on the design before R16 took the late parts of the stretch,
from the pairs whose B failed there with det's trigger 1 to 14 samples into B's STF or
2 to 9 samples before it, after three or four pairs of normal triggers. In
``tail_before_window`` iq_mu 15 holds the corrector at w = 0 without imbalance, and
each pair's noise covers exactly the samples from 600 before A to 600 after B, so a
pair has the same samples at det in the list as alone. Its eight pairs after the first
three were found by stepping the model's front end and detector alone over seeds 1 to
12,000, where 42 seeds gave an ignored trigger that qualified.

The lists of ``station_strong`` and ``cut_four_chains`` hold the pairs of searches with
``+pairs=200`` whose trigger fell before s0 + 16 (small seeds 81, 112, 141 and 159,
large seed 171, and seed 103 of the four-chain cut), beside the first pairs. A station
6 to 12 dB stronger than B seldom gives such a trigger, because the second threshold
rule holds the trigger off until the station has left the older window.

Results with seed 1, ``make test BUILD=large|small TEST=<test>``, on this revision and
on the revision before the coherence test of R16 (with the model of that revision):

=======================  ==================================  ==================================
test, build              before the coherence test           this revision
=======================  ==================================  ==================================
coarse_after_cut, both   pass                                pass
coarse_after_station,    fail: pair 1 (seed 2), trigger at   pass
small                    s0 - 4, coarse error 4.0 kHz,
                         -23.5 dB
coarse_after_station,    fail: pair 1 (seed 2), trigger at   pass
large                    s0 + 12, coarse error 4.6 kHz,
                         -22.1 dB
station_strong, small    fail: seeds 2, 3 and 98 at -29.1,   fail: seeds 2 and 3 at -29.1 and
                         -29.3 and -28.6 dB (search)         -29.3 dB, trigger at s0 + 21,
                                                             coarse error 0.8 and 0.2 kHz
station_strong, large    pass (search of 200 pairs)          pass
cut_four_chains, large   pass (search of 200 pairs)          pass
coarse_after_idle, both  not run                             pass
tail_before_window, both pass                                pass
=======================  ==================================  ==================================

The model matched every record and LLR of the design in every run. The two failures of
``station_strong`` in the small build have an on-time trigger and a small coarse error,
so they do not come from R16, and their cause was not traced (listed). The longest
simulation took 6.1 s (``coarse_after_cut``, large build, without the testbench build).

Required corner cases
~~~~~~~~~~~~~~~~~~~~~

=============================================  ======================================================
corner case                                    covered by
=============================================  ======================================================
CFO at ±625 kHz                                ``cfo_edge``
a gain step inside the long training           ``gain_step``, ``gain_step_ltf0``, ``gain_step_prefix``
a data tone whose mirror is a pilot or null    ``mirror_pilot``, ``mirror_null``, and ``burst_rand``
                                               (random tone map) on every seed
all chains deeply faded on one tone pair       ``fade_pair``
a truncated burst with the next preamble       ``truncated``
inside its last symbol
=============================================  ======================================================

Design-review cases
~~~~~~~~~~~~~~~~~~~

======  ===========================================================================
case    top-level coverage
======  ===========================================================================
DR-1    ``iq_cfo`` at 0, ±20 and ±50 kHz per chain; ``iq_cfo_wide`` at ±100, ±150 and
        ±200 kHz and at 187.5 and -62.5 kHz, where the image columns must be off;
        ``iq_sweep`` with ``+cfo_hz`` at 0, ±100 and ±200 kHz (runs outside the list)
DR-2    ``cfo_edge``
DR-3    ``stf8_cfo``
DR-4    ``latency``; ``abort_mid`` and ``flush_mid`` (count checks)
DR-5    ``truncated``
DR-6    ``commit_queued``
DR-7    ``window_edge``
DR-8    ``dr8_residual``; ``back_to_back`` with a small residual
DR-9    ``fade_pair``
DR-10   ``backpressure`` in the small build
DR-11   ``reg_access`` (commit refusal); ``noise_minmap``
DR-12   ``latency``
DR-13   ``latency_sweep``
DR-14   ``latency_sweep``
DR-15   ``cfo_step`` and ``clock_ppm`` at N = 2^FFT_LOG2_MAX
DR-16   ``burst_rand``, ``iq_sweep`` and ``noise_minmap`` in the small build
DR-17   ``back_to_back_512``
R-2     ``first_burst_cfo``
R-3     ``gain_step``
R-4     ``window_edge``
R-5     ``back_to_back``
======  ===========================================================================

Required figures
----------------

Four top-level tests measure the requirement's figures through the whole receiver,
from the ADC ports to the status records. Each prints its figure as a ``MEASURE``
line and ends with ``RESULT PASS`` only when the figure meets the requirement's
target. The lists run short versions with the defaults below. The full runs take
from a few minutes to half an hour and stay outside CI.

=================  ===========================================  ==============================================
test               default in the lists                         full run (``PLUSARGS``)
=================  ===========================================  ==============================================
detect_6db         40 bursts                                    ``+bursts=2000 +max_cycles=14000000``
false_detect       100,000 samples                              ``+fa_samples=4000000 +max_cycles=20000000``
evm_float          3 frames, every chain of the build           ``+sweep=1 +chain_mask=M`` for M = 1, 3, 7, 15,
                                                                ``+sweep=1`` in the small build
corrector_runin    81,600 signal samples                        ``+runin_samples=300000 +max_cycles=8000000``
=================  ===========================================  ==============================================

The detection tests carry thousands of descriptors, which the model cannot follow
in a reasonable time, because its freeze list grows with every burst. They read
the stream themselves and check what the documents fix without the model: one
record per descriptor in queue order with its tag, mod and n_train, every data
symbol delivered in a DONE record, and an LLR count equal to symbols delivered ×
data tones × bits. The EVM and run-in tests use the model and
the scoreboard like every other test, so each LLR beat and record field is checked
as well. All four post the descriptors in turn as records come back, because the
queue holds eight, and a descriptor posted after its window has opened fails the
test.

Detection at 6 dB
~~~~~~~~~~~~~~~~~

``detect_6db`` enables every chain of the build and sends bursts with N = 64,
cp = 16, stf_reps = 10, two training symbols and two QPSK data symbols. Each burst
has its own 200-sample window around its preamble, and bursts are 400 to 800 samples
apart. Per burst and chain we draw a four-tap Rayleigh channel with an exponential
profile. The CFO is drawn over the specification's range of ±625 kHz, so the
empty-bin decision of DR-2 is exercised as well. The imbalance is 1 dB and 2° set
differently on each chain, with DC offsets up to 40 LSB. White noise 6 dB below the
burst power runs through the whole scene, so the noise floor is the same before,
during and after a burst.

Each chain's channel draw is scaled to unit energy, so every burst arrives at
6 dB on every chain and the draw sets only its multipath. With ``+snr_average=1``
the draw keeps its energy and 6 dB is the mean over the fading.

A burst is found when its record is DONE. The DONE record does not carry the
timing point, so we derive it from the record's sample index, which is the last
sample of the last data window::

   T = sidx - (n_train + n_sym - 1)·(N + cp) - N + 1

This holds while no window slips, and a burst of two data symbols never slips,
because a slip needs four more data symbols after the one that decides it. With
the body of training symbol 0 starting at sample b, the timing point is inside the
prefix when b - cp ≤ T ≤ b. We also count the bursts with T ≥ b - cp + 3, whose
windows hold none of the channel's three-sample tail.

False detections
~~~~~~~~~~~~~~~~

``false_detect`` fills the scene with 20,000-sample segments of noise, CW and
clipped input in turn, on every chain, with 1 dB and 2° of imbalance:

- white noise at a level drawn per segment from 4 to 1,000 LSB rms per component;
- a CW tone between -9.5 and 9.5 MHz at 10 to 1,600 LSB per component over noise at
  a level drawn in the same way;
- noise alternating every 2,000 samples between 1,200 and 3,000 LSB rms, so that a
  large share of samples is clipped at the 12-bit rails.

Descriptors with adjacent 2,000-sample windows cover the whole input, so the
detector is armed throughout. A window without a qualified detection ends as
TIMEOUT with cause NONE. Every other outcome (TIMEOUT with NO_TIMING, DONE or any
other record) counts as one false detection. Two qualified detections in one window
would count as one. The first 32 samples of each window are searched only during
the previous window's grace, because a trigger's estimated start lies 32 samples
before it. The test also prints CNT_TRIG and CNT_REJECT. Clipped bursts with a
preamble are not part of this input, and the detector's unit test covers them.

With ``+level_steps=1`` the noise segments draw their level again with a chance of
0.3 every 500 samples, so the noise steps up and down by up to 48 dB, as it does
when a strong interferer starts or stops.

EVM against the floating-point receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``evm_float`` first sends ``+preroll`` samples (131,072 by default) of 16-QAM OFDM
with no descriptor, so that the corrector has run in, and then its frames. A frame
has N = 64, cp = 16, two training symbols and 10 data symbols on the default map, a
four-tap Rayleigh draw per chain, 1 dB and 2° set differently per chain, and DC
offsets. ``+chain_mask`` selects the chains. In the list version the frames take
16-, 64- and 256-QAM at 15, 25 and 35 dB in turn, with a CFO drawn within
±200 kHz, and ``+frames`` sets their number. With ``+sweep=1`` the test sends one
frame for every point of the requirement's grid instead: 16-, 64- and 256-QAM,
15, 25 and 35 dB, and CFO 0, ±100 and ±200 kHz, 45 frames in all. ``+repeat=R``
sends the grid R times, and ``+mods``, ``+snrs`` and ``+cfos`` are bit masks over
those three lists (bit 0 first) that keep part of it. ``+fft_log2`` and ``+cp``
change the numerology (for example ``+fft_log2=9`` for N = 512), and cp is N/4
unless it is given. The frame keeps two training and 10 data symbols and the
default tone map of its N.

After the run the testbench writes each frame to the test's folder as a burst dump
(``doc/verification_model.rst`` gives the format) with the 16,384 samples before
it, ``scene.txt`` with every enabled chain's ADC samples from sample time 0, and
``frames.txt`` with each frame's record. A line of ``frames.txt`` holds the dump's
name, the tag, status, EVM field, modulation, SNR and true CFO in Hz, the chain
mask, the record's CFO field, the record's timing point counted from the body of
training symbol 0, and the data-aided EVM of the model's equalized tones in dB.
The model matches the design through every LLR beat and the record's EVM, so that
figure is the design's. The Makefile then runs ``dv/scripts/float_rx.py --frames``
in that folder. For each frame the script runs the floating-point reference
receiver on the dump and compares two figures with the reference's:

- the data-aided EVM of the design's equalized tones against the reference's
  data-aided EVM, both against the transmitted points
- the record's EVM, which is decision-directed, against the reference's
  decision-directed EVM

A frame fails when the design is more than 1.0 dB worse in either. We take the
data-aided figure as the one of record, because a decision-directed EVM reads low
on faded tones whose decisions are wrong and so flatters the worse receiver (at
15 dB on one chain the two figures of a frame differ by up to 8 dB). A frame on
which the design is more than 1.0 dB better is printed but does not fail. The
script also prints the ideal receiver's EVM and the record's CFO and timing next
to the reference's, and with more than one frame per grid point the mean and worst
gap of each point. ``MEASURE evm_gap_aided_worst``, ``MEASURE evm_gap_worst`` and
``MEASURE cfo_error_worst`` give the run's worst figures.

The reference follows the architecture where the design and the script could
differ:

- It decides its image columns as est does, from n_train and the conditioning of
  the training LS system against img_cfo_limit, in floating point. When it kept them at every CFO, with the rotation between training
  symbols compensated, its LS became singular near 190 kHz, where the cover and the
  image rotation cancel (the estimation section names 187.5 kHz for N = 64,
  cp = 16), and it fell 10 dB behind the design on such a frame.
- It combines with W = G^-1 A^H / σ² as the architecture gives it, so it keeps the
  MMSE bias, as the design does. With the bias removed, faded tones of a single
  chain are scaled up, the decision-directed EVM grows, and the reference fell up to
  14 dB behind the design on the same frames.
- Its front end is fe's in double precision, run over ``scene.txt`` from sample
  time 0: the DC tracker (``dc += (y - dc)·2^-dc_shift``), which steps on quiet
  samples only and whose value 64 samples before the burst is held through it, the
  signal gate against the tracked floor, the moments averaged over 2^18 gated
  samples and the coefficient loop, ``w -= 2^-(iq_mu+8)·(M2 + 2wP)/2^b`` with 2^b
  the power of two just above P. The corrector's w is frozen at the burst's first
  sample. We adapt w with fe's loop rather than solve it from the moments, because
  on a scene's first bursts the moments rest on a few dozen gated samples and the
  solved w can come near 1 in magnitude. With its moments taken over the 16,384
  samples of the dump only, the reference's corrector reached 35 to 47 dB of image
  rejection where fe's reached 52 to 70 dB, and the reference lost up to 1.3 dB at
  35 dB SNR.
- It smooths the image ratio over neighbouring pairs, runs the LMS, the drift
  filter and the carrier loop as the design does, and leaves out the prefix pairs
  of the fine CFO by sync's rule (``doc/verification_model.rst`` lists the steps).
  Without these it trailed the design on every frame of the 18-frame runs, by 0.09
  to 2.27 dB, so the 1.0 dB check could not fail on them. Of the four, the prefix
  rule counts most: the reference had skipped half of each prefix, and on the
  small build's sweep its fine CFO was then up to 9.5 kHz off where the design's
  was 3 kHz off. With the true CFO it came out ahead of the design on each of the
  five frames that we tried (the three closest to the design and the two failing
  frames below).

EVM at larger FFT sizes
~~~~~~~~~~~~~~~~~~~~~~~

The requirement names no numerology, so we also ran ``evm_float`` at N = 128, 256
and 512, with cp = N/4, seed 1 and the whole grid of 45 frames:

.. code-block:: text

   make test BUILD=small TEST=evm_float PLUSARGS="+fft_log2=7 +sweep=1"
   make test BUILD=large TEST=evm_float PLUSARGS="+fft_log2=L +sweep=1 +max_cycles=40000000"

with L = 7, 8 and 9, and at N = 512 once more with ``+chain_mask=1``. The gap is the
design's EVM minus the reference's on the worst frame, and the target is 1.0 dB.

=====  =====  ======  ==================  ==================  ===========  ==============================
build  N      chains  worst gap, aided    worst gap, decided  frames over  model match
=====  =====  ======  ==================  ==================  ===========  ==============================
small  128    1       0.82 dB             0.49 dB             0 of 45      every frame
large  128    4       0.93 dB             0.79 dB             0 of 45      every frame
large  256    4       2.48 dB             2.38 dB             6 of 45      187 mismatches from tag 266
large  512    4       4.95 dB             3.43 dB             19 of 45     every frame
large  512    1       3.22 dB             4.83 dB             18 of 45     3,142 mismatches from tag 259
=====  =====  ======  ==================  ==================  ===========  ==============================

The target is met at N = 128 and missed at N = 256 and 512. The frames over 1.0 dB
are spread over all three modulations, all SNRs and all CFOs. The reference trails
the design by at most 0.19 dB (data-aided) on any frame of these runs, and it stays
1.3 to 2.4 dB behind the ideal receiver at N = 512 with four chains. The
three-frame list version fails at N = 512 as well (1.79, 1.86 and 3.57 dB
data-aided, four chains).

We have not traced these frames. On the frames of ``no_pilot_512`` the leakage of
the coarse CFO error inside the training windows accounts for the design's loss,
and pilots do not remove it, so we expect it here as well, but we did not check
it. The worst frame at N = 512 (256-QAM, 15 dB, 0 Hz, four chains) has a record
CFO 619 Hz off where the reference's is 19 Hz off.

At N = 256 (four chains) and N = 512 (one chain) the design leaves the model after
some frames. The first differing record has the corrector's w of every enabled
chain a few LSB away from the model's, and the LLRs differ from then on. The EVM
gaps of those frames compare the design's own output and stay valid, but the runs
fail the scoreboard.

Corrector run-in
~~~~~~~~~~~~~~~~

``corrector_runin`` sends a train of bursts from reset on: 16-QAM at 200 kHz and
40 dB, N = 64, cp = 16, 30 data symbols (2,720 samples each), 200 to 400 samples
apart, flat channel, with 1 dB and 2° set differently per chain. For each DONE
record we compute the corrector's image rejection per chain from its w and the true
imbalance as ``|α + w·conj(β)|² / |β + w·conj(α)|²``, and pair it with the signal
samples of all earlier bursts. fe freezes w shortly after the trigger, so about 20
to 30 STF samples of the burst itself are not counted.

The run-in of a chain is the signal count of the first record after the last one
below 45 dB. It is decided only when at least four records follow that one. The
test judges the worst chain against the convergence time that the front-end
section states, 2^17 signal samples.

Figures
~~~~~~~

The full runs below used seed 1 and the ``PLUSARGS`` of the first table, with
``make test BUILD=large|small TEST=<test> SEED=1 PLUSARGS="..."``. The EVM gap is
the design's EVM minus the reference's on the worst frame, and the run-in is that of
the worst chain. The detection and false-detection rows were measured on the RTL
with the lag-8 qualification rule, and the EVM row on this revision with the
reference of this revision (the grid below). The run-in row comes from the runs of the previous revision
and was not repeated.

=================================================  =====================  =====================  ==================
figure (test)                                      large                  small                  target
=================================================  =====================  =====================  ==================
bursts found at 6 dB (``detect_6db``)              1,998 of 2,000         1,986 of 2,000         99 %
timing point inside the prefix (``detect_6db``)    1,998 of 1,998         1,984 of 1,986         every burst found
T - b over the found bursts (``detect_6db``)       -8 to -7               -26 to 14              -cp to 0
false detections in 4 M (``false_detect``)         0                      0                      at most 1
same with ``+level_steps=1``                       0                      0                      at most 1
EVM gap to the reference, worst (``evm_float``)    3.91 dB, fail          1.73 dB, fail          1.0 dB
run-in to 45 dB (``corrector_runin``)              27,200 samples         24,480 samples         2^17 (see above)
=================================================  =====================  =====================  ==================

The large build missed two bursts, both TIMEOUT with cause NO_TIMING (40 kHz and
280 kHz).

The 18-frame EVM runs below were made with the earlier reference, the one without
est's smoothing, the LMS, the drift filter, the carrier loop and sync's prefix
rule, and with the prefix skip's floor of cp/4, on the design before est's rotated
LS weights, the whole-burst noise and the pipeline stages were merged. The design
was ahead of the reference on every frame of the five runs, by 0.09 to 2.27 dB.

==================  ==========  ==========================
run                 worst gap   record CFO error, worst
==================  ==========  ==========================
large, mask 1       -0.09 dB    2,497 Hz (tag 268)
large, mask 3       -0.34 dB    1,528 Hz (tag 268)
large, mask 7       -0.36 dB    994 Hz (tag 273)
large, mask 15      -0.36 dB    794 Hz (tag 268)
small               -0.10 dB    2,495 Hz (tag 268)
==================  ==========  ==========================

With a floor of cp/2 the same runs gave -0.09, -0.36, -0.36, -0.36 and -0.09 dB,
with the record's CFO up to 3,898 Hz off (tag 265, 15 dB). Before the prefix skip
reached the last path, they gave 1.63, 1.43, 2.86, 2.70 and 1.65 dB. Each had one
256-QAM frame at 35 dB beyond 1.0 dB (tag 258 at 190 kHz or tag 267 at -12 kHz),
on which the record's CFO was 2.4 to 7.1 kHz off, because the correlation started
at D = 0 whenever the timing peak was the first path.

We then ran the grid of the requirement with the reference of this revision,
``make test BUILD=large TEST=evm_float PLUSARGS="+sweep=1 +chain_mask=M"`` for
M = 1, 3, 7 and 15 and ``make test BUILD=small TEST=evm_float PLUSARGS="+sweep=1"``,
seed 1, 45 frames each. The gap is the design's EVM minus the reference's, per
frame.

==================  ========================  ========================  =====================  ==========
run                 data-aided gap            decision-directed gap     frames over 1.0 dB     outcome
==================  ========================  ========================  =====================  ==========
large, mask 1       -0.68 to 1.72 dB          -2.30 to 1.76 dB          2 (tags 278, 300)      fail
large, mask 3       -0.22 to 3.91 dB          -1.26 to 3.82 dB          1 (tag 270)            fail
large, mask 7       -0.31 to 0.18 dB          -0.71 to 0.30 dB          0                      pass
large, mask 15      -0.31 to 0.26 dB          -0.89 to 0.30 dB          0                      pass
small               -0.71 to 1.73 dB          -2.28 to 1.76 dB          2 (tags 278, 300)      fail
==================  ========================  ========================  =====================  ==========

The small build and mask 1 of the large build draw the same frames and give nearly
the same figures. The reference trails the design by at most 0.71 dB (data-aided)
on any frame, and it stays 1.2 to 3.4 dB behind the ideal receiver on the frames
with four chains. Three frames fail:

- tag 278 (64-QAM, 25 dB, -100 kHz, one chain): 1.42 dB, record CFO 3.6 kHz off
- tag 300 (256-QAM, 35 dB, -200 kHz, one chain): 1.72 dB data-aided and 1.76 dB
  from the record, record CFO 1.7 kHz off
- tag 270 (16-QAM, 35 dB, -200 kHz, two chains): 3.91 dB, record CFO 2.5 kHz off

In all three the design's timing point lies 6 or 7 samples before the body, where
the backoff puts it at 8, and the reference's CFO is within 0.25 kHz. Every frame
whose timing point lies at 8 samples has a gap of at most 0.43 dB. A late timing
point moves the last prefix pairs of the fine CFO into the next symbol. Every LLR
beat and record field equalled the model in these five runs.

On the one-chain frames (mask 1 and the small build) the data-aided EVM of a few
frames is set by a single deeply faded tone. On tag 296 (256-QAM, 35 dB, 0 kHz)
tone 47 holds 0.87 of the reference's error power, and the reference lands at
-16.85 dB against the design's -16.61 dB and the ideal receiver's -24.07 dB.

The run-in of the large build is 24,480 samples on chains 0 and 2 and 27,200
on chains 1 and 3. The run-in resolution is one burst, 2,720 samples.

The short versions run in the test lists. The table gives their outcome with seed 1,
each run alone with ``make test BUILD=large|small TEST=<test>``. The rows of
``detect_6db`` and ``false_detect`` come from the RTL with the prefix skip, the
``evm_float`` row from this revision with the reference of this revision (the
data-aided gap), and the ``corrector_runin`` row from the RTL with the lag-8 rule
before it.

=================  ==========================================  ==========================================
test               large                                       small
=================  ==========================================  ==========================================
detect_6db         pass, 40 of 40, T - b = -8                  fail, 39 of 40, the miss a TIMEOUT with
                                                               NO_TIMING at 562 kHz
false_detect       pass, 0 in 100,000 samples                  pass, 0 in 100,000 samples
evm_float          pass, 0.00 dB, record CFO within 1.9 kHz    pass, 0.18 dB, record CFO within 1.6 kHz
corrector_runin    pass, 27,200 samples                        pass, 27,200 samples
=================  ==========================================  ==========================================

These runs also found the following, which stay open:

- ``detect_6db``, small build: 14 bursts qualified but ended TIMEOUT with cause
  NO_TIMING, 7 of them with a CFO beyond 540 kHz, where the empty-bin decision of
  DR-2 applies. Two found bursts had their timing point outside the 16-sample
  prefix, 26 samples before the body and 14 samples after it. The same run on the
  RTL before the lag-8 rule found 1,983 with one timing point outside (26 samples
  before), and the previous revision found 1,983 with two (22 and 49 before).
  On the RTL with the prefix skip the run gave the same 1,986 bursts, the same 14
  misses and the same two timing points. The misses lie at 30.6 and -23.3 kHz,
  three between 200 and 300 kHz, and nine beyond 400 kHz. The test draws the CFO
  uniformly over the ±625 kHz range of the cfo section, so about two thirds of the
  bursts lie beyond the ±200 kHz of the EVM target. The found share of 99.3 %
  meets the 99 %, and the run fails on the two timing points alone. The 40-burst
  list version fails with any miss, because 39 of 40 is below 99 %.
- With 6 dB as the mean over the fading (the stimulus of ``+snr_average=1``), the
  previous revision's large build found 1,994 of 2,000 bursts, and one found burst had its timing point
  72 samples after the body, on training symbol 1. A 40-burst small-build run in
  that mode showed the same at 71 samples. Both bursts still ended DONE.
- ``false_detect``: with the lag-1 CW rule of the previous revision nearly every
  false detection lay in a CW segment (48 of 49 in the large build and 103 of 105 in
  the small build), because a tone 0 to 5 dB above the noise passed the periodic
  and the CW rule alike. With the lag-8 rule the 4 M samples gave none in either
  build, and every trigger was rejected (12,288 in the large build and 19,831 in the
  small build). With ``+level_steps=1``, which gave 85 and 125 with the lag-1 rule,
  the lag-8 rule also gave none (15,579 and 28,018 triggers, all rejected).
- ``burst_qam16``, small build: a CW 22.5 dB below the burst, from 200 samples before
  it, gives a trigger whose estimated start lies 34 samples before the STF. The
  timing point then lies 61 samples before the body of training symbol 0, the
  record's CFO is 134 kHz off the true 5.2 kHz, and the burst still ends DONE, with
  an EVM field of -7.6 dB. Design and model agree on every LLR of it.
- fe's DC tracker runs through the burst. At the reset value dc_shift = 8 it costs
  the design up to 4.8 dB of EVM against a constant DC estimate on the same frames
  (16-QAM at 35 dB and 149 kHz with four chains, 4.1 dB on 256-QAM at 35 dB and
  190 kHz). We measured this with the reference run both ways, in its earlier form
  that took the corrector's moments from the dump alone. The reference keeps the
  tracker, so ``evm_float`` does not show this loss. With dc_shift = 12 the loss on
  the 190 kHz frame falls to 0.7 dB.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal``, two at a time, and
prints one PASS or FAIL line per proof with its run time. A proof that fails, stays
undecided or passes its time limit of 420 s is a FAIL, and the target then exits
non-zero. The proofs read the RTL through ``read_slang`` with ``FORMAL`` defined.
Every property is written twice in the assertion section of its module, once as an
immediate assertion under ``FORMAL`` for SymbiYosys and once as concurrent SVA that
Verilator checks in every simulation. The lemmas that make the inductions close
exist in the formal form only. They are checked by the same proofs.

Sequencer
~~~~~~~~~

The sequencer is proved on ``fgr_ctl_seq`` with its two ``fgr_ctl_slot`` instances
and ``fgr_ctl_loss``, at NUM_CHAINS = 1 (small build) and NUM_CHAINS = 4 (large
build). These are the only ctl parameters that differ between the builds inside
these modules. The tables, the registers and the LLR buffer are cut away, so
``i_sched_ready``, ``i_room``, ``i_rec_done`` and every event input are free.
``fgr_ctl`` as a whole has not been run through a proof.

The bound proofs start from reset and use k-induction, so they hold for every
reachable state after any number of clocks. They prove:

- the front never spends more than three consecutive clocks in IDLE, SWAP or WAIT
  while it could move on, that is while a descriptor waits with its window open and
  a slot is free, and, when the descriptor needs a bank swap, both slots are free
  and ``i_sched_ready`` is high. This covers every end of a burst, because flush,
  TIMEOUT, the end of the acquiring burst and a failed timing search put the front
  in IDLE or SEARCH in the next clock (``front``), and a burst that ends in the
  back end only frees its slot;
- a running burst that has neither ended nor finished never goes more than W sample
  times without one of its events (timing point, window, answered symbol request,
  LLR beat, EVM or whole-burst noise of its slot), so the watchdog ends every such
  burst;
- a busy slot has its record ready within 2·W sample times of the last such event,
  whatever ended it (abort, flush, watchdog, signal loss, truncation, overflow,
  gain step, saturation or DONE waiting for its noise);
- the front watchdog count stays below W in acquisition and while a trigger is
  pending.

W may take any non-zero value of CFG4.watchdog. The single-step proofs (``front``)
start from any state.

Together these give the bound stated in the interface document. A burst that ends
frees its slot once its record, ready within 2·W sample times of the burst's last
event, has been accepted by the stream, and from the first clock in which the head
can move on the front is armed within three clocks.

The proofs assume these rules at the inputs:

- ``i_watchdog`` and ``i_data_tones`` are constant. They change only at a bank
  swap, which needs both slots free, and a swap that lowers the watchdog ends a
  count already past the new W at the next sample time instead of within W;
- every beat on ``i_fe_vld`` carries the sample index one above that of the last
  beat with ``last`` set;
- ``i_trig`` comes only while the front is in SEARCH or GRACE (the trigger of the
  last armed sample times arrives after ``o_det_arm`` has fallen), and ``i_qual``
  and ``i_rej`` only while a trigger is pending;
- ``i_sym_req_vld`` comes only for a running slot;
- ``i_rec_done`` comes only with ``o_rec_ready``;
- a record of a slot that ended during acquisition is accepted less than 2^31
  sample times after its cut, because the cut comparison is modulo 2^32.

Three covers show that the paths of the bound are reachable from reset
(``cover``): the front waiting in WAIT with both slots busy (clock 14), armed after
one of those slots was freed (clock 16), and armed after a bank swap with a slot
busy again (clock 11).

Stream buffer
~~~~~~~~~~~~~

The stream buffer is proved on ``fgr_ctl_out`` with its ``DEPTH`` parameter set to
8 entries by the harness ``fgr_ctl_out_fv``. ``i_tready`` is free. The harness keeps
the two slots in queue order: the oldest burst writes until the next one writes or
its record is due, then the next burst becomes the head when the record is
accepted, and the head slot drives ``i_cur_slot``. Beats of both slots therefore
share the buffer. Instead of a tag in every beat, one beat chosen by a free input
carries a one in its LLR bits and every other beat carries zero. The proof then
holds for whichever beat is chosen, which is every beat, and the buffer keeps one
bit of data per entry.

The proof checks that the marked beat leaves exactly once, at its place in write
order, that no beat leaves before it was written, that every LLR beat belongs to the
head burst, that a record starts only after the last beat of its burst has left,
and that record beats leave in record order. It uses k-induction with lemmas that
tie the harness counts to the pointers, the per-slot counts, the buffer contents and
the output registers, so it is not bounded. The same run proves the module's own
properties.

The same proof bounds the stream's progress. While the head record is ready, the
stream accepts it within DEPTH + REC_BEATS + 4 clocks with ``i_tready`` high. Its
lemma counts the ready clocks spent, the beats still to leave and the idle clocks
still to come, of which there are at most two, while the first read of the buffer
reaches the output registers. Simulation checks the same bound at DEPTH = 512. The
same property with PDR and without lemmas had not finished after 15 minutes.

Results
~~~~~~~

=========================  ====================================================  ============  =======================  ==========
proof                      properties                                            engine        depth or size            run time
=========================  ====================================================  ============  =======================  ==========
fgr_ctl_seq/bound          front armed within three clocks once it can move      smtbmc yices  k-induction depth 6,     22 s
                           on, W bound on every running burst, 2·W bound on                    from reset,
                           every record, front watchdog below W                                NUM_CHAINS = 1
fgr_ctl_seq/bound_large    as ``bound``                                          smtbmc yices  k-induction depth 6,     20 s
                                                                                               NUM_CHAINS = 4
fgr_ctl_seq/front          IDLE in the clock after a flush, a TIMEOUT or the     smtbmc yices  k-induction depth 4,     12 s
                           end of the acquiring burst, armed in the clock                      any state,
                           after a timing failure, WAIT or SWAP in the clock                   NUM_CHAINS = 1
                           after IDLE with a descriptor waiting, armed in the
                           clock after WAIT with the window open and a slot
                           free, front watchdog count below W
fgr_ctl_seq/front_large    as ``front``                                          smtbmc yices  k-induction depth 4,     7 s
                                                                                               NUM_CHAINS = 4
fgr_ctl_out/order          LLR beats of both slots leave once each, in write     smtbmc yices  k-induction depth 6,     95 s
                           order, none before it was written, records after                    unbounded, DEPTH 8
                           their burst's beats and in order, TVALID held and
                           TDATA, TUSER and TLAST stable while TREADY is low,
                           every record one unbroken run of eight beats with
                           TLAST on the last only, no output register overflow,
                           committed room within DEPTH, every write has room,
                           the read entry belongs to the head's slot, head
                           record accepted within DEPTH + REC_BEATS + 4 clocks
                           with TREADY high
fgr_ctl_seq/cover          WAIT with both slots busy, armed after a freed slot,  smtbmc yices  20 clocks from reset,     149 s
                           armed after a bank swap                                             NUM_CHAINS = 1
=========================  ====================================================  ============  =======================  ==========

The run times are from ``taskset -c 2,3 make formal``, which took 156 s in
all. We checked by hand that the new proofs fail on a mutant of a copy: WAIT that
arms only with both slots free (``bound``, induction step), a slot watchdog that
expires one sample time late (``bound``, induction step) and a read pointer that
steps by two (``order``, a trace from reset of five clocks).

The following are not proved:

- the whole of ``fgr_ctl``, with the registers, the tables and the buffer
  together;
- the LLR count of a DONE record (n_sym × data tones × bits). ``fgr_ctl_slot``
  checks it with a concurrent assertion in simulation only;
- that every descriptor gets exactly one record. The proofs show one record per
  head at the stream, and the queue pops one entry per record, but the queue
  itself is not part of a proof;
- the schedule build time after a commit, which ``fgr_ctl_tables`` checks in
  simulation (``a_build_in_time``).

Continuous integration
----------------------

``.ci/run`` installs the compilers, ccache and NumPy, checks that every tool is on
the path, and then runs the following, printing the time of each phase on a
``ci phase:`` line:

.. code-block:: sh

   make lint test elab BUILD=large
   make lint cover elab BUILD=small COVER_TYPES=line
   make lint test elab BUILD=large MACROS=1
   make lint elab BUILD=small MACROS=1
   make formal
   dv/mutants/run.sh -c -j 3 all

It must pass on a clean checkout with an empty HOME and finish within 60 minutes
on two cores (``taskset -c 0,1``). Verilator's object cache (ccache) lives in
``build/ccache`` inside the checkout, so every run starts cold.

RAM macros
~~~~~~~~~~

Synthesis defines ``FGR_SRAM_MACROS``, which builds every memory of 4,096 bits or
more from SRAM macros, and the two back ends of ``fgr_ram_2p`` differ in what a
port reads after a write. ``MACROS=1`` builds the same configuration in
``build/<build>-macros``, with the behavioural models of ``rtl/lib/sram`` in place
of the macros:

- ``make lint`` runs Verilator and slang on the RTL and the models;
- ``make elab`` reads the RTL in Yosys with the macros as black boxes, as synthesis
  does, and fails unless at least one macro is instantiated;
- ``make test`` runs the top-level list ``MACRO_TESTS`` of the Makefile and no unit
  testbench, since ``ram_macro`` tests the wrappers on the models.

``MACRO_TESTS`` holds ``burst_qam256``, ``backpressure``, ``reset_mid``,
``back_to_back_512`` and ``lms_drift``. Together they run bursts at N = 64 and 512
through the sample ring, the FFT, est's sums and hold FIFO, eq's solve beats, W
and LLR scale, and the LLR buffer under backpressure and reset. We chose them by
what each test drives, and we did not measure which macro words they reach.

The two steps of ``.ci/run`` took 175 s together under ``taskset -c 0,1`` with
``PAR=1`` from an empty build folder: 162 s for the large build (lint, the
testbench build, five tests and elab) and 13 s for the small build's lint and
elab. All passed.

Compile time of the unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator inlines every task and function at each of its call sites. A bench
that calls one long task once per case therefore compiles one copy of that task
per case, and the C++ build of ``tb_sync`` took over seven minutes. The long
tasks of five benches are marked with ``/*verilator no_inline_task*/`` and are
compiled once. These tasks write testbench variables, which Verilator reports as
IMPURE, so the Makefile waives that warning in simulation builds. We compared
``sim.log`` of each of the five benches with its inlined build, in both builds,
and every line (RESULT, MEASURE and the check counts) is the same.

==========  ================================  =====================
bench       tasks kept out of line            C++ generated, MB
                                              (large, small)
==========  ================================  =====================
``sync``    run_case, make_burst, metric      89.6 to 3.4, 22.8 to 2.4
``eq``      run_burst, run_lms_burst,         59.9 to 5.9, 34.7 to 4.1
            build_tables, check_solve,
            make_burst, model_outputs,
            model_update
``est``     run_burst, model, make_training   34.0 to 3.2, 14.8 to 2.4
``ctl``     apb, expect_record, run_burst     12.1 to 3.2, 10.5 to 3.0
``det``     burst, drive_sample               7.5 to 1.1, 6.2 to 0.8
==========  ================================  =====================

The same was done for ``tb_fft`` (6.1 MB to 0.8 MB in the large build) and for
four more tasks of ``tb_ctl`` after the timed run below. The other benches and the
top-level testbench have no such tasks. The top-level environment is written as
classes, whose methods Verilator never inlines.

Timed run
~~~~~~~~~

We ran ``HOME= CI=true taskset -c 0,1 bash .ci/run`` on a fresh clone of this
revision's RTL, tests and mutant table (the later changes are documents and a task of
the det bench that draws the same stimulus, whose runs gave the same figures), with
the compiler cache empty. Two synthesis runs held other cores of the machine for the
first 24 minutes, so the two build phases ran slower than alone (737 s and 967 s on
the revision before, 3,136 s in all, with nothing else running). The run passed in 3,311 s. The
proofs run beside the SRAM model step and the mutants, because their cover step holds
one core for about 360 s, and the longest top-level tests come first in both lists.

=============================================  ==========
phase                                          wall clock
=============================================  ==========
installs and tool checks                       5 s
lint, test, elab, large build                  840 s
lint, test with line coverage, elab, small     1,040 s
lint, elab and a test list with SRAM models    155 s
mutants (72 rows, 15 of them proofs)           1,271 s
proofs, beside the two steps above             (362 s for the cover step)
total                                          3,311 s
=============================================  ==========

The mutant stage printed ``mutants: 72 rows, 72 run in 1270 s: 56 killed, 15 proved
equivalent, 1 waived, 0 listed survivors, 0 skipped, 0 other``. The proofs start
first, and those of m52 (about 430 s) and m31 (about 360 s) hold two of the three
slots for the first ten minutes.

Mutants in CI
~~~~~~~~~~~~~

``dv/mutants/run.sh -c -j 3 all`` runs every row of the table, three at a time, and
ends with a line of counts by outcome. Rows with a proof and rows of the ``eq``,
``sync``, ``est``, ``ctl`` and ``det`` benches start first, so that the run does not
end on one long row. A row marked equivalent runs its proof, and every other row,
the waived one included, builds its own copy and runs the test that the table names.
ccache serves the Verilator runtime and
every C++ file that a mutant leaves unchanged, which is most of a bench as long as
the model's class header stays the same. A change that removes or adds a
temporary in that header recompiles the whole bench (m01 does, through a DFG
temporary of ``fgr_ctl_slot``).

Coverage
--------

``make cover BUILD=large|small`` runs the unit testbenches and the build's
top-level list once more, compiled with Verilator's coverage, in
``build/<build>/cover/``. ``COVER_TYPES`` picks the code coverage (``line``,
``toggle`` or both, the default), and the covergroups of ``dv/tb/fgr_cov.svh``
are always built in (``--coverage-user``). Every test writes its own
``coverage.dat``. ``verilator_coverage`` merges them into ``merged.dat`` and
writes annotated sources to ``annotated/``, and ``dv/scripts/coverage.py`` reads
``merged.dat`` and writes ``coverage.txt``.

- A line counts as reached when any line or branch point that spans it was hit
  in any test. Points of every instance of a module are folded together.
- Branches are Verilator's branch points (both arms of every ``if`` and
  conditional operator). Case items are line points of their own.
- Toggles count each bit's rise and fall separately.
- A covergroup bin counts as hit when any test hit it.

The report gives lines, branches and toggles per folder under ``rtl/``, then the
unreached lines of every unit as file and line ranges, the excluded lines, the
hits per covergroup, and every bin that no test hits. The testbenches' own lines
and toggles are not instrumented (``dv/scripts/cover.vlt``), and packages without
modules have no points of their own.

The target fails when:

- ``verilator_coverage`` is missing, or a test that passed left no data;
- a unit has no points of a requested kind, so a unit that did not run shows as
  a failure and never as 0 %;
- a line of ``merged.dat`` does not parse, or its page is not a line, branch,
  toggle or covergroup page;
- a covergroup is missing from the data of a run with top-level tests;
- an illegal bin was hit, an excluded line, branch arm or bin was reached, or an
  exclusion matches nothing or its text is not found;
- a unit has less than 90 % of its lines or of its branches, in a run of more than
  one test (a run of one test marks the figure but does not judge it).

A failing test does not stop the report, but the target still fails as ``make
test`` does. An unhit bin is listed but does not fail the target.

Covergroups
~~~~~~~~~~~

``fgr_cov`` samples what the top-level tests draw. The burst group is sampled
once per descriptor when the environment asks the model for its prediction, so
every scene of a test counts. The record and stream groups are sampled once per
test, after the last record.

============  ===============================================================
group         points and bins
============  ===============================================================
burst_cg      ``fft_size`` (N = 64 to 512), ``prefix`` (cp = 8, between, N/4),
              ``modulation``, ``chain_count``, ``mask`` (every chain mask),
              ``training`` (n_train 1 to 4), ``cfo`` (0, up to 50 kHz, up to
              200 kHz, below 620 kHz, 620 kHz and beyond, each sign),
              ``snr`` (under 10, 10 to 15, 15 to 25, 25 to 35, 35 to 45, 45 dB
              and over), ``gain_step`` (first AGC change on an enabled chain in
              the short training, the long training or the data), ``sent``
              (burst present or window only), and the crosses
              ``size_x_modulation``, ``size_x_prefix`` and ``chains_x_modulation``
record_cg     ``outcome_point``, one bin per status and cause pair that the
              interface sends (13 pairs)
stream_cg     ``backpressure`` (none, random TREADY, alternating TREADY, TREADY
              held low) and ``stall`` (longest TVALID wait: none, up to 16
              clocks, below 1,024 clocks, longer)
corner_cg     the required corner cases, one bin each
============  ===============================================================

Status and cause form one point with explicit bins, because a plain cross would
list pairs that are never sent. The corner bins are taken from the scene:

- ``cfo_plus_625k`` and ``cfo_minus_625k``: a burst at +620 kHz or more, or at
  -620 kHz or less;
- ``gain_step_in_training``: the first AGC change on an enabled chain lies in
  the long training;
- ``data_mirror_pilot`` and ``data_mirror_null``: the tone map has a data tone
  whose mirror N - k is a pilot or a null tone;
- ``all_chains_faded``: on some used tone pair every enabled chain is 30 dB or
  more below a unit-energy channel on both tones (drawn taps and the burst's own
  fade);
- ``preamble_in_last_symbol``: a cut burst with the next burst's first sample
  inside its last data symbol.

Verilator 5.052 runs these covergroups, but ``get_coverage()`` returns 0 and
``binsof`` is ignored, so the bins are read from the data file. We checked in a
small example that it writes one point per bin, with ``page=v_covergroup/<group>``
and ``h=<group>.<point>.<bin>`` (a covergroup declared in a class is named
``__vlAnonCG_<group>``, which the script strips), crosses as
``<bin>_x_<bin>``, and ``bin_type=ignore`` or ``illegal`` on such bins. The
instances of one covergroup share their points. ``coverage_off -file`` in a
configuration file removes the file's lines and toggles but not its bins. An
array of bins is numbered from 0, so ``mask.value[i]`` is chain mask i + 1.

Results
~~~~~~~

``make cover BUILD=small COVER_TYPES=line``, run by ``.ci/run`` on a clean clone of
the present revision with two cores, passed in 472 s. It merged 112 tests: the 18
unit testbenches and the 94 top-level tests of the small list. The five failing
tests (``first_burst_cfo``, ``detect_6db``, ``dc_agc_step``, ``no_pilot_phase`` and
``cw_hopping``) failed exactly as ``dv/tests/known_failures.txt`` lists them, and
their data is merged. Every unit is above 90 % in both columns, and no excluded
line or arm was reached.

=========  ======================  ====================
unit       lines                   branches
=========  ======================  ====================
cfo        447 of 451, 99.1 %      108 of 110, 98.2 %
ctl        1,071 of 1,087, 98.5 %  314 of 322, 97.5 %
demap      168 of 168, 100 %       38 of 39, 97.4 %
det        401 of 401, 100 %       132 of 134, 98.5 %
eq         1,691 of 1,724, 98.1 %  434 of 449, 96.7 %
est        1,222 of 1,248, 97.9 %  355 of 372, 95.4 %
fe         594 of 594, 100 %       138 of 143, 96.5 %
fft        535 of 556, 96.2 %      126 of 130, 96.9 %
lib        472 of 472, 100 %       195 of 199, 98.0 %
pilot      484 of 484, 100 %       180 of 182, 98.9 %
sync       761 of 772, 98.6 %      263 of 269, 97.8 %
top        no procedural code      no procedural code
all        7,846 of 7,957, 98.6 %  2,283 of 2,349, 97.2 %
=========  ======================  ====================

demap's branches were at 84.1 % before the branch arms of excluded lines left the
figures. Its unit testbench now also sends a clipped burst (every sample at full
scale) every 50 bursts, which reaches the saturation of the tone power and of the
EVM mean. The arms of its modulation clamp are excluded, as the table above says.
The large build was not measured with this revision.

The small build's figures below merge two runs of an earlier revision:

- the 18 unit testbenches of ``make cover BUILD=small`` (line and toggle), which
  we stopped while the top-level testbench with toggle points compiled, because
  the shared machine would not have finished it in time;
- the 67 top-level tests that ``dv/tests/small.list`` held before the directed
  cases below, on the testbench that ``make cover BUILD=small COVER_TYPES=line``
  builds (line points and covergroups), run two at a time with the plusargs of
  ``make test``, outside make.

Three top-level tests failed, all listed in ``dv/tests/known_failures.txt``
(``first_burst_cfo``, ``detect_6db``, ``lms_bound12``), and their data is
merged. Toggles are from the unit testbenches alone. The exclusions above are
applied to lines but not to branches, so demap's seven unhit branch points are
its returning arms.

=========  ===================  ===================  ========================
unit       lines                branches             toggles (unit tests)
=========  ===================  ===================  ========================
cfo        419 of 419, 100 %    98 of 104, 94.2 %    7,039 of 8,350, 84.3 %
ctl        979 of 991, 98.8 %   281 of 286, 98.3 %   10,717 of 23,838, 45.0 %
demap      168 of 168, 100 %    37 of 44, 84.1 %     2,930 of 3,460, 84.7 %
det        365 of 365, 100 %    112 of 116, 96.6 %   5,918 of 6,822, 86.7 %
eq         1,516 of 1,543,      390 of 422, 92.4 %   30,769 of 35,698, 86.2 %
           98.3 %
est        1,203 of 1,223,      351 of 374, 93.9 %   29,081 of 33,476, 86.9 %
           98.4 %
fe         420 of 420, 100 %    104 of 112, 92.9 %   8,678 of 9,826, 88.3 %
fft        482 of 503, 95.8 %   110 of 114, 96.5 %   6,464 of 8,092, 79.9 %
lib        471 of 471, 100 %    195 of 216, 90.3 %   29,460 of 33,344, 88.4 %
pilot      469 of 469, 100 %    169 of 172, 98.3 %   8,391 of 9,884, 84.9 %
sync       651 of 661, 98.5 %   218 of 224, 97.3 %   9,317 of 13,428, 69.4 %
top        no procedural code   no procedural code   not run
all        7,143 of 7,233,      2,065 of 2,184,      148,764 of 186,218,
           98.8 %               94.6 %               79.9 % (without top)
=========  ===================  ===================  ========================

Before the exclusions the same data gives 7,143 of 7,844 lines (91.1 %), with fft
at 60.6 %, demap at 76.7 % and eq at 89.3 %. Every line that the exclusions
removed was unreached, so the hits do not change.

The large build's figures merge three runs of that earlier revision in the same way:
the nine unit testbenches that ``make cover BUILD=large`` (line and toggle) ran
before we stopped it, the other nine unit testbenches and the 67 top-level tests
of ``dv/tests/large.list`` built as ``make cover BUILD=large COVER_TYPES=line``
builds them, and the six directed cases of the large list on that testbench.
Eight top-level tests failed, all listed in ``dv/tests/known_failures.txt``. The
large build's toggles were not measured. Without exclusions the large data gives
7,258 of 7,642 lines (95.0 %).

=========  ===================  ===================
unit       lines                branches
=========  ===================  ===================
cfo        422 of 422, 100 %    102 of 104, 98.1 %
ctl        977 of 989, 98.8 %   278 of 286, 97.2 %
demap      168 of 168, 100 %    37 of 44, 84.1 %
det        315 of 315, 100 %    104 of 106, 98.1 %
eq         1,528 of 1,551,      395 of 422, 93.6 %
           98.5 %
est        1,209 of 1,227,      355 of 374, 94.9 %
           98.5 %
fe         415 of 415, 100 %    106 of 110, 96.4 %
fft        781 of 800, 97.6 %   113 of 116, 97.4 %
lib        471 of 471, 100 %    195 of 216, 90.3 %
pilot      348 of 348, 100 %    140 of 146, 95.9 %
sync       624 of 634, 98.4 %   209 of 210, 99.5 %
top        no procedural code   no procedural code
all        7,258 of 7,340,      2,034 of 2,134,
           98.9 %               95.3 %
=========  ===================  ===================

Every twiddle entry is read in the large build.

Covergroup bins
~~~~~~~~~~~~~~~

The small run hits 74 of the 86 bins that its build can reach. The 50 bins of
N = 256 and 512, of two to four chains and of chain masks other than 1 are
excluded by pattern (``BIN_EXCLUSIONS``), because the build has one chain and
FFT_LOG2_MAX = 7. The large run hits 118 of 136 bins with no exclusion. All seven
corner bins are hit in both builds.

==========  =============  =============  =============================================
group       small          large          bins no test hits
==========  =============  =============  =============================================
burst_cg    53 of 58       98 of 108      ``gain_step.preamble`` and ``snr.from_10``
                                          (both builds), ``cfo.minus_high``,
                                          ``cfo.plus_high`` and ``snr.over_45``
                                          (small), ``mask.value[i]`` for masks 3, 4,
                                          7, 12 and 14 and ``chains_x_modulation``
                                          with three chains and BPSK, QPSK or
                                          256-QAM (large)
record_cg   8 of 13        8 of 13        ``saturated``, ``watchdog``, ``overflow``,
                                          ``adc_overrun``, ``buffer_overrun``
stream_cg   6 of 8         5 of 8         ``backpressure.alternating`` (both),
                                          ``stall.short_run`` (small),
                                          ``backpressure.held`` and ``stall.buffer``
                                          (large)
corner_cg   7 of 7         7 of 7
==========  =============  =============  =============================================

A gain step in the short training is left out of the drawn scenes, because the
outcome would hang on the detector's exact state. The stream group is sampled
once per test. In the runs above it took random TREADY before alternating TREADY,
so ``reset_backpressure``, which uses both, counted as random and the alternating
bin stayed empty. The group now takes alternating TREADY first. In the CI run of
this revision (small build) the alternating bin is hit and the random one is
empty, because the only test with random TREADY also alternates it. The record outcomes that no test produces are the error paths of the
status table. The small run did not include the directed cases, which were
written for the small build's empty CFO and SNR bins.

Exclusions
~~~~~~~~~~

Lines that a build cannot reach, or that Verilator cannot count, leave the
figures and are listed in ``coverage.txt`` with their reason. The list is
``LINE_EXCLUSIONS`` in ``dv/scripts/coverage.py``, and a listed line that a test
reaches fails the target.

Each span of lines is named by the number and text of its first and last line.
The numbers are hints. The script looks the span up by its text, so an exclusion
follows the lines when an edit moves them, and ``coverage.txt`` lists every span
that it found away from its hint. A span whose text is not found, or is found at
several places none of which is the hint, fails the target and must be pointed
again by hand.

The branch arms of an excluded span leave the branch figures with it. An arm with
statements of its own leaves when all of its lines are excluded. An arm that only
falls through (the missing ``else`` of an ``if``) has no lines of its own, and it
leaves with the line of its ``if`` when no test reached it. ``BRANCH_EXCLUSIONS``
removes single arms whose line is otherwise reached:

=====  ================================================  ==================================
build  arm                                               reason
=====  ================================================  ==================================
both   ``fgr_demap.sv``, the ``mod > MOD_QAM256`` arms   ctl refuses a descriptor with mod
       of ``mod_index`` and ``s2_mod_index``             above 4, so no such tone reaches
                                                         demap
=====  ================================================  ==================================


=========  ===============================================  ==================================
build      lines                                            reason
=========  ===============================================  ==================================
small      ``fgr_fft_twiddle.sv``, the case items at        N = 128 reads every fourth entry of
           addresses that are not multiples of 4 (288       the 512-point quarter wave, and N =
           lines)                                           64 every eighth
both       ``fgr_demap.sv`` 48-58, ``fgr_demap_pkg.sv``     constant functions, evaluated only
           15-22, 37-72, ``fgr_eq_pkg.sv`` 105-111,         at elaboration
           ``fgr_cordic.sv`` 38-45, ``fgr_cordic_iter.sv``
           40-47, ``fgr_cordic_post.sv`` 37-60,
           ``fgr_ram_1p.sv`` 22-29, ``fgr_recip.sv`` 39-44
both       saturations and table lookups written as         Verilator 5.052 never counts a
           ``if`` or ``case`` arms that return, in cfo,     function's branch that ends in
           ctl (``bucket_of``), demap, det, eq, est, fe,    ``return``
           lib (``fgr_cordic_post.sv``) and pilot
           (200 lines in all)
both       ``default`` arms in ``fgr_ctl_seq.sv`` 308,      the case lists every state code,
           ``fgr_det.sv`` 827, ``fgr_est.sv`` 635,          and the state is reset
           ``fgr_div_iter.sv`` 208,
           ``fgr_sync_xcorr.sv`` 574
small      chain loops and chain steps in cfo (bins),       they need two or more chains
           eq (``chain_count`` 3 and 4, comb, solve),
           est, fe (align), fft (next chain) and sync
           (ring read, CPC arbiter)
=========  ===============================================  ==================================

Verilator counts each case item of a constant table as a line point of its own,
spanning the item's lines (``o=case`` in ``coverage.dat``), so the twiddle table
is 512 lines of which the small build can reach 128 at most. The exclusion picks
the items by address from the table file. The returning branches were checked in
a small example: a saturating function called on values on both sides of its
limit, and a ``case`` of returns on a constant table, both showed 0 on every
returning arm, while the code after the ``if`` was counted. Whether the tests
reach those arms is therefore not measured.

Unreached lines
~~~~~~~~~~~~~~~

These lines of the small build are reached by no test and are not excluded.
Line numbers are those of the revision before the latest det, sync, ctl and eq
changes and were not brought up to date, so ``coverage.txt`` of the run gives the
current ones.

=====  ====================================  ===============================================
unit   lines                                 what it is, and why no test reaches it
=====  ====================================  ===============================================
ctl    ``fgr_ctl_slot.sv`` 243-244           BUF_OVR cause. No test overruns the tone buffer.
ctl    ``fgr_ctl_slot.sv`` 322-323           watchdog forcing a slot that has already ended.
                                             No test lets the watchdog expire after the end.
ctl    ``fgr_ctl_slot.sv`` 399-400           window count of a cut burst whose data window
                                             ends before the cut after the slot ended. Not
                                             traced.
ctl    ``fgr_ctl_tables.sv`` 586-591         last schedule entry of a map whose highest pair
                                             holds a pilot and no data, or only pilots. The
                                             tone maps of the tests end in a data pair.
eq     ``fgr_eq.sv`` 693-694                 a symbol dropped while the symbol sequencer waits
                                             for its go. Not traced.
eq     ``fgr_eq_comb.sv`` 530-533            clamp of the combiner's shift to 0 or 63. The
                                             tests keep the shift inside its range.
eq     ``fgr_eq_lms.sv`` 257-258             next chain of a delayed read. Not traced.
eq     ``fgr_eq_lms.sv`` 502-503             lms_mu + lms_leak above 17. No test sets them so.
eq     ``fgr_eq_queue.sv`` 83-84, 179-185    a carrier step in the clock of a window, and a
                                             push while both queue entries are held. Not
                                             traced.
eq     ``fgr_eq_solve.sv`` 495-496           negative exponent of a Gram lane. Not traced.
est    ``fgr_est.sv`` 553-562                training tones lost while the previous estimate
                                             is still sent.
est    ``fgr_est.sv`` 581-582, 606-609       flush in DRAIN and WAIT, and the empty-schedule
                                             exit of WAIT. The flush tests end their bursts
                                             in other states.
est    ``fgr_est_noise.sv`` 86-87            exponent difference below -15 between a symbol
       ``fgr_est_track.sv`` 45-46            and the first training symbol. No test spans
                                             that range.
est    ``fgr_est_noise.sv`` 253-254          flush of a running noise job.
est    ``fgr_est_smooth.sv`` 125-126         smoothing write held behind a pass. Not traced.
fft    ``fgr_fft.sv`` 136-137                fft_log2 below 6, which the bank check refuses.
fft    ``fgr_fft.sv`` 652-653                exponent of a block that carries no data. Not
                                             traced.
fft    ``fgr_fft.sv`` 682-694, 783-784       output saturation and its counter at its limit.
                                             The block exponent keeps every test's output
                                             inside 16 bits.
fft    ``fgr_fft_tw.sv`` 84-86               fourth quadrant of the twiddle. Not traced.
sync   ``fgr_sync_cpc.sv`` 415-419, 427-431  a CPC result held while a commit is sent.
eq     ``fgr_eq_apply.sv`` 371-372           return arm of ``near_bound``, which Verilator
                                             never counts. No exclusion yet.
eq     ``fgr_eq_apply.sv`` 533-536           the four-lane row sum, which only the large
                                             build has. No exclusion yet.
=====  ====================================  ===============================================

The large build leaves the same lines unreached, with these differences:

- it reaches ``fgr_est_smooth.sv`` 125-126 and ``fgr_fft.sv`` 652-653;
- it leaves ``fgr_eq_solve.sv`` 211-214 unreached, the BEAT_CLOCKS = 1 arm that
  is the only one this build runs. Verilator counts no hit on this constant arm,
  which we did not trace further;
- its own exclusions are the empty-bucket clear of ``fgr_ctl_tables.sv`` 564-565
  (every bucket holds tones at FFT_LOG2_MAX = 9), the read gap of
  ``fgr_eq_lms.sv`` 262-263 (BEAT_CLOCKS is 1) and the limb counts of
  ``fgr_pilot.sv`` 53-54 and ``fgr_pilot_fit.sv`` 40-41which are constant
  functions in this build.

Cost in CI
~~~~~~~~~~

CI runs ``make cover BUILD=small COVER_TYPES=line``, which now also builds the
covergroups. The generated C++ of the small top-level testbench with line points
is 16.30 MB without them and 16.42 MB with them. Compiled one file at a time, the
covergroup classes take 19 CPU-seconds, against 661 CPU-seconds for the whole
instrumented testbench without the object cache. The sampling runs once per scene
and once per test, and the four small cases add four short simulations. We did
not time the CI stage again, because the shared machine's load made wall-clock
times meaningless in this revision, so the 712 s above stays the last measured
figure. One run of ``make cover BUILD=small COVER_TYPES=line`` on this revision
passed its 18 unit testbenches, but its top-level build was ended by a
termination signal from outside the run, and the target failed on the missing
covergroups as it should. The stage has therefore not yet run to the end with the
covergroups.

Directed cases
~~~~~~~~~~~~~~

A test named ``case_<name>`` plays ``dv/tests/cases/<name>.case``: numerology,
chain mask, tone kinds and a list of bursts (modulation, symbols, training, CFO,
SNR and channel), one line each. The environment predicts the records with the
model, and every burst must end DONE. The cases aim at bins of the table above
and at pilot-heavy maps.

=====================  =====  ==========================================================
case                   lists  scene
=====================  =====  ==========================================================
n128_cp8_mods          both   N = 128, cp = 8, one chain, BPSK, QPSK, 16-QAM at -40 kHz
                              and 64-QAM with three training symbols
n128_cp20_low_snr      small  N = 128, cp = 20, QPSK with four training symbols and BPSK
                              at 120 kHz, both at 14 dB SNR
n64_cp12_mods          both   N = 64, cp = 12, 256-QAM at 50 dB SNR, 16-QAM at +400 kHz
                              and QPSK at -400 kHz
n128_pilots_odd        small  N = 128, a pilot on every odd tone up to 51, so 26 pairs
                              hold a pilot
n256_mods              large  N = 256, cp = 64, every chain, one burst per modulation
n512_cp8_mods          large  N = 512, cp = 8, every chain, one burst per modulation
two_chains             large  chains 1 and 2, BPSK, 64-QAM and 256-QAM
n64_pilots_odd         large  N = 64, every chain, a pilot on every odd tone up to 25
=====================  =====  ==========================================================

The small cases pass in ``make test BUILD=small TEST=case_<name>``, and the
large ones on the large coverage testbench described above. The small coverage
run predates the cases, so the bins and lines that they add in the small build
are not in its tables.

Self-test
---------

``dv/tb/selftest`` checks the testbench classes without the design. It is built by
hand:

.. code-block:: text

   verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -f dv/tb/selftest/files.f \
     --top-module tb_selftest -Mdir build/verif_a2_large/selftest
   build/verif_a2_large/selftest/Vtb_selftest

It decodes the transmitter's own samples with an ideal floating-point receiver for
N = 64 to 512 and every modulation, runs fe and det on a four-chain burst, and runs
the whole model (front end and ``fgr_model_be``) on single bursts of every
modulation at 45 dB SNR, one with 60 kHz CFO, requiring a DONE record, the full LLR
count and no LLR of the wrong sign.

Results
-------

The table gives one run of each list, ``make test BUILD=large`` and ``make test
BUILD=small PAR=3`` with seed 1 (the ``burst_rand_sN`` tests fix their own seed),
on the merged design with the prefix skip's floor of cp/4, est's rotated LS weights
with the conditioning rule at the reset ``img_cfo_limit``, the whole-burst noise in
the DONE record, eq's increment per data window and the pipeline stages in eq and
det. In every passing test the trigger, the qualification, the timing point, the
windows with their base and leads, w, the CFO, the noise, every LLR and every
record field equal the model. The large list gave 71 passed and 3 listed failures,
the small list 71 passed and 3 listed failures, and every failure is listed in
``dv/tests/known_failures.txt``.

==================  ===========================================  ===========================================
test                large                                        small
==================  ===========================================  ===========================================
sync (unit)         fail: n512_cp8_mask10                        pass
latency             pass, 562 clocks                             pass, 273 clocks
first_burst_cfo     fail: 24.3 to 28.3 dB                        fail: 24.3 dB
iq_cfo_wide         fail: 40.7 to 48.1 dB                        fail: 41.1 to 49.1 dB
iq_cfo              pass, worst 45.6 dB                          pass, worst 52.0 dB
detect_6db          pass, 40 of 40                               fail: 39 of 40
evm_float           pass, worst gap -0.47 dB                     pass, worst gap -0.38 dB
stf8_cfo            pass, -1,074 and -1,457 Hz                   pass, -828 and 1,167 Hz
prefix_skip         pass, D = 10, 12 and 4                       pass, D = 10, 12 and 4
commit_queued       pass                                         pass
lms_bound           pass, 4,635 limited updates, no wrong sign   pass, 586 limited updates, no wrong sign
abort_to_search     pass, 2 samples                              pass, 2 samples
every other test    pass                                         pass
==================  ===========================================  ===========================================

Known failures
~~~~~~~~~~~~~~

A failing test stays in its list, and ``dv/tests/known_failures.txt`` gives it a
line with the build, the test and the reason, followed by the ``RESULT FAIL``
lines that the test prints, each indented by two spaces. ``dv/scripts/summary.py``
counts a listed failure as known only when the test ran to its end (exit status 0),
its ``sim.log`` has no simulator error or failed assertion, and its ``RESULT FAIL``
lines are exactly the listed ones. The run fails on:

- a listed test that fails with other lines, for example a new mismatch or a
  changed figure;
- a listed test that crashes, times out, fires an assertion, does not build or
  leaves no result;
- a listed test that passes, whose entry must then be removed;
- an entry without failure lines, or a line of the file that does not parse.

The expected lines were taken from ``make test BUILD=large TEST=<name>`` and
``make test BUILD=small TEST=<name>`` of each listed test, one at a time, on the
revision of the file. A change of the RTL that moves a listed figure fails the run
until the entry is written again from the new output.

Observations from these runs and the figure runs that stay open:

- The model releases a finished burst's corrector freeze at the latency budget
  after its last window, while the control section releases it when the record
  is ready. Both fall before the next trigger in every test of the lists.
- A CW 26 dB below a burst, starting 200 samples before it, triggers the detector
  every 49 sample times, and a trigger just before the STF can qualify with its
  estimated start 34 samples early. Fine timing then searches before the body of
  training symbol 0. Design and model agree on this.
