Back-end reference model
========================

The back-end model predicts, from the symbol windows that sync hands to fft,
every LLR beat that demap sends and the DONE-record fields that est and demap
measure (EVM, noise and residual image ratio per chain). It is a set of plain
SystemVerilog classes in ``dv/tb/model_be`` and is written from the datapath
sections and the interface document alone. The top-level testbench keeps one
instance per burst, so two bursts in flight never share state.

The model works on whole symbols. A window goes through the FFT of every enabled
chain, training windows feed the estimator, and the solve runs when the last
training window has arrived. Each data window is then walked once over the
schedule. Pilot outputs go to the pilot fit as they are made, and the data
outputs are held until the symbol's phase and slope are known, so the beats
leave in schedule order with the data tones of the pilot entries first. From
data symbol 1 on, the LMS update of the symbol is applied to W once its beats are
out and before the next data window, which is the order the equalizer section
gives. Nothing in the model depends on clock timing, so the scoreboard compares
beat contents and order, never cycles.

The image terms of data symbol s + 1 are turned from those of symbol s by twice
the increment that derotated window s over N + cp samples, and by 2^9 times the
phase step of the loop correction that pilot releases after window s (the one of
data symbol s - 3, when loop_en was set for it). The summed correction of a
burst's last three data symbols comes after the last window and turns nothing.

Interface
---------

========================================  =====================================================
method                                    use
========================================  =====================================================
``new(num_chains, fft_log2_max)``         build parameters, which set the FFT stage widths
``start_burst(cfg, tmap, plan)``          active bank and the burst plan, clears all state
``push_window(win, re, im, tph, inc)``    one window as the rings hold it, for every enabled
                                          chain, with the training residual phase (angle
                                          units) and the NCO increment at that window, which
                                          turns the image of a data window that
                                          ``data_increment`` has not given one
``data_increment(inc, inc_fin, cph)``     inc(wend) of the next data window, the increment
                                          that derotated it, for the image rotation of that
                                          symbol (without it the increment of
                                          ``push_window`` is taken, as in the self-test),
                                          and the burst's fine estimate and commit phase
                                          for a map without pilots
``drop_symbol()``                         the next data window is dropped by ctl
``llr_q``                                 expected beats in stream order, tag exponents filled
``finish_burst(evm, noise, ratio)``       DONE-record fields at the end of the burst, with
                                          est's whole-burst noise as the noise
``fft_sat_events``                        saturation events of the burst's FFTs, as counted
                                          on fft's ``o_sat``
``eq_tone_q``, ``eq_scale_q``             equalized data tones and their scales, for figures
========================================  =====================================================

The files are included through ``dv/tb/model_be/fgr_model_be.svh``. Its include
paths are relative to the repository root, where the Makefile runs Verilator.

Classes and the sections they follow
------------------------------------

==================  ========================================  ===========================
class               work                                      written from
==================  ========================================  ===========================
``fgr_be_sched``    pair schedule rebuilt from the tone map   Interface, LLR beats, and
                                                              Banks and commit
``fgr_be_fft``      radix-2² SDF stages, twiddle ROM, lead,   Datapath, FFT
                    output shift and exponent
``fgr_be_est``      burst weights and conditioning, two       Datapath, Estimation
                    rotations per training tone, channel
                    and image sums, read-out forms, pair
                    moments, smoothed image ratio through
                    the reciprocal, A terms, training and
                    whole-burst noise with their scales,
                    residual ratio
``fgr_be_eq``       noise reciprocal, Gram terms cut to 18    Datapath, Equalizer
                    bits, inverse, adjoint products cut to
                    18 bits and scaled by the joint
                    reciprocal, combiner weights, shift,
                    scales through the reciprocal, data
                    combiner and exponent alignment, image
                    rotation of W12 and W21, table rotation
                    of the outputs by the pilot phase, LMS
                    update
``fgr_be_pilot``    pilot observation z, common phase and     Datapath, Pilot
                    slope per data symbol
``fgr_be_demap``    max-log LLRs, scaling, 6-bit saturation,  Datapath, Demapper, and
                    Gray mapping, hard decision, EVM          Interface, Data
``fgr_be_lib``      CORDIC rotation and vectoring, divider,   Datapath, Library modules
                    reciprocal and its quotient
``fgr_be_dump``     writer of the burst dump for the          this document
                    floating-point receivers
``fgr_model_be``    burst flow, one schedule walk per data    Architecture, Data pass
==================  ========================================  ===========================

Every arithmetic step is done on 64-bit integers and then rounded, shifted and
saturated exactly as the sections state, so the model carries no floating point
except in building the twiddle ROM, which uses the section's formula.

Self-test
---------

We check the model against an ideal transmitter before any RTL is compared with
it. ``dv/tb/model_be/selftest/fgr_be_tx.svh`` builds unit-energy QAM on a tone
map, training symbols with the cover, a flat complex gain per chain and optional
image terms, and quantizes the windows to 16 bits as the rings would hold them.
The testbench ``tb_model_be`` runs 128 such bursts per seed through the model
with the reset values of CFG3 (lms_mu = 4, lms_leak = 8, smooth = 2), so the LMS
update and the smoothed image ratio take part, and requires every LLR sign to
match the transmitted bit and every beat count to be n_sym × data tones:

