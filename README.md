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
  plateau qualification at exactly 48 sample times, CW and clipping rejection.
- CFO: coarse estimate from R16 with the ±625 kHz ambiguity resolved from the
  STF's empty bins, 24-bit NCO and CORDIC derotator, fine estimate from the prefix
  correlation, per-training-symbol residual phase, slot ownership of the NCO.
- Timing: template cross-correlation over chains, first-path search held inside
  the strongest path's prefix, backoff, symbol windows with their block-exponent
  lead, ring buffers in 2-port RAM.
- FFT: radix-2² SDF, 64 to 512 points at run time, block exponents, ping-pong
  tone buffer with two tone-half banks.
- Estimation and solve: LS over one to four training symbols with the cover,
  wanted-only weights when the image columns are off, noise per chain, joint 2x2
  MMSE solve over the chains with a regularized divider, pilot phase and slope,
  max-log demapping of BPSK to 256-QAM to 6 bits, EVM.
- Control: APB4 registers with PSLVERR, two configuration banks with a background
  pair-schedule build, eight-deep descriptor queue, burst sequencer with DONE,
  TIMEOUT, TRUNCATED (a new preamble or signal loss), SATURATED and ABORTED
  records, a sample count that a bank swap never changes, 512 × 48 LLR buffer and
  AXI4-Stream output with backpressure. `sw/fgr_regs.h` is the register header.

## Measured results

Each figure names the make target that measured it (seed 1 unless given).

| figure | result | target | make target |
| --- | --- | --- | --- |
| latency, last sample of a symbol to its last LLR, N 64, cp 8, four chains, full map | 551 clocks | 576 | `make test BUILD=large TEST=latency` |
| same, small build, one chain | 266 clocks | 576 | `make test BUILD=small TEST=latency` |
| FFT SQNR, full-scale tones, N 64 to 512, worst | 70.6 dB | 70 dB | `make test BUILD=large TEST=fft` |
| detection at 6 dB through the whole receiver, four-tap Rayleigh, CFO and imbalance, 2,000 bursts | 1,998 (large), 1,983 (small) | 99% | `make test TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000"` |
| timing point inside the prefix, bursts found in that run | 1,998 of 1,998 (large), 1,981 of 1,983 (small) | every burst | same |
| false detections in 4 million samples of noise, CW and clipped input, whole receiver | 49 (large), 105 (small) | at most 1 | `make test TEST=false_detect PLUSARGS="+fa_samples=4000000 +max_cycles=20000000"` |
| abort, flush, watchdog or signal loss to search, largest | 2 samples | 64 | `make test TEST=abort_to_search` |
| EVM behind the floating-point receiver, worst frame, four chains | 3.88 dB | 1.0 dB | `make test BUILD=large TEST=evm_float` |
| corrector run-in to 45 dB at 200 kHz, worst chain | 27,200 samples | not specified | `make test TEST=corrector_runin` |
| corrector image rejection on OFDM-like input, steady state, worst chain | 48.4 dB | 45 dB | `make test BUILD=large TEST=fe` |
| image rejection, corrector and mirror stage, 1 dB and 2° per chain | 55.0 to 64.0 dB | 45 dB | `make test BUILD=large TEST=iq_sweep` |
| multiplier bit-products, whole design | 42,201 (large), 32,675 (small) | | Yosys count, `doc/implementation.rst` |
| mutants killed or proved equivalent | 28 of 30, 2 waived | 30, at most 2 waived | `dv/mutants/run.sh -c all` |

The long detection, false-detection and EVM runs sit outside CI, and their short
versions are in the test lists. The two long detection runs were made before the
detector was changed to take its arm with the sample time it applies to, and were
not repeated after it. `doc/verification.rst` gives every figure with its
options.

## Running

```
make lint test elab BUILD=large
make lint test elab BUILD=small
dv/mutants/run.sh -c all
make test BUILD=large TEST=fft
make test BUILD=large TEST=burst_rand SEED=17
make test BUILD=large TEST=iq_sweep PLUSARGS=+amp_db=1.0+phase_deg=2.0
make synth BUILD=large
make pnr BUILD=small
```

