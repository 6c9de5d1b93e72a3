Estimation (fgr_est)
====================

fgr_est turns the long training symbols of one burst into a 2x2 matrix A per
schedule entry and enabled chain, a noise variance per chain and a residual
IQ ratio per chain. Every training tone is derotated by its symbol's residual
phase and added into one of two accumulators, one for even and one for odd
training symbols. The LS weights are applied only when the estimate is read
out, so the choice between the full LS solve and the wanted-only weights can be
made after the last training symbol.

We follow the mirror-tone model of the reference thesis on IQ imbalance in OFDM
receivers (sections 3.2 to 3.3 and 4.2). For tone k, its mirror h = N - k and
chain c,

.. code-block:: text

   [Y(k); Y*(h)] = A [X(k); X*(h)] + n,   A = [[a11, a12], [a21, a22]]

Notation in this section: ``sat16`` saturates to -32768..32767, ``>>>`` is an
arithmetic (floor) shift, ``rnd(x, s)`` is ``(x + 2^(s-1)) >>> s`` for s > 0
and x for s = 0, and ``neg(x)`` is -x except that neg(-32768) = 32767.

Modules
-------

==================  ==========================================================
module              contents
==================  ==========================================================
fgr_est             burst plan, tone accept, pair completion, noise sums,
                    state machine, read-out issue and estimate beats
fgr_est_hold        residual phases and the phase hold queue
fgr_est_acc         noise power, CORDIC rotation, tone banks and the pair
                    words of the last training symbol
fgr_est_moment      pair moments and their sums per chain
fgr_est_div         noise and ratio quotients through the shared divider
fgr_est_read        read-out weights
fgr_est_pkg         accumulator types, unit values and rounding helpers
==================  ==========================================================

Burst plan and ports
--------------------

est keeps the last ``i_plan`` (slot and n_train). It starts a new accumulation
when it is idle and a plan has arrived. A tone on ``i_tone`` is accepted when
``tag.train`` is set, ``tag.slot`` is the plan's slot, ``tag.idx < n_train``,
``tag.drop`` is clear and the chain is enabled in ``chain_mask``.

Training that arrives while est is still busy with the previous burst (from the
end of its training until its last beat is sent) is lost. est counts every such
training symbol of the pending plan's slot in an internal saturating 8-bit
counter, and when it next becomes idle it discards that plan instead of waiting
for training that has already passed. eq then never gets W for the burst, and
its symbols wait until ctl flushes the slot. A flush of the current slot
returns est to idle from accumulation, drain or the wait for ``i_eq_ready``. A
flush during the divisions or the stream is ignored, because they end within a
few hundred clocks. Tones, noise powers, moments and quotients of a flushed
burst that are still in flight when the next burst starts are discarded. Tones
still in the phase hold queue when est leaves the accumulation are discarded at
one per clock, and the next burst starts only once the queue is empty.

=================  =====  ==========================================================
port               dir    use
=================  =====  ==========================================================
i_plan_vld/i_plan  in     slot and n_train of the next burst
i_flush            in     a set bit of the current slot returns est to idle
i_tone_vld/i_tone  in     FFT output of every symbol, one tone per clock at most
i_tph_vld/idx/tph  in     residual phase of training symbol idx, ANGLE units
i_nco_inc          in     NCO increment, compared with ``img_cfo_limit``
o_tm_addr/i_tm     out    tone map, read for every accepted tone
o_sc_addr/i_sc     out    pair schedule, read once per entry during read-out
i_eq_ready         in     eq can take an estimate
o_est_vld/o_est    out    one beat per (entry, enabled chain)
o_noise_vld        out    one-clock pulse, o_noise, o_ratio, o_texp and o_img_off are
                          valid in that clock and hold until the next pulse
o_noise            out    per-chain noise variance, u16
o_texp             out    per-chain training exponent, signed 5 bits
o_ratio            out    per-chain residual IQ ratio, Q0.15 complex
o_img_off          out    the image columns of the last estimate were zeroed
=================  =====  ==========================================================

eq needs ``o_texp`` to align data symbols with the training exponent, and ctl
latches ``o_noise``, ``o_ratio`` and ``o_img_off`` for the status record on
``o_noise_vld``.

