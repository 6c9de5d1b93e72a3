Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it
and worked only from the requirements and the plan. Each finding below has its
failing case, the fix that is now in the architecture and the test or run that
covers it. A covering test that does not exist yet is marked "not written".

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The mirror model fails after the derotator at any real CFO. At 100 kHz and
       N = 64 the residual image is 0.64 tone off its mirror and turns by 5 rad per
       symbol, so the cover LS image column matches only at training time and the
       mirror stage makes rejection 2.2 dB worse than no mirror stage.
     - high
     - The time-domain corrector before the derotator carries the image rejection
       at any CFO. est's LS weights include the rotation between training
       symbols, and est zeroes the image columns unless the training system is
       as well conditioned as ``img_cfo_limit`` asks (about 5 kHz at N = 64 by
       default). eq turns the image terms by the known rotation on every data
       symbol.
     - ``fe`` unit test (rejection per chain); ``eq`` unit test (turned image
       terms); ``est`` unit test (rotated weights, ill-conditioned increments);
       ``iq_cfo`` at 0, ±20 and ±50 kHz; ``iq_cfo_wide`` at ±100 to ±200 kHz;
       ``iq_sweep`` with ``+cfo_hz`` at 0, ±100 and ±200 kHz, run outside the
       test lists
   * - DR-2
     - Coarse CFO is ambiguous at ±625 kHz, because R16 has angle ±π for both
       signs. About half of the bursts are derotated 1.25 MHz off and time out.
     - high
     - cfo compares the energy in the STF's empty bins under the two candidates
       before the NCO load.
     - ``cfo`` unit test at +625 and -625 kHz; ``cfo_edge``
   * - DR-3
     - The coarse CFO reached the NCO after the STF, so the first LTF prefix
       samples were not derotated. That biases the fine CFO by 9 to 21 kHz and
       puts a false -24 dB image column into the LS.
     - high
     - R16 is formed from the 48 sample times after the trigger (from their last
       32 or 16 when the trigger comes early in the STF) and the NCO is loaded
       within 24 more, before the STF ends for stf_reps = 8. The fine
       estimate uses only samples derotated after the load.
     - ``cfo`` unit test (load time); ``stf8_cfo``
   * - DR-4
     - Holding a symbol's LLRs until it was complete added the beat drain to the
       latency (611 clocks against 576), while streaming early let an abort leave
       a partial symbol.
     - high
     - Cut-through streaming with room for the whole symbol reserved when it enters
       the eq pass. A symbol that has entered is always finished.
     - ``latency``; ``abort_mid`` and ``flush_mid`` (count checks)
   * - DR-5
     - Truncation was decided after the symbols it should drop had left. With B's
       preamble 8 samples before A's last window closes, A reported DONE with B's
       STF demapped as data.
     - high
     - det reports a trigger at once and resolves it within Q. While a trigger is
       pending no symbol whose window ends after its estimated start enters the eq
       pass.
     - ``truncated``; ``ctl`` unit test (preamble 8 samples inside the last
       window)
   * - DR-6
     - A commit was not ordered against the queue, so a descriptor queued before
       it could run with the new numerology.
     - high
     - Two banks. The commit builds the inactive bank's schedule in the background
       and the banks swap when the first descriptor posted after it reaches the
       head and the previous burst has drained.
     - ``ctl`` unit test (commit and bank swap with queued descriptors);
       ``commit_queued``
   * - DR-7
     - A window that closes during qualification lost its burst or gave it to the
       next descriptor.
     - high
     - Window membership is decided by the trigger's estimated start, and the head
       stays in search after its window end (see the second review, case R-4).
     - ``window_edge``
   * - DR-8
     - Burst A's pilot loop corrected the shared NCO, or slipped the window, while
       burst B was in training.
     - high
     - NCO corrections and slips carry the burst slot. The coarse load takes
       ownership and cfo and sync drop requests from other slots.
     - ``cfo`` and ``sync`` unit tests (slot ownership); ``back_to_back``;
       ``dr8_residual`` (5 kHz residual and a clock offset on A)
   * - DR-9
     - Smoothing per-pair image ratios let a faded tone spoil its neighbours.
     - high
     - Smooth the numerator and denominator moments, then one saturating divide.
     - ``est`` unit test (a pair faded on every chain, at pair 12 and pair 1);
       ``fade_pair``
   * - DR-10
     - The small build's LLR buffer was below one 512-point 256-QAM symbol, so
       backpressure of 600 clocks aborted a 128-point burst.
     - high
     - 512 × 48 in both builds.
     - ``backpressure`` in the small build
   * - DR-11
     - Some legal tone maps had no source for the noise variance.
     - medium
     - Noise from every null tone, DC and N/2 included. A commit with fewer than
       four null tones is refused with PSLVERR.
     - ``ctl`` unit test and ``reg_access`` (commit refusal); ``est`` unit test
       and ``noise_minmap`` (the smallest map)
   * - DR-12
     - The latency table counted 32 eq entries at N = 64 instead of 33.
     - low
     - Budget corrected to 556 against 576 clocks, now 557 with the register after
       eq's tone buffer.
     - ``latency``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-1
     - With the image rotation folded into the LS weights, N = 64, cp = 16,
       n_train = 2 and 187.5 kHz turn the image by π per symbol, which with the
       cover makes the 2x2 weight system singular. Zeroing the image columns
       alone does not help, since the wanted weights come from the same inverse.
     - high
     - Whenever est zeroes the image columns it uses wanted-only weights
       (1/n_train each). The weights do not include the rotation yet, so the
       system is never singular.
     - ``est`` unit test at 62.5 and 187.5 kHz
   * - R-2
     - The blind corrector starts from w = 0 after reset and adapted towards 0 on
       noise during idle gaps, so the first burst after reset, or after a long gap,
       at 200 kHz falls far short of 45 dB of rejection.
     - high
     - Moments are updated only on signal above the tracked floor. An estimate of
       each chain's imbalance from the training symbols is not built.
     - ``first_burst_cfo`` (listed as a known issue)
   * - R-3
     - A 6 dB AGC step between training symbols gives LS a wrong wanted term and a
       false image term, and the burst ended DONE with wrong LLRs.
     - high
     - A gain change on an enabled chain from the first training window to the
       last data window ends the burst as ABORTED with cause GAIN_STEP and that
       sample index.
     - ``gain_step``
   * - R-4
     - A preamble starting 5 samples before its window end triggers after the
       window end. No trigger was pending at the end, so the head timed out, and
       the next descriptor had to refuse the event.
     - high
     - After every window end the head stays in search for DET_LAG + DET_Q sample
       times, and only estimated starts inside the window are taken.
     - ``window_edge``
   * - R-5
     - A complete burst followed closely by the next preamble was reported
       TRUNCATED because its record had not been sent yet, which under TREADY
       backpressure happens at any gap.
     - medium
     - TRUNCATED only when the new preamble's estimated start precedes the end of
       the burst's last data window. Otherwise the burst ends DONE.
     - ``back_to_back``; ``ctl`` unit test (preamble right after the last
       window gives DONE)

