# Fuengirola-OFDM

An OFDM burst receiver IP in SystemVerilog for one to four direct-conversion
receive chains. It takes 12-bit ADC samples per chain and delivers 6-bit LLRs and
one status record per descriptor on a 64-bit AXI4-Stream, behind APB4 registers.

```
ADC x C --> fgr_fe --+--> fgr_det --------------------------------+
AGC <-----> (blank)  |                                            v
                     +--> fgr_cfo (NCO) --> fgr_sync (ring, xcorr) --> fgr_fft --> tone buffer
                            ^   R16, CP correlation  ^                    |             |
                            |                        |                    v             v
                            +---- fgr_pilot <---- pilots ---- fgr_eq <--------- fgr_est (A)
                                                                 |
                           APB4 <--> fgr_ctl <-- LLRs -- fgr_demap
                                     AXI4-Stream out, IRQ
```

Two builds come from the same RTL through the top-level parameters `NUM_CHAINS`
and `FFT_LOG2_MAX`: large (four chains, up to 512 points) and small (one chain,
up to 128 points). The design runs in one 80 MHz clock domain.

## Features

Every unit below has RTL, a bit-exact section in `doc/datapath/` and a unit
testbench under `dv/unit/`, and all of them run together in the top-level tests.

- Front end: alignment FIFOs, DC removal on every chain of the build by a
  tracker that steps only on quiet beats, so that other traffic leaves no error
  in it, and a held estimate of its own from the trigger to the end of every burst
  (or taken from a window over the short training after a recent gain step),
  saturation and clipping flags, gain-step blanking, AGC hold and the blind IQ
  corrector with moments updated on signal only.
- Detection: lag-16 autocorrelation of 12-bit samples over the enabled chains,
  each chain's offset removed by a first-order blocker ahead of the delay lines,
  tracked noise floor, an idle floor per chain for the signal-loss threshold that
  a burst cannot lift and a gain step restarts,
  plateau qualification at exactly 48 sample times against the mean power of both
  stretches that the lag-16 sum pairs, with a lag-8 CW term summed over three
  16-sample parts, a lag-4 and lag-6 CW test over the parts that no blanked beat
  reaches, clipping rejection, and R16 from the parts whose older samples the
  plateau shows to be short training. det is armed only for sample times whose
  trigger ctl takes.
- CFO: coarse estimate from R16 with the ±625 kHz ambiguity resolved from the
  STF's empty bins, 24-bit NCO and CORDIC derotator, fine estimate from the prefix
  correlation, per-training-symbol residual phase, slot ownership of the NCO,
  carrier-loop corrections of the owning slot at a fixed sample after a window,
  every estimate and correction tagged with its burst slot.
- Timing: template cross-correlation over chains, an early and a late search
  window (the late one reaches bodies that a CW before the burst moves late), the
  early window decided as soon as a good peak is followed by min(cp, 16) starts, a
  peak taken only when it can be the body of training symbol 0 (prior, repeat and
  energy tests, a repeat one and two symbol periods back read from a metric ring,
  and a guard over the 32 starts after the late window) and otherwise no timing, first-path search held inside
  the strongest path's prefix, backoff, a prefix correlation that leaves out the
  samples up to the last path it sees, symbol windows with their block-exponent
  lead, window slips of one sample from the drift estimate within the prefix,
  ring buffers in 2-port RAM and the metric ring in 1-port RAM.
- FFT: radix-2² SDF, 64 to 512 points at run time, block exponents, ping-pong
  tone buffer with two tone-half banks, and a flush that drops a slot's queued
  windows, its transform in progress and its tones at once.
- Estimation and solve: LS over one to four training symbols with the cover and
  the image's rotation between them (DR-1, est side), image columns kept off
  unless the training system is well conditioned, wanted-only weights when they
  are off, image ratio smoothed over
  neighbouring pairs as moments (DR-9), noise per chain from the training nulls
  for the solve and from every null tone of the burst for the record (DR-11), each
  with a scale that keeps it from saturating down to about -1 dB SNR, a flushed
  burst's plan, accumulation and tones dropped, joint 2x2 MMSE solve over
  the chains with a regularized divider, image terms turned by the known rotation
  on every data symbol with the increment that derotated it and the carrier loop's
  phase steps (DR-1, eq side), symbols of an ended burst released unread,
  decision-directed LMS with leakage and
  bounds from data symbol 1 on (an entry's W is halved and its exponent lowered
  before a component nears the bound), max-log demapping of BPSK to 256-QAM to 6 bits,
  EVM.
- Pilots: common phase as the pilots' mean residual angle after the predicted
  ramp and slope per data symbol, an alpha-beta drift filter whose error is
  weighted by the pilots' spread and whose ramp corrects every data symbol, the
  phase that the fine CFO residual gathers applied to maps without pilots, slip
  requests, and a proportional-integral
  carrier loop to the NCO whose corrections of the last three data symbols are
  applied after the burst, all tagged with the burst slot (DR-8).
- Control: APB4 registers with PSLVERR, writes decoded in the setup phase and registered read data, two configuration banks with a background
  pair-schedule build, eight-deep descriptor queue, burst sequencer with DONE,
  TIMEOUT, TRUNCATED (a new preamble, or signal loss against the noise floors
  held from the qualification), SATURATED and ABORTED
  records (a DONE record's CFO is the burst's own estimate plus every trim of its
  slot), saturated samples counted from the timing point, also before its report,
  a cut sample for every ended burst that decides exactly which data symbols are
  delivered (a symbol that finds no room moves it), a sample count that a bank swap
  never changes, 512 × 48 LLR buffer and
  AXI4-Stream output with backpressure. `sw/fgr_regs.h` is the register header.