Residual phase
--------------

est holds one phase per training index. ``i_tph_vld`` writes ``i_tph`` into the
entry ``i_tph_idx``, and the entries are cleared to zero by ``i_plan_vld``. The
phase of symbol 0 counts as known from the plan on. The phase of symbol t >= 1
is known from the clock in which it is written. It must not change while the
symbol's tones are accumulated.

A phase can reach est after its symbol's tones have started, because sync and
cfo need up to cp sample times and 21 clocks after the symbol to produce it.
Every accepted tone therefore passes a hold queue of 128 tones in front of the
accumulation. A tone is taken into the accumulation in the first clock, at or
after the clock in which it is on ``i_tone``, in which every earlier accepted
tone has been taken and its symbol's phase is known (written in an earlier
clock or in that clock). The queue passes at most one tone per clock. When it
is empty and the phase is known, a tone is taken in the clock it arrives, so an
on-time phase adds no latency.

Two cases release a symbol with the phase that est holds at that time, which is
zero if nothing was written since the plan:

- the queue holds 128 tones and another accepted tone arrives,
- the head of the queue has waited 255 clocks.

From then on every tone of that symbol is taken without waiting, and each tone
taken before its phase was written is counted in an internal saturating 16-bit
counter and sets an internal flag that is cleared at the start of the next
burst. Neither has a port.

Accumulation
------------

For an accepted tone m of training symbol t on chain c:

1. The tone is rotated by -tph(t) in the library CORDIC (rotation mode,
   DATA_W = 18, ANGLE_W = 16, ITER = 14), with x = y.re, y = y.im and
   z = -tph(t) taken modulo 2^16. The outputs form the 18-bit complex z.
2. The exponent offset d = tag.exp[c] - e0(c) is limited to -15..3, where e0(c)
   is the exponent of chain c in training symbol 0. The term is z << d for
   d >= 0 and z >>> -d otherwise, per component.
3. The term is added to the even accumulator Ev(c, m) when t is even and to the
   odd one Od(c, m) when t is odd. The first symbol of each parity (t = 0 and
   t = 1) overwrites the accumulator instead of adding to it. Symbol 0 also
   clears Od, so with n_train = 1 the odd accumulator is zero.

Accumulators are 22-bit signed per component and never overflow, because at
most two terms of at most 2^17·2^3 magnitude are summed. Tone m < N/2 is kept
in the low bank at chain·2^(FFT_LOG2_MAX-1) + m and tone m >= N/2 in the high
bank at chain·2^(FFT_LOG2_MAX-1) + m - N/2. Each word also keeps the training
value code v(m) of the tone, read from the tone map on every write.

The training exponent of chain c is E(c), the largest tag.exp[c] of the burst's
training symbols, and sh(c) = min(E(c) - e0(c), 15).

Noise
-----

The noise variance comes from the null tones of the burst's training symbols
only. Null tones of data symbols are not used, so the minimum number of null
tones must be met within the training symbols of one burst.

Every accepted tone whose tone-map kind is null also adds its power to its
chain's noise sum. The power is p = y.re² + y.im² of the FFT output before
rotation, aligned as p << 2d for d >= 0 and p >> -2d otherwise, with the same
limited d as above. The sum is 50 bits unsigned and a counter per chain counts
the null tones added (M(c)).

After the last training symbol, per enabled chain,

.. code-block:: text

   noise(c) = max(1, min(65535, floor((S(c) >> (4 + 2·sh(c))) / max(M(c), 1))))

through the library divider (NUM_W = 50, DEN_W = 44, Q_W = 17, FRAC = 15, the
denominator given as M(c)·2^15). A quotient above 65535 saturates in the divider
at 65535.
The variance in squared mantissa units at exponent E(c) is therefore
noise(c)·16. A null tone whose mirror carries a signal also holds that tone's
image, so at high SNR the estimate is biased upward by the image power.

Image switch
------------

At the clock after the last training tone is written, est decides

.. code-block:: text

   img_off = (n_train == 1) or (|i_nco_inc| > img_cfo_limit)