- every modulation, one to four chains, N = 64 to 512, n_train from 1 to 4
- image terms of -24 dB with n_train = 2, where the residual ratio of chain 0
  must also match β/conj(α)
- tone maps in which data tones have pilot and null mirrors, without noise and
  at 40 dB SNR, with image terms of -28 dB when n_train >= 2 (a single training
  symbol estimates no image column)
- a residual frequency of 0.05/N rad per sample at 45 dB SNR, with the training
  phase given as tph, which the pilot phase must follow over eight symbols

It also checks the CORDIC rotation and eq's table rotation of the outputs
against real arithmetic, and the reciprocal
and its quotient against real division, over every 18-bit divisor mantissa and
20,000 random shapes, with the error bounds of the library section. With
``+dump=FILE`` it writes a whole 16-QAM burst as ADC samples through
``fgr_be_dump`` and runs the same burst through the model.

The FFT class is checked against NumPy. ``tb_fft_dump`` writes random windows
and their model outputs, and ``dv/scripts/fft_check.py`` compares
y·2^exp with ``numpy.fft.fft`` of the ring samples. The requirement's 70 dB is
applied to full-scale complex tones at random frequencies. Full-scale noise-like
windows are reported as a second figure.

Both self-tests are built by hand into ``build/verif_b2`` (commands below).

.. code-block:: text

   verilator --binary -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O1 -CFLAGS -march=x86-64 \
     rtl/pkg/fgr_pkg.sv dv/tb/model_be/selftest/tb_model_be.sv --top-module tb_model_be \
     -Mdir build/verif_b2/model_obj
   verilator --binary -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O1 -CFLAGS -march=x86-64 \
     rtl/pkg/fgr_pkg.sv dv/tb/model_be/selftest/tb_fft_dump.sv --top-module tb_fft_dump \
     -Mdir build/verif_b2/fft_obj
   build/verif_b2/model_obj/Vtb_model_be +seed=1
   build/verif_b2/fft_obj/Vtb_fft_dump +out=build/verif_b2/fft_dump.txt
   python3 dv/scripts/fft_check.py build/verif_b2/fft_dump.txt

Floating-point receivers
------------------------

``dv/scripts/float_rx.py`` holds the floating-point reference receiver and the
ideal-IQ, perfect-channel receiver. Both read one burst dump and print MEASURE
lines with the post-combining EVM in dB. The requirement compares the design's
EVM with the floating-point reference on the same frames.

The floating-point reference runs the design's own algorithms in double
precision, with the settings of the active bank that the dump carries (lms_mu,
lms_leak, smooth, loop_kp, loop_ki, drift_shift, loop_en, img_cfo_limit):

- fe's front end over ``scene.txt`` when the dump names it. The DC tracker steps
  on quiet samples only and its value 64 samples before the burst is removed from
  the whole burst. The signal gate, the corrector moments over 2^18 gated samples
  and the coefficient loop (step 2^-(iq_mu+8) towards w = -M2/(2P)) run from the
  first sample, and w is frozen at the burst's first sample. A dump on its own
  takes the DC from the samples before the burst and the corrector's moments from
  every sample outside the preamble.
- coarse CFO from the lag-16 STF correlation and fine CFO from the prefix
  correlation of the training symbols, leaving out the first
  min(max(l, cp/4), cp - 4) pairs of each prefix as sync does, with l the last
  path of the dumped channel
- per pair and chain the LS of the 2x2 mirror model over the training symbols,
  with the image columns turned by the known rotation between symbols, and the
  image columns switched off by est's conditioning rule
- the image ratio from the pair moments summed over ``smooth`` pairs on each side,
  then a12 = ρ·a22 and a21 = conj(ρ)·a11 as est forms them
- noise from the null tones of the training symbols and the joint solve
  W = G^-1 A^H / σ², with the image terms turned by the symbol's rotation, which
  includes twice the carrier loop's phase
- per data symbol the pilot phase and slope by least squares over the pilot
  angles, after the ramp that the drift filter predicts, and the alpha-beta drift
  filter whose ramp, not the raw slope, turns the data tones
- the carrier loop, whose phase step (phase·2^-loop_kp) and increment trim
  (phase·2^-loop_ki / N per sample) reach the derotator four symbols later
- the power-normalized LMS with leakage from data symbol 1 on, with the errors of
  data tones (hard decisions) and pilot tones taken back through the symbol's pilot
  rotation, normalized by 2^(2m) with 2^m above the largest observation component,
  and the image terms left alone while the image columns are off

The reference keeps the MMSE bias when it is compared with the design, because
the design keeps it. Its windows sit at the sent start less the dumped backoff.

The dump is a text file with one item per line. Lines starting with ``#`` are
ignored.

