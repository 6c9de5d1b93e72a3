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
training window has arrived. Each data window then gives one LLR beat per data
tone in stream order. Nothing in the model depends on clock timing, so the
scoreboard compares beat contents and order, never cycles.

Interface
---------

========================================  =====================================================
method                                    use
========================================  =====================================================
``new(num_chains, fft_log2_max)``         build parameters, which set the FFT stage widths
``start_burst(cfg, tmap, plan)``          active bank and the burst plan, clears all state
``push_window(win, re, im, tph, inc)``    one window as the rings hold it, for every enabled
                                          chain, with the training residual phase (angle
                                          units) and the NCO increment at that window
``drop_symbol()``                         the next data window is dropped by ctl
``llr_q``                                 expected beats in stream order, tag exponents filled
``finish_burst(evm, noise, ratio)``       DONE-record fields at the end of the burst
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
``fgr_be_est``      rotation by the residual phase, even and  Datapath, Estimation
                    odd accumulators, LS read-out, A terms,
                    noise, image switch, residual ratio
``fgr_be_eq``       noise reciprocal, Gram matrix, inverse,   Datapath, Equalizer
                    combiner weights, shift, scales, data
                    combiner and exponent alignment
``fgr_be_pilot``    common phase and slope per data symbol    Datapath, Pilot
``fgr_be_demap``    max-log LLRs, scaling, 6-bit saturation,  Datapath, Demapper, and
                    Gray mapping, EVM                         Interface, Data
``fgr_be_lib``      CORDIC rotation and vectoring, divider    Datapath, Library modules
``fgr_be_dump``     writer of the burst dump for the          this document
                    floating-point receivers
``fgr_model_be``    burst flow, pilot and data walks, beats   Architecture, Data pass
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
The testbench ``tb_model_be`` runs these bursts through the model and requires
every LLR sign to match the transmitted bit and every beat count to be n_sym ×
data tones:

- every modulation, one to four chains, N = 64 to 512, n_train from 1 to 4
- image terms of -24 dB with n_train = 2, where the residual ratio of chain 0
  must also match β/conj(α)
- tone maps in which data tones have pilot and null mirrors, without noise and
  at 40 dB SNR, with image terms of -28 dB when n_train >= 2 (a single training
  symbol estimates no image column)
- a residual frequency of 0.05/N rad per sample at 45 dB SNR, with the training
  phase given as tph, which the pilot phase must follow over eight symbols

It also checks the CORDIC rotation against real arithmetic and, with
``+dump=FILE``, writes a whole 16-QAM burst as ADC samples through
``fgr_be_dump`` and runs the same burst through the model.

The FFT class is checked against NumPy. ``tb_fft_dump`` writes random windows
and their model outputs, and ``dv/scripts/fft_check.py`` compares
y·2^exp with ``numpy.fft.fft`` of the ring samples. The requirement's 70 dB is
applied to full-scale complex tones at random frequencies. Full-scale noise-like
windows are reported as a second figure.

Both self-tests are built by hand into ``build/verif_b`` (commands below).

.. code-block:: text

   verilator --binary -O2 -CFLAGS -O1 -CFLAGS -march=x86-64 rtl/pkg/fgr_pkg.sv \
     dv/tb/model_be/selftest/tb_model_be.sv --top-module tb_model_be -Mdir build/verif_b/model_obj
   verilator --binary -O2 -CFLAGS -O1 -CFLAGS -march=x86-64 rtl/pkg/fgr_pkg.sv \
     dv/tb/model_be/selftest/tb_fft_dump.sv --top-module tb_fft_dump -Mdir build/verif_b/fft_obj
   build/verif_b/model_obj/Vtb_model_be +seed=1
   build/verif_b/fft_obj/Vtb_fft_dump +out=build/verif_b/fft_dump.txt
   python3 dv/scripts/fft_check.py build/verif_b/fft_dump.txt

Floating-point receivers
------------------------

``dv/scripts/float_rx.py`` holds the floating-point reference receiver and the
ideal-IQ, perfect-channel receiver. Both read one burst dump and print MEASURE
lines with the post-combining EVM in dB. The requirement compares the design's
EVM with the floating-point reference on the same frames.

The floating-point reference follows the architecture's steps in double
precision:

- DC removed from the samples before the burst
- the blind corrector z = r - w·conj(r) from the second moments of every sample
  outside the preamble, because the STF and LTF are not proper signals
- coarse CFO from the lag-16 STF correlation and fine CFO from the prefix
  correlation of the training symbols, skipping the first half of each prefix,
  which holds the channel's tail
- per pair and chain the LS of the 2x2 mirror model over the training symbols,
  with the image columns turned by the known rotation between symbols
- noise from the null tones of the training symbols, the MMSE combiner
  G^-1 Σ A^H b / σ² with its bias removed, and a pilot phase and slope per symbol

The corrector estimate is only as good as the number of samples outside the
preamble, so a dump should start at least the corrector's convergence time before
the burst (the self-test bursts start 4,000 samples in). The ideal receiver
removes the dumped α and β exactly, derotates by the dumped CFO and combines with
the dumped channel taps (maximum ratio), so it shows what noise alone allows.

