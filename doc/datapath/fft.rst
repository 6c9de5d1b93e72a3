FFT
===

``fgr_fft`` is one radix-2² single-delay-feedback (SDF) pipeline that takes one
complex sample per clock. It transforms N = 2^m points, with m = ``fft_log2``
from 6 to FFT_LOG2_MAX chosen per symbol at run time. Each symbol window from sync
is transformed once per enabled chain, the chains taken one after another, and
every output tone goes to est. Data symbols are also written into the tone buffer
that eq reads.

We keep the full word growth inside the pipeline and round only after each
twiddle multiply and once at the output. The output is a 16-bit mantissa with a
block exponent per (symbol, chain), chosen from the input energy so that it can
never overflow.

Pipeline structure
------------------

The pipeline has FFT_LOG2_MAX butterfly stages, numbered d = FFT_LOG2_MAX-1 down
to 0. Stage d has a feedback delay of D = 2^d samples. A symbol of 2^m points
enters at stage m-1, and the stages above it are idle. Between the stages:

* after every odd stage d there is a trivial rotation by -j;
* after every even stage d >= 2 there is a twiddle multiplier with its own ROM;
* stage 0 feeds the output stage.

When m is even, the stages pair up as (m-1, m-2), ..., (1, 0), which is plain
radix-2². When m is odd, stage m-1 is a lone radix-2 stage whose twiddle
multiplier applies the radix-2 twiddle of the full N, and the stages below it
pair up as before. The delay lines of 128 words and longer sit in ``fgr_ram_2p``
(stages 8 and 7 of the large build, 36 and 38 bits wide), the shorter ones are
flop shift registers.

Data order
~~~~~~~~~~

Inside a symbol every stage sees an unbroken run of N samples with a position
p = 0 to N-1. The input position is the natural time index n. Stage d works on
sub-blocks of 2D samples. For p with bit d clear the input is stored. For p with
bit d set the stage outputs the sum of the stored sample (position p - D) and the
input, and stores their difference, which it outputs D clocks later. The output
of a stage is therefore again an unbroken run of N samples in which, within each
sub-block, the D sums come before the D differences. Its position o counts the
stage's outputs from 0 to N-1.

After the last stage, output position o holds tone k = bitrev_m(o), the m-bit
reversal of o. The tones leave in this bit-reversed order, each with its index.

Scaling and exponent rules
--------------------------

Every step below is exact integer arithmetic unless a rounding is named. "Round"
means round half up, floor((v + 2^(s-1)) / 2^s) for a shift of s bits. Saturation
clamps to the two's complement range of the stated width.

Input normalization
~~~~~~~~~~~~~~~~~~~

The ring samples x(n) are 16-bit two's complement I and Q. With L = ``lead[c]``
of the window (0 to 15) each component is shifted up and saturated to 16 bits:

    x'(n) = sat16(x(n) · 2^L)

A correct lead never saturates. Every saturated input sample (I or Q or both)
counts once on ``o_sat``.

Window energy
~~~~~~~~~~~~~

While a chain's samples enter, the unit sums

    E = Σ_n (x'_re(n)² + x'_im(n)²)

exactly (33 + FFT_LOG2_MAX bits, unsigned). Let b be the bit length of E · 2^m, that is
b = 0 for E = 0 and b = bitlen(E) + m otherwise, where bitlen(v) is the position
of the highest set bit plus one. The output shift is

    r = max(0, ceil(b / 2) - 15)

By Cauchy-Schwarz every output satisfies |X'(k)| <= sqrt(N · E) < 2^(15 + r), so
the output cannot overflow apart from a rounding LSB at the very edge. The total
output power is also at least a quarter of that bound, so the mantissa never
starves. For every input with r > 0 the exact DFT X' of x' satisfies

    2^28 <= Σ_k |X'(k)|² / 2^(2r) < 2^30

Butterflies and rotations
~~~~~~~~~~~~~~~~~~~~~~~~~

The butterflies are exact. The word grows by one bit per stage, with one extra
bit of headroom for the twiddle rotations, so the output of physical stage d is
W(d) = 17 + FFT_LOG2_MAX - d bits wide per component and cannot overflow for any
16-bit input.

=======  =====================  =====================
stage d  W(d), large build      W(d), small build
=======  =====================  =====================
8        18                     --
7        19                     --
6        20                     18
5        21                     19
4        22                     20
3        23                     21
2        24                     22
1        25                     23
0        26                     24
=======  =====================  =====================

After an odd stage d, the value at output position o is multiplied by -j when
bit d and bit d-1 of o are both set, so (re, im) becomes (im, -re). This is exact.

Twiddles
~~~~~~~~

After an even stage d >= 2 the value at output position o is multiplied by
W_512^i = exp(-j·2π·i/512), with q = o mod 2^d and, in terms of the bits of o,

=====================  =======================================================
case                   ROM index i
=====================  =======================================================
d = m-1 (m odd)        q · o[d] · 2^(8-d)
d <= m-2 (pairs)       q · (o[d+1] + 2·o[d]) · 2^(7-d)
=====================  =======================================================

