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
- Timing: template cross-correlation over chains, first-path search and backoff,
  symbol windows with their block-exponent lead, ring buffers in 2-port RAM.
- FFT: radix-2² SDF, 64 to 512 points at run time, block exponents, ping-pong
  tone buffer with two tone-half banks.
- Estimation and solve: LS over one to four training symbols with the cover,
  wanted-only weights when the image columns are off, noise per chain, joint 2x2
  MMSE solve over the chains with a regularized divider, pilot phase and slope,
  max-log demapping of BPSK to 256-QAM to 6 bits, EVM.
- Control: APB4 registers with PSLVERR, two configuration banks with a background
  pair-schedule build, eight-deep descriptor queue, burst sequencer with DONE,
  TIMEOUT, TRUNCATED, SATURATED and ABORTED records, 512 × 48 LLR buffer and
  AXI4-Stream output with backpressure. `sw/fgr_regs.h` is the register header.

## Measured results

Each figure names the make target that measured it (seed 1).

| figure | result | target | make target |
| --- | --- | --- | --- |
| latency, last sample of a symbol to its last LLR, N 64, cp 8, four chains, full map | 556 clocks | 576 | `make test BUILD=large TEST=latency` |
| same, small build, one chain | 266 clocks | 576 | `make test BUILD=small TEST=latency` |
| FFT SQNR, full-scale tones, N 64 to 512, worst | 70.6 dB | 70 dB | `make test BUILD=large TEST=fft` |
| detection at 6 dB, 2,000 STF bursts | 2,000 of 2,000 | 99% | `make test TEST=det PLUSARGS=+bursts_6db=2000` |
| false detections in 4.8 million samples of noise, CW and clipped input | 0 | at most 1 in 4 million | `make test TEST=det PLUSARGS=+fa_samples=4000000` |
| corrector image rejection on OFDM-like input, steady state, worst chain | 48.4 dB | 45 dB | `make test BUILD=large TEST=fe` |
| image rejection, corrector and mirror stage, 1 dB and 2° per chain | 55.0 to 64.0 dB | 45 dB | `make test BUILD=large TEST=iq_sweep` |
| mutants killed or proved equivalent | 28 of 30, 2 waived | 30, at most 2 waived | `dv/mutants/run.sh -c all` |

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
found by a test or by reasoning.

- `first_burst_cfo` (both builds) fails: the first burst after reset at 200 kHz
  reaches 24 to 28 dB of image rejection against 45 dB. The blind corrector
  starts from w = 0, and an estimate of the imbalance from the training symbols
  is not built.
- `sync` unit test (large build) fails in case n128_mask9: at N = 128, cp = 16
  the first-path rule takes a correlation sidelobe 10 samples before the body,
  and backoff 8 then puts the timing point outside the prefix.
- `eq` unit test (small build) fails in cases flush, stopped, takeover and
  full_map: with one chain single tones are 35 to 250 LSB off the testbench
  model. The cause is not found.
- `burst_rand SEED=2` (large build, outside the test lists) fails on its third
  burst: the record's corrector w, noise and EVM differ from the model (chain 1
  w 0x0414ff53 against 0xffe50021). Not diagnosed. Its first two bursts, N = 512
  with 38 pilot entries, stalled the equalizer before the pilot pass was split
  from the data pass and now end DONE as expected. No unit test has such a map
  yet.
- Not built: the decision-directed LMS, smoothing of the image ratio (DR-9), the
  image rotation between symbols in the LS weights and the data pass (DR-1), the
  pilot loop filter to the NCO and the drift and slip outputs (their valids stay
  low), TRUNCATED on signal loss, noise from the null tones of data symbols, and
  a port for est's count of late training tones.
- The blind corrector needs about 100,000 signal samples to settle. Short
  top-level tests see 40 dB from it alone, and 45 dB is met there only together
  with the mirror stage.
- FFT SQNR on noise-like full-scale input is 66.2 dB at N = 512 and 69.5 dB at
  N = 256 (`make test BUILD=large TEST=fft`). Tones meet 70 dB.
- `make synth BUILD=small` gives 1.65 million cells and 16 SRAM macros. Its
  pre-placement slack (-296 ns away from the reset) comes from unbuffered nets
  and says nothing about the 80 MHz target. `make synth BUILD=large` did not
  finish in 80 minutes and `make pnr BUILD=small` was not run. The design must
  shrink first: eq's solve alone has 63 multipliers, and most multipliers do not
  scale with the number of chains.
- Several memories differ from the architecture's table: W is 1028 × 128, the
  scale memory 257 × 32, eq keeps a 128 × 140 buffer of solve beats and est a
  128-tone phase hold queue.
- A change of chain_mask at a bank swap empties the alignment FIFOs, so one sample
  time is not issued and the sample counter falls one behind the ADC samples.
- Stages that may miss 80 MHz have not been timed: fe's normalization, det's R16
  scaling and the path from eq's ready to est's RAM read.
- Coverage and formal targets are not set up. Top-level tests for DR-3, DR-6,
  DR-8 with a large residual, DR-9, the minimum tone map's noise and the
  all-chains deep fade are not written, and no top-level test uses the four-tap
  Rayleigh channel, a CW interferer or clipping yet.
- The EVM requirement against the floating-point receiver
  (`dv/scripts/float_rx.py`) is not checked by a make target.
- Mutants m07 and m25 are waived and m15 is equivalent only for beats qualified
  by their valid (`doc/mutants.rst`).