with |i_nco_inc| as a 24-bit unsigned value and img_cfo_limit zero-extended.
The image rotation between training symbols is not compensated yet, so the
mirror stage is only correct below the limit, where the image stays on its
mirror. At N = 64 and cp = 16 the cover and that rotation make the LS system
singular near 187.5 kHz, and at 62.5 kHz the image is 0.4 tone off its mirror.
The limit must therefore lie well below both. The default 0x1000 corresponds to
about 4.9 kHz.

Read-out weights
----------------

Read-out combines the two accumulators of a tone into the sums SP = Ev + c·Od
and SQ = Ev - c·Od (24 bits) and scales them as

.. code-block:: text

   V = sat16(rnd(S·K, 16 + s + sh(c)))

=========  ===========  ===  =======  ===  ==========================================
n_train    weights      c    K        s    resulting weights
=========  ===========  ===  =======  ===  ==========================================
1          any          0    65536    0    wanted 1
2          LS           1    65536    1    (1/2, 1/2) and (1/2, -1/2)
3          LS           2    65536    2    (1/4, 1/2, 1/4) and (1/4, -1/2, 1/4)
4          LS           1    65536    2    1/4 each, alternating for the image
2          wanted-only  1    65536    1    1/2 each
3          wanted-only  1    21845    0    1/3 each (21845/65536)
4          wanted-only  1    65536    2    1/4 each
=========  ===========  ===  =======  ===  ==========================================

The LS rows are used when img_off is clear, the wanted-only rows when it is
set. With n_train = 1 both sums equal Ev. DC and N/2 always use the
wanted-only rows.

No multiplier forms S·K. K = 65536 is a shift by 16, and K = 21845 is
5 · 17 · 257, which takes three shifted adds.

Estimate beats
--------------

For a pair entry with tone k (low bank) and h = N - k (high bank), Pk and Qk are
V of SP and SQ of tone k, and Ph and Qh those of tone h. A unit value u is
applied to a complex value as a swap and sign change (u·x for +1, -1, +j, -j)
with neg for every negation, and conj negates the imaginary part with neg.

=====  ==========================================  ======================================
term   value                                       zeroed when
=====  ==========================================  ======================================
a11    Pk · conj(v(k))                             tone k is null
a12    Qk · v(h)                                   img_off, or tone h is null
a21    conj(Ph · v(k))                             img_off, or tone k is null
a22    conj(Qh · conj(v(h)))                       tone h is null
=====  ==========================================  ======================================

Tones 0 and N/2 are their own mirrors. For a DC entry est reads the low bank at
tone 0, for an N/2 entry the high bank at tone N/2, and sends a11 = P · conj(v)
of that tone with the wanted-only weights and a12 = a21 = a22 = 0. The image of
the tone onto itself is not removed.

The A terms are in mantissa units at exponent E(c) for a unit-modulus X. The
noise variance is in the same scale, squared and divided by 16.

Residual ratio
--------------

When img_off is clear, est sums over every pair entry whose tones are both
non-null, per chain, using the beat values of the LS rows,

.. code-block:: text

   num(c) += a12·conj(a22) + conj(a21)·a11      (44-bit signed per component)
   den(c) += |a22|² + |a11|²                    (44-bit unsigned)

and divides each component of num(c) by den(c) with the library divider
(NUM_W = 50 with num sign-extended, DEN_W = 44, Q_W = 17, FRAC = 15),
saturating the quotient to -32767..32767. The ratio estimates beta/conj(alpha)
in Q0.15. When img_off is set, or a chain has no such pair, the ratio is zero.
``o_ratio`` is valid with ``o_noise_vld``, so the DONE record carries the ratio
of the same estimate as the noise. ``make test TEST=est`` checks it against a
double-precision model of these moments to within 4 LSB.

The twelve products of a pair's moments stay in one pipeline stage, one
16 × 16 multiplier each. In the FFT's bit-reversed order pairs complete in
consecutive clocks (tones 3N/8 and 7N/8 follow N/8 and 5N/8), so sharing them
over two clocks would need a queue of N/8 pairs. The two squares of the noise
power are not shared with them either, because they are taken about 20 clocks
earlier in the pipeline than the moments of the same tone.

