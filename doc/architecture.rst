Architecture
============

Fuengirola-OFDM receives scheduled OFDM bursts on one to four direct-conversion
chains and delivers 6-bit LLRs and one status record per descriptor. The whole
block runs in one 80 MHz clock domain with one synchronous active-low reset.
ADC samples arrive per chain at 20 Msps, so a sample time is four clocks in both
builds.

.. code-block:: text

   ADC x C --> fgr_fe --+--> fgr_det -----------------------------+
   AGC <-----> (blank)  |                                         v
                        +--> fgr_cfo (NCO derotator) --> fgr_sync (ring, xcorr) --> fgr_fft --> tone buffer
                               ^  ^ R16 from det          |  CP correlation       |               |
                               |  +-----------------------+                       v               v
                               +------ loop filter ----- fgr_pilot <-- pilots -- fgr_eq <------ fgr_est (A)
                                                             | phase, slope ----> |
                                                                                  v
                                           APB4 <--> fgr_ctl <-- LLRs -- fgr_demap <--+
                                                     AXI4-Stream out, IRQ

The two builds come from the same RTL through two top-level parameters.

=========  ==========  ============  =====================================
build      NUM_CHAINS  FFT_LOG2_MAX  datapath
=========  ==========  ============  =====================================
large      4           9             one chain-sample per clock
small      1           7             one chain-sample every four clocks
=========  ==========  ============  =====================================

Units
-----

=========  ===========================================================================
unit       work
=========  ===========================================================================
fgr_fe     Alignment FIFOs, DC removal, saturation and clipping flags, gain-step
           blanking, blind IQ corrector, AGC hold.
fgr_det    Lag-16 autocorrelation over the enabled chains, noise-floor threshold,
           plateau qualification, CW and clipping rejection, R16 for the coarse CFO.
fgr_cfo    CORDIC angles, ambiguity resolution, 24-bit NCO and derotator, fine CFO,
           per-training-symbol residual phase.
fgr_sync   Sample rings, template cross-correlation, first path and backoff, symbol
           windows, CP correlation, window slip.
fgr_fft    Radix-2² SDF FFT of 64 to 2^FFT_LOG2_MAX points with block exponents, tone
           stream and ping-pong tone buffer.
fgr_est    LS training accumulators per chain and tone pair, smoothing of the image
           ratio, noise variance per chain.
fgr_eq     Joint 2x2 solve over chains, W memory, data pass with pilot correction and
           LMS tracking.
fgr_pilot  Common phase and slope per data symbol, loop filter to the NCO, drift.
fgr_demap  Max-log LLRs with per-tone scaling, 6-bit saturation, EVM.
fgr_ctl    APB4 registers, configuration banks and tables, descriptor queue, burst
           sequencer, records, LLR buffer and AXI4-Stream output.
=========  ===========================================================================

Library modules are shared by the units: ``fgr_ram_1p`` and ``fgr_ram_2p`` (RAM
wrappers), ``fgr_fifo``, ``fgr_cordic`` (pipelined) and ``fgr_cordic_iter``
(iterative) with their shared input and output stages ``fgr_cordic_pre`` and
``fgr_cordic_post``, ``fgr_div_iter`` (iterative divider), ``fgr_recip`` and
``fgr_recip_mul`` (reciprocal and saturating quotient) and ``fgr_cmult``.

Streams and events
------------------

Inside the block a stream has a valid and no ready. Every unit is sized for the
worst-case rate. An event is a one-clock pulse with its data valid in the same
clock. The types are in ``fgr_pkg``.

Chain-sample stream
~~~~~~~~~~~~~~~~~~~

``fgr_fe`` emits one sample time as NUM_CHAINS beats on consecutive clocks, chain
0 first (``first`` set) and chain NUM_CHAINS-1 last (``last`` set). A sample time
is emitted when every enabled chain's alignment FIFO holds a sample, so sample
times are at least four clocks apart. A chain outside ``chain_mask`` still has its
beat, with ``en`` clear and a zero sample. ``sidx`` is the sample time, counted
from zero after reset, and it is the sample counter that firmware reads and that
the arrival windows are compared with. ``fgr_cfo`` passes the same stream on
derotated, with a fixed latency and every field except ``x`` unchanged.

Burst plan and slots
~~~~~~~~~~~~~~~~~~~~