=============================  ==========================================================
line                           content
=============================  ==========================================================
``fft_log2 v``, ``cp v``,      numerology and burst, as in CFG and the descriptor
``chain_mask v``,
``stf_reps v``, ``mod v``,
``n_train v``, ``n_sym v``
``backoff v``                  window backoff into the prefix, default cp/4
``start s``                    dump sample index of the first STF sample
``tmap k kind pilot ltf``      tone map, codes as in the TMAP register
``rx s c i q``                 ADC sample of chain c at dump sample index s
``tx s k re im``               transmitted point of data symbol s, tone k, unit energy
``cfo_hz f``                   true CFO (ideal receiver)
``alpha c re im``,             true imbalance of chain c, r = α·y + β·conj(y)
``beta c re im``
``dc c re im``                 true DC offset of chain c
``tap c l re im``              channel tap l of chain c
``txscale v``                  a transmitted body sample is txscale · ifft(X)
``noise_var c v``              complex noise variance per sample before the imbalance
``lms_mu v``, ``lms_leak v``,  settings of the active bank, reset values when absent
``smooth v``, ``loop_kp v``,
``loop_ki v``,
``drift_shift v``,
``loop_en v``,
``img_cfo_limit v``
``dc_shift v``,                fe's DC tracker shift, corrector step and the dump's
``iq_mu v``,                   first sample in ``scene.txt``
``scene_first v``
=============================  ==========================================================

The ideal receiver needs every true-value line. Without ``tx`` lines only the
decision-directed EVM is given. ``python3 dv/scripts/float_rx.py --selftest``
builds four bursts in memory (16- to 256-QAM, one to four chains, up to 200 kHz
CFO, 1 dB and 2° of imbalance) and checks that the CFO estimate is within 3 kHz
and that the reference stays within 6 dB of the ideal receiver.

Self-test results
-----------------

Measured by the commands above (seeds 1 to 16 for the model, seed 1 for the
FFT dump). The model rows were measured again with the reciprocal in est's
smoothed ratio and in eq's solve, and with eq's table rotation of the outputs.
The FFT rows were not run again, because that class did not change.

==============================================  ==========================================
figure                                          value
==============================================  ==========================================
bursts with every LLR sign and count right      128 of 128 on every seed, 1 to 16
worst data-aided EVM of the noise-free bursts   -60.4 to -63.7 dB
with n_train >= 2
CORDIC rotation error against real arithmetic   1.40 to 1.50 angle LSB, worst of 4,000
output rotation error against real arithmetic   0.178 to 0.180 degrees, worst of 4,000
FFT against NumPy, full-scale tones             70.84 dB worst (N = 512)
FFT against NumPy, full-scale noise             67.51 dB worst (N = 512)
residual ratio of chain 0 against β/conj(α)     within 33 LSB (Q0.15) on every burst
                                                with image terms and n_train >= 2
reciprocal against real division, worst         1.73e-5 (bound 1.86e-5)
quotient beyond half an LSB, worst relative     2.08e-5 to 2.31e-5 (bound 3.05e-5)
==============================================  ==========================================

The bursts with null mirrors, which failed before the floor of one on G11' and
G22' entered the Equalizer section, now pass on every seed.

The float reference was run again on the dump of seed 1 (16-QAM, N = 128, two
chains, 35 dB). The model's EVM field gives -34.55 dB against -34.19 dB for the
float reference and -37.76 dB for the ideal receiver.

The float reference is run on the dump as

.. code-block:: text

   build/verif_b2/model_obj/Vtb_model_be +seed=1 +dump=build/verif_b2/burst_dump.txt
   python3 dv/scripts/float_rx.py build/verif_b2/burst_dump.txt --design-evm 23

Carrier loop and drift
----------------------

``fgr_be_pilot`` follows the Pilot section with its drift filter, slip decision
and carrier loop. Each data symbol with pilots is handled in the order of the
section: the prediction from the state of the previous symbol (with a whole
sample taken out at the symbol where a slip takes effect), the phase fit of the
pilots after the predicted ramp, the update of tau and rate, the slip decision and
the loop update. The phase is u_0 plus the mean of the relative angles through
the reciprocal R_P, so it never takes the fitted slope. The slope is fitted only
when D is not zero, and its error reaches the filter shifted down by the spread
weight w. A single pilot leaves the filter coasting on its rate. ``finish_symbol``
returns o_pc, the phase and the ramp of the updated tau, which eq applies to the
symbol's data tones. A symbol without pilots leaves the state untouched and counts
no symbol, as fgr_pilot sees no beat of it.

``configure(cfg, n_sym)`` takes CFG5, backoff, cp and the burst's n_sym. Until it
is called the loop and the slips are off and the filter runs with drift_shift 3,
so the self-tests above run the filter alone. The top-level model calls it for
every burst it accepts. The state starts at zero with every burst, because the
model keeps one back end per burst.

Every handled symbol d leaves one result: the correction (dphase and dinc, when
loop_en is set) and the slip decision. The front model reads them when it takes
the window of data symbol d + 3 and applies them as the cfo and sync sections
give it:

- The correction is taken when the burst's slot owns the NCO, a coarse load has
  happened and none is in progress (from the qualification until the load takes
  effect). It applies at the first sample time at or after wend + LOOP_LAG
  (8) of that window: the phase step turns that sample, and the trim reaches the
  increment from that sample on. A coarse load drops a pending correction.
