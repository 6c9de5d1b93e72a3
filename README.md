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

- Front end: alignment FIFOs, DC removal, saturation and clipping flags, gain-step
  blanking, AGC hold and the blind IQ corrector with moments updated on signal
  only.
- Detection: lag-16 autocorrelation over the enabled chains, tracked noise floor,
  plateau qualification at exactly 48 sample times with a lag-8 CW term, clipping
  rejection.
- CFO: coarse estimate from R16 with the ±625 kHz ambiguity resolved from the
  STF's empty bins, 24-bit NCO and CORDIC derotator, fine estimate from the prefix
  correlation, per-training-symbol residual phase, slot ownership of the NCO,
  carrier-loop corrections of the owning slot at a fixed sample after a window.
- Timing: template cross-correlation over chains, first-path search held inside
  the strongest path's prefix, backoff, a prefix correlation that leaves out the
  samples up to the last path it sees, symbol windows with their block-exponent
  lead, window slips of one sample from the drift estimate within the prefix,
  ring buffers in 2-port RAM.
- FFT: radix-2² SDF, 64 to 512 points at run time, block exponents, ping-pong
  tone buffer with two tone-half banks.
- Estimation and solve: LS over one to four training symbols with the cover and
  the image's rotation between them (DR-1, est side), image columns kept off
  unless the training system is well conditioned, wanted-only weights when they
  are off, image ratio smoothed over
  neighbouring pairs as moments (DR-9), noise per chain from the training nulls
  for the solve and from every null tone of the burst for the record (DR-11), joint 2x2 MMSE solve over
  the chains with a regularized divider, image terms turned by the known rotation
  on every data symbol with the increment that derotated it (DR-1, eq side), decision-directed LMS with leakage and
  bounds from data symbol 1 on, max-log demapping of BPSK to 256-QAM to 6 bits,
  EVM.
- Pilots: common phase and slope per data symbol, an alpha-beta drift filter
  whose ramp corrects every data symbol, slip requests, and a proportional-integral
  carrier loop to the NCO, all tagged with the burst slot (DR-8).
- Control: APB4 registers with PSLVERR, two configuration banks with a background
  pair-schedule build, eight-deep descriptor queue, burst sequencer with DONE,
  TIMEOUT, TRUNCATED (a new preamble or signal loss), SATURATED and ABORTED
  records, a cut sample for every ended burst that decides exactly which data
  symbols are delivered, a sample count that a bank swap never changes, 512 × 48 LLR buffer and
  AXI4-Stream output with backpressure. `sw/fgr_regs.h` is the register header.

## Measured results

Each figure names the make target that measured it (seed 1 unless given).