The ROM is a generated table of the first quarter wave in 16 bits with 14
fraction bits:

    C(r) = floor(16384 · cos(2π·r/512) + 0.5),   S(r) = floor(16384 · sin(2π·r/512) + 0.5),   r = 0 to 127

For i = 128·u + r (u = 0 to 3) the twiddle starts as (C(r), -S(r)) and is
rotated u times by (re, im) -> (im, -re). The product of the W(d)-bit value a and
the twiddle w is formed exactly and each component is rounded by 14 bits and
saturated to W(d) bits:

    re = sat(round((a_re·w_re - a_im·w_im) / 2^14)),   im = sat(round((a_re·w_im + a_im·w_re) / 2^14))

The headroom bit makes this saturation unreachable. Should it happen, it counts
on ``o_sat``.

Output mantissa and exponent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output Z of stage 0 (W(0) bits) is rounded by r bits and saturated to 16 bits:

    y = sat16(round(Z / 2^r))   (no rounding for r = 0)

Every tone with a saturated component counts once on ``o_sat``. The tone's
exponent is

    exp = r - L   (signed, EXP_W = 5 bits, range -15 to +10)

and it means that, for the ring's integer samples x(n) of that chain's window,

    Σ_n x(n) · exp(-j·2π·n·k/N) ≈ y(k) · 2^exp

The quantization measured against NumPy is in the results table at the end.

Symbol flow
-----------

Windows
~~~~~~~

Each ``i_win_vld`` places the window in a four-deep queue together with
``fft_log2`` and ``chain_mask`` sampled in the same clock. A ``fft_log2`` outside
6 to FFT_LOG2_MAX is clamped into that range. A window that finds the queue full
is discarded and pulses ``o_ovr``.

For each enabled chain in ascending order the unit requests the N samples
``base + n`` (n = 0 to N-1, modulo 2·2^FFT_LOG2_MAX) on ``o_rd_addr`` with
``o_rd_chain``, one per clock. The chains of a symbol follow one another without
a gap, and so do queued symbols. When the unit is idle, the first request comes
two clocks after ``i_win_vld``. A symbol whose ``fft_log2`` differs from the one
in the pipeline waits until the pipeline is empty. A symbol with no enabled chain
of the build is discarded.

Tone stream
~~~~~~~~~~~

``o_tone`` carries every tone of every (symbol, chain) in bit-reversed order:

=========  ==================================================================
field      value
=========  ==================================================================
tag        the window's tag with exp[c] set for this chain and for the
           chains before it in the symbol; the other exp entries are as
           they came in the window; drop is set on an overrun
chain      the chain
tone       tone index k, 0 to N-1
last       set on the chain's last output
y          16-bit mantissa, I and Q
=========  ==================================================================

Fields of ``o_tone`` are zero in clocks without a tone.

Timing
~~~~~~

The twiddle multiplier (``fgr_cmult``) has a latency of LC = 2 clocks, and every
twiddle stage adds one clock for the ROM. With T = floor((m-1)/2) twiddle stages
in use, every tone of a chain leaves ``o_tone`` N + 4 + m + 3·T clocks after the
``o_rd_vld`` of the sample at the same position, so the chain's last tone follows
its last request by that figure. The specification's bound is N + 40.

=====  =====================  ==========
N      last request to last   bound
       tone (clocks)
=====  =====================  ==========
64     80                     104
128    148                    168
256    277                    296
512    537                    552
=====  =====================  ==========

Tone buffer
-----------

The tone buffer holds two halves (``pp`` = 0 and 1). Each half has a low bank for
tones t < N/2 and a high bank for tones t >= N/2, so eq reads tone k and its
mirror in one clock. A tone is stored at

    address = (pp · NUM_CHAINS + chain) · 2^(FFT_LOG2_MAX-1) + (t mod N/2)

in its bank. This is {pp, chain, t} for a power-of-two NUM_CHAINS.

=======  ==================  ==================
build    low bank            high bank
=======  ==================  ==================
large    2048 × 32           2048 × 32
small    128 × 32            128 × 32
=======  ==================  ==================

Data symbols (``tag.train`` clear) use the halves in turn, one half per symbol,
starting with half 0 after reset. Training symbols are not written. A data
symbol that is flushed after it has taken its half and before its ``tb_done``
gives the half back, and the next data symbol uses that half.

Read port
~~~~~~~~~

A read ``i_tb_rd_vld`` with ``i_tb_rd_pp``, ``i_tb_rd_chain`` and ``i_tb_rd_k``
(k = 0 to N/2-1) returns exactly TB_RD_LAT = 2 clocks later ``o_tb_lo`` = tone k
and ``o_tb_hi`` = tone N-k, or tone N/2 for k = 0. N is the size of the last
symbol written into that half. Both outputs are zero in clocks without read
data.

Ownership
~~~~~~~~~