- The slip is taken when the slot is the owner, still has windows and the net
  offset stays within backoff - cp to backoff. It moves the windows from data
  symbol d + 4 on by one sample, and the model keeps the offset with the burst,
  so the record's sample index and every later window follow it.
- A result that the back end has not produced when the window of d + 3 is taken
  is never released. The corrections of the last three data symbols have no such
  window. fgr_pilot sums those with loop_en set and sends the sum once after the
  last symbol's loop update, and cfo takes it under the same ownership rule at
  the next sample time. The slips of those symbols are never taken.

The CFO of a DONE record does not depend on what cfo applies. It is the burst's
last fine estimate (coarse + r) plus the dinc of every correction that pilot
sends for the burst, the summed one included, modulo 2^24. A correction that cfo
refuses therefore still counts, and a result that is late for its release does
not, because pilot never sends it.

The model keeps, per burst, the data symbols at which slips took effect and the
count of corrections applied, refused and late, for the loop tests.

Symbols without pilots
~~~~~~~~~~~~~~~~~~~~~~

When the schedule has no pilot entry, ``fgr_be_eq::plain_phase`` gives the
phase of each data symbol from the Pilot section's rule, with a slope of zero.
Its inputs come with every data window through ``data_increment``:

- inc_d is inc(wend) of the window, the increment that turns its image terms
- inc_fin is the burst's last fine estimate (coarse + r), or zero when cfo made
  none for the burst because its slot did not own the NCO
- cph is the burst's commit phase, zero until the commit has taken effect

cfo's o_cph is not seen at the ports, so the front model forms it from the CFO
section's commit phase rule. In the sample time at which the burst's commit takes
effect it takes D2 from the commit target and the wend of the burst's training
window 0, with r of that commit, and a coarse load that drops the commit leaves
cph at zero. The burst's plan clears both values in eq, and the model keeps them
with the burst. A symbol derotated before the commit has a = r, so it never
reads cph, and the hand-over of its window may come before or after the commit.

Top-level runs
~~~~~~~~~~~~~~

We ran these tests on seed 1 with the rules above. The back end matched the design
wherever the front model's samples did. The remaining mismatches come from the
front model, whose corrector w and fine estimate are one LSB off in some bursts
after the changes to fe, and from est's ratio and noise fields.

=====  ==========================  =============================================
build  test                        result
=====  ==========================  =============================================
large  cfo_step                    tag 257 (100 symbols) bit-exact, tag 256 differs
                                   with w of chain 3
large  case_n64_no_pilots          tags 261 to 263, whose w alone differs, have 1
                                   to 4 mismatched beats of 104, against 64 to 104
                                   with a zero phase, and the others differ with
                                   their fine estimate or w
large  case_n64_pilots_adjacent    every LLR beat matches, records differ in w
large  latency                     every LLR beat matches (527 clocks), the ratio
                                   of chain 2 differs
large  pilots_many                 tag 257 matches in every beat and correction,
                                   tag 256 differs after a fine estimate one LSB off
large  clock_ppm, burst_qam64,     differ after w or the fine estimate
       lms_drift
small  latency                     passes (307 clocks)
small  case_n64_pilots_adjacent    every LLR beat matches, records differ in w,
                                   ratio and the fine estimate
small  case_n64_no_pilots,         differ after w or the fine estimate
       pilots_many
=====  ==========================  =============================================

With the previous least-squares phase and without the drift weight, the same
cfo_step run gave 600 mismatched beats in tag 257. The model self-test passed
again on seeds 1 to 16 with these rules (128 of 128 bursts each, noise-free EVM
-60.4 to -63.7 dB). The rest of the test lists was not run.

Burst weights
-------------

``fgr_be_est`` computes the burst weights when the first training window of a
burst reaches it, before that window is accumulated. ``configure(len, limit)``
gives it N + cp and img_cfo_limit of the active bank, and ``start_burst`` calls
it after ``start``. The increment inc_b comes from the front model, which keeps
the increment of every coarse load per slot as est stores it, zero from reset, and
sets ``est.burst_inc`` to the value of the burst's slot when it hands over training
window 0. The image switch then follows from D and img_cfo_limit, and the
increment and limit that ``finish`` still receives are not used.

The Estimation section takes inc_b in the clock of the first accepted training
tone, which the model cannot see. A coarse load between the hand-over of window 0
and that tone would change the value only if it were for the burst's own slot,
which needs a second burst on that slot, so the model ignores it.

Every unit value, gain and angle is formed as the section gives it, with the CORDIC
vectoring (magnitude and angle) written out in ``fgr_be_est`` next to the library's
rotation. The algebra of the weights was checked apart from the model with a
short NumPy script, not committed: for n_train of 2 to 4 and CFOs from -200 to
200 kHz the section's split into g_t·Gc, b_t and a_t gives the LS weights
(n_train - S·conj(u_t))/D and (n_train·conj(u_t) - conj(S))/D to within
3·10^-15, and D vanishes at 62.5 and 187.5 kHz for N = 64 and cp = 16.

With these weights the model self-test passed again on seeds 1 to 16 (128 of 128
bursts each). Its bursts have no CFO, so inc_b is zero there and only the fixed
table is exercised. The rotation itself is checked at the top level, where
``iq_cfo``, ``iq_cfo_wide`` and ``burst_rand`` match the design bit for bit at
CFOs up to ±200 kHz.