| figure | result | target | make target |
| --- | --- | --- | --- |
| latency, last sample of a symbol to its last LLR, N 64, cp 8, four chains, full map, LMS on | 525 clocks | 576 | `make test BUILD=large TEST=latency` |
| same, small build, one chain | 305 clocks | 576 | `make test BUILD=small TEST=latency` |
| same, every data symbol at every N, cp 8 and N/4, one and four chains, full map | 3,645 of 4,160 clocks at N 512 (large), 473 of 1,088 at N 128 (small), worst against its limit at N 64: 525 of 576 | 8(N + cp) | `make test TEST=latency_sweep` |
| FFT SQNR, full-scale tones, N 64 to 512, worst | 70.6 dB | 70 dB | `make test BUILD=large TEST=fft` |
| detection at 6 dB through the whole receiver, four-tap Rayleigh, CFO and imbalance, 2,000 bursts | 1,998 (large), 1,986 (small) | 99% | `make test TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000"` |
| timing point inside the prefix, bursts found in that run | 1,998 of 1,998 (large), 1,984 of 1,986 (small) | every burst | same |
| false detections in 4 million samples of noise, CW and clipped input, whole receiver | 0 (large), 0 (small) | at most 1 | `make test TEST=false_detect PLUSARGS="+fa_samples=4000000 +max_cycles=20000000"` |
| abort, flush, watchdog or signal loss to search, largest | 2 samples | 64 | `make test TEST=abort_to_search` |
| EVM behind the floating-point receiver, worst frame of the list run | -0.47 dB (large), -0.38 dB (small) | 1.0 dB | `make test TEST=evm_float` |
| same, 18 frames per chain count, worst | -0.09 to -0.36 dB (large, one to four chains), -0.10 dB (small) | 1.0 dB | `make test TEST=evm_float PLUSARGS="+frames=18 +chain_mask=M"` |
| corrector run-in to 45 dB at 200 kHz, worst chain | 27,200 samples | 2^17 (front-end section) | `make test TEST=corrector_runin` |
| corrector image rejection on OFDM-like input, steady state, worst chain | 48.4 dB | 45 dB | `make test BUILD=large TEST=fe` |
| image rejection, corrector and mirror stage, 1 dB and 2° per chain | 53.9 to 63.0 dB | 45 dB | `make test BUILD=large TEST=iq_sweep` |
| image rejection per chain at 0, ±20, ±50 kHz, last ten of 40 data symbols, worst | 45.7 dB (large), 51.9 dB (small) | 45 dB | `make test TEST=iq_cfo` |
| same at ±100, ±150, ±200 kHz and 187.5, -62.5 kHz after 20 data symbols, worst | 40.6 dB (large), 41.1 dB (small) | 45 dB | `make test TEST=iq_cfo_wide` |
| LMS on a drifting four-tap channel, EVM last 20 against first 20 of 200 symbols | -31.98 against -31.00 dB (large), -26.13 against -24.80 dB (small) | within 1 dB | `make test TEST=lms_drift` |
| same with LMS off, last 20 symbols | -23.56 dB (large), -13.09 dB (small) | worse | same |
| carrier step of 2 kHz after training, EVM of the last 20 of 100 symbols | -24.08 dB against -23.64 dB without the step (large) | within 1 dB | `make test TEST=cfo_step` |
| ±40 ppm sampling offset at N 512, slips and EVM last 20 against first 20 | 2 slips each way, -28.62 and -27.81 dB against -20.26 and -19.93 dB | within 1 dB | `make test BUILD=large TEST=clock_ppm` |
| multiplier bit-products, whole design | 39,300 (large), 29,177 (small) | 28,000 (large), 14,000 (small) | Yosys count, `doc/implementation.rst` |
| flop bits, whole design | 51,725 (large), 40,856 (small) | 40,000 (large), 22,000 (small) | same |
| multiplier bit-products, est, eq, solve, pilot and demap | 26,286 (large), 18,139 (small) | 15,000 (large) | same |
| cells without mapping buffers, small build | 780,702 (953,877 before the area rebuild) | 250,000 | `make synth BUILD=small` |
| worst setup slack, slow corner, ideal wires, small build | -2.171 ns (APB read from `i_paddr` to `o_prdata`) | 0 | same |
| sequencer and stream-buffer proofs | 3 of 3 pass (one a 16-clock bound) | | `make formal` |
| mutants killed or proved equivalent | 39 of 53, 2 waived, 11 survived and listed, m59 skipped with the large sync bench's known failure | 30, at most 2 waived | `dv/mutants/run.sh`, rows as in `doc/mutants.rst` |

The long detection, false-detection and EVM runs sit outside CI, and their short
versions are in the test lists. The long detection and false-detection runs were
made with the lag-8 detector rule of this revision, and the small build's long
detection run was repeated with the prefix skip of the timing section, with the
same result. The 18-frame EVM runs were made with the prefix skip's floor of cp/4,
before the rotated LS weights in est, the whole-burst noise in the record and the
pipeline stages in eq and det were merged, and were not repeated after the area
rebuild. The other figures were measured on the rebuilt RTL. `doc/verification.rst` gives every
figure with its options.

## Running

```
make lint test elab BUILD=large
make lint test elab BUILD=small
make formal
dv/mutants/run.sh -c all
make test BUILD=large TEST=fft
make test BUILD=large TEST=burst_rand SEED=17
make test BUILD=large TEST=iq_sweep PLUSARGS=+amp_db=1.0+phase_deg=2.0
make synth BUILD=small
make place BUILD=small
make pnr BUILD=small
```

The first four lines are what CI runs (`.ci/run`). They need Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, eqy, ccache and Python 3 with NumPy. `make test` runs every
unit testbench under `dv/unit/` and every top-level test in
`dv/tests/<build>.list`, and ends with a line of the form `N passed, N failed`.
Tests listed in `dv/tests/known_failures.txt` are reported but do not fail the
run. `synth`, `place` and `pnr` use the OpenROAD flow on IHP SG13G2 and run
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

- `first_burst_cfo` (both builds) fails: the first burst after reset at 200 kHz
  reaches 24 to 28 dB of image rejection against 45 dB. The blind corrector
  starts from w = 0, and its stated convergence time is 2^17 signal samples. The
  mirror-tone stage cannot help at that CFO, because after the derotator the image
  lies 2·CFO·N/fs tones off its mirror (1.28 tones at N = 64), which the pair
  model does not hold. An imbalance estimate from the training symbols applied
  before the derotator is not built.