The first three lines are what CI runs (`.ci/run`). They need Verilator 5.052,
slang, Yosys with read_slang, eqy and Python 3 with NumPy. `make test` runs every
unit testbench under `dv/unit/` and every top-level test in
`dv/tests/<build>.list`, and ends with a line of the form `N passed, N failed`.
Tests listed in `dv/tests/known_failures.txt` are reported but do not fail the
run. `synth` and `pnr` use the OpenROAD flow on IHP SG13G2 and run outside CI
(`doc/implementation.rst`).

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
  starts from w = 0, and an estimate of the imbalance from the training symbols
  is not built.
- `sync` unit test (large build) fails in case n512_cp8_mask10: at N = 512, cp = 8
  with a four-tap channel the peak-to-mean of the search window is 2.60, below the
  ratio of 3 that the search needs, so fine timing fails.
- `gain_step_ltf0` (both builds) fails: a gain step inside training symbol 0,
  after the timing point but before fine timing reports it, is ignored, and the
  burst ends DONE instead of ABORTED GAIN_STEP.
- `gain_step_data` (large build) and `burst_rand_s3` (small build) fail: after a
  gain step in data the design delivers one data symbol fewer than the model. The
  documents do not give in sample times when a symbol enters the equalizer.
- `burst_qam256` (large build) fails on a noise one LSB above the model after a
  gain step before the burst, `burst_rand_s7` (large build) on the corrector w and
  noise of one chain, and `burst_qam16` (small build) on the record's img_off at
  -107.8 kHz under a CW interferer. Their causes are not found.
- `evm_float` (large build) fails: 256-QAM at 35 dB and 190 kHz is 3.88 dB behind
  the floating-point receiver. The long runs show 1.9 to 3.6 dB at that point in
  every chain count.
- `detect_6db` (small build) fails with 39 of 40 bursts found. The long run finds
  1,983 of 2,000 (17 misses, all TIMEOUT with NO_TIMING, nine beyond 540 kHz), and
  two of the found bursts have their timing point 22 and 49 samples before the
  body.
- False detections miss the target by far (49 and 105 in 4 million samples).
  Almost all come from a CW 0 to 5 dB above the noise, which passes both the
  periodic and the CW rule of the detector. A weak CW before a burst can also make
  a trigger qualify on the STF with its estimated start up to about 48 samples
  early, so that fine timing fails. A change of the detector's rule is proposed in
  `doc/datapath/det.rst` and not made.
- The signal-loss threshold sits close to the noise: the detector's floor is only
  0.25 to 0.3 of the mean window power a few thousand samples after reset, so a
  symbol sent after the transmitter stops can pass the check.
- Not built: the decision-directed LMS, smoothing of the image ratio (DR-9), the
  image rotation between symbols in the LS weights and the data pass (DR-1), the
  pilot loop filter to the NCO and the drift and slip outputs (their valids stay
  low), noise from the null tones of data symbols, and a port for est's count of
  late training tones. The all-chains faded pair corner case is not tested.
- The specification gives no convergence time for the blind corrector. The
  run-in is measured against 2^18 samples.
- FFT SQNR on noise-like full-scale input is 66.2 dB at N = 512 and 69.5 dB at
  N = 256 (`make test BUILD=large TEST=fft`). Tones meet 70 dB.
- The back end has 28,087 multiplier bit-products in the large build against
  15,000: the solve's combiner, the data pass and est's pair moments are not
  shared further (`doc/implementation.rst`).
- `make synth` has not been run on the current RTL. The last run, `make synth
  BUILD=small` before the units were made smaller, gave 1.65 million cells.
  `make synth BUILD=large` and `make pnr BUILD=small` have not finished, and no
  figure says anything about 80 MHz yet. Stages that may miss 80 MHz have not been
  timed: fe's moments stage, the three-multiply pre-adds, the CORDIC gain sum,
  demap's third stage and pilot's multiply-and-subtract stages.
- est keeps a 128-tone phase hold queue that the architecture's memory table does
  not list, and eq's 1024 × 141 buffer of estimate beats adds 144 kbit to the
  large build.
- The model releases a finished burst's corrector freeze at the latency budget
  after its last window rather than at the clock its record is ready, which the
  control section gives. Every test in the lists agrees with it.
- Coverage and formal targets are not set up.
- Mutants m07 and m25 are waived and m15 is equivalent only for beats qualified
  by their valid (`doc/mutants.rst`).