Increment and noise of the record
---------------------------------

The front model keeps the increment of every sample time, inc(s) of the CFO
section, and gives each data window inc(wend) through ``data_increment`` before
its ``push_window``. eq turns the image terms of data symbol s with that
increment, so the symbol keeps the increment that derotated it even when the next
burst's coarse load, a commit or a pilot correction comes before its admission.
est's image switch comes from the burst weights above.

The noise field of a DONE record is est's whole-burst noise from ``finish_burst``,
and chains outside chain_mask carry zero. ctl holds a DONE record until est's
pulse has arrived, and releases it with zero noise only when the watchdog expires
first. The model places no record in time, so the wait shows only in the noise
value. The front model frees a slot four symbol periods after it admits the
burst's last window, at the latency budget's bound for the FFT. est's pulse comes
at most 64 clocks (16 sample times) after that bound, so the wait never moves a
bank swap of the model. A DONE record with zero noise always differs from the
model.

Noise scales
------------

``fgr_be_est`` forms the training noise with its scale x(c) from 0 to 3, as the
Estimation section gives it, and limits the quotient to 1..65535. The chain's
``texp`` is E(c) + x(c), and eq takes it for the alignment of the data symbols.
Every read-out of the LS and the wanted-only form shifts by sh(c) + x(c), while
the pair moments keep sh(c). At high SNR x(c) is zero, so only bursts whose
training noise would pass 65535 see a change.

The whole-burst noise is the record field b·2^14 + m, with its scale b from 0 to
3 and m limited to 1..16383. It is at exponent E(c), without x(c). The scoreboard
compares the field bit for bit. Tests that measure the noise, or compare it with
the training noise or with another burst, decode it first:

=================================  ===============================================
function                           value
=================================  ===============================================
``fgr_be_est::record_noise(f)``    m·4^b of a record field f
``train_noise(c)``                 noise(c)·4^x(c), the training noise at E(c)
=================================  ===============================================

Both are in units of 16 squared mantissa units at exponent E(c), so their ratio
is the ratio of the two variances. ``noise_minmap`` and ``dc_hold_noise`` take
their ratios this way. ``noise_7db`` runs a QPSK burst at 7 dB on one chain (N 64,
cp 16, n_train 4, eight data symbols) and checks that the record noise is neither
zero nor saturated and that the mean size of its LLRs lies within 1.5 dB of
a·SNR·E|x| for the tone's true SNR. ``+snr_db`` and ``+chain_mask`` change its
burst for diagnosis.

The LLR check rests on the training noise of one burst, which comes from 48 null
tones and so has a spread of about 0.6 dB. On seeds 1 to 5 of the large build the
mean LLR size lay 1.23, 0.26, 0.30, 0.04 and -1.58 dB from the expected value,
and seed 5 fails the 1.5 dB limit with a training noise 1.0 dB above its own
whole-burst noise. The lists run seed 1.

Runs on the design with the noise scale (seed 1 unless given), each with every
LLR beat and record field equal to the model:

=========================================  =====  =========================================
run                                        build  result
=========================================  =====  =========================================
``noise_7db``                              both   x(c) = 1, record 0x9924 (small),
                                                  0x9925 (large), LLR size +1.23 dB
``noise_7db`` at 13 dB                     large  x(c) = 0, record 0x5963 (b = 1), +1.16 dB
``noise_7db`` at 3, 1 and 0 dB             large  x(c) = 1, record scale b = 2, LLR size
                                                  +1.07, +1.16 and +0.36 dB
``noise_7db`` with four chains             large  x(c) = 1 on every chain, +0.43 dB
``noise_7db`` at -1 and -2 dB              large  TIMEOUT as the model predicts, so the
                                                  test fails its DONE check
``case_n128_cp20_low_snr``                 small  pass
``noise_minmap``                           large  pass, fields below 16384 (b = 0)
``dc_hold_noise``                          both   pass, mean 0.42 dB (small), -0.08 dB
                                                  (large), as before the change
``burst_qam64``                            large  pass
=========================================  =====  =========================================

At -1 dB per sample and below the burst is not found, so the top-level tests
reach x(c) = 0 and 1 and the record scales b = 0 to 2. Larger scales are left to
``make test TEST=est``. The model self-test passed again on seeds 1 to 4.

The whole lists (``make test BUILD=small`` and ``make test BUILD=large``) gave 92
and 93 passes with no new failure. The failures were those of the known-failures
list, each for its listed reason, except ``iq_cfo`` (large build), which passed
with 45.1 dB in the fit over every data symbol (chain 2 at -20 kHz).

Hold and freeze of the front end
--------------------------------

fe samples ``i_hold`` and ``i_iq_freeze`` per beat at issue, so the front model
keeps both as intervals of beat clocks (4·sidx + chain) and applies them to every
beat of every chain. The DC estimate carries a hold edge into every later sample
time, so the edges must be exact to the beat:

- A taken trigger starts both at beat clock 4·n + NUM_CHAINS + 20, with n the
  trigger's sample time, and a rejection ends them at the same distance from the
  rejection.