- `iq_cfo_wide` (both builds) fails: at ±100 to ±200 kHz, 187.5 and -62.5 kHz the
  rejection per chain after 20 data symbols is 40.6 to 48.1 dB (large) and
  41.1 to 49.1 dB (small) against 45 dB, with the image columns off as the reset
  `img_cfo_limit` decides. The corrector's own w gives 45.1 to 58.7 dB on these
  bursts, and the fit over 20 symbols at 40 dB resolves the image only to a noise
  share of 33 to 41 dB, so the test cannot tell an image near 45 dB from its own
  noise. With the columns on at these CFOs (`img_cfo_limit` of 0x1000) the
  rejection fell to 29.8 to 36.1 dB, worse than the corrector alone, which is why
  the reset value keeps them off beyond about 5 kHz at N = 64.
- `sync` unit test (large build) fails in case n512_cp8_mask10: at N = 512, cp = 8
  with a four-tap channel the peak-to-mean of the search window is 2.60, below the
  ratio of 3 that the search needs, so fine timing fails.
- `detect_6db` (small build) fails with 39 of 40 bursts found. The long run finds
  1,986 of 2,000 (14 misses, all TIMEOUT with NO_TIMING, nine beyond 400 kHz and
  two within ±200 kHz; the test draws the CFO over ±625 kHz), and two of the found
  bursts have their timing point 26 samples before and 14 after the body's start.
- The signal-loss rule ends a burst whenever a data symbol's energy falls 4.3 dB
  below the STF's level, so a fade of that depth inside a burst truncates it.
  `lms_bound` therefore reaches the LMS bound with a fade of 2.5 dB from a burst
  level whose solved weights already sit near the bound.
- The prefix correlation leaves out the samples up to the last path that the
  timing search sees, and at least cp/4 of them. A weaker path further behind, or a
  path ahead of the first path that a late timing point leaves, still spoils pairs.
  In `prefix_skip` an echo of 0.6 at 14 samples with cp = 16 (D held at the limit
  of 12) leaves the record's CFO 5.0 kHz off in the large build and 41 kHz off in
  the small build, outside the four-tap channel of the EVM target.
- The floating-point reference trails the design on every `evm_float` frame, by
  0.09 to 2.27 dB in the 18-frame runs, so the 1.0 dB check has that much slack. The reference has not been improved.
- The area rebuild is not finished. The quick Yosys count gives 39,300
  bit-products and 51,725 flop bits in the large build against 28,000 and 40,000,
  and 29,177 and 40,856 in the small build against 14,000 and 22,000. The back end
  (est, eq, pilot, demap) has 26,286 bit-products in the large build against
  15,000. What remains: det (3,288 bit-products, ten products per clock, and two
  threshold products of 38 x 8 and 41 x 8 bits), fe (2,128) and fgr_pilot (2,644,
  with products of 16 x 32, 25 x 24 and 50 x 14 bits) still have operands wider
  than 18 bits, because narrowing them changes results that need the long
  detection and corrector runs again. The FFT's twiddle multipliers (3,036) were
  not touched. The small build's eq shares its combiner and LMS over four clocks
  per beat but keeps the rotation and the LMS error at one output per clock, so its
  data pass has about 45% of the large build's products, not a quarter.
  fgr_ctl_slot's update logic (about 16,000 mux bits per slot) was not rewritten.
  est's two accumulation CORDICs still turn one tone per clock, registered every
  second micro-rotation, and fgr_pilot keeps its pipelined CORDIC because a pilot
  can arrive every second clock.
- `make synth BUILD=small` gives 780,702 cells without mapping buffers against
  250,000 (953,877 before the area rebuild). Every unit is over its limit: eq
  176,829 (45,000), est 154,611 (35,000), ctl 92,141 (30,000), sync 68,949
  (25,000), fft 62,986 (32,000), cfo 59,215 (20,000), det 52,968 (18,000), pilot
  51,965 (10,000), fe 40,761 (15,000), demap 20,275 (10,000). ctl grew, because the
  small build's tables are below the macro threshold and stay flops behind the RAM
  wrapper. The worst setup slack at the slow corner with ideal wires is -2.171 ns,
  on the combinational APB read from `i_paddr` to `o_prdata` between the half-clock
  input and output delays. The first synthesis of the rebuilt RTL had stopped
  because eq's phasor table became a ROM over the flow's 4,096-bit memory limit,
  and the table was cut to 256 words. `make synth BUILD=large` has not finished on
  any revision, and `make place` and `make pnr` have not run on the rebuilt RTL.