Two bursts can be in flight, each in one of two slots. When the sequencer accepts
a qualified detection for the head descriptor it pulses ``plan_vld`` with the
plan (slot, modulation, n_train, n_sym, tag) to est, eq and pilot, and ``acq_vld``
with the same plan and the estimated preamble start to sync. ``trig_slot`` names
the slot that the next qualified detection will take, and cfo tags its coarse
load with it. ``flush`` is a one-clock slot mask. A unit that sees its slot's bit
drops that slot's remaining work and frees its resources. A data symbol that has
entered the equalizer is always finished, and ctl holds the flush back until the
symbols before the burst's cut sample have been answered (``doc/datapath/ctl.rst``).
fft stops reading the slot's window in the clock of the flush, discards its
queued windows and sends no tone or ``tb_done`` of the slot from the next clock
on, so the next burst finds the FFT and both tone-buffer halves free. eq takes a
symbol only when its own data window has come since its slot's last plan and
flush, so no symbol of an ended burst is ever requested for a later one.

Detection to timing
~~~~~~~~~~~~~~~~~~~

1. det pulses ``trig`` with the estimated preamble start while ``det_arm`` is set.
2. Exactly Q = 48 sample times after the trigger sample, det pulses either
   ``qual``, together with ``r16_vld`` and R16 summed over the last 48, 32 or 16 of
   those sample times (det's section "States and events" gives the choice), or
   ``rej``. After ``rej`` det is back in search within 64 sample times.
3. On ``r16_vld`` cfo computes the coarse CFO, resolves the ±625 kHz ambiguity,
   and loads the NCO within 24 sample times, pulsing ``nco_load``. The load resets
   the NCO phase, trims and loop state and gives NCO ownership to ``trig_slot``.
4. sync receives ``acq_vld`` and searches the template correlation. It pulses
   ``tim_vld`` with the timing point, or ``tim_fail`` when no peak is found, after
   which det is re-armed by ctl within 64 sample times.

Symbol windows
~~~~~~~~~~~~~~

The timing point T is the sample time of the first body sample of training
symbol 0, moved back by ``backoff`` into the prefix. Symbol s of the burst
(training symbols first, then data) has its window at T + s·(N+cp) to
T + s·(N+cp) + N - 1. sync pulses ``win_vld`` once the window's last sample is in
every ring. The window carries its tag, its last sample time ``wend``, the ring
address ``base`` of its first sample and each chain's peak as a leading-zero
count for the FFT's block exponent.

Rings, FFT and tone buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~

sync owns one ring of 2·2^FFT_LOG2_MAX samples per chain. fft reads it through a
port with a latency of RING_RD_LAT clocks. fft takes every window's enabled
chains in turn, streams every tone of every symbol to est (``tone``) and writes the
tones of data symbols into the ping-pong tone buffer. Tone t of a chain is kept in
the low bank at t when t < N/2 and in the high bank at t - N/2 otherwise, so eq
reads tone k and N-k of one chain in one clock (latency TB_RD_LAT). fft pulses
``tb_done`` with the buffer half and the tag (with every chain's exponent) when a
data symbol is complete, and eq returns that half with ``tb_rel``. A data symbol
that finds its half still owned is an overrun (``fft_ovr``).

Estimation and solve
~~~~~~~~~~~~~~~~~~~~

est accumulates the training symbols of a slot. After the last one it waits for
``eq_ready``, then streams one ``est`` beat per (schedule entry, enabled chain) in
schedule order, one per clock, and the noise variance of every chain. eq raises
``eq_ready`` only while no data pass or LMS update uses the W memory, because a
second burst's training can finish while the first burst's data is still in eq.
The A that est sends refers to the burst's first data symbol, and W stays in
that frame. When est's image columns are on, eq turns the image terms W12 and
W21 of every later symbol by the image rotation that the NCO increment predicts.

Data pass
~~~~~~~~~

For each ``tb_done`` eq asks ctl with ``sym_req`` whether the symbol may enter. ctl
answers ``sym_go`` once the symbol is clear of a pending trigger and LLR buffer
room for the whole symbol is reserved, or ``sym_drop``. A symbol that has entered
is always finished. eq walks the schedule once, pilot entries first, and sends
the pilot outputs to pilot as they are made. The data outputs wait in a short
queue ahead of the rotation until the phase and slope (``pc``) arrive, while the
walk goes straight on with the data entries. The rotation then hands them to
demap in schedule order, which emits one LLR beat per data tone. From the second data
symbol on, eq slices its own outputs with demap's decision rule, compares pilots
with their known values and updates W by a leaky, bounded LMS. A delay memory
keeps each read's W word and observations until the error of its entry is back.
The update of one symbol is written before the next symbol reads W.

Tables
~~~~~~

ctl holds two banks of configuration, template, tone map and pair schedule.
Firmware writes only the inactive bank, and a commit builds that bank's schedule
in the background. The configuration and the template stay in flops, because
sync's correlator uses all 64 template taps in every clock. The tone maps and the
schedules of both banks sit in two RAMs with registered reads, and each has one
reader in the datapath:

- est reads the tone map, one tone per clock as fft's tones arrive, and sees the
  entry one clock after the address;
- eq reads the schedule, and an entry carries everything that eq needs about its
  pair: k, the mirror N-k, the kinds of both tones and their pilot values. eq
  therefore has no tone-map port.

est still streams its estimate beats in schedule order, because eq's solve writes
W, shift and scale at the entry index and the walk of the first data symbol
follows the solve entry by entry. eq lends its schedule port to est for this
stream. Outside a data walk the port's address comes from est, and est reads
the entry one clock after presenting its index. The two uses cannot meet. est
starts its stream only while ``eq_ready`` is high, which excludes a walk in that
clock and the clock before, and a walk of the burst being solved starts only after
est's last beat has reached eq. eq marks the clocks in which the port's data
belongs to est (``sc_lent``), and assertions in est and eq check both sides.

``sc_count`` is the number of schedule entries, ``sc_pilots`` the number of
leading entries that hold a pilot, and ``sc_last`` the entry that holds the last
data tone of a symbol, with a flag for its upper tone. ctl fixes all three at the
commit, so eq takes them from ctl rather than from its own schedule reads.

Memories
--------

=============================================  ======  ===============  ===============
memory                                          owner   large build      small build
=============================================  ======  ===============  ===============
sample ring, one per chain, 2-port              sync    4 × 1024 × 32    256 × 32
SDF delay lines                                 fft     256 and 128      flops
                                                        words as RAM
tone buffer, ping-pong, two tone-half banks     fft     2 × 2048 × 32    2 × 128 × 32
training accumulators, two banks, 2-port        est     2 × 1024 × 107   2 × 64 × 107
pair moments and their prefix sums, 2-port      est     1024 × 132       64 × 132
phase hold queue of training tones, 2-port      est     128 × 86         128 × 86
W and LLR scale per (pair, chain), 2-port       eq      1028 × 128 and   65 × 128 and
                                                        257 × 32         65 × 32
estimate beats waiting for the solve, 2-port    eq      1024 × 141       128 × 141
LMS delay of W words and observations, 2-port   eq      1028 × 219       128 × 215
output queue ahead of the rotation, 2-port      eq      1024 × 63        256 × 63
tone map, both banks, 2-port                    ctl     256 × 24         64 × 24
pair schedule, both banks, 2-port               ctl     514 × 28         130 × 28
LLR elastic buffer                              ctl     512 × 48         512 × 48
=============================================  ======  ===============  ===============

Arrays of 4,096 bits or more map to IHP SG13G2 SRAM macros through the wrappers and
smaller ones to flops. The wrapper builds a word from 32-bit macros of at least
256 words, so est's phase hold queue takes three macros of 256 × 32 in both
builds, and only half of each is used.

Symbol schedule
---------------

All chains' windows of a symbol close at the same sample time. The FFT then takes
the enabled chains in turn, N clocks each, so it is busy C·N of every 4·(N+cp)
clocks. The eq pass starts once the last chain has drained. The large build
takes one chain's tone pair per clock, so a schedule entry takes max(C, 2)
clocks. The small build runs the same pass at four clocks per beat
(``BEAT_CLOCKS``, 4 when NUM_CHAINS is 1), which lets its eq share each group
of multipliers four ways, and an entry takes four clocks. Its eq pass of at most
N/2 + 1 entries then takes 4·(N/2 + 1) clocks. The latency budget per step is
given in the datapath document.

The solve runs once per burst, between est's stream of estimate beats and the
first data symbols. est streams one beat per (entry, chain) per clock, starting
a few clocks after its noise pulse. The solve shares its products over two
clocks per beat in the large build and four in the small build, so it trails the
stream and a beat buffer in eq holds the difference. The first data symbol does
not wait for the whole solve. It may enter the eq pass once est's last beat is
in, and its walk waits at an entry only while that entry's W is not yet
written. At N = 64, cp = 8, four chains and a full tone map the solve keeps ahead
of the walk, and that symbol's latency is 511 clocks against 576
(``make test BUILD=large TEST=latency``). At N = 512 the solve of 1,028 beats takes about one symbol
period and ends well before the walk reaches its last entries.

Area and sharing
----------------

The first synthesis of the small build gave 907,616 cells without mapping
buffers (``make synth BUILD=small``), and the large build did not finish. The
excess is structural: fully pipelined dividers and CORDICs where a result is
needed once per burst or symbol, products wider than the data they carry, and
tables in flops with combinational read ports. We size every unit from its rate
instead.

- The front end (fe, det, cfo, sync) passes one chain-sample per clock in the
  large build and one every four clocks in the small build. Its structure and
  results are the same in both builds, and where a sample period of four clocks
  allows it (fe's corrector, det's window products) the small build shares its
  multipliers over that period. est takes the FFT's tone stream at one tone per clock
  in both builds, because that stream has no ready.
- The back end is shared by build. In the large build the data pass takes one
  (entry, chain) beat per clock, as the symbol schedule needs, and the LMS
  update has its own multipliers beside it. The small build runs the same
  structure at four clocks per beat, set by a parameter derived from
  ``NUM_CHAINS``, so its eq, pilot and demap have about a quarter of the large
  build's multipliers. Its latency is then at most
  24 + N + (N + 40) + 4·(N/2 + 1) + 40 = 4N + 108 clocks against 8·(N + cp).
  After the pilot entries the W multiply and chain sum go straight on with the
  data entries. A short queue ahead of rotate-and-slice absorbs the wait for the
  pilot phase and slope, so the pilots cost no throughput.
- Quotients needed up to once per clock (est's smoothed ratio per pair and
  chain, eq's determinant and per-output scale per entry) come from a pipelined
  reciprocal: a normalizing shift, a table seed, one Newton step on 18-bit
  products and a saturating multiply. Quotients needed once per burst or once
  per many clocks use an iterative divider of a few quotient bits per clock,
  one per unit and shared by tag. No unit has a divider with a stage per
  quotient bit.
- Only the derotator rotates a sample every clock. Its CORDIC has a register
  after every second or third micro-rotation, as 12.5 ns allows. Angles needed
  once per burst or symbol (coarse and fine CFO, residual phase per training
  symbol, pilot phase and slope, est's rotations) come from one iterative CORDIC
  per unit. Per-tone phasors (the pilot phase ramp, eq's image rotation) come
  from a phase accumulator and a quarter-wave sine table, or from stepping a
  phasor on the shared multipliers.
- The tone map and the pair schedule of both banks are RAM behind the wrappers,
  with registered reads and one reader each. est reads the tone map, and eq
  reads the schedule, whose entry carries k, its mirror, both kinds and both
  pilot values. The template stays in flops, because sync's correlator uses
  every tap in every clock.
- No product has an operand wider than 18 bits. Where a value needs more range,
  a block exponent or a normalizing shift comes first, as in the FFT.

A multiplier costs about nine cells per bit-product in this library, which has
no full-adder cell. The limits below are cells without mapping buffers from
``make synth BUILD=small``. The large build's limit is 400,000 cells. While a
unit is being built, a quick Yosys count (products and flops before mapping)
must stay within 28,000 bit-products and 40,000 flop bits in the large build
and 14,000 and 22,000 in the small build.

=======  ======  ======  ======  ======  ======  ======  ======  ======  ======  =======
fe       det     cfo     sync    fft     est     eq      pilot   demap   ctl     total
=======  ======  ======  ======  ======  ======  ======  ======  ======  ======  =======
15,000   18,000  20,000  25,000  32,000  35,000  45,000  10,000  10,000  30,000  250,000
=======  ======  ======  ======  ======  ======  ======  ======  ======  ======  =======