- A gain step at sample time m that aborts a running burst ends the hold at beat
  clock 4·m - 1, which is chain 3 of sample time m - 1 in the large build. The
  model decides a burst's outcome after it has issued the sample time, so it looks
  for such a step three sample times ahead and ends the hold before fe or det
  sees those clocks.
- det takes ``i_hold`` for sample time n two clocks after the first beat of n is
  on its input, which is beat clock 4·n + 14, and the model holds the idle floors
  by the same intervals.
- The hold of a burst that ends otherwise falls at the clocks the control section
  gives for its last data window, signal loss, saturation or firmware end.

The control section releases a DONE burst's freeze in the second clock after the
later of its ``i_evm_vld`` and its last LLR beat at ctl. Those clocks follow
from the FFT's drain, the eq walk with its pilot wait and demap, for which the
datapath sections give bounds, not exact clocks, so the model cannot place the
release exactly. It releases the freeze at the sum of the latency budget's steps
after the last window, and an ended burst two symbol periods after its end.
Between the model's release and the design's, the applied w of a beat differs
only when wa has moved by an LSB since the freeze began. The difference then
shows only if such beats reach a detection or a window. In ``burst_rand_s7``
(large build) the model releases the freeze of the aborted first burst 133
sample times after the design and that of the last burst, which is DONE, 7
sample times before it, both on noise, and no field differs.

Top-level comparison
--------------------

The top-level tests compare every LLR beat and record field with this model
through the top-level testbench. With ``+trace_events`` the testbench also prints
cfo's ``o_tph`` events and the first and last tone of every training symbol on
fft's tone stream, each with its clock, and ``+trace_tones`` prints every training
tone. These lines probe the design's internal signals for diagnosis only, and no
expected value is taken from them.

In ``burst_qam16`` (N = 64, cp = 16, n_train = 2, seed 1) the trace shows that the
phase of training symbol 1 reaches est 18 clocks after that symbol's first tone, in
both builds. The first 18 tones of fft's bit-reversed stream (the multiples of 4,
then tones 2 and 34) are therefore rotated by the cleared phase of zero, while the
Estimation section requires the phase to be in place before the symbol's first tone.
This is why the most mismatched tones were multiples of 4. The diagnosis plusarg
``+diag_late_tph=K`` makes the model rotate the first K tones of every later
training symbol by zero. With K = 18 every LLR beat and record field of
``burst_qam16`` in the large build equals the design, and in the small build only
the beats and fields that follow from a one-LSB difference in w remain. The model
itself follows the sections, so the plusarg is never set in the lists.

Early decision of the timing search
-----------------------------------

The front model in ``dv/tb/fgr_model.svh`` decides the early window as the early
decision of the sync notes (Search) gives it. At the end of every sample time
L + 65 with L from L1 - 23 to L1 - 1 it forms P, sp and ΣM over the starts
L1 - 63 to L and applies step 2 as ``4·n·P > r·ΣM`` with n = L - L1 + 64. P0, R and
Q(sp) are those of the full window, and coherence reads ``3·P > 2·Q(sp)`` there
instead of ``2·P > Q(sp)``. The early window is taken at the first such L at which it
is good and ``sp <= L - min(cp, 16)``. The report then comes at U = L + 65,
and steps 3 to 5, the guard and the last path use that L, so l is searched from sp
to L. When no L before L1 qualifies, the decision at L1 and the late window run as
before, and the third choice keeps the values of the decision at L1.

The early guard now trips at ``2·M(s) >= 3·P``, as the guard table of the Search
section gives it. The model used ``4·M(s) >= 5·P`` before.

The tests read these fields of ``fgr_model_burst``:

==================  ==============================================================
field               value
==================  ==============================================================
``l_taken``         last start L read by the step that decided the search: L1 - 23
                    to L1 for an early take, L2 for the later choices and for a
                    failed search, -1 before the decision
``l_end``           L1 when the early window is taken at any L, L2 otherwise
``u_tim``           sample time U = l_taken + 65 of the report
``early_sp``,       P and sp of the taken early window (over L1 - 63 to L), or of
``early_peak``      the decision at L1 when no earlier L was taken
``early_usable``,   passed step 2 and clear, and coherent, for the same window
``early_coherent``
==================  ==============================================================

We ran both lists on the design with the early decision (seed 1). Outside the
known-failures list every LLR beat and record field matched the model. The listed
tests failed with their listed lines, except ``latency_one_train``, which now passes.

======================================  ==================================================
run                                     result
======================================  ==================================================
``make test BUILD=large``               132 passed, 7 listed failures as listed, and
                                        ``latency_one_train`` passes while it is listed
``make test BUILD=small``               122 passed, 5 listed failures as listed
``latency_one_train``, large build      data symbol 0 in 516 clocks (default map) and 543
                                        (full map), with A 3 and 8 samples late
======================================  ==================================================