- `fgr_div.sv`, the pipelined divider, no longer has an instance in the design,
  and only its unit bench uses it. It has not been removed yet.
- `latency_sweep` (large build) fails: at N = 64, cp = 8, four chains and LMS on, a
  tone map with a pilot in 25 or 31 pairs takes 600 and 646 clocks against 576 in
  every symbol that updates W. More than 24 pilot entries would fill the LMS delay
  memory (128 words) and the update queue before the pilot phase returns, so such a
  symbol walks its pilot entries in a pass of their own (review finding R2-1).
  Neither a larger delay memory nor a commit rule that refuses such maps is built.
  Every other point of the sweep, and the small build, meet the figure.
- `reset_tables_s3` (both builds) fails: a burst posted before the first commit and
  received with the reset bank (zero template, all-null tone map) ends ABORTED with
  cause BUF_OVR, where the model gives DONE with no LLR beat. The test fails the
  same way on the revision before the rebuild. The cause has not been traced.
- Eleven mutants survive and are listed (m31, m39, m40, m45, m47, m49, m52, m56,
  m57, m61 and m62, `doc/mutants.rst`). m31 was proved equivalent before the eq
  rebuild, and its proof does not finish on the rebuilt combiner. Most are reset values that no test can see or
  compares whose ties never occur, but m61 inverts fgr_sync_lead's sample-enable
  test and the sync bench still passes, which points at a missing check.
- The sequencer proof (`make formal`) covers single steps of the front state
  machine (back to IDLE one clock after a flush, a TIMEOUT or the end of
  acquisition, armed one clock after a timing failure) and its watchdog, with
  k-induction at depth 4 in the small build. The return to search through a bank
  swap or a freed slot, fgr_ctl as a whole and the large build are not proved. The
  stream buffer's order is checked to a bound of 16 clocks only, and both slots
  sharing the buffer are not covered (`doc/verification.rst`).
- The wait of a DONE record for est's whole-burst noise is covered only by ctl's
  unit test and its assertions, because est's pulse reaches ctl before the last
  LLRs in every top-level test. In `noise_minmap` the whole-burst noise is 1.1 to
  3.6 dB above the training noise, and with the smallest tone map the DC null holds
  about ten times the noise power at 30 dB (the DC tracker's ripple). Which null
  carries the rest has not been traced.
- eq's lookup of the increment of a data window is exact only while the NCO
  increment changes at most once between the window's last sample and its arrival
  at eq. Two assertions check this, and neither fired in any run.
- The carrier loop's phase steps turn the image by twice the step, which eq's
  image rotation does not include.
- The carrier loop's corrections of a burst's last three data symbols are never
  applied, so the record's CFO leaves them out. The loop is stable only for
  loop_kp of 2 or more and loop_ki of 5 or more. At ±40 ppm and N = 512 the first
  20 data symbols are about 8 dB worse than the last 20, while the drift filter
  settles from zero.
- The DC tracker keeps adapting during a burst and notches the tone at minus the
  CFO after derotation. At N = 512 and 150 kHz that tone's error is 3.3 dB above
  its signal, and at 35 dB and 149 to 190 kHz it costs up to 4.8 dB of EVM
  against a constant DC estimate (0.7 dB with dc_shift = 12).
- A CW 22.5 dB below a burst, arriving before it, can put the timing point 61
  samples early. Such a burst ends DONE with its CFO 134 kHz off and an EVM of
  -7.6 dB.
- FFT SQNR on noise-like full-scale input is 66.2 dB at N = 512 and 69.5 dB at
  N = 256 (`make test BUILD=large TEST=fft`). Tones meet 70 dB.
- est keeps a 128-tone phase hold queue (three macros) that the architecture's
  memory table does not list. In the small build eq's LLR scale and shift memories
  are flops (about 24,800 cells).
- The model releases a finished burst's corrector freeze at the latency budget
  after its last window rather than at the clock its record is ready, which the
  control section gives. Every test in the lists agrees with it.
- Coverage is not set up.
- `.ci/run` on two cores (`taskset -c 0,1`) took 42 minutes up to the end of the
  proofs (installs, lint, test and elab of both builds, `make formal`). The mutant
  run (`dv/mutants/run.sh -c all`, 50 rows run) took 991 s on six cores and 74
  minutes of CPU time with an empty object cache, so on two cores the whole run
  would take about 80 minutes against 60. It was not timed on two cores.
- Mutants m07 and m25 are waived and m15 is equivalent only for beats qualified
  by their valid (`doc/mutants.rst`).