A half belongs to fft until the clock after its symbol's last write, when
``o_tb_done_vld`` pulses with ``o_tb_done_pp`` and ``o_tb_done_tag``. That tag
carries the exponent of every enabled chain. The half then belongs to eq until
``i_tb_rel_vld`` with ``i_tb_rel_pp``, which takes effect in the next clock.

Overrun
~~~~~~~

The check is made once per data symbol, when its first tone reaches the output
stage. If eq still owns the half that the symbol is due to use, we pulse
``o_ovr`` and write nothing of the symbol, so eq's data stay intact. The symbol's
tones still go to est with ``tag.drop`` set, and ``o_tb_done_vld`` still pulses,
with drop set and the pp that the symbol would have used. eq must neither read
nor release a half for a dropped symbol. The next data symbol uses the other
half as usual.

Flush
~~~~~

``i_flush`` is ctl's one-clock slot mask. Everything that fft holds of a slot
whose bit is set is dropped:

- a window of the slot on ``i_win_vld`` in the clock of the flush is not queued
  and is not an overrun;
- queued windows of the slot are discarded one per clock as they reach the
  head of the queue;
- the window being read stops in that clock, and ``o_rd_vld`` is low for it
  from that clock on. A queued window of the other slot of the same size is
  read from the next clock on, one clock later for each window of the flushed
  slot ahead of it;
- nothing of the slot leaves on ``o_tone``, into the tone buffer or on
  ``o_tb_done_vld`` from the clock after the flush on, and from the second clock
  on no saturation event of the slot is counted on ``o_sat``.

Outputs in the clock of the flush itself may still belong to the slot. Every
sample in the pipeline carries the id of its entry in an eight-deep block
queue, so the output stage finds its block by id and drops the samples of a
flushed slot. A block cut short in mid-read leaves the pipeline as a prefix of
its positions, and its entry is freed N + 64 clocks after the cut. A window
whose size differs from the pipeline's waits for that too.

Saturation count
~~~~~~~~~~~~~~~~

``o_sat`` pulses once per event: a saturated input sample, a saturated twiddle
product or a saturated output tone. Events of one clock beyond the first wait in
a pending counter and come out in later clocks, so none is lost unless more than
1023 are pending.

Reset
~~~~~

Reset empties the window queue, the pipeline and the block queue, returns both
halves of the tone buffer to fft and restarts the ping-pong at half 0. A symbol
in flight is lost without a ``tb_done``. A window in the first clock after reset
is accepted.

Measured results
----------------

``make test BUILD=large TEST=fft`` (seed 1) compares every chain of 272 symbols
with NumPy's FFT of the same integer samples and with the rules above, which
match bit for bit on all 518 chains that were not flushed. Three of its cases
flush at N = 2^FFT_LOG2_MAX: a slot in mid-read with a window of each slot
queued, a slot whose last chain drains, with a window of the slot in the clock
of the flush, and both slots in mid-read followed at once by a window of N = 64.
24 more flush one or both slots at a random clock of
four queued windows of a random size and chain mask. The test fails on any ring
read, tone or ``tb_done`` of a flushed slot after the clock of the flush and on
any overrun, and it checks that the other slot's window is read from the clock
after the flush (``MEASURE flush_to_read``). With seeds 1 to 5 the flushes cut
9 to 18 blocks in mid-read and dropped 17 to 28 queued windows in the large
build (``MEASURE flush_drops``). SQNR is Σ|X|² over Σ|X - y·2^exp|², and the
table gives the worst chain of each kind. Full-scale tones have an amplitude of
32000 and tones 30 dB down 1012. Noise is a complex Gaussian-like signal at the
same peak levels, standing in for an OFDM symbol.

=====  ========  ==========  ========  ==========  ========  ========
N      tone,     tone off    tone,     tone off    noise,    noise,
       full      bin, full   -30 dB    bin,        full      -30 dB
                                       -30 dB
=====  ========  ==========  ========  ==========  ========  ========
64     89.6      78.7        83.6      78.7        74.4      75.2
128    88.4      76.3        81.9      76.1        72.2      72.0
256    89.0      73.4        79.7      73.7        69.5      69.7
512    86.6      70.6        76.1      70.5        66.2      66.4
=====  ========  ==========  ========  ==========  ========  ========

All figures are in dB. The specification's target of 70 dB applies to the single
tones. ``make test BUILD=small TEST=fft`` gives the same kind of figures for
N = 64 and 128, and both builds meet the drain bound with the figures of the
timing table.

Note that the 16-bit mantissa sets the floor. Its rounding noise is N/6 in
mantissa units summed over the tones, while the exponent rule places the mean
mantissa power between 2^28/N and 2^30/N. A tone off a bin centre at N = 512
therefore reaches about 71 dB only when its normalized amplitude is close to
full scale. The amplitudes above normalize to within 0.1 dB of full scale. An
amplitude just above half scale after normalization (for example 1036, whose
lead is 4) would lose about 6 dB against the table. This follows from the rules
and was not part of the run.