The moments are taken while the last training symbol is accumulated, not from
the stream. A pair (k, N-k) is complete when the second of its two tones of
that symbol is written, and est then reads the first one back from the other
bank and forms the pair's terms. The pairs are found from the tone map (both
tones non-null, k from 1 to N/2-1), which gives the same set as the schedule's
pair entries, and the sums are exact, so their order does not matter. The
order of the tones inside a chain's symbol is free, but its N tones must
arrive as one run closed by ``last`` and carry one exponent. The FFT's
bit-reversed stream meets both.

Sequence after training
-----------------------

Clock 0 is the clock in which the last tone of training symbol n_train-1 of the
last enabled chain is taken from the hold queue into the accumulation. With an
on-time phase this is the clock in which that tone is on ``i_tone``, and with a
late phase it is the later of that clock and the clock in which the queue has
passed every tone before it, as given under "Residual phase". Every chain goes through the same steps
after its own last tone, and the table gives them for the last chain.

=====  ======================================================================
clock  step
=====  ======================================================================
1      training complete, est waits for the accumulation pipeline to empty
3      noise division of the chain issued
19     last accumulator write, last pair moment formed
20     img_off and sh(c) decided
24     real part of the chain's ratio issued to the divider
25     imaginary part issued
44     last quotient back
45     ``o_noise_vld`` pulse with ``o_noise``, ``o_ratio``, ``o_texp`` and
       ``o_img_off``
46     first clock in which ``i_eq_ready`` is sampled
51     first ``o_est`` beat, if ``i_eq_ready`` was high in clock 46
=====  ======================================================================

The divider takes one operand per clock and is shared by all chains. A pending
noise division goes first, then the ratio, each from the lowest chain up. The
chains' runs are at least N clocks apart, so only the last chain's divisions
set the figures above. For disabled chains no division is made, and their
``o_noise`` is 1 and their ``o_ratio`` zero.

From the clock after the pulse est samples ``i_eq_ready``. In the clock it
sees the signal high it reads the first beat's accumulators, and the beat
leaves ``o_est`` five clocks later. The stream then has one beat per clock with
no gap, entry 0 to i_sc_count-1 and within an entry the enabled chains in
increasing order. ``o_est.last`` marks the final beat. With i_sc_count = 0 est
returns to idle when it sees ``i_eq_ready`` and sends no beat.

eq keeps ``i_eq_ready`` high while it forms its noise reciprocals, so at the
top level the first beat follows the pulse by 6 clocks. ``make test BUILD=large TEST=est`` measures 45 clocks to the pulse
and 51 to the first beat for N = 64, four chains and 33 entries with an eq that
is ready in the clock after the pulse (``MEASURE est_last_tone_to_noise_vld``
and ``MEASURE est_last_tone_to_first_beat``), with on-time phases. The same target
runs bursts whose phases of symbols t >= 1 arrive 20 and 60 clocks after the
symbol's first tone, and bursts whose phase arrives only after the burst, with
one chain and with every chain. Their estimates are compared with the model,
which removes zero for a phase that arrived after the burst.

Memories
--------

=================  ===============================  ==========================
memory             large build                      small build
=================  ===============================  ==========================
low tone bank      fgr_ram_2p, 1024 × 90            fgr_ram_2p, 64 × 90
high tone bank     fgr_ram_2p, 1024 × 90            fgr_ram_2p, 64 × 90
phase hold queue   fgr_fifo, 128 tones              fgr_fifo, 128 tones
=================  ===============================  ==========================

A word holds Ev (2 × 22 bits), Od (2 × 22 bits) and the 2-bit training code.
Port A reads and port B writes, and a tone's read and write are one clock
apart. In the last training symbol port A of the other bank also reads the
first tone of a pair that the current tone completes. When the two tones are
adjacent in the stream, that word is written in the clock it would be read, so
the read is skipped and the written word is forwarded instead. The two ports
therefore never touch one address in the same clock.

Not built
---------

- Smoothing of the image ratio across neighbouring pairs (DR-9).
- Noise from the null tones of data symbols (DR-11). The record would need a
  second latch event in ctl to carry it.
- A port for the count of lost training symbols, so that ctl can report it.
  The count of tones taken before their phase has no port either.
- Compensation of the image rotation between training symbols (DR-1). Above
  ``img_cfo_limit`` the image columns are zeroed instead.