With ``--design-evm V`` the script also takes the EVM field of the DONE record
(u0.16) and passes when it lies within 1.0 dB of the reference. The record's EVM
is decision-directed, so it is compared with the reference's decision-directed
figure (``float_evm_dd``). So far the script has been run on the bursts of its own
``--selftest`` and on the dump of ``tb_model_be``. No top-level test writes a
dump yet.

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
=============================  ==========================================================

The ideal receiver needs every true-value line. Without ``tx`` lines only the
decision-directed EVM is given. ``python3 dv/scripts/float_rx.py --selftest``
builds four bursts in memory (16- to 256-QAM, one to four chains, up to 200 kHz
CFO, 1 dB and 2° of imbalance) and checks that the CFO estimate is within 3 kHz
and that the reference stays within 6 dB of the ideal receiver.

Self-test results
-----------------

Measured by the commands above (seeds 1 to 8 for the model, seed 1 for the
FFT dump).

==============================================  ==========================================
figure                                          value
==============================================  ==========================================
bursts with every LLR sign and count right      117 to 118 of 128, seeds 1 to 8
worst data-aided EVM of the passing noise-free  -60.0 to -62.2 dB
bursts with n_train >= 2
CORDIC rotation error against real arithmetic   1.46 to 1.50 angle LSB, worst of 4,000
FFT against NumPy, full-scale tones             70.84 dB worst (N = 512)
FFT against NumPy, full-scale noise             67.51 dB worst (N = 512)
record EVM field against data-aided EVM         within 1.7 dB at 40 and 45 dB SNR
model EVM field against the float reference     -34.55 dB against -34.19 dB, ideal
                                                receiver -37.76 dB (dumped 16-QAM burst,
                                                N = 128, two chains, 35 dB, seed 1)
residual ratio of chain 0 against β/conj(α)     within 33 LSB (Q0.15) on every burst
                                                with image terms and n_train >= 2
==============================================  ==========================================

Every failing burst has data tones with a null mirror, and every wrong LLR
belongs to such a tone, whose equalized value is exactly zero. This follows from
the inverse in the Equalizer section (first gap below). The failures appear
without noise at N = 64 to 512 and at 40 dB SNR with four chains, and the test is
kept as it is.

The float reference is run on the dump as

.. code-block:: text

   build/verif_b/model_obj/Vtb_model_be +seed=1 +dump=build/verif_b/burst_dump.txt
   python3 dv/scripts/float_rx.py build/verif_b/burst_dump.txt --design-evm 23

Gaps in the specification
-------------------------

These are the places where the sections were silent, ambiguous or in conflict
when the model was written. The model follows the reading given here.

- The inverse in the Equalizer section shifts G11 and G22 by s. When one output
  of an entry is strong and the other weak, s reaches 9 or more and the weak
  diagonal term (256 for a null tone) becomes zero, so the adjugate entry and the
  combiner row of the strong output vanish. A data tone whose mirror is null then
  equalizes to zero once its post-combining SNR passes about 45 dB (2^15). With
  four chains at 40 dB this is within the test range. Case: N = 64, four chains,
  n_train = 1, 64-QAM, tones 3 and 11 null, 40 dB SNR. Tones 53 and 61 give
  X = 0 and every LLR 0. With G11' and G22' floored at 1 in a scratch copy of the
  model, every self-test burst passed (seeds 1 to 4), because with G12 = 0 the
  weak diagonal term cancels between the adjugate and the determinant.
- The scale rule of the Equalizer section saturates at 65535 only for s >= 8. For
  2 <= s < 8 the value q_i >> (8 - s) is about G_ii, which passes 65535 once the
  post-combining SNR is above 24 dB, the normal operating range. The model
  saturates in both cases.
- The divider width Q_W is not given for r(c), q, q0 and q1 in the Equalizer
  section or for the noise division in the Estimation section. q reaches 2^15
  exactly when Dn = 2^29, which needs Q_W >= 17, and q0 and q1 reach 2^23. The
  model does not saturate these quotients.
- The pilot observation z = X·conj(pilot) is called exact, while the pilot
  record carries 16-bit parts, and -(-32768) does not fit. The model keeps the
  exact value.
- The Estimation section says that est's ``o_texp`` is not yet wired to eq's
  ``i_texp`` at the top level. The model assumes it is.
- Noise comes from the null tones of the training symbols only. The architecture
  takes it from null tones in training and data.
- est ignores training tones that arrive while its previous estimate waits for
  eq. The model cannot see that timing and assumes it never happens.
- Smoothing of the image ratio, the image rotation between symbols, the LMS and
  the MMSE bias removal are not in the sections yet, so they are not in the model.
- The EVM field is the mean error power in u0.16. At -35 dB one LSB is 0.2 dB
  and at -40 dB it is 0.7 dB, which uses much of the requirement's 1.0 dB margin
  against the reference at the high end of the SNR range.
- The output exponent of the FFT section leaves the mantissa about a bit short
  at N = 512. Full-scale tones off a bin centre reach 70.8 dB, just above the
  requirement, and noise-like windows 67.5 dB.