## Measured results

Each figure names the make target that measured it (seed 1 unless given).

| figure | result | target | make target |
| --- | --- | --- | --- |
| latency, last sample of a symbol to its last LLR, N 64, cp 8, four chains, full map, LMS on | 511 clocks | 576 | `make test BUILD=large TEST=latency` |
| same, small build, one chain | 307 clocks | 576 | `make test BUILD=small TEST=latency` |
| same, every data symbol at every N, cp 8 and N/4, one and four chains, full map | 3,647 of 4,160 clocks at N 512 and 511 of 576 at N 64 (large), 567 of 1,088 at N 128 (small); with 24 to 31 pilot pairs at N 64 and four chains 533 to 554 of 576 | 8(N + cp) | `make test TEST=latency_sweep` |
| same with a pilot in every tone pair, four chains, cp 8, data symbols 0 to 3 | 1,015 of 1,088 (N 128), 1,971 of 2,112 (N 256), 3,886 of 4,160 (N 512) | 8(N + cp) | `make test BUILD=large TEST=latency_pilots_half` |
| same, 30 bursts through a new four-tap Rayleigh channel each, N 64, cp 8, four chains, 40 dB | 507 to 516 clocks | 576 | `make test BUILD=large TEST=timing_rayleigh_latency` |
| same, bursts whose start det places up to 17 samples late, timed from the late window | 708 to 720 clocks (fails the target, below the 735 of the earlier late path) | 576 | `make test BUILD=large TEST=timing_late_latency` |
| same, one training symbol, det's start 3 and 8 samples late | 516 clocks (default map), 543 (full map) | 576 | `make test BUILD=large TEST=latency_one_train` |
| same, det's start from 15 samples early to 8 late, one and two training symbols, N 64 cp 8 and 16, N 128 cp 8, default and full map | at most 543 of 576 (N 64), 954 of 1,088 (N 128) in the large build, 307 and 567 in the small build | 8(N + cp) | `make test TEST=latency_det_offset` |
| same, one training symbol, full map, 20 bursts through a new four-tap Rayleigh channel each, 40 dB | 543 to 547 clocks | 576 | `make test BUILD=large TEST=latency_one_train_rayleigh` |
| abort with one slot in data and the other in acquisition to the next head armed | 17 sample times (both builds, also with the stream stalled) | 64 | `make test TEST=abort_both_slots` |
| FFT SQNR, full-scale tones, N 64 to 512, worst | 70.6 dB | 70 dB | `make test BUILD=large TEST=fft` |
| detection at 6 dB through the whole receiver, four-tap Rayleigh, CFO and imbalance, 2,000 bursts | 1,978 (small, fails), 1,998 (large) | 99% | `make test TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000"` |
| timing point inside the prefix, bursts found in that run | 1,977 of 1,978 (small, the other 26 samples early, fails), 1,998 of 1,998 (large) | every burst | same |
| false detections in 4 million samples of noise, CW and clipped input, whole receiver | 0 (both builds) | at most 1 | `make test TEST=false_detect PLUSARGS="+fa_samples=4000000 +max_cycles=20000000"` |
| false detections on a CW that changes frequency and level every 1,000 samples, 200,000 samples | 0 (both builds) | at most 1 in 4 million | `make test TEST=cw_hopping` |
| same on 4 million samples of steady, stepping and hopping tones, tones with DC and noise | 0 (both builds) | at most 1 | `make test TEST=false_tones PLUSARGS="+fa_samples=4000000 +max_cycles=20000000"` |
| same on two tones at an odd and an even multiple of 1.25 MHz, 100,000 samples | 0 (both builds) | at most 1 in 4 million | `make test TEST=cw_pair` |
| same on two tones whose even tone moves between the classes 0 and 2 mod 4 of its multiple every 1,000 samples (40,000 samples), and on two tones that both change every 2,500 samples (30,000 samples) | no trigger qualified (both builds) | at most 1 in 4 million | `make test TEST=cw_pair_change`, `make test TEST=cw_pair_both` |
| our burst right after a burst cut inside its data or training symbol, record EVM of the second burst | -30 dB or better in every pair (15 pairs small, 19 large) | -30 dB (the test's bound) | `make test TEST=coarse_after_cut` |
| our burst right after another station's burst that ends 0 to 15 samples before it | -30 dB or better in every pair (12 pairs small, 11 large) | -30 dB | `make test TEST=coarse_after_station` |
| same with the station 6 to 12 dB above our burst, every chain of the build | two pairs at -29.1 and -29.3 dB with an on-time trigger (small, fails), every pair -30 dB or better (large) | -30 dB | `make test TEST=station_strong` |
| two of our bursts 20 to 48 samples apart, with det's chance trigger on the first burst's end just before the second one's window | every burst DONE (11 pairs, both builds) | every burst | `make test TEST=tail_before_window` |
| start placed 29 to 49 samples late at 6 dB, one chain, 40 bursts | 2 DONE with the timing inside the prefix, 38 TIMEOUT NO_TIMING, no wrong timing (both builds) | no wrong timing | `make test TEST=timing_late_start` |
| our burst 24 to 256 samples after another station's burst, and two of our bursts 20 to 48 samples apart | every burst found (both builds) | every burst | `make test TEST=after_foreign_near`, `make test TEST=back_to_back_near` |
| abort, flush, watchdog or signal loss to search, largest | 2 samples | 64 | `make test TEST=abort_to_search` |
| EVM behind the floating-point receiver, data-aided, worst frame of the list run | 0.00 dB (large), 0.18 dB (small) | 1.0 dB | `make test TEST=evm_float` |
| same at N 128, 256 and 512, 45 frames each | 0.93 dB (N 128), 2.48 dB (N 256, fails), 5.02 dB with four chains and 3.22 dB with one (N 512, fails); N 128 and 256 and one chain at N 512 on the revision before det's offset blocker and the timing guard | 1.0 dB | `make test BUILD=large TEST=evm_float PLUSARGS="+fft_log2=9 +sweep=1 +max_cycles=40000000"` |
| same on a map without pilots, 16 frames, decision-directed | 0.58 dB (both builds) | 1.0 dB | `make test TEST=no_pilot_phase` |
| same at N 512, QPSK, 8 frames | 3.78 dB (4 of 8 frames fail) | 1.0 dB | `make test BUILD=large TEST=no_pilot_512` |
| same over the grid of 16-, 64- and 256-QAM, 15, 25 and 35 dB, CFO 0, ±100 and ±200 kHz, 45 frames per run | up to 1.70 dB (mask 1), 3.90 dB (mask 3), 0.26 dB (mask 7) and 0.35 dB (mask 15) in the large build, 1.70 dB (small), data-aided; 3 of 225 frames fail | 1.0 dB | `make test TEST=evm_float PLUSARGS="+sweep=1 +chain_mask=M"` |
| EVM at 35 dB and 149 to 190 kHz, DC estimate held in the burst | -38.2 to -38.6 dB (large), -31.8 to -32.1 dB (small) | | `make test TEST=dc_hold_evm` |
| whole-burst noise over training noise, mean of 40 (burst, chain) pairs | -0.04 dB (large), 0.42 dB (small) | -0.5 to 0.8 dB | `make test TEST=dc_hold_noise` |
| corrector run-in to 45 dB at 200 kHz, worst chain | 27,200 samples | 2^17 (front-end section) | `make test TEST=corrector_runin` |
| corrector image rejection on OFDM-like input with other stations' bursts, steady state, worst chain | 48.8 dB | 45 dB | `make test BUILD=large TEST=fe` |
| image rejection, corrector and mirror stage, 1 dB and 2° per chain | 54.5 to 62.0 dB (large), 53.9 dB (small) | 45 dB | `make test TEST=iq_sweep` |
| image rejection per chain at 0, ±20, ±50 kHz, fit over 40 data symbols, worst | 45.1 dB (large), 48.2 dB (small) | 45 dB | `make test TEST=iq_cfo` |
| same at ±100, ±150, ±200 kHz, fit over 80 data symbols, worst | 45.1 dB (large), 47.5 dB (small) | 45 dB | `make test TEST=iq_cfo_wide` |
| resolution of the image fit at 40 dB SNR | 60.5 dB or better (iq_cfo), 63.8 dB or better (iq_cfo_wide) | 55 dB | same two tests |
| LMS on a drifting four-tap channel, EVM last 20 against first 20 of 200 symbols | -31.96 against -30.96 dB (large), -26.15 against -24.80 dB (small) | within 1 dB | `make test TEST=lms_drift` |
| same with LMS off, last 20 symbols | -24.14 dB (large), -13.05 dB (small) | worse | same |
| carrier step of 2 kHz after training, EVM of the last 20 of 100 symbols | -35.65 dB against -35.36 dB without the step (large), -29.54 against -29.40 dB (small) | within 1 dB | `make test TEST=cfo_step` |
| ±40 ppm sampling offset at N 512, slips and EVM last 20 against first 20 | 2 slips each way, -34.26 and -34.09 dB against -20.51 and -20.62 dB | within 1 dB | `make test BUILD=large TEST=clock_ppm` |
| multiplier bit-products, whole design, on an earlier revision | 37,668 (large), 23,449 (small) | 28,000 (large), 14,000 (small) | Yosys count, `doc/implementation.rst` |
| flop bits, whole design, same revision | 52,866 (large), 39,705 (small) | 40,000 (large), 22,000 (small) | same |
| cells, whole design | 817,716 (small), 1,026,391 (large) | 400,000 (large), 250,000 (small) | `make synth BUILD=large`, `make synth BUILD=small` |
| worst setup slack, slow corner, ideal wires, register and SRAM macro to register | +0.509 ns (small), -12.639 ns (large, det's sample valid into the enables of its stretch sums; fails) | 0 | same |
| line coverage over the small build's unit and top-level tests, with the stated exclusions | 98.6 %, every unit 96.2 % or more; branches 97.3 %, every unit 95.5 % or more | 90 % per unit | `make cover BUILD=small COVER_TYPES=line` |
| covergroup bins hit, small build | 80 of 86 (50 excluded), the five corner cases 7 of 7 | every bin | same |
| sequencer and stream-buffer proofs | 6 of 6 pass by k-induction (the LLR buffer's order unbounded at DEPTH 8), and a cover run | | `make formal` |
| mutants killed or proved equivalent | 71 of 72 (56 killed, 15 proved by a tool), 1 waived, none survives, 1,289 s |  30, at most 2 waived | `dv/mutants/run.sh -c -j 3 all`, rows as in `doc/mutants.rst` |

The long detection, false-detection and EVM grid runs sit outside CI, and their
short versions are in the test lists. On this revision we repeated the long
detection and false-detection runs in both builds. The EVM grid and the EVM runs at
N 128 to 512 come from earlier revisions (the runs at N 128 and 256 and with one
chain at N 512 from the revision before det's offset blocker) and were not
repeated. The other figures were measured on this revision with the test lists
(`make test BUILD=large` and `make cover BUILD=small COVER_TYPES=line`).
`doc/verification.rst` gives every figure with its options.

## Running

```
make lint test elab BUILD=large
make lint cover elab BUILD=small COVER_TYPES=line
make lint test elab BUILD=large MACROS=1
make lint elab BUILD=small MACROS=1
make formal
dv/mutants/run.sh -c -j 3 all
make cover BUILD=small
make test BUILD=large TEST=fft
make test BUILD=large TEST=burst_rand SEED=17
make test BUILD=large TEST=iq_sweep PLUSARGS=+amp_db=1.0+phase_deg=2.0
make synth BUILD=small
make place BUILD=small
make pnr BUILD=small
```

The first six lines are what CI runs (`.ci/run`). `MACROS=1` builds the RAM
wrappers on the SRAM models, as synthesis does, and runs a short list of the
large build's tests with them. On a clean clone of this
revision's RTL and tests with an empty HOME and two cores (`taskset -c 0,1`),
`.ci/run` passed in 3,311 s against 60 minutes, while two synthesis runs held
other cores for its first 24 minutes: large build 840 s, small build with coverage
1,040 s, SRAM models 155 s and mutants 1,271 s, with the proofs running beside the
last two (`doc/verification.rst`). They need Verilator 5.052
with verilator_coverage, slang, Yosys with read_slang, SymbiYosys, eqy, ccache and
Python 3 with NumPy. `make test` runs every unit testbench under `dv/unit/` and
every top-level test in `dv/tests/<build>.list`, and ends with a line of the form
`N passed, N failed`. A test listed in `dv/tests/known_failures.txt` does not fail
the run when it fails with exactly the failure lines listed under it, and a listed
test that passes fails the run until its entry is removed. `make cover` runs the
same tests with Verilator's line and toggle coverage in `build/<build>/cover/`,
reports them per unit and fails below 90 % of lines or branches in any unit, and
CI takes its line coverage in place of a plain test run of the small build. `synth`, `place` and `pnr` use the OpenROAD flow on IHP SG13G2 and run
outside CI (`doc/implementation.rst`).

## Documents

- `doc/interface.rst`: ports, registers, descriptors, air interface, output
  formats, reset and concurrent requests.
- `doc/architecture.rst`: units, streams between them, memories and schedule.
- `doc/datapath.rst`: the bit-exact arithmetic of every unit, the STF timeline
  and the latency budget.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`, `doc/verification_model.rst`: the test plan and the
  reference model.
- `doc/mutants.rst`: the mutant table and its outcomes.
- `doc/implementation.rst`: synthesis and layout.

## Known issues

Each line is a failing test, a missed target, a feature not built or a weakness
found by a test or by reasoning. The failing tests are also listed in
`dv/tests/known_failures.txt`.

- A burst whose early window is not good (a CW before the burst, or a start placed
  late or far early) gets its timing at the late window's decision, 24 sample
  times after the early one. At N = 64, cp = 8 with four chains that adds 96
  clocks, and `latency_gain_step` (large build) fails at 671 to 735 clocks against
  576 (review finding R3-3). Each sample by which det places the start later adds
  4 clocks there.
- The early window is decided as soon as a good peak is followed by min(cp, 16)
  starts, but before L1 it must also meet 3·P > 2·Q(sp) (2·P > Q(sp) at L1), so a
  four-tap body whose peak lies between 1/2 and 2/3 of Q is decided only at L1.
  With one training symbol at N = 64, cp = 8, four chains and a full map, data
  symbol 0 then takes about 511 + 4·(L1 - sp) clocks, over 576 once the peak lies
  more than 16 starts before L1 (reasoning from the figures of `latency_one_train`;
  `latency_one_train_rayleigh` had no such burst in its 20). A partial overlap of
  the short training above 2/3 of Q can still be taken before the body arrives,
  and the early guard then withdraws it or, below its 3/2, keeps the wrong peak.
- `timing_second_path` (both builds) fails: a second path 1.1 to 1.6 times the
  first and more than min(cp, 16) samples behind it is taken as the strongest path
  in 52 of 324 bursts (50 in the small build), and step 4 keeps T in that path's
  prefix, 5 to 20 samples after the first path's body. The search takes the
  strongest path to lie within min(cp, 16) samples of the first, so design and
  model agree. Before the early decision 199 of 324 ended this way.
- The timing search reports its timing point at the window decision and then
  checks guard starts after it, withdrawing the timing (TIMEOUT with NO_TIMING)
  when one of them exceeds the taken peak by the guard's margin (3/2, or 9/8 after
  the late window at N of 128 or more). A far-early partial overlap above about
  2/3 of Q at high SNR can stay below the early guard's 3/2 (a body over overlap
  ratio of about 1.41 at 37 dB, 1.64 to 2.22 in the far_start cases), and at
  N = 64 a body behind an overlap at b - cp - 64 lies among the starts that the
  early guard leaves out (this needs a start at least 64 samples early). At 6 dB a
  true body's early guard starts reached 1.20 of its peak, so a good burst can
  rarely be withdrawn. A partial overlap above a faded body's own peak in both
  windows is still taken (the burst 26 samples early in the small build's long
  detection run). With one training symbol at N = 64 a withdrawal can come after
  data symbol 0's window, which is then delivered before the TIMEOUT record. A
  start more than 112 - min(cp, 16) samples late at N of 128 or more is not
  guarded against a later training symbol, and the prior test can cost a burst its
  timing after a gain drop of more than about 7 dB or a saturated run inside the
  prior starts. The one-clock deferral of a withdrawal that meets the next search's
  result is not reached by any test.
- `first_burst_cfo` (both builds) fails: the first burst after reset at 200 kHz
  reaches 24 to 28 dB of image rejection against 45 dB. The blind corrector
  starts from w = 0, and its stated convergence time is 2^17 signal samples. The
  mirror-tone stage cannot help at that CFO, because after the derotator the image
  lies 2·CFO·N/fs tones off its mirror (1.28 tones at N = 64), which the pair
  model does not hold. An imbalance estimate from the training symbols applied
  before the derotator is not built.
- `iq_cfo` (large build) passes at 45.1 dB worst against 45 dB, so its margin is
  0.1 dB.
- The image columns stay off beyond about 5 kHz at N = 64 (reset
  `img_cfo_limit`). With two training symbols the image estimate carries about
  10 dB more noise at ±50 and ±200 kHz, and at ±100 and ±150 kHz only 20% and
  0.2% of the image stays on the mirror tone, so the columns make rejection worse
  there (29.8 to 36.1 dB). `iq_cfo_wide` passes with the corrector alone (45.4 dB
  worst chain).
- The EVM grid (`make test TEST=evm_float PLUSARGS="+sweep=1 +chain_mask=M"`)
  fails the 1.0 dB target on 3 of 225 frames: 1.70 dB with one chain (2 frames,
  both builds) and 3.90 dB with two (1 frame). In each the timing point lies 6 or 7
  samples before the body where the backoff puts it at 8, and the record's CFO is
  1.7 to 3.6 kHz off while the reference's is within 0.25 kHz, because a late
  timing point moves the last prefix pairs of the fine CFO into the next symbol.
- `detect_6db` (small build) fails with 39 of 40 bursts found in its short run.
  The long run on this revision found 1,978 of 2,000 against the 1,980 of the
  target (1,982 on the revision before det's lag-4 and lag-6 test over the stretch
  parts and the timing search's repeat test, whose costs at 6 dB on one chain the
  review estimated at 0.3 to 0.6 % and 0.1 to 0.15 %, R7-2), 1,977 of them with the
  timing inside the prefix and one 26 samples early. The large build's long run
  found 1,998 of 2,000, every one with its timing inside the prefix. Of the 22
  misses (traced in the model, which gives the same misses), 11 lost their first
  trigger to the lag-4 and lag-6 test or the lag-8 term, and the next trigger placed
  the start 40 to 46 samples late, so the timing search found no body; 5 had a
  coarse CFO 1.25 MHz off at true CFOs of 542 to 617 kHz, where the empty-bin test
  picked the wrong side (as did the burst timed 26 samples early); 5 had a faded
  body whose peak ratio stayed below 3; and 2 never qualified. A limit of 29/32 for
  the lag-4 and lag-6 test would find 1,980 in the model, one burst of margin, but
  was not run against the false-detection lists and is not built.
- `dc_agc_step` (both builds) fails: with an RF DC offset ahead of the AGC gain and
  a step of -6 dB 8 samples before the STF, the record's EVM is -34.0 dB (large)
  and -30.9 dB (small) against -41.2 and -34.4 dB before the step (-13.3 dB
  without the DC window after a gain step). Without the offset the step alone
  costs 3.5 to 6.4 dB, so the test's 1 dB margin cannot be met by a DC rule. Most
  of the rest is thought to come from the samples between the end of blanking and
  the window's load, which carry the old offset into det and the coarse CFO; this
  was not shown.
- `dc_mask_swap` (large build) fails on the scoreboard: the EVM check passes, but
  the corrector w and the noise of the chains enabled by a bank swap differ from
  the model (w 000a0009 against 0). The control model swaps the banks at sample
  time 3999 where the design has swapped by 3707, and a copy of the model that
  swaps at 3711 matched every field. The documents give the swap in clocks from
  its conditions, not in sample times, and the model's reading was not mended.
- `early_overflow` (large build) fails on the scoreboard by one LSB of the
  corrector w of the burst after an overflow (ffff0000 against ffffffff), while
  every LLR matches, because the model releases the freeze of a burst that ended
  OVERFLOW at another clock than the design.
- `no_pilot_512` (large build) fails: 4 of 8 frames at N = 512 without pilots are
  up to 3.45 dB behind the floating-point receiver. The NCO keeps the coarse
  increment through the training windows, and through data symbol 0 when the
  commit lands later, so the coarse error turns the samples inside each window and every tone leaks into its neighbours by about
  (π·ε)²/3 (`doc/datapath/cfo.rst`, "Residual before the commit"). The
  floating-point receiver given the design's derotation (a scratch script outside
  the repository) matched the record EVM within 0.11 dB. A smaller coarse error (R16 over more of the short training) or
  a fine correction ahead of the training symbols' FFT is not built. At N = 64 the
  phase of a map without pilots is only as good as the fine CFO estimate, whose
  error the design and the reference share, and `no_pilot_phase` passes at
  0.58 dB worst.
- det's CW test over lags 4 and 6 in three 16-sample parts rejects more short
  training at 6 dB on one chain: a floating-point check outside the project
  rejected 15 of 2,483 first triggers through a four-tap channel, against 2 for the
  former whole-stretch lag-4 test, and such a burst gets its next trigger about 49
  sample times later, which the timing search mostly ends without timing (review
  R7-2). Three or more steady tones whose lag-4, lag-6 and lag-8 sums cancel (for
  example +5, -2.5 and -3.75 MHz at equal power) still qualify, as does any tone
  set shaped like the short training (R7-4). A stretch that a blank reaches in all
  three parts falls back to the whole-stretch lag-4 test. With one chain a burst can
  still trigger det by chance in its last 15 samples (5 to 8 % of bursts in a
  floating-point check), and with `blank_len` below 16 W keeps no excess term
  against a CW that steps down under blanking. The offset blocker's time constant
  of 8 samples leaves a coarse CFO error from its transient at the STF start
  (`make test TEST=det` gives the figures).
- R16 keeps a part of det's stretch only when the plateau allows it and a coherence
  test finds that the part and every later part repeat at lag 16 (`doc/datapath/det.rst`).
  A trigger so early that all three parts hold products of the signal before the
  short training takes R3 with those products (6 kHz of coarse error after another
  station in a floating-point evaluation outside the project), a stretch with a blank
  keeps the plateau's choice, and the blocker's offset from a signal that ends inside
  part 1 still reaches part 3 at about 0.05 of its level. A steady tone 15 dB below the
  burst turns R16 by 4.9 kHz rms at 30 dB whichever parts are kept (design review of the coherence test).
- `back_to_back_near` (small build) fails on the scoreboard: every burst ends DONE,
  but B of the fourth pair (short training 48 samples after A) differs from the model
  in its corrector w, CFO, est ratio and LLRs. det agrees with the model, and fe's
  output differs by one LSB only around A's release of the IQ freeze and B's new
  freeze, so the timing of ctl's freeze hand-over and the control model disagree
  there; neither is changed.
- `station_strong` (small build) fails on two pairs whose B ends DONE at -29.1 and
  -29.3 dB against -30 dB, with det's trigger at s0 + 21 and a coarse error of 0.8 and
  0.2 kHz, so R16 is not the cause; the model agrees with the design and the cause was
  not traced.
- ctl arms det only for sample times whose trigger it would take, but the front
  stays in GRACE for 48 sample times after the last armed one with nothing pending,
  so a next head whose window opens right after loses a burst that starts about 11
  to 40 samples into it (review R7-9). A watchdog below DET_Q drops a pending
  trigger that det still runs to its outcome (R7-10), a window_len of 2^31 or more
  is armed where the window test refuses (R7-11), and a burst already in its short
  training when the arm rises gets its start at the window's start (R7-12, open). A
  trigger armed just before the front takes a qualification arrives in acquisition
  and det runs it to its outcome during that burst's acquisition, and a trigger
  pending at a flush also runs to its outcome.
- In the large build, when burst A stops 3 to 25 samples into its training body and
  B follows one sample later, B ends TIMEOUT without a cause in 16 of 100 pairs,
  because A's timing search keeps det unarmed past B's window (design and model
  agree; found while building `coarse_after_cut`, whose list stops A from 32
  samples into the body).
- The timing search's repeat test turns down a true body in about 0.1 % of on-time
  bursts at 6 dB and some bodies behind a CW, and a later training symbol can still
  be taken in under 1 % of late starts at 6 dB on one chain, mostly in the early
  window, whose repeat reads three starts (a floating-point model outside the
  project, R7-14). Its metric ring takes two 1024 × 32 macros in the large build and
  one 512 × 32 in the small one.
- EVM at larger N misses the target: the worst frame is 0.93 dB behind the
  floating-point receiver at N = 128 (four chains, 0.82 dB in the small build),
  2.48 dB at N = 256 (6 of 45 frames over 1.0 dB), 5.02 dB at N = 512 with four
  chains (19 of 45) and 3.22 dB with one (18 of 45). The frames were not traced,
  and the leakage of the coarse error inside the training windows, which accounts
  for `no_pilot_512`, is the expected cause. The figures at N = 128 and 256 and
  with one chain at N = 512 come from the revision before det's offset blocker
  and the timing guard. At N = 256 with four chains and N = 512 with one, `evm_float` also
  differs from the model (the corrector w a few LSB off, 187 and 3,142 mismatches).
- A 6 dB AGC step down 26 samples into the short training still costs the burst
  its first trigger in the large build (`stf_gain_down`, N = 128, four chains):
  the power term no longer rejects the stretch, but the lag-8 term does, det
  places the start 38 samples late and the burst ends TIMEOUT with NO_TIMING
  (review finding R5-1, fixed in part). With the step at 34 samples the burst is
  received, but det triggers again one sample time after its qualification (the arm
  for that sample was taken before ctl took the qualification), qualifies that
  trigger too, and cfo loads the NCO a second time during the acquisition. The
  record CFO and est ratio then differ from the model, whose arm ends at the
  qualification. Whether a trigger that ctl does not take may reload the NCO is
  not settled in ctl.rst or cfo.rst, and neither the design nor the model is
  changed.
- The DC window after a gain step is taken only by a chain less than 2^dc_shift
  tracker updates past the step. A hold that starts one to four time constants
  after a step restores a partly followed estimate (up to about 60% of the change
  of an offset ahead of the gain). The window's error rises with CFO, to about
  -52 dB at 200 kHz and -22 dB at 625 kHz of the short training's power (a NumPy
  calculation, not a make target). With blank_len = 0 a gain step does not restart
  the age. A DC step inside a burst is not followed.
- det's idle floor restarts from its maximum at a gain step and gives the lower of
  its two floors for 320 updates, so a burst that qualifies that soon after a gain
  increase still gets a low signal-loss threshold. det's testbench has no case
  that drives blanking or the hold input.
- The timing search's peak test has little margin with the 64-tap template at
  N = 512 (ratio 2.75). A Python model of the four-tap channel outside the test
  lists put 0.25 to 0.75% of draws below a ratio of 3.
- The prefix correlation leaves out the samples up to the last path that the
  timing search sees, and at least cp/4 of them. In `prefix_skip` an echo of 0.6
  at 14 samples with cp = 16 leaves the record's CFO 5.0 kHz off in the large build
  and 41 kHz off in the small build, outside the four-tap channel of the EVM
  target.
- The area budgets are missed. The quick Yosys count gives 37,668 bit-products
  and 52,866 flop bits in the large build against 28,000 and 40,000, and 23,449
  and 39,705 in the small build against 14,000 and 22,000. The largest remaining
  parts are the large build's eq (14,798 bit-products) and pilot, est's pair
  moments (3,344), the FFT's twiddle multipliers (4,244) and sync's history flops.
  The small build's eq shares its combiner and LMS over four clocks per beat but
  keeps the rotation and the LMS error at one output per clock.
- The cell limits are missed in both builds after two rounds of the area rebuild
  (`doc/implementation.rst`). `make synth BUILD=small` gives 817,716 cells on this
  revision against 250,000, with every unit over its limit: eq 209,598 (45,000),
  est 160,466 (35,000), ctl 88,381 (30,000), sync 70,621 (25,000), fft 63,721
  (32,000), cfo 63,398 (20,000), pilot 48,872 (10,000), det 62,849 (18,000), fe
  29,296 (15,000), demap 20,512 (10,000). det grew by the lag-6 products and the
  part sums of its CW test, by the coherence test of R16 and by the carry-select
  sums of that test and of its floors (5,682 cells in the small build against the
  revision before), and sync by its metric ring's logic. `make synth BUILD=large`
  gives 1,026,391 cells against 400,000. ctl's count of saturated samples before the timing report
  keeps a running count per sample time for 256 sample times (2,838 flops in the
  large build, 2,322 in the small one).
- The large build misses 12.5 ns at the slow corner with ideal wires:
  `make synth BUILD=large` gives -12.639 ns on the path from det's sample valid
  `t1_vld_r` into the enables of its stretch sums, whose fanout grew with the part
  sums of the CW test and of R16 and which synthesis leaves unbuffered (20.5 ns on
  the flop's output alone). A register per group of sums is not built. The
  coherence test of R16 misses by up to 0.18 ns in the large build for the same
  reason, on paths from `t3_vld_r` with 649 unbuffered loads (8.7 ns on the flop's
  output). Counting paths from the reset input, the large build's worst is
  -16.635 ns, from `i_rst_n` with 4,078 loads that synthesis leaves unbuffered. The
  small build meets it (+0.509 ns, `make synth BUILD=small`). On the revision before
  this one both builds missed it by 12.8 and 14.1 ns on the timing search's repeat
  maximum, which is now a tree over entries whose place is found a clock ahead.
- No layout from this flow has been signed off. `make pnr` now runs the timing
  repair after the clock tree and after global routing (hold with a margin of
  0.2 ns), times the routed design on its extracted parasitics per corner, and
  fails on any unrouted net, router DRC violation or negative setup or hold slack
  at either corner, but it has not been run with these settings, so routed setup,
  fast-corner hold, routing and DRC are unknown. `make pnr BUILD=small` has not
  produced a routed figure. A run on the netlist of the first area round (780,702 cells)
  passed the floorplan (15 minutes), global placement (89 minutes), placement
  with resizing (40 minutes, 54,742 buffers), detailed placement (27 minutes) and
  the clock tree (10 minutes, 55,710 register sinks, without timing repair), and
  was in global routing when it was stopped. The report script of `make place`
  crashed in OpenROAD (segmentation fault) on the resized placement, so there is
  no slack after placement either. The netlist is about three times the cell
  limit, so the layout's run time and the gate-level simulation of the routed
  netlist wait on the area (`doc/implementation.rst`).
- Of the 72 mutant rows, 15 are proved equivalent by a tool rather than killed
  (`doc/mutants.rst`), and several proofs rest on more than the RTL. m19, m25 and
  m31 assume an input rule of the documents (the chain-sample stream, fft's
  tone-buffer ownership, a chain count of at most NUM_CHAINS). m15 and m53 hold
  only for beats qualified by their valid. m69 assumes that the correlator's delay
  line, which has no reset, holds samples that passed the -511 limit, which at
  power-up it may not, and that a search never reads metrics reaching back before
  the reset is argued from `doc/datapath/sync.rst` only. m45 holds for Q_W up to 34,
  and `doc/datapath/lib.rst` allows 35. The proof of m31 gave no verdict on a real
  fault of its line in 1,200 s (a bounded check of its miter finds one). The proofs
  of m31 and m52 take about 6 and 8 minutes of the mutant stage.
- m07 is waived: its miter of the large build's fgr_eq_solve passes the induction
  step, but the base case did not finish in 30 minutes.
- The proofs (`make formal`) cover fgr_ctl_seq with its slots and loss check and
  fgr_ctl_out at DEPTH 8, not fgr_ctl as a whole. They rest on the input rules
  listed in `doc/verification.rst` (det triggers only while the front searches,
  symbol requests only for running slots, constant watchdog and tone count) and read about a dozen
  internal flops of fgr_ctl_slot and fgr_ctl_out by name to close the induction.
  The LLR count of a DONE record and one record per descriptor through the queue
  are checked in simulation only.
- Coverage: the line figures leave out lines that a build cannot reach or that
  Verilator 5.052 cannot count, each with its reason in `dv/scripts/coverage.py`
  (without them the small build has 91.1 %). Verilator never counts an `if` or
  `case` arm of a function that ends in `return`, so about 200 such lines,
  demap's LLR saturation among them, are not measured. An exclusion names its
  lines by their text, with the line number as a hint, and `make cover` fails when
  the text is not found or an excluded line is reached. Toggle coverage was
  measured with the unit benches of the small build only, and the large build's
  line coverage (98.9 % on an earlier revision) was not run again. No top-level
  test of the small build ends WATCHDOG, OVERFLOW, ADC_OVR or BUF_OVR (the large
  build's `early_overflow` ends OVERFLOW), no drawn scene has a gain step in the
  short training, the SNR band of 10 to 15 dB is empty, and in the small build no
  test uses random TREADY alone.
- The wait of a DONE record for est's whole-burst noise is covered only by ctl's
  unit test and its assertions, because est's pulse reaches ctl before the last
  LLRs in every top-level test.
- eq's lookup of the increment of a data window is exact only while the NCO
  increment changes at most once between the window's last sample and its arrival
  at eq. Two assertions check this, and neither fired in any run. eq's image
  rotation leaves out the change of the NCO increment in the gap after a window
  (2·dinc·(cp - 7) NCO units) and window slips.
- eq's LLR scale comes from the solve and does not follow the channel, so after a
  12 dB fall the LLRs are 12 dB overconfident (their signs are right). Entry
  halving only lowers an entry's exponent, so a channel that rises again leaves W
  with fewer bits, and about 40% of entries are halved at their first update.
- A map with a pilot on every entry (DC and N/2 included) gives data symbol 0 of
  a symbol that does not update W exactly 576 of 576 clocks at N = 64, cp = 8
  with four chains, because its data tones wait for the phase (a probe copy of
  the testbench, not a test of the lists). N = 128 to 512 keep 55 to 256 clocks.
- ctl hands a finished record over to its queue entry and frees the slot only
  when the burst ended other than DONE and none of its LLR beats is left in the
  buffer. A DONE record that waits for its whole-burst noise, or any record behind
  a stalled stream, keeps its slot, so an abort with both slots busy can then
  still keep the next head out of search for more than 64 sample times. The
  proofs of `make formal` do not cover the hand-over, which only simulation
  assertions check.
- The carrier loop is stable only for loop_kp of 2 or more and loop_ki of 5 or
  more. At ±40 ppm and N = 512 the first 20 data symbols are about 14 dB worse than
  the last 20, while the drift filter settles from zero.
- Weaknesses of the early-end, phase and front-end mends that are not mended: a saturated sample or gain step up to about six sample times after a
  burst's last window still ends a complete burst as SATURATED or ABORTED (review
  finding R4-4); ctl's window-end table admits a request by slot and index, and
  only eq's check of the slot's last plan and flush (assertion `a_request_live`)
  keeps a stale request from it; a flushed symbol waiting behind a live head in
  eq's two-entry queue keeps its tone-buffer half until the head is done; est takes
  a tone of training symbol 0 of a flushed burst that arrives after the slot's next
  burst has started, and only fft's flush keeps such tones away; with two adjacent
  pilots the drift filter's error is shifted down by 9, so a sampling-clock offset
  is barely followed with such maps; the phase of a map without pilots is only as
  good as the fine CFO estimate; fe's DC tracker does not follow an RF DC step on
  an armed chain until fe's floor rises, and after a gain step under a CW a
  disarmed tracker follows 49 times slower than its time constant.
- The model releases a finished burst's corrector freeze at the latency budget
  after its last window rather than at the clock the control section gives (two
  clocks after the later of its EVM and its last LLR beat), because the datapath
  sections give only bounds for those clocks. Only ctl's unit test checks that
  clock. The model also applies a burst's summed tail correction to its NCO at an
  estimated clock, which no record depends on.
- fe once saw ctl's `o_hold` drop for 4 clocks at a qualification in
  `burst_qam16` (small build), which the control section rules out, and the case
  was not reproduced. No sequence of a freed slot, a bank swap or a second trigger
  in the qualification clock drops it (ctl's unit test checks the last). A
  rejected trigger followed by a new trigger one sample later gives exactly a
  4-clock gap in the small build, which the control section allows, and is the
  likely explanation.
- FFT SQNR on noise-like full-scale input is 66.2 dB at N = 512 and 69.5 dB at
  N = 256 (`make test BUILD=large TEST=fft`). Tones meet 70 dB.
- est's phase hold queue (128 × 86) takes three macros of 256 × 32 in both
  builds, half of each unused. In the small build eq's LLR scale and shift
  memories and ctl's tone map and schedule are flops. ctl's tables would fit one
  2-port macro each and save about 23,000 cells, but they are below the
  architecture's 4,096-bit macro threshold.
- Verilator's IMPURE warning is waived for every simulation build, because the
  unit benches keep their long tasks out of line. The logs of the affected
  benches are the same line for line as with the tasks inlined.
- The sync bench's case `late_start_cp16` depends on the bench's random draw: with
  two other cases placed ahead of it the noise changed, and in the small build T came
  7 samples after the body start with the early window not taken as the third choice.
  It passes in the committed case order and on seeds 1 to 4.
- fgr_eq_queue's assertion `a_queue_overflow` allows a push in the clock of a pop
  while both entries are held, which fft's ownership rule forbids, and fgr_eq_solve
  has no assertion that an estimate's chain is below NUM_CHAINS.