Review of the area rebuild
--------------------------

The area rules (the architecture's section on area and sharing) changed the
architecture after the first synthesis, so they were reviewed in the same way
against the budgets and the rest of the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-13
     - Sharing the back end at two clocks per beat in the large build, data pass
       and LMS on the same multipliers, stretches the data pass to about 4N
       clocks. The latency becomes 9N + 112 clocks (688 against 576 at N = 64,
       4,720 against 4,160 at N = 512), and at cp = 8 eq still reads a
       tone-buffer half when the FFT starts writing it.
     - high
     - The large build keeps one beat per clock in the data pass with the LMS on
       its own multipliers. Only the small build shares, at four clocks per beat
       (4N + 108 against 8(N + cp)). A queue ahead of rotate-and-slice absorbs
       the pilot turnaround.
     - ``latency_sweep`` (every N, cp of 8 and N/4, one and four chains, both
       builds, maps with many pilot entries, and a long burst at cp = 8 with no
       overrun)
   * - DR-14
     - est's smoothed image ratio needs 4(N/2 - 1) quotients per burst after
       training (1,240 at N = 64). An iterative divider of 2 bits per clock takes
       about 10 clocks each, far beyond the 4(N + cp) = 288 clocks from the last
       training tone to the first data pass at N = 64, cp = 8 (the figure was
       784 until R2-7 below). eq's determinant and scale
       reciprocals fail in the same way (about 950 clocks against 460).
     - high
     - A pipelined reciprocal (normalizing shift, table seed, one Newton step on
       18-bit products) in est and eq at one quotient per clock. Iterative
       dividers only for per-burst quotients.
     - ``latency_sweep`` (every data symbol at N = 64 to 2^FFT_LOG2_MAX, cp = 8,
       four chains, full map, with exact LLRs)
   * - DR-15
     - Per-tone pilot and image rotation on an iterative CORDIC needs two angles
       per entry, 16 to 20 clocks, against 1 to 4 clocks per entry in the data
       pass.
     - high
     - The iterative CORDIC gives only the phase and slope once per symbol.
       Per-tone phasors come from a phase accumulator and a quarter-wave sine
       table, or from stepping a phasor on the shared multipliers.
     - ``clock_ppm`` and ``cfo_step``, which run at N = 2^FFT_LOG2_MAX; ``eq``
       unit test with pilots at both band edges: not written
   * - DR-16
     - With est's multipliers shared four ways in the small build, est would take
       a quarter of the FFT's tone stream, which arrives at one tone per clock
       with no ready (about 1,024 products in 128 clocks at N = 128).
     - high
     - est's per-tone input stays at one tone per clock in both builds. Only the
       work after training (smoothing, ratio, noise) is shared.
     - the small build's top-level training tests with exact estimates
       (``burst_rand``, ``iq_sweep``, ``noise_minmap``)
   * - DR-17
     - A template behind one registered read port breaks sync's correlator, which
       uses all 64 taps every clock. At N = 512 est's tone-map reads for burst B's
       training and eq's reads for burst A's last data pass can also meet in one
       clock.
     - high
     - The template (two banks of 64 two-bit taps) stays in flops. The tone map
       has one reader (est) and the pair schedule one (eq), whose entry carries
       k, its mirror, both kinds and both pilot values.
     - ``back_to_back_512`` (B's training during A's last data symbols at
       N = 2^FFT_LOG2_MAX, exact LLRs and estimates)

The changes to the datapath document for the rebuild were then
reviewed in the same way, from the requirements and the documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - Large build, N = 64, cp = 8, four chains, LMS on. A symbol that updates W
       and walks many pilot entries makes a pilot pass and then a data pass, so
       every pilot entry costs four more clocks. From about 25 pilot entries on,
       every updating symbol misses 576 clocks (649 with a pilot in every pair).
     - high
     - The single walk is the normal mode, with an output queue ahead of the
       rotation that holds every output of the pilot entries of any map. The
       LMS delay memory and update queue hold every entry of the largest map,
       so no symbol walks its pilot entries twice, and the pilots of an
       updating symbol are rotated after its last data tone.
     - ``latency_sweep`` (pilot-heavy maps); ``latency_pilots_half`` (a pilot
       in every pair at N = 128 to 512); ``eq`` unit test (31 pilot entries
       with and without the update)
   * - R2-2
     - The tone map in RAM has no reset, so a TMAP read in the first clock after
       reset returns the old word (X after power-up), and a burst posted before
       the first commit runs on a stale map.
     - high
     - A valid flop per tone-map word and bank, cleared by reset. A word whose
       flop is clear reads as a null tone, to est and to APB alike.
     - ``reset_tables``; ``ctl`` unit test (read in the first clock after a
       reset in mid-traffic)
   * - R2-3
     - The inactive bank's tone map had three readers while a commit is pending:
       the schedule build, firmware's TMAP reads and the commit check.
     - medium
     - The build reads each word once, a firmware read in its setup phase takes
       precedence and the build waits a clock, and the commit counts are kept in
       flops.
     - ``ctl`` unit test (TMAP reads during the build)
   * - R2-4
     - The commit counts were not tied to N. With fft_log2 = 6 and three null
       tones below 64, a count over the whole bank accepts the commit, and stale
       data tones above N - 1 make the LLR buffer's reservation leak until the
       second symbol aborts with OVERFLOW.
     - medium
     - Null and data counts per bank and per region of tones (0 to 63, 64 to
       127, 128 to 255, 256 to 511). The commit check and the data-tone count add
       the regions below the bank's own N.
     - ``commit_below_n``; ``ctl`` unit test
   * - R2-5
     - A scaled adjoint under one exponent kept only two or three bits of the
       small diagonal term on DC, N/2 and null-mirror entries. At 41 dB of
       post-combining SNR the output gain error is 9.8% RMS, and the full map's
       EVM is about 7 dB worse than the floating-point reference.
     - high
     - The adjoint products stay exact, and each component of M is cut to 18 bits
       with its own exponent before its product with the reciprocal.
     - ``eq`` unit test (every W, SH and scale word against an independent
       model, null-mirror pair at about 48 dB); ``mirror_null``; ``evm_float``
   * - R2-6
     - The scale quotient's shift runs up to 40 but a 4-bit shift field holds 15,
       so at low SNR the scale saturates about 16 times too high.
     - medium
     - The scale's saturating multiply takes a 6-bit shift.
     - ``eq`` unit test (scale words)
   * - R2-7
     - DR-14 gave 784 clocks from the last training tone to the first data pass
       at N = 64, cp = 8. The two are 4(N + cp) = 288 clocks apart, so per-burst
       work after the last chain's last tone has about 14 clocks of slack.
     - low
     - est forms its quotients per chain after each chain's own last tone. The
       figure in DR-14 is corrected here.
     - ``latency``; ``latency_sweep``
   * - R2-8
     - est's 45-bit iterative divider at two restoring steps in series per clock
       needs about 13.9 ns against 12.5 ns, from the divider slack of the last
       synthesis.
     - medium
     - The iterative divider compares the partial remainder with every multiple
       of the divisor in parallel, so one subtraction and a select are in series
       per clock.
     - ``div`` unit test; the slack of ``make synth`` on the rebuilt RTL (not run)

Review of the hold, loss, search and tail changes
-------------------------------------------------

The DC hold, the signal-loss rule against the held noise floors, the later end of
the timing search window and the summed correction of a burst's last three data
symbols changed the documented behaviour of fe, det, ctl, sync, pilot and cfo.
They were reviewed in the same way, from the requirements, the documents and the
top's ports. The eq image rotation with the carrier loop's steps was worked
through for a truncating preamble, a refused correction and a coarse load between
a window and its go, and no fault was found. Every test below failed when the
review was made. The fix column gives what was built afterwards, and the tests
that still fail are listed in ``dv/tests/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - det's floors rise again once det is back in search, by up to 3/4096 per
       sample, so a burst of 14,700 sample times lifts them to its own level
       (chain 0 from 75 to 36,133). B follows A with a gap of 8 samples,
       1 dB stronger, qualifies on those floors, and its Θ lies about 3 dB
       above its own energy. B ends TRUNCATED with cause LOST at its first data
       symbol. A is at 120 and B at 135 steps rms. At 400 steps rms the
       16-bit floors saturate at 65,535, which caps Θ, and B ends DONE. By the
       same arithmetic (not run), an equally strong B within about 14 samples is
       lost after an A of more than about 3,600 sample times at 15 dB SNR and
       9,800 at 35 dB.
     - high
     - Fixed. det keeps an idle floor per chain that does not update while
       ``o_hold`` is high, and only that floor feeds Θ (``doc/datapath/det.rst``,
       Idle floor). B's floor is 77 where it was 36,138, and B ends DONE.
     - ``loss_after_long`` (both builds)
   * - R3-2
     - An AGC step 12 samples into the STF blanks 16 samples, so det triggers
       about 50 samples into it and places the start about 18 samples late. The
       body of training symbol 0 then lies 10 samples before the search window's
       first start ``E - 24 + min(cp, 16)`` (N = 64, cp = 16), and the burst ends
       TIMEOUT with cause NO_TIMING. The AGC is free until the trigger, so a step
       in the STF is its normal case. Before the window was moved, its first start
       ``E - 32`` reached this body.
     - high
     - Fixed. When the late window fails the peak test and the early window
       passed it, the early window is taken (``doc/datapath/sync.rst``, Search).
       The burst ends DONE in both builds.
     - ``gain_step_stf`` (both builds)
   * - R3-3
     - Latency at N = 64, cp = 8, four chains, with the AGC step of R3-2. Window 0
       waits for the end of the search, and the latency is 4(L - T) + 445 clocks.
       Once the body is found, T = E - 26, and the early window's L = E + 23
       gives 641 clocks against 576 (the late window's E + 47 gives 737). The
       latency therefore depends on where det places the start. Even the early
       window is within 576 clocks only for starts placed at most one sample
       late, while det's qualifying triggers at 6 dB on one chain reach 20
       samples late.
     - medium
     - Not fixed. Window 0 could be taken as soon as the peak is known, or the
       search window placed from the plateau end rather than the trigger. With
       the fallback of R3-2 the burst is found and takes 671 to 735 clocks in the
       large build (307 in the small build).
     - ``latency_gain_step`` (both builds; fails in the large build)
   * - R3-4
     - An RF DC offset of (120, -90) steps ahead of the AGC gain and an AGC step
       of -6 dB 8 samples before the STF. The hold restores the estimate of 65 to
       128 samples before its start, which is the offset at the old gain, and
       keeps it for the whole burst. At 100 kHz the record's EVM is -13.3 dB
       against -40.4 dB (large build) and -34.4 dB (small build) for the same
       burst received 3,000 samples earlier at the old gain. Such a step before
       the trigger is the normal work of the AGC.
     - high
     - Partly fixed. A chain less than 2^dc_shift tracker updates past a gain
       step takes its estimate from a window of 46 samples over the short
       training (``doc/datapath/fe.rst``). The EVM after the step is -26.1 dB
       (large) and -25.0 dB (small), and the test still fails. Without the offset
       the step alone costs 3.5 to 6.4 dB, so its 1 dB margin cannot be met by a
       DC rule.
     - ``dc_agc_step`` (both builds)
   * - R3-5
     - chain_mask grows from 1 to 0xF at a bank swap 533 sample times before the
       next burst's STF, with a DC offset of (150, -110) steps on every chain. fe
       updates the estimate and its snapshots on enabled beats only, so the new
       chains start from their old estimates at the swap, and the hold keeps the
       one of about 450 samples after it, before the tracker has settled. At
       100 kHz the record's EVM is -32.9 dB against -38.6 dB for the same burst
       3,000 samples later. The model gives -21 dB and
       saturated noise for the new chains, and the two also differ on chain 0's
       noise and on both records' CFO, so the rule for chains enabled by a swap is
       not exact enough to model.
     - medium
     - Fixed for the DC estimate. The DC tracker, its snapshots and the hold run
       on every chain of the build, enabled or not. The EVM after the swap is
       -40.4 dB, and the test still fails because the corrector w and the noise
       of the newly enabled chains differ from the model, which is not traced.
     - ``dc_mask_swap`` (large build)
   * - R3-7
     - The AGC raises the gain by 12 dB 600 samples before a burst, and the
       transmitter stops after three of its eight data symbols. det's floors
       rise by at most 3/4096 per sample, so at the qualification they still
       lie about 10 dB below the noise at the new gain, and the noise after the
       stop stays above Θ. The burst ends DONE with 8 of 8 data symbols
       delivered, five of them demapped from noise, where TRUNCATED with cause
       LOST is required (``truncated_lost`` ends so without the step). An AGC
       that returns to a high gain after every burst leaves the rule this weak
       for about 1,900 samples per 6 dB of the step.
     - high
     - Fixed. det's idle floor restarts from its maximum at every blanked beat
       and falls onto the new noise. The burst ends TRUNCATED LOST with 3 of 8
       symbols delivered in both builds.
     - ``loss_after_gain_up`` (both builds)
   * - R3-6
     - ``back_to_back`` (large build): A's summed correction of its last three
       data symbols reaches cfo one sample before B qualifies. ctl credits a CFO
       measurement to the slot that most recently took a trigger, while cfo and
       the interface say that A's record carries every trim that cfo applied for
       A. The model places the correction from latency bounds after B's
       qualification, so the record's CFO differs by the trim.
     - high
     - Fixed. The record's CFO is the burst's last fine estimate plus every
       trim that fgr_pilot sends for the burst, each taken by its slot, whether
       cfo applies it or not (``doc/interface.rst``).
     - ``back_to_back`` (large build, listed before this review)

Review of the early-end, phase, detection and saturation changes
-----------------------------------------------------------------

The flush of fft and eq, est's handling of an ended burst and its noise scales,
the pilot phase and the phase of maps without pilots, fe's gated DC tracker, det's
three-part CW term and ctl's count of saturated samples before the timing report
changed the documented behaviour of every unit but demap. They were reviewed from
the requirements and the documents only, by a reviewer who had no part in the
changes. The fix column gives what was built after the review.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R4-1
     - N = 128, 256-QAM, 88 data tones, TREADY low. Data symbols 0 to 4 hold 440
       of the 512 LLR-buffer entries, and CTRL.abort lands after windows 5 and 6
       have ended. Symbol 5 finds 72 entries and is dropped, TREADY rises, and
       symbol 6, whose window also ends before the cut, is admitted. The record
       says 6 symbols delivered while the stream carries symbols 0 to 4 and 6, and
       eq and pilot number symbol 6 as symbol 5.
     - high
     - Fixed. A symbol of an ended burst that finds no room moves the cut to its
       window end, so every later symbol is dropped too. The record's sample
       index does not change.
     - ``ctl`` unit test; ``cut_no_room`` (large build)
   * - R4-2
     - det's three-part rule lets single-chain triggers at 6 dB qualify up to
       about 70 samples after the short training's start, which can put the body
       of training symbol 0 before the early search window and a later training
       symbol into the late one.
     - high
     - No change of det. The timing search now takes a peak only when it can be
       the body of training symbol 0 and otherwise ends without timing. The long
       run of the small build found 1,984 of 2,000 bursts, 1,983 of them with
       their timing inside the prefix (the other 26 samples early, as before the
       change).
     - ``sync`` unit test (late, mid-training and early starts);
       ``detect_6db`` with ``+bursts=2000``, run outside the test lists
   * - R4-3
     - N = 64, cp 16. The early window is taken, so the timing report comes about
       104 sample times after T. One chain saturates once every 10 sample times
       and sat_limit is 8. No symbol period holds more than 8 saturated samples,
       but the count from T to the report holds 10 and the burst ends SATURATED.
     - medium
     - Fixed. The count before the report starts at the latest of T,
       SAMPLE_CNT - (N + cp - 1) and SAMPLE_CNT - 254.
     - ``ctl`` unit test; ``sat_span`` (both builds)
   * - R4-4
     - Burst A's last window ends at w and a stronger burst B starts at w + 1,
       while A's hold lasts until its last window reaches the sequencer about six
       sample times later. Every chain saturates at w + 1 to w + 5, so A ends
       SATURATED with all its symbols and without its measurements.
     - medium
     - Not fixed. The sequencer learns a window's end only when the window
       arrives, and the interface states the rule (Bursts and errors).
     - none
   * - R4-5
     - A burst is TRUNCATED at C and its last symbol before C gets its go after
       C + 16. The control section released the freeze at C + 16, before the
       answer, while the interface makes the record ready only once the beats
       are written.
     - low
     - Fixed in the control section: the freeze falls in the first clock in which
       SAMPLE_CNT has reached C + 16, every request before C is answered and the
       admitted beats are written, as the design does.
     - ``ctl`` unit test
   * - R4-6
     - Firmware commits img_cfo_limit = 0. The configuration table gives 0x1000 as
       the least value, but the commit accepts the bank.
     - low
     - The interface now says that the commit does not check the field and that
       the limit is firmware's to keep.
     - none
   * - R4-7
     - fft's flush section said that queued windows of a flushed slot are dropped
       without holding back the reader, and also that each of them delays the
       other slot's window by a clock.
     - low
     - The section now gives one rule: they are discarded one per clock at the
       head of the queue.
     - ``fft`` unit test

Review of the detector's offset blocker and power term and the timing guard
---------------------------------------------------------------------------

det's offset blocker and its power term W, and sync's strong test, order of
choices and guard after the late window, were reviewed from the documents and the
RTL by a reviewer who had no part in them. Each case was run in a copy of the
design with the test's step position, size and numerology made plusargs. R5-2 to
R5-4 are fixed and R5-1 in part, and the table names the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R5-1
     - One burst at 40 dB, stf_reps 10, blank_len 16, and an AGC step of 6 dB
       down 26 to 34 samples into the STF, between det's trigger and the end of
       its stretch. P(t) - P(t+48) holds the stronger samples before the step, so
       W rejects the first stretch, and det triggers again 49 sample times later
       and places A that much late. At N = 64, cp = 16 the burst ends DONE with
       its timing one training symbol late and an EVM of 0 dB (both builds), and
       at N = 128 TIMEOUT with NO_TIMING. With 128·S in place of 64·W the same
       input qualifies on the first trigger and is received at -33 dB.
     - high
     - Fixed in part. W is 2·S when a beat of an enabled chain is blanked in
       t - 15 to t + 48. With blanking of 16 or more no lag-16 product spans the
       step. In the large build's top-level case at N = 128 with four chains the
       first stretch of a step at 26 samples is still rejected, now by the lag-8
       term, and the burst ends TIMEOUT with NO_TIMING (listed in the known
       issues).
     - ``det`` unit test (gain step 26 to 34 samples into the STF, both builds);
       ``stf_gain_down`` (both builds, fails in the large build)
   * - R5-2
     - As R5-1 but a step of 3 dB at 24 or 28 samples into the STF, with or
       without W. A lands 49 samples late and the body lies at E - 38, ahead of
       the early window. The late window takes training symbol 1 at 0.80 of the
       body's peak in the prior, which the prior test allows, and the repeat test
       reads M(sp - N - cp) one start before the body's own peak (302 against
       2664). The early peak is not coherent, and the guard passes. The burst ends
       DONE with T 80 samples late and an EVM of 0 dB.
     - high
     - Fixed. At N = 64 the repeat term is the largest M over sp - N - cp - 1 to
       sp - N - cp + 1, so the body's own peak turns training symbol 1 down.
     - ``sync`` unit test (``repeat_offset``), both builds; ``timing_step_late``
       and ``timing_late_swap``
   * - R5-3
     - det's section gave the top-level runs against a model that still followed
       128·S without the blocker, with four tests marked as differing.
     - low
     - Fixed. The section gives the runs against the model that follows it, in
       which those tests pass.
     - ``cfo_step``, ``cfo_edge``, ``stf8_cfo``, ``cw_burst`` (both builds)
   * - R5-4
     - sync's side of R5-1 at N = 64, cp = 16: with A 49 samples late the late
       window takes training symbol 1 and the burst ends DONE one training symbol
       late.
     - high
     - Fixed in sync by the repeat term of R5-2 when training symbol 1 peaks
       within one start of a symbol after the body. The review's probe was not run
       again. det's late trigger is R5-1's own fix.
     - ``sync`` unit test (``repeat_offset``), both builds

Review of the early decision of the timing search
-------------------------------------------------

The early decision (``doc/datapath/sync.rst``, Search) evaluates the early window at
every start from L1 - 23 on and reports the timing as soon as a good peak is
followed by min(cp, 16) starts. It was reviewed from the requirements and the
documents only. The cases were worked through with a numpy copy of the Search rules
written for the review and kept outside the project, so no make target gives its
figures (one chain, 802.11a short and long training with stf_reps = 8, the signs of
the long symbol as template, N = 64). Neither the testbench nor the RTL was run on
the rule, because the rule had not reached the RTL when the review was made.

We found no fault in the guard bound G, which stays within 83 sample times because
sp lies at least min(cp, 16) starts before an early report, in the ring bound of 215
sample times, in the history freeze at each decision point, or in a flush or a new
``i_acq_vld`` during a decision. The next search reads no start that a hold drops,
because det is re-armed only at the report. For the open latency case (N = 64, cp =
8, four chains, one training symbol) the decision comes at L = sp + 8, so data
symbol 0 takes 516 clocks on the default map and 543 on a full map, against the 588
to 635 of make test BUILD=large TEST=latency_one_train today, with 4 clocks for
every start between sp and L. The model decided each of 1,000 bursts at 30 dB with A
0 to 8 samples late at L = sp + 8, on a flat and on a four-tap channel alike, but it
has one chain where that case has four.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R6-1
     - N = 64, cp = 16, A 29 to 31 samples early, so the body lies at the end of the
       early window, four-tap channel. The template against the end of the short
       training, the prefix and the start of the body peaks at b - cp - 24 (0.41 of
       the body's peak, 2·M/Q = 0.88 without noise), which is at or after E - 8 once
       b >= E + 30. At 35 dB the rule takes it at L1 - 23 (sp = b - 39, partial
       ratio 3.29) before the body arrives, and the body (1.77 of P) withdraws the
       timing, so the burst ends TIMEOUT where the decision at L1 gave T = b - 8.
       That happened in 5 of 3,000 such bursts at 35 dB and 9 at 15 dB. At 15 dB a
       body of only 1.31 of P does not trip the guard, and T lands 53 samples before
       the body. At 6 dB with A 16 to 45 early, 13 of 12,000 bursts went wrong in
       this way, half of them because the partial window passed step 2 (3.00 to
       3.05) where the full window failed (2.93 to 2.99). At N = 128 (a random
       training symbol, 6 dB, A up to 48 early) 2 or 3 of 2,000 bursts per cp went
       wrong on a noise peak 17 or 18 starts before the body.
     - high
     - Fixed. Before L1 the window must meet 3·P > 2·Q(sp), while L1 keeps
       2·P > Q(sp). In the review's runs this removed every case at both N, and 11 of
       2,000 bursts with A 0 to 8 samples late at 30 dB fell back to L1 (143 at
       6 dB). An overlap above 2/3 of Q can still be taken before the body arrives
       (sync notes, Search).
     - ``make test TEST=timing_far_early_decide`` (A 24 to 36 samples early,
       four-tap channel, cp 8 and 16, 15 and 35 dB, 108 bursts per build) and the
       ``far_start`` cases of ``make unit-sync``. ``detect_6db`` with starts placed
       far early was not run
   * - R6-2
     - Step 2 before L1 reads ``4·n·P > r·ΣM`` with n = 41 to 63. P is unsigned
       20 bits, so built as written this is a multiplier with a 20-bit operand,
       above the 18 bits that the requirements allow.
     - low
     - Fixed. n·P is formed as two products of n with 10-bit halves of P, in two
       clocks.
     - ``make synth BUILD=small`` (implementation notes)
   * - R6-3
     - The rule names ``o_tim_end`` in the timing report, but no document defines
       that port, so its clock and use cannot be checked.
     - low
     - Fixed. The rule's text no longer names it.
     - none (document)
   * - R6-4
     - The latency budget still places the decision of a good early window at L1
       and counts 4 clocks per sample from the peak to L1. With the rule, data
       symbol 0 of the open case takes 484 + 4·(L - sp) clocks on the default map
       and 511 + 4·(L - sp) on a full map. A window that is good only at L1, or a
       start 9 or more samples late (R3-3), still misses 576 clocks.
     - low
     - Fixed. The Latency budget section counts from the decision point.
     - ``make test BUILD=large TEST=latency_one_train`` (516 and 543 clocks);
       ``latency_gain_step`` for the late start (listed)

Review of the detector's CW parts and R16 source, the arming rule and the repeat test
-------------------------------------------------------------------------------------

det's lag-4 and lag-6 rule over three parts and its choice of the products that form
R16, ctl's arming of the detector and sync's repeated test for a peak one or two
symbol periods after a start of similar height were reviewed from the requirements
and the documents only (the datapath sections on burst detection, the control unit
and fine timing, and the interface document), by a reviewer who had no part in them.
The detector's rules changed three times during the review, and the table gives the findings against each
version with the rule that now stands.

We worked the cases through floating-point copies of det's rules (blocker, floors,
W with B, the parts, mag8 and the R16 source) and of sync's Search at L1 and L2
(without the decision points before L1), written for the review and kept outside
the project, so no make target gives their figures. Unless a row says otherwise they
used one chain, bursts of 400 codes rms with stf_reps = 8, a CFO within ±200 kHz, a
four-tap Rayleigh channel with taps one sample apart and a power profile of e^-k,
and at N = 64 a random map of 52 used tones.

We found no fault in the widths of the parts and of mag8, in the arming rule for a
window shorter than DET_LAG, at the wrap of the sample counter, at a bank swap, after
a failed timing search, with an abort while a trigger is pending, or in the latency
of the repeated test, which moves no decision point. A pair of tones without a gain
step, steady or with one tone changing twice or both changing once in the stretch,
kept a ratio of at least 0.90 in 40,000 draws. With A placed 38 to 45 samples late
at 6 dB the repeated test took a wrong peak in 6 of 300
searches, where the former search took one in 61, and ``timing_late_start`` still
takes training symbol 1 for one burst in the large build (listed).

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R7-1
     - 15 dB, stf_reps = 10, an AGC step of 6 dB down at s0 + 26 with
       blank_len = 16. The trigger at s0 + 21 passes the plateau, the lag-8 term and
       the clip test. The blank leaves R about seven sample powers, while parts 1 and
       2 hold partial STF periods whose lag-4 and lag-6 sums do not cancel, so the
       six magnitudes of the first version reach 7/8 of mag8(R) in 17 of 60 draws (6
       of 40 with four chains), where the former rule passed all of them. The next
       trigger comes 49 sample times later with the start placed late, as in R5-1.
     - high
     - Fixed. Only clean parts, none of whose lag-4 or lag-6 products takes a
       blanked sample, enter the sum. The rule now rejects none of 420 first
       triggers of steps at s0 + 22 to s0 + 34 at 15 dB.
     - ``det`` unit test (gain step in the stretch, at 40 dB only); the step at
       15 dB is not written
   * - R7-2
     - Detection at 6 dB with one chain, as in the small build's ``detect_6db``.
       The parts rule rejects 3 of 628 first triggers that pass every other rule
       (0.3 to 0.6 % in the rule's own evaluation), and each such burst qualifies 49 or more
       sample times later with its start about 38 samples late, which the repeated
       test ends as TIMEOUT NO_TIMING. The repeated test itself loses 0.10 to 0.15 %
       of bursts with an on-time start (1 of 1,200 in the review's model). Together that is about 8 to 15 more misses in 2,000 bursts, where the
       small build found 1,974 to 1,984 and 1,980 are needed.
     - high
     - None. The cost is to be measured and stated in the detector and timing
       sections. The timing rule alone, in ``make test BUILD=small
       TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000"``, found
       1,982 bursts, the same ones as without it.
     - ``detect_6db`` with ``+bursts=2000``, run outside the test lists
   * - R7-3
     - The plan gave the error of mag8 as -3.0 % to +0.7 %. The largest
       overestimate is at b/a = 4/7, where the ratio is √(1 + 1/64), +0.78 %.
     - low
     - Fixed. The detector section gives +0.8 %.
     - none (document)
   * - R7-4
     - Three steady tones of 200 codes each at +5.0, -2.5 and -3.75 MHz over 4 codes
       of noise. Their lag-4, lag-6 and lag-8 sums are 0.33, 0.14 and 0.33 of R, so
       every trigger qualifies (66 of 66 in 20,000 samples, one and four chains), as
       under the former rule. Of the sets of distinct multiples of 1.25 MHz at equal
       power, 52 of the 455 sets of three pass (among them 1.25, 2.5 and 3.75 MHz, a
       clock comb) and 888 of the 1,365 sets of four.
     - medium
     - None. The detector section states that three or more tones can pass. A lag-2 sum would
       turn down every set of three at equal power, but it raises the STF's own
       noise-free sum from 0.22 to 0.50 of R.
     - none
   * - R7-5
     - The gate of the second version (parts only when S ≥ 64·Λ(t)), with a tone at
       -8.75 MHz of 210 codes and one within 0.75 dB changing every 1,000 samples
       among ±2.5, ±5 and ±7.5 MHz over 4 codes of noise, on the air for 9,000
       sample times before the window opens while det searches unarmed. F_c rises in every such sample time, so Λ(t) has
       passed S/64 while mag(C) still exceeds 1.5·Λ. The gate is shut on every one of
       about 1,600 triggers of an 80,000-sample window, and 2 to 7 of them qualify
       under the former rule (three runs each with one and four chains).
     - high
     - Fixed. The gate was dropped.
     - ``cw_pair_change`` (the tones start with the window)
   * - R7-6
     - A steady pair of tones at an odd and an even multiple of 1.25 MHz, 200 codes
       each, with an AGC step of 6 or 12 dB down 23 to 59 samples after the pair
       appears (blank_len = 16). R keeps the products before the step at the old
       gain, while the only clean part lies after it, so the clean sum falls with
       the gain ratio (0.41 of R for 6 dB), and with no clean part the rule holds.
       16 to 22 of about 135 triggers over these step positions qualify, with one
       and with four chains, where the former rule and the first version rejected
       all of them.
     - high
     - Fixed. The clean parts are compared with the lag-16 sum of the same parts,
       and with no clean part the former rule applies. In the review's model that
       rejected every such stretch and cost 2 of 480 first triggers of the steps of
       R7-1.
     - not written
   * - R7-7
     - A noise-like burst A of 400 codes, B's STF 0 to
       15 samples after A's last sample, noise of 1.5 codes, B's window opening 60
       samples before B. With R16 from the last 32 products, 27 of 600 bursts
       qualify on a trigger at s0 - 10 to s0 - 2 where R16 still pairs up to 9
       products with A or its tail through the blocker, and 9 of them are more than
       2 kHz off, up to 29.6 kHz.
     - high
     - Fixed. R16 is formed from all three parts, the last two or the last one by
       the count A1 of the first part's samples above threshold, and from all three
       only when R1 points the way R2 + R3 does. In 1,000 such bursts two
       triggers with B right after A remained more than 2 kHz off, one at s0 - 2
       with A1 = 14 (8.0 kHz) and one at s0 + 13 with A1 = 16 (3.1 kHz).
     - ``coarse_after_cut`` and ``coarse_after_station`` (with the final rule one
       pair per build of ``coarse_after_station`` is still 4.0 to 4.6 kHz off);
       ``det`` unit test (``cfo_after_station``, armed from s0)
   * - R7-8
     - R16 over the last 32 products has 1.4 to 1.7 times the angle error of all
       48, not √1.5 times, because a sample that enters two products of the span
       adds no angle error to first order. The rms coarse error rose from 4.1 to
       6.4 kHz at 15 dB and from 0.40 to 0.69 kHz at 35 dB, which at N = 512 raises
       the training leakage (π·ε)²/3 of the CFO section from -34.6 to -29.9 dB at
       35 dB.
     - high
     - Fixed by the rule of R7-7. At 6 dB 650 of 702 first qualifications keep 48
       products, 42 keep 32 and 10 keep 16 (rms 41.7 kHz), and the rms error is
       12.7 kHz against 11.2. At 15 dB 397 of 400 keep 48 and the error is
       unchanged.
     - ``det`` unit test, coarse CFO at 6 dB (measured without a limit)
   * - R7-9
     - Head H1 with the window 1000 to 1199 and no burst, H2 with the window 1200 to
       1399 behind it, and H2's burst (30 dB, N = 64, cp = 16) starting 15 samples
       into its window. H1 is armed up to n = 1231 but stays in GRACE to 1279 with
       nothing pending, and H2 is armed from 1281. det triggers at s0 + 65 and places
       the start 33 samples after s0, so the burst ends TIMEOUT NO_TIMING. Bursts
       starting about 11 to 40 samples into H2's window are lost in this way.
     - medium
     - Not changed in this round and listed as a known limit. Deciding TIMEOUT
       at window_start + window_len + 32 when no trigger is pending gave every
       such burst its normal start in the review's model.
     - not written
   * - R7-10
     - CFG4.watchdog = 1 to 3 (W = 16 to 48 sample times), which the commit
       accepts. ctl counts every pending trigger as rejected before det resolves
       it, det runs it to its outcome and plateau, and no burst is received.
     - low
     - None in this round. Listed as a known limit.
     - none
   * - R7-11
     - window_len above 2^31, for example 0xFFFF_FFFF. The arming test is an
       unsigned compare modulo 2^32 and the window's end and membership are signed
       differences, so the window has closed at its opening, det is armed for
       window_start + 32 to window_start + 78 in GRACE, and every trigger there is
       ignored.
     - low
     - None in this round. Listed as a known limit.
     - none
   * - R7-12
     - A burst whose STF is already on the air when the arm rises triggers at
       window_start + 32 and gets A = window_start, up to about 90 samples late at
       any SNR, where before the arming rule it ended TIMEOUT NONE. At 30 dB with
       A 40 to 90 samples late the former search took a wrong peak in 35 of 300
       searches and the repeated test in 1 of 300, where the body lay among the
       starts of S0 and R stayed below 12/256 of S0.
     - low
     - open
     - not written
   * - R7-13
     - Burst A with the same tone map, truncated at B's first STF sample, whose
       training symbol 0 body starts exactly N + cp before B's body (or two symbol
       periods before it when B has n_train ≥ 3). The repeat then reads A's peak,
       and B's body is turned down in every case, 60 of 60 at N = 256, cp = 64, 40
       of 40 at N = 512, cp = 128, and 80 of 80 at N = 128, cp = 32 two periods
       back (30 dB). The former search timed all of them.
     - medium
     - Fixed. The repeat's starts before the estimated start A read as 0. In the
       review's model every one of these bodies was then timed.
     - ``sync`` unit test (late_repeat cases); the burst before B is not written
   * - R7-14
     - n_train = 1, where no later training symbol exists for the repeat to turn
       down, and a CW 4 dB below the burst at 15 dB with A 30 to 40 samples early,
       so that the body lies in the late window. The repeated test turned down 2 of
       300 bodies that the former search timed. With n_train = 2 the final rule
       (with the repeat Rw over five starts in the late window) turns down 6 of
       600.
     - low
     - Fixed for n_train = 1, where the repeat reads 0. The cost with n_train ≥ 2
       under a CW is stated in the fine timing section without figures.
     - ``timing_early_cw_strong`` meets one CW level with n_train = 2

Review of the detector's coherence test for R16
-----------------------------------------------

The coherence test per part that chooses the products of R16 was reviewed from the
requirements and the detector section only, first in the version with mag8 and a limit
of 1/16 and then in the version with the vectoring magnitude magc, the limit of 1/64, the
foreign flag and R3 whenever part 3 fails, which R8-4 then changed for stretches with a
blank. We worked the cases through a floating-point
copy of det's rules (blocker, floors, both trigger rules, A and A1, W, the lag-8 term,
the parts rule, the test on R1 and both versions of the test), written for the review and
kept outside the project, so no make target gives its figures. The scene after a station
follows the det unit test's: a noise-like burst of 400 or 600 codes rms ending 0 to 15
samples before an STF of 400 codes rms, CFO within ±200 kHz, noise of 1.5 codes rms,
with the station's last 32 samples drawn again until the float rule puts a sample above
threshold before s0+12. Every trigger from s0 - 40 to s0 + 60 that the trigger rule and
the qualification allow was counted, since a window can arm any of them.

We found no fault in the widths. P is below 2^29, Pn_i + Po_i below 2^30 and R_i
below 2^29 in magnitude, and because |R_i| cannot exceed (Pn_i + Po_i)/2 while the
enables hold, D_i fits 31 signed bits. Λ(t) can be as large as 2^29 - 4 in the large
build right after a reset, because a burst above about 890 codes rms meets the first
trigger rule against floors at their maximum, so the compare with 16·CK·Λ needs 38 bits.
The chain enables cannot change inside a stretch whose outcome fgr_ctl uses, because the
banks swap only with both slots free and before the new head is armed. At ±625 kHz, at
6 dB and at 35 dB the test changed no source of a normal burst in our runs, and with
mag8 a limit of 1/32 still passed the STF at 35 dB at ±48.7 kHz, where mag8 errs most.
A tone 15 dB below the burst turns R16 by itself (4.9 kHz rms at 30 dB), whichever parts
are kept.

.. list-table::
   :header-rows: 1
   :widths: 6 38 7 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R8-1
     - One chain, a station of 600 codes ending at s0 - 1, trigger at s0 + 1 with
       A1 = 9. Part 1 fails the test, part 2 passes with a deficit of 0.3 to 0.5 %,
       and R2 + R3 is kept. Its older samples are all STF, but the blocker's decaying
       offset from the station (about 0.26 of the station's rms, 8 dB below the STF)
       rides on them. With the trigger placed at s0 + 1, 51 of 200 bursts were more
       than 2.2 kHz off (up to 8.5 kHz), where R3 alone stayed within 1.4 kHz. About
       2.2 kHz already costs the -30 dB of EVM at N = 128.
     - high
     - Fixed. A part whose deficit exceeds a quarter of its power sets the foreign
       flag, and R2 + R3 is kept only when part 1 has no such flag.
     - ``det`` unit test (``cfo_after_station``, armed from s0, and
       ``signal_before_stf``, stations at 0, +6 and +12 dB and our own cut burst);
       a trigger placed right after the station's end is not written
   * - R8-2
     - One chain, a station of 400 codes ending at s0 - 1, trigger at s0 + 14 with
       A1 = 16. R1 pairs s0 + 15 with the station's last sample, its deficit is
       1.1 % against the limit of 1/16, and the test on R1 passes, so R16 keeps 48
       products and is 4.23 kHz off. mag8 alone can take 3 % of the power of a
       coherent part, so the limit cannot drop below the cost of one foreign product
       at about 60 degrees.
     - high
     - Fixed. The test takes magc (four vectoring steps, -0.2 % to 0) against the
       power scaled by its gain, with a limit of 1/64. Over 21,620 allowed triggers
       of the station scene one was more than 2.2 kHz off (2.6 kHz), against 8 with
       the first version and 179 with the plateau rule alone.
     - as R8-1
   * - R8-3
     - Four chains, a station of 400 codes ending at s0 - 2, window opening 60
       samples before the burst, trigger at s0 - 19 with A1 = 11. Part 3 fails the
       test, and the plateau's choice R2 + R3 is 4.11 kHz off. With one chain and a
       trigger at s0 - 18, R3 was 6.25 kHz off by either rule.
     - medium
     - Fixed for the first case. When part 3 fails the test the source is R3. A
       stretch whose part 3 reaches before the STF has no clean source, and the
       second case remains.
     - not written
   * - R8-4
     - The fix of R8-3 with a gain step. One chain, 40 dB, 6 dB down at s0 + 38 with
       16 blanked beats, trigger at s0 + 21, which qualifies. Part 2 is blank, so every
       product of R3 has a zero older sample and R3 is exactly zero. R3 is taken
       because part 3 fails the test, and the coarse CFO is off by the whole CFO (30 of
       30 bursts, up to 190 kHz). Steps at s0 + 30 and s0 + 34, inside the unit test's
       range, keep 4 to 12 products of R3 just after the blocker restarts, 2.1 kHz rms
       against 0.9 kHz with the plateau's choice.
     - high
     - Fixed. When B is set, the source is the plateau's choice, as in the first
       version. E3 does not suffice, because part 3's older samples t+17 to t+26 can
       be blank while E3 is set.
     - ``det`` unit test ``gain_step_cfo`` (steps at s0 + 30, 34, 38 and 42 under a
       CFO, coarse error within 5 kHz)