The same model against the design that decides at L1 only differed in
``sat_span`` (large build) and ``timing_truncated_next`` (both builds), because the
report, the saturation count and the arming of the next head come earlier. A display
of the early guard, which the model does not keep, showed that no guard start in
either list reached a metric between 5/4 and 3/2 of P, so no top-level test tells
the old trip level from the new one. The same display counted the searches, the
testbench's own probe runs of the model included. The early window was taken before
L1 in 669 of them in the large build and 430 in the small one, at L1 in 8 and 9, and
not at L1 in 53 and 43.

Repeated peaks in the timing search
-----------------------------------

The front model turns a window down as repeated exactly as the sync notes (Search)
state it. ``window_repeat`` forms R as the largest metric over the three starts
around sp - (N + cp), and also around sp - 2·(N + cp) when the burst's plan has three
or more training symbols. The wide repeat Rw is formed in the same way over the five
starts from two before to two after each of those points. Both are formed at every
N. A start before A or before the first sample time of the scene reads 0, as a read
of the metric ring before r does, and with one training symbol both are 0. The early
window also forms S0, the sum of M(s) over L1 - 127 to L1 - 64, and uses the same S0
at every decision point. ``window_repeated`` then applies the two rules:

- late window: ``3·R >= 2·P`` or ``4·Rw >= 3·P``
- early window: ``R >= P``, or ``256·R > r·S0`` together with ``3·R >= 2·P`` at
  N = 64 and ``5·R >= 4·P`` at N >= 128

A window is clear when ``4·P0 < 5·P`` and it is not repeated. The choice order, the
decision points, the guards and the result clocks are unchanged, so a search that
none of the choices passes still ends in ``timing_failed`` at the usual sample time.
The model does not keep a ring of its own, because it holds every metric of the
scene, and the notes size the ring for every start that the repeat reads.

We ran these tests with seed 1 on the design with the repeated test (``make test
BUILD=large|small TEST=<test>``). Every LLR beat and record field matched the model,
and the outcomes were those of the revision before it, except as noted below. The
times are the walltimes of the simulation alone.

=============================  =================================  =================================
test                           make test BUILD=large              make test BUILD=small
=============================  =================================  =================================
timing_late_start              passes, 7.4 s                      passes, 6.9 s
detect_6db                     passes, 40 of 40 found, 5.0 s      listed failure as listed, 4.9 s
timing_rayleigh_latency        passes, 4.7 s                      1 burst above the EVM limit as
                                                                  before (not listed), 4.9 s
latency                        passes, 511 clocks, 0.5 s          passes, 307 clocks, 0.3 s
latency_det_offset             passes, 118 s                      passes, 70 s
timing_late_latency            passes, 6.7 s                      2 bursts above the EVM limit as
                                                                  before (not listed), 3.7 s
timing_far_early_decide        passes, 34 s                       passes, 26 s
timing_second_path             listed failure as listed, 112 s    listed failure as listed, 101 s
=============================  =================================  =================================

Only ``timing_late_start`` changed. The repeated test turned training symbol 1 down
in all 3 bursts that took it before, in both builds. ``timing_rayleigh_latency`` and
``timing_late_latency`` are in the large list only, and their one-chain runs miss the
EVM limit of -20 dB on both revisions.

Rebuilt arithmetic
------------------

The model follows four arithmetic changes of the area rebuild: the library
reciprocal and its saturating quotient, est's smoothed image ratio through that
reciprocal with T of the LS read-out limited to 18 bits, eq's solve on the
reciprocal with 18-bit Gram terms and adjoint products, and eq's turn of the
data outputs through the 1024-step table. The iterative divider and CORDIC, and
the CORDIC with several micro-rotations per stage, give the results of the
pipelined blocks, so the model has nothing for them.

Each change was run against its own unit's rebuilt RTL before the units were
merged, with only that unit's model change applied, because the change of one
unit mismatches the RTL of another that does not have it yet. Every LLR beat and
record field matched in these runs (seed 1):

========================  ========================================  =======
rebuilt unit              top-level tests                           build
========================  ========================================  =======
est                       burst_rand, burst_qam256, fade_pair,      small
                          iq_cfo, iq_sweep, mirror_null,
                          mirror_pilot, noise_minmap
est                       burst_rand, iq_sweep                      large
eq solve                  burst_rand, burst_qam256, fade_pair,      small
                          iq_sweep, latency, lms_drift,
                          mirror_null, mirror_pilot, noise_minmap
eq solve                  burst_rand                                large
eq data pass              burst_rand, burst_qam256, fade_pair,      small
                          iq_cfo, latency, lms_drift, mirror_null,
                          mirror_pilot, pilots_many
library, cfo              burst_rand, cfo_edge, iq_cfo, stf8_cfo    small
========================  ========================================  =======

The eq data pass was not run in the large build here, and the library changes
only in the small build, because the shared machine allowed one build at a
time.

We then merged the four rebuilt branches with every model change and ran the
merged design. ``burst_rand``, ``fade_pair``, ``iq_sweep``, ``latency``,
``lms_drift`` and ``mirror_null`` matched in the small build (latency 305
clocks), and ``burst_rand``, ``iq_sweep``, ``latency``, ``lms_drift`` and
``mirror_null`` in the large build (latency 525 clocks). The rest of the lists
was not run on the merged design.

Detector qualification and arming
---------------------------------

``fgr_model_det`` in ``dv/tb/fgr_model_fe.svh`` follows the States and events
section of the det notes. Besides R, the lag-8 parts, S, A, K and B, it keeps over
the stretch the lag-16 sums R1 to R3, the lag-4 sums M1 to M3 and the lag-6 sums N1
to N3 of the three 16-sample parts, and A1, the number of sample times above
threshold in the first part. The lag-6 product of a chain pairs x_c(n) with
x_c(n-6) from the same delay line as the other lags.

A part is clean when none of its sample times n has a blanked beat of an enabled
chain at any of n-6 to n. The model takes that from the count of sample times since
the last blanked one, which must be above 6 at every sample time of the part. With
C the clean parts, the stretch is not CW at short lags when

``7·mag8(RC) > 8·Σ (mag8(M_i) + mag8(N_i))``

with RC the sum of R_i and the sum over the same parts i in C, and
``mag8(v) = max(a, a - (a >> 3) + (b >> 1))`` over the larger and smaller component
magnitudes a and b. When no part is clean the rule over the whole stretch,
``5·mag(R) > 8·mag(M1 + M2 + M3)``, applies instead.

The plateau allows R2 + R3 when A1 is 8 or more and R1 as well when A1 is 16 and
``16·mag(R) >= 15·(mag(R1) + mag(R2 + R3))``, that is when R1 points the way R2 + R3
does. With a blanked beat in the stretch (B) R16 takes the plateau's choice. Otherwise
the model keeps P at the trigger and at the ends of the three parts and tests each part
by its deficit ``Y_i - 2·magc(R_i)`` against the scaled power of its two windows and the
floor at the trigger, as det.rst gives them, and R16 takes the parts that the plateau
allows and that are coherent with every later part, leaves out R2 after a foreign part
1, and takes R3 alone when part 3 is not coherent. The source is shifted right by the
smallest amount that makes both components fit in 24 bits. R over the whole stretch enters the
lag-16 rule.

The model's ``armed(n)`` holds when ctl searches for the head (no acquisition, the
head posted, its bank active, a slot free, n from window_start to the end of the
grace and not before the re-arm point of a failed search) and

``(n - DET_LAG - window_start) mod 2^32 < window_len``

with DET_LAG = 32. det is therefore armed from window_start + 32 to
window_start + window_len + 31, never in the first 32 sample times of the window
and never in the last 48 of the grace. ``on_trigger`` takes every trigger that det gives while armed.
It still checks the estimated start against the window, and that check now always
holds.

We ran these tests with seed 1 on the design with the detector and arming rules
above, by ``make test BUILD=large|small TEST=<test>``. Every record and LLR beat
matched the model, and every test passed in both builds, except ``detect_6db`` (39
of 40 bursts in the small build) and ``back_to_back_near`` (tag 263 in the small
build), which failed with their lines of the known-failures list.

==========================================================  ===================================
tests                                                       result, large and small
==========================================================  ===================================
``cw_pair``, ``cw_pair_change``, ``cw_pair_both``,          no qualification
``cw_dc``, ``cw_step_down``, ``cw_step_deep``,
``cw_hopping``
``false_detect``, ``false_tones`` (100,000 samples each)    no false detection
``detect_6db``                                              40 of 40 (large), 39 of 40 (small)
``cfo_edge``, ``stf8_cfo``                                  pass
``cw_before_burst``, ``window_edge``, ``timeout``,          pass, apart from the listed
``back_to_back``, ``back_to_back_near``,                    ``back_to_back_near`` of the small
``after_foreign_near``, ``abort_both_slots``,               build
``timing_truncated_next``, ``timing_arm_mid``
==========================================================  ===================================

In ``cw_before_burst`` det now triggers on the tone at window_start + 32, the first
armed sample time, where the model places the trigger too.

Gaps in the specification
-------------------------

These are the places where the sections are silent, ambiguous or in conflict.
The model follows the reading given here.

- The Estimation section now says that training which arrives while est is busy
  with the previous burst is lost and the plan discarded. The model works per
  burst without timing, so it cannot predict that case and assumes it never
  happens.
- The butterfly of the FFT section outputs "their difference" of the stored
  sample and the input. The model takes stored minus input, as in the usual
  decimation-in-frequency stage.
- The MMSE bias removal is not built, so the model does not have it.
- est takes the null tones of every data window that sync hands over into the
  whole-burst noise, also of a window that ctl then drops at the equalizer, and the
  model does the same. Only a DONE record carries that noise, and a DONE burst has
  every data window admitted, so the reading shows in no record.
- The Pilot section keeps a slip pending "until that symbol has been handled".
  The model clears it at the prediction of that symbol, so the decision after the
  same symbol's update may slip again.
- The EVM field is the mean error power in u0.16. At -35 dB one LSB is 0.2 dB
  and at -40 dB it is 0.7 dB, which uses much of the requirement's 1.0 dB margin
  against the reference at the high end of the SNR range.
- The output exponent of the FFT section leaves the mantissa about a bit short
  at N = 512. Full-scale tones off a bin centre reach 70.8 dB, just above the
  requirement, and noise-like windows 67.5 dB.
