Estimation (fgr_est)
====================

fgr_est turns the long training symbols of one burst into a 2x2 matrix A per
schedule entry and enabled chain, a noise variance per chain and a residual
IQ ratio per chain. Once per burst it solves the LS system of the training
symbols, including the rotation of the image from one symbol to the next, and
keeps one rotation angle pair and one real gain per training symbol. Every
training tone is derotated by its symbol's residual phase, turned and scaled by
its symbol's weights and added into two accumulators, the channel sum and the
image sum. The gain common to all symbols is applied when the estimate is read
out. The channel terms of A come from the accumulators alone, and the image
terms from a ratio that is smoothed over neighbouring pairs. est also measures
the noise of every null tone of the burst for the status record.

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
fgr_est             burst plan, tone accept, state machine, tone-map and
                    schedule reads, read-out issue
fgr_est_hold        residual phases and the phase hold queue
fgr_est_track       training exponents and pair completion
fgr_est_weight      burst increment, image angles, conditioning and symbol
                    gains
fgr_est_acc         CORDIC rotations, symbol gains, tone banks and the pair
                    words of the last training symbol
fgr_est_noise       null-tone powers, training noise sums and the
                    whole-burst sums of both slots
fgr_est_moment      shared products for the pair moments, the symbol gains
                    and the stream, and the moment sums per chain
fgr_est_smooth      pair-moment memory, prefix pass, window sums and rho
fgr_est_stat        noise sums and quotients of the burst, around
                    fgr_est_noise and fgr_est_div
fgr_est_div         noise and residual ratio quotients through the shared
                    divider
fgr_est_read        read-out weights
fgr_est_out         bank reads of the stream and the estimate beats
fgr_est_pkg         accumulator types, unit values and rounding helpers
==================  ==========================================================

Burst plan and ports
--------------------

est keeps the last ``i_plan`` (slot and n_train) as its pending plan. It starts
a new accumulation in a clock in which

- it is idle and a plan is pending,
- no plan arrives and no flush of the pending plan's slot is set,
- the phase hold queue is empty,
- no accumulation step of an earlier burst is left in the pipeline.

A tone on ``i_tone`` is accepted when ``tag.train`` is set, ``tag.slot`` is the
plan's slot, ``tag.idx < n_train``, ``tag.drop`` is clear, the chain is enabled
in ``chain_mask`` and ``tag.idx`` is the chain's next training symbol. The next
symbol of every chain is 0 when the burst starts and becomes t + 1 when the
chain's tone with ``last`` of symbol t is accepted. A chain therefore takes its
training symbols in order, and a tone of a later symbol that arrives before the
chain's symbol 0 is ignored.

Training that arrives while est is still busy with the previous burst (from the
end of its training until its last beat is sent) is lost. est counts every such
training symbol of the pending plan's slot in an internal saturating 8-bit
counter, and when it next becomes idle it discards that plan instead of waiting
for training that has already passed. eq then never gets W for the burst, and
its symbols wait until ctl flushes the slot.

A flush of the pending plan's slot drops the plan, unless a new plan arrives in
the same clock. A flush of the current slot returns est to idle from
accumulation, drain or the wait for ``i_eq_ready``. A flush during the divisions
or the stream is ignored, because they end within a few hundred clocks.

When a flush ends the accumulation, the steps still in its pipeline run out
from the clock after the flush without reading or writing the tone banks, using the shared products or forming pair moments. They cannot meet
the next burst, or a tone map and N that a bank swap has changed meanwhile.
Tones still in the phase hold queue are discarded at one per clock. Tones,
noise powers, moments and quotients of a flushed burst that are still in flight
when the next burst starts are discarded.

Note that est cannot tell a tone of training symbol 0 of a flushed burst from
one of the next burst in the same slot. It relies on fft dropping a flushed
slot's tones from the flush on. Later symbols of the flushed burst are ignored by
the order rule above.

``make test TEST=est`` flushes a pending plan while the estimate waits for
``i_eq_ready`` and while it streams, and then runs the next burst. It also flushes
bursts inside their training in three ways: with the rest of the cut symbol
still arriving while the next burst of the slot starts, with the next plan one
clock behind the flush, and with N changed from 128 to 64 two clocks after the
flush, where no tone bank may be written from the clock after the flush on.

=================  =====  ==========================================================
port               dir    use
=================  =====  ==========================================================
i_plan_vld/i_plan  in     slot and n_train of the next burst
i_flush            in     a set bit returns est to idle if it is the current slot,
                          drops a pending plan of that slot and closes that
                          slot's whole-burst noise
i_tone_vld/i_tone  in     FFT output of every symbol, one tone per clock at most
i_tph_vld/idx/tph  in     residual phase of training symbol idx, ANGLE units
i_nco_load/slot    in     coarse load of the NCO and the slot that owns it
i_nco_inc          in     NCO increment, stored with ``i_nco_load``
o_tm_addr/i_tm     out    tone map, read for every tone on ``i_tone``, entry one
                          clock after the address
o_sc_addr/i_sc     out    pair schedule through eq's port, read once per entry
                          during read-out, entry one clock after the address
i_sc_lent          in     eq's schedule port shows the entry est asked for
i_eq_ready         in     eq can take an estimate
o_est_vld/o_est    out    one beat per (entry, enabled chain)
o_noise_vld        out    one-clock pulse, o_noise, o_ratio, o_texp and o_img_off are
                          valid in that clock and hold until the next pulse
o_noise            out    per-chain noise variance from the training nulls, u16, at
                          exponent o_texp
o_texp             out    per-chain exponent of the estimate, E(c) + x(c), signed 5
                          bits
o_ratio            out    per-chain residual IQ ratio, Q0.15 complex
o_img_off          out    the image columns of the last estimate were zeroed
o_bnoise_vld       out    one-clock pulse, whole-burst noise of one slot
o_bnoise_slot      out    slot of that burst, valid with o_bnoise_vld
o_bnoise           out    per-chain noise variance from every null tone of the
                          burst, 2-bit scale and 14-bit mantissa, valid with
                          o_bnoise_vld
=================  =====  ==========================================================

eq needs ``o_texp`` to align data symbols with the training exponent, and ctl
latches ``o_ratio`` and ``o_img_off`` for the status record on ``o_noise_vld``.
The record's noise field of a DONE burst comes from ``o_bnoise`` (see
"Whole-burst noise"), which ctl takes per slot.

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

A tone is also taken only once the burst weights are ready (see "Burst
weights"). Neither release case applies to the weights, and none is needed,
because the weights are ready before the queue can fill or its head can wait 255
clocks.

Image rotation
--------------

The derotator turns every sample by minus the NCO phase phi (NCO units, a full
turn is 2^24). The image term, which the imbalance forms before the derotator,
is turned by -phi as well instead of +phi, so after derotation it has turned by
psi = -2·phi against the wanted term. A symbol at image phase psi sees
a12·e^(j·psi) and a21·e^(-j·psi), and psi changes by -2·inc·(N + cp) from one
symbol to the next.

Reference of the delivered A
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The A that est delivers belongs to data symbol 0 of the burst. eq keeps the image
phase of data symbol d as a 24-bit value that wraps,

.. code-block:: text

   psi(0)   = 0
   psi(d+1) = (psi(d) - 2·inc(d)·(N + cp)) mod 2^24
   theta(d) = psi(d) >> 8                       (ANGLE units, full turn 2^16)

with inc(d) the NCO increment that eq takes for data symbol d, and applies
a12·e^(j·theta(d)) and a21·e^(-j·theta(d)) in data symbol d. The shift takes the
top 16 bits, as the derotator does with the NCO phase. eq's section gives inc(d)
and the rotation arithmetic.

LS system
~~~~~~~~~

Training symbol t lies n_train - t symbols before data symbol 0, so its image
phase against that symbol is a_t, which "Burst weights" gives from the burst's
increment inc_b. With the cover sign s_t (+1 for even t, -1 for odd t) and

.. code-block:: text

   u_t = s_t·e^(j·a_t),   S = sum of u_t,   D = n_train² - |S|²

the training observations of the low tone k are z_t = p + q·u_t with
p = a11·v(k) and q = a12·conj(v(h)). The high tone h, multiplied by s_t, gives the
same system with p = conj(a22)·v(h) and q = conj(a21)·conj(v(k)). The LS solution
is

.. code-block:: text

   p = sum of wp_t·z_t,   wp_t = (n_train - S·conj(u_t)) / D
   q = sum of wq_t·z_t,   wq_t = (n_train·conj(u_t) - conj(S)) / D

With v_t = n_train - S·conj(u_t) = G_t·e^(j·b_t) we have wp_t = G_t·e^(j·b_t)/D
and wq_t = s_t·G_t·e^(-j·(a_t + b_t))/D, so both weights of a symbol are a
rotation and the same real gain. We split that gain as G_t/D = g_t·Gc with
g_t = G_t/G_(n_train-1) and Gc = G_(n_train-1)/D. The last training symbol then
needs no product, which leaves the shared multipliers to the pair moments in that
symbol, and Gc is applied at read-out. Because a_t grows linearly with
n_train - t, g_t stays between about 0.1 and 2.

Burst weights
-------------

est keeps one NCO increment per slot. In every clock in which ``i_nco_load`` is
set it stores ``i_nco_inc`` for slot ``i_nco_load_slot``, and both values are
zero after reset. The burst's increment inc_b is the last value stored for its
slot up to and including the clock in which the burst's first training tone is
accepted. fgr_est_weight starts when the burst starts, with the value stored for
the slot, and starts again from the new value whenever the slot's increment is
stored before that first tone. Training tones wait in the phase hold queue until
it is done (see "Residual phase").

1. Angles, for t = 0 to n_train-1:

   .. code-block:: text

      step = (2·inc_b·(N + cp)) mod 2^24
      psi_t = (step·(n_train - t)) mod 2^24
      a_t = psi_t >> 8                         (16 bits, ANGLE units)

2. Unit values. For every ordered pair t != tau of training indices, e(t, tau)
   is the library CORDIC's rotation (DATA_W = 18, ANGLE_W = 16, ITER = 14) of
   x = 16384, y = 0 by (a_tau - a_t) mod 2^16, taken as (o_x, o_y). When that
   angle is zero, e(t, tau) = (16384, 0) and the CORDIC is not used.

   .. code-block:: text

      sigma(t, tau) = +1 when t and tau have the same parity, else -1
      v_t.re = sum over tau != t of (16384 - sigma·e(t, tau).re)   (18-bit signed)
      v_t.im = sum over tau != t of (-sigma·e(t, tau).im)          (18-bit signed)
      D      = sum over t of v_t.re                                 (20-bit signed)

   v_t and D are the v_t and D of "LS system" in units of 2^-14.

3. Conditioning. With L = ``img_cfo_limit`` (16 bits, unsigned) and D0 the D of
   the same n_train at inc_b = 0 (4, 8 and 16 for n_train = 2, 3 and 4, that is
   n_train² less one for odd n_train, in the units of "LS system"),

   .. code-block:: text

      img_off = (n_train == 1) or (D <= 0) or (4·D < L·D0)

   The image columns are therefore on exactly when D/D0 is at least L/2^16. The
   reset value 0xFC00 keeps them on only while D/D0 >= 63/64. For n_train = 2 this
   is an image turn of at most 0.25 rad per symbol, about 5 kHz of CFO at N = 64,
   cp = 16 and 0.7 kHz at N = 512, cp = 64, and the LS noise penalty on the
   channel terms stays below 0.1 dB.

   We keep the default this tight for two reasons. The LS channel term p carries
   D0/D times the noise of the wanted-only mean, so a burst whose image the
   time-domain corrector has already removed loses EVM to the image columns. Also,
   the derotator moves the image 2·CFO·N/fs tones off its mirror, which the pair
   model does not hold. With L = 0x1000, ``make test TEST=iq_cfo_wide`` and
   ``TEST=iq_cfo`` gave 29.8 to 33.6 dB of image rejection at ±200 kHz (the
   corrector alone 47.3 to 58.7 dB) and 31.3 dB at +50 kHz in the large build.
   A lower L can be set for bursts whose corrector has not converged.

   Both effects follow from the numbers, and neither is a fault of the image
   rotation or of the increment it uses:

   - The image column q has D0/D times the noise of the wanted-only mean as well.
     For n_train = 2, D/D0 = cos²(Δ/2), where Δ = 4π·CFO·(N + cp)/fs is the image
     turn per symbol. At N = 64 and cp = 16 this is 0.095 at ±50 and ±200 kHz,
     10.2 dB more noise, and 0.65 at ±100 and ±150 kHz. At odd multiples of
     62.5 kHz the system is singular. At 40 dB SNR an estimate from two symbols
     is then no better than the image that a converged corrector leaves.
   - Where the noise penalty is small, little of the image is left on the mirror.
     The share on the mirror tone is |sin(π·δ)/(N·sin(π·δ/N))|² with
     δ = 2·CFO·N/fs, which is 20% at 100 kHz and 0.2% at 150 kHz for N = 64. The
     columns then have almost nothing to remove, and their estimate takes up the
     image of the neighbouring tones through the training values, which the data
     symbols do not repeat.
   - An error in the rotation only turns an image term that is already as small
     as the corrector's residual, so it can cost at most 6 dB against the columns
     off, far less than the drop seen at ±200 kHz above.

   Image rejection beyond about 5 kHz at N = 64 therefore rests on the corrector,
   whose own w gave 45.1 to 58.7 dB per chain (large build) and 45.1 to 48.0 dB
   (small build) on the 20-symbol bursts of ``make test TEST=iq_cfo_wide`` at
   ±100 to ±200 kHz, and the reset value of L stays.

4. Gains, when img_off is clear. (G_t, b_t) is the library CORDIC's vectoring of
   x = v_t.re, y = v_t.im, taken as (o_x, o_z). When v_t.im = 0 and v_t.re > 0,
   G_t = v_t.re and b_t = 0, and the CORDIC is not used. Then

   .. code-block:: text

      g_t = min(65535, div(G_t, G_(n_train-1)))      for t < n_train - 1
      g_(n_train-1) = 16384
      Gq  = div(G_(n_train-1)·2^s, D)

   where ``div`` is the library divider (NUM_W = 21, DEN_W = 20, Q_W = 18,
   FRAC = 14, den_min = 1) and s is the LS shift of the read-out table. g_t is
   unsigned Q2.14, and Gq = Gc·2^(s+14) is unsigned, at most 131071 by the
   divider's saturation.

When img_off is set, est uses a_t = b_t = 0 and g_t = 16384 for every t instead,
which are the wanted-only weights, and Gq is not used. With inc_b = 0 every a_t
and b_t is zero, g_t is (1, 2, 1) for n_train = 3 and 1 otherwise, and
Gq = 16384, so the sums and read-out values equal those of the even and odd
accumulators of the fixed table that est used before the rotation was built.

Shared divider and CORDIC
~~~~~~~~~~~~~~~~~~~~~~~~~

Every per-burst quotient of est comes from one iterative divider,
``fgr_div_iter`` (NUM_W = 50, DEN_W = 44, Q_W = 18, FRAC = 15, two quotient bits
per clock), which takes one division every 11 clocks. These are the symbol gains
and Gq above, the training noise, the residual ratio and the whole-burst noise.
A weight division is given with its divisor doubled and a divisor floor of 2,
which yields exactly the quotient of the FRAC = 14 divider in step 4. Noise
quotients are limited to 65535 and ratio quotients to -32767..32767 after the
divider, so every result is the one that the formulas of this section give. The
divider serves the weights first, then the training noise, then the residual
ratio from the lowest chain up, and the whole-burst noise last.

The rotations and vectorings of steps 2 and 4 use one ``fgr_cordic_iter``
(DATA_W = 18, ANGLE_W = 16, ITER = 14), which takes one input every 15 clocks and
gives the results of the pipelined CORDIC. A unit value of angle zero and a
vector with v_t.im = 0 and v_t.re > 0 do not go through it. The two CORDICs of
the accumulation turn one tone per clock, so they stay pipelined, with two
micro-rotations per stage.

The weights are ready at most 330 clocks after their last start. The worst case
is n_train = 4 with no zero angle: 16 CORDIC inputs, four divisions and one
division of another burst still in the divider. In operation the plan and the
coarse load come several hundred clocks before the first training tone (at
least 4·(N + cp) clocks of the first training symbol and its FFT), and tones that
arrive earlier wait in the 128-tone hold queue. A flush that returns est to idle
drops weights in progress, and the next burst computes its own.

Accumulation
------------

For an accepted tone m of training symbol t on chain c:

1. Angles, modulo 2^16. A low tone (0 < m < N/2) uses
   alphaP = b_t - tph(t) and alphaQ = -a_t - b_t - tph(t). A high tone
   (N/2 < m < N) uses alphaP = -a_t - b_t - tph(t) and alphaQ = b_t - tph(t).
   Tones 0 and N/2 use alphaP = alphaQ = -tph(t).
2. The tone is rotated by alphaP and by alphaQ in two library CORDICs
   (rotation mode, DATA_W = 18, ANGLE_W = 16, ITER = 14), with x = y.re and
   y = y.im, giving the 18-bit complex zP and zQ.
3. The exponent offset d = tag.exp[c] - e0(c) is limited to -15..3, where e0(c)
   is the exponent of chain c in training symbol 0. xP = zP << d for d >= 0 and
   zP >>> -d otherwise, per component, and xQ likewise from zQ.
4. tP = rnd(xP·g_t, 14) and tQ = rnd(xQ·g_t, 14) per component, with
   g_t = 16384 for tones 0 and N/2. For d > 0 the product is formed on zP and
   shifted left by d afterwards, which gives the same value.
5. Symbol 0 sets AP = tP and AQ = s_0·tQ. Every later symbol adds tP to AP and
   s_t·tQ to AQ.

AP and AQ are 26-bit signed per component and never overflow, because each of at
most four terms is below 2^20·4 in magnitude. Tone m < N/2 is kept in the low bank
at chain·2^(FFT_LOG2_MAX-1) + m and tone m >= N/2 in the high bank at
chain·2^(FFT_LOG2_MAX-1) + m - N/2. Each word also keeps the training value code
v(m) of the tone and whether the tone is null, both read from the tone map.

For a low tone AP is the channel sum (weights wp_t) and AQ the image sum (weights
wq_t). For a high tone the roles swap, AP carries s_t·wq_t and AQ carries s_t·wp_t.
In both cases only the per-symbol part g_t of the gain is applied here.

The training exponent of chain c is E(c), the largest tag.exp[c] of the burst's
training symbols, and sh(c) = min(E(c) - e0(c), 15).

Noise
-----

We keep two noise estimates per chain. The solve needs its noise before the
first data symbol, so the estimate sent on ``o_noise`` comes from the null tones
of the burst's training symbols alone. The status record gets a second estimate
from every null tone of the burst, training and data, DC and N/2 included, sent
on ``o_bnoise`` after the burst's last data symbol, and ctl puts it into the
DONE record.

The power of a tone is taken on ``i_tone`` itself, before the phase hold queue,
because the power does not depend on the residual phase. A tone counts as a
noise tone of chain c when its tone-map kind is null, ``tag.drop`` is clear,
the chain is enabled, and either

- it is a training tone that est accepts (see "Burst plan and ports"), or
- it is a data tone (``tag.train`` clear) of a slot whose whole-burst noise is
  open (see "Whole-burst noise").

Its power is p = y.re² + y.im² of the FFT output, aligned as p << 2d for d >= 0
and p >> -2d otherwise. Here d = tag.exp[c] - e0(c) limited to -15..3, and e0(c)
is chain c's exponent in training symbol 0 of the same burst (d = 0 for the tones
of training symbol 0 themselves).

Training noise
~~~~~~~~~~~~~~

The training sum S(c) is 50 bits unsigned and M(c) counts the null tones added.
Both are cleared when a burst starts. After the last training symbol, per enabled
chain,

.. code-block:: text

   Sn(c)    = S(c) >> (4 + 2·sh(c))
   Mn(c)    = max(M(c), 1)
   x(c)     = the smallest of 0, 1, 2 with (Sn(c) >> 2·x) < Mn(c)·2^16, else 3
   noise(c) = max(1, min(65535, floor((Sn(c) >> 2·x(c)) / Mn(c))))

through the shared divider, with the denominator given as Mn(c)·2^15. The scale
x(c) comes from the comparisons, so the divider runs once per chain. Disabled
chains have x(c) = 0.

The scale raises the exponent of the chain's whole estimate. ``o_texp`` carries
E(c) + x(c), the read-out shifts below include x(c), and the variance in squared
mantissa units at exponent E(c) + x(c) is noise(c)·16. The FFT's exponent rule
keeps the mean tone power within a fixed range of full scale, so without the
scale noise(c) would saturate at a fixed SNR whatever the input level. Each step
of x(c) gives 6 dB more range, and the A terms lose one bit per step, which lies
far below the noise at those SNRs. ``make test TEST=est`` runs four-symbol
bursts at about 9, 5 and -1 dB SNR per tone, which take x(c) from 0 to 2, and
checks ``o_noise``, ``o_texp``, the estimate and the record value. A null tone
whose mirror carries a signal also holds that tone's image, so at high SNR the
estimate is biased upward by the image power.

Whole-burst noise
~~~~~~~~~~~~~~~~~

est keeps, for each of the two slots s, a sum SB(s, c) of 60 bits unsigned, a
count MB(s, c) of 22 bits, the burst's e0(c) and sh(c), and an open flag. When a
burst starts on slot s, SB and MB of s are cleared and s is opened. Every noise
tone of that burst, training and data, adds its aligned power to SB(s, c) and one
to MB(s, c). Two bursts can be in flight, so the data of the burst in slot A
keeps counting while est accumulates the training of the burst in slot B.

A slot is closed by ``i_flush`` of that slot and by its ``o_bnoise_vld``. Data
tones of a closed slot are ignored.

When the last tone (``last``) of every enabled chain of the data symbol with
``tag.last`` set and ``tag.drop`` clear has arrived for an open slot s, and the
training of that burst has ended, est forms per enabled chain

.. code-block:: text

   Bn(c) = min(SB(s,c) >> (4 + 2·sh(c)), 2^49 - 1)
   Bm(c) = max(MB(s,c), 1)
   b(c)  = the smallest of 0, 1, 2 with (Bn(c) >> 2·b) < Bm(c)·2^14, else 3
   m(c)  = max(1, min(16383, floor((Bn(c) >> 2·b(c)) / Bm(c))))
   nb(c) = b(c)·2^14 + m(c)

through the same divider and denominator format as the training noise, and
pulses ``o_bnoise_vld`` with ``o_bnoise_slot = s`` and ``o_bnoise = nb``.
Disabled chains give 1.

The record field therefore holds the scale b in bits 15:14 and the mantissa m in
bits 13:0, and m·4^b·16 is the variance in squared mantissa units at exponent
E(c). The whole-burst noise does not take the training's x(c). A value below
16384 reads as a plain integer (b = 0). The field saturates only at b = 3 and
m = 16383, which is 12 dB above the range of a plain 16-bit value. The limit on
the numerator never changes the result, because a numerator of 2^49 or more
saturates the field for any count below 2^22.

The divider serves the training divisions first, so the pulse follows the last
tone of that symbol within 64 clocks. A dropped last symbol, or a burst without
data symbols, gives no pulse, and the slot stays open until its flush or its next
burst.

With the smallest tone map that a commit accepts (MIN_NULL_TONES = 4 null tones,
DC and N/2 count) a burst that ends DONE has M(c) = 4·n_train and
MB(s, c) = 4·(n_train + n_sym).

Read-out weights
----------------

Read-out turns an accumulator A (AP or AQ of one tone) into a 16-bit value V at
exponent E(c) + x(c), with sx(c) = sh(c) + x(c). Pair entries with img_off clear
use the LS form with the burst's common gain,

.. code-block:: text

   T = sat18(A >>> (s + sx(c) - 2))
   V = sat16(rnd(T·Gq, 16))

where sat18 saturates to -131072..131071 and s is the LS shift of the table
below. s + sx(c) is at least 1, and for s + sx(c) = 1 the shift is A << 1.
Because the first step truncates and Gq = 16384 is a shift, this equals
sat16(rnd(A, s + sx(c))) at inc_b = 0. T is limited to 18 bits to keep the
product within 18 × 18 bits. Whenever Gq >= 16384 a T beyond 18 bits saturates V
anyway, so the limit can change V only for a burst with Gq below 16384.

Every other estimate (img_off set, DC and N/2 entries) uses the wanted-only
form,

.. code-block:: text

   V = sat16(rnd(A·K, 16 + s + sx(c)))

with K and s of the wanted-only row. The pair moments use
V = sat16(rnd(A, s + sh(c))) with the LS shift, whatever img_off is. They are
formed before the noise, so they leave out x(c), which drops out of every ratio.

=========  ========  =======  ===  ===========================
n_train    weights   K        s    resulting weights at inc_b 0
=========  ========  =======  ===  ===========================
1          LS        none     0    not used (img_off)
2          LS        Gq       1    (1/2, 1/2), image alternating
3          LS        Gq       2    (1/4, 1/2, 1/4), image alternating
4          LS        Gq       2    1/4 each, image alternating
1          wanted    65536    0    wanted 1
2          wanted    65536    1    1/2 each
3          wanted    21845    0    1/3 each (21845/65536)
4          wanted    65536    2    1/4 each
=========  ========  =======  ===  ===========================

In the wanted-only form no multiplier forms A·K. K = 65536 is a shift by 16, and
K = 21845 is 5 · 17 · 257, which takes three shifted adds. T·Gq takes four of the
shared multipliers.

Estimate beats
--------------

For a pair entry with tone k (low bank) and h = N - k (high bank), Pk and Qk are
V of AP and AQ of tone k, and Ph and Qh those of tone h. A unit value u is
applied to a complex value as a swap and sign change (u·x for +1, -1, +j, -j)
with neg for every negation, and conj negates the imaginary part with neg.

The channel terms come from the accumulators alone. The image terms are the channel
terms turned by the pair's smoothed image ratio rho (next section), so that the
image columns of one pair borrow the image estimate of its neighbours.

=====  ==============================================  ==================================
term   value                                           zero when
=====  ==============================================  ==================================
a11    Pk · conj(v(k))                                 tone k is null
a22    conj(Qh · conj(v(h)))                           tone h is null
a12    cmul(rho, a22)                                  img_off, or tone h is null
a21    cmul(conj(rho), a11)                            img_off, or tone k is null
=====  ==============================================  ==================================

with, for complex r and a,

.. code-block:: text

   cmul(r, a).re = sat16(rnd(r.re·a.re - r.im·a.im, 15))
   cmul(r, a).im = sat16(rnd(r.re·a.im + r.im·a.re, 15))

Tones 0 and N/2 are their own mirrors. For a DC entry est reads the low bank at
tone 0, for an N/2 entry the high bank at tone N/2, and sends a11 = P · conj(v)
of that tone with the wanted-only form and a12 = a21 = a22 = 0. The image of
the tone onto itself is not removed, and these entries have no ratio.

The A terms are in mantissa units at exponent E(c) + x(c) for a unit-modulus X.
The noise variance is in the same scale, squared and divided by 16.

Image ratio
-----------

The mirror model gives a12 = rho·a22 and a21 = conj(rho)·a11 with
rho = beta/conj(alpha) of the chain. rho changes slowly across the band, while a
deep fade makes one pair's own estimate of it worthless, so we estimate rho from
moments that are summed over neighbouring pairs and divide once.

Pair moments
~~~~~~~~~~~~

For every pair index p = k from 1 to N/2-1 and every enabled chain, est forms
the moment terms from the accumulators, whatever img_off is. With Pk, Qk, Ph, Qh
in the moment form of "Read-out weights", and every term of a null tone taken as
zero,

.. code-block:: text

   b11 = Pk · conj(v(k)),  b12 = Qk · v(h)
   b21 = conj(Ph · v(k)),  b22 = conj(Qh · conj(v(h)))
   num(p) = b12·conj(b22) + conj(b21)·b11               (34-bit signed per component)
   den(p) = |b22|² + |b11|²                             (34-bit unsigned)

b11 and b21 are zero when tone k is null, b12 and b22 when tone h is null. A pair
with both tones null therefore has zero moments, and a pair with one null tone
keeps the moments of its other row, which are a valid estimate of rho on their
own. Pilot tones count like data tones, because their training values are as
well known.

The moments use the rotated weights of the LS system, so they estimate rho at
data symbol 0 like the channel terms. They leave out the common gain Gc, which
scales num and den alike and so drops out of every ratio. When img_off is set
the accumulators hold the wanted-only sums, and the moments are formed but not
used.

Smoothing
~~~~~~~~~

With W = ``smooth`` (0 to 7, 0 is the pair alone) and the window of pair p
limited to the pairs that exist,

.. code-block:: text

   lo(p) = max(1, p - W),  hi(p) = min(N/2 - 1, p + W)
   NUM(p) = sum of num(q) for q = lo(p) .. hi(p)        (44-bit signed per component)
   DEN(p) = sum of den(q) for q = lo(p) .. hi(p)        (44-bit unsigned)
   rho.re = satr(qr(NUM.re, DEN)),  rho.im = satr(qr(NUM.im, DEN))

where ``qr`` is the library's reciprocal quotient, ``fgr_recip`` (DEN_W = 44,
den_min = 1) followed by ``fgr_recip_mul`` (NUM_W = 44, Q_W = 17, FRAC = 15),
exactly as the library section "Reciprocal" gives its steps. One reciprocal of
DEN serves both components. satr limits the quotient to -32767..32767, so rho
is Q0.15 with ``|rho.re|, |rho.im| < 1``. A window whose moments are all zero
gives rho = 0.

The quotient is rounded half up on its magnitude and carries the reciprocal's
relative error of at most 2^-15.6, so rho differs from the truncated quotient of
an exact divider by at most two LSB in each component. We take it from the
reciprocal because the stream needs one ratio per clock.

The rules at the edges follow from the window:

- at the band edges (p near 1 or N/2-1) the window is cut, not wrapped or
  mirrored, so it holds fewer pairs,
- DC and N/2 are not pairs, contribute nothing and get no ratio,
- a null tone removes its own row from the pair's moments, and a pair of two
  null tones contributes nothing but still gets rho from its neighbours (it has
  no schedule entry, so rho is not used),
- a pilot tone is treated as a data tone,
- W = 0 gives each pair its own ratio. Then a12 and a21 equal the LS image
  terms up to the rounding of rho, so the mirror stage behaves as without
  smoothing.

A pair whose chains are all deeply faded has small a11 and a22, and so small
moments. It adds almost nothing to its neighbours' sums, and its own image terms,
being rho times its small channel terms, stay small whatever its own moments say.
The saturation of rho bounds every image term by the magnitude of its channel
term.

Moment hardware
~~~~~~~~~~~~~~~

The moments are taken while the last training symbol is accumulated, not from
the stream. A pair (k, N-k) is complete when the second of its two tones of
that symbol is written, and est then reads the first one back from the other
bank and forms the pair's terms. Every pair from 1 to N/2-1 completes, null
tones included, so every pair-moment word of an enabled chain is written in
each burst and the memory is never cleared. The order of the tones inside a
chain's symbol is free, but its N tones must arrive as one run closed by
``last`` and carry one exponent. The FFT's bit-reversed stream meets both.

The twelve products of a pair's moments sit in one pipeline stage, one
multiplier each. In the FFT's bit-reversed order pairs complete in consecutive
clocks, so they are not shared over two clocks. The same twelve serve two more
users that never meet the moments:

- the symbol gains, xP·g_t and xQ·g_t, of training symbols 0 to n_train-2,
  which come before every tone of the last symbol,
- the stream, which runs after the moments, with cmul(rho, a22) and
  cmul(conj(rho), a11) on eight of them and T·Gq of Pk and Qh on the other four.

The eight for the cross terms are 16 × 16 and the four for the squares of den are
18 × 18. These four take zP before its left shift (18 bits) times g_t, and T
(18 bits) times Gq.
The two squares of the noise power are taken on the input and are not shared.

Residual ratio
--------------

When img_off is clear, est sums the pair moments over every pair p = 1 to N/2-1
of the chain,

.. code-block:: text

   num(c) = sum of num(p)      (44-bit signed per component)
   den(c) = sum of den(p)      (44-bit unsigned)

and divides each component of num(c) by den(c) on the shared divider, as
sign(num)·floor(abs(num)·2^15 / max(den, 1)) limited by satr. The ratio
estimates beta/conj(alpha) in Q0.15. When img_off is set, or the sums are zero,
the ratio is zero. ``o_ratio`` is valid with ``o_noise_vld``, so the DONE record
carries the ratio of the same estimate as the noise. ``make test TEST=est``
checks it against a double-precision model of these moments to within 4 LSB,
times the largest n_train·abs(wp_t) of the burst where that exceeds one. The
moments leave out Gc, so an ill-conditioned burst has smaller moment values and
a coarser ratio.

Sequence after training
-----------------------

Clock 0 is the clock in which the last tone of training symbol n_train-1 of the
last enabled chain is taken from the hold queue into the accumulation. With an
on-time phase this is the clock in which that tone is on ``i_tone``, and with a
late phase it is the later of that clock and the clock in which the queue has
passed every tone before it, as given under "Residual phase". Every chain goes
through the same steps after its own last tone.

1. The accumulation pipeline empties, the chain's last pair moment is formed,
   and the training noise and the chain's residual ratio go to the shared
   divider.
2. A prefix pass walks the chain's pairs p = 1 to N/2-1 in order, one per clock,
   and replaces each pair's moments by the sums over pairs 1 to p. The pass of a
   chain runs while the next chain is accumulated, and it waits in a clock in
   which that chain writes a pair moment. The pass of the last chain runs alone.
3. When every quotient of step 1 is back, est pulses ``o_noise_vld`` and from
   the next clock samples ``i_eq_ready``.
4. Once ``i_eq_ready`` has been seen high and the last pass has ended, est
   issues the stream, one beat per clock with no gap, entry 0 to i_sc_count-1
   and within an entry the enabled chains in increasing order. Each beat reads
   two prefix sums, forms NUM and DEN, takes the reciprocal of DEN and the two
   quotients, and turns the channel terms by rho.
   ``o_est.last`` marks the final beat. With i_sc_count = 0 est returns to idle
   when it sees ``i_eq_ready`` and sends no beat.

The shared divider takes one division every 11 clocks, in the order given under
"Shared divider and CORDIC". For disabled chains no division is made, and their
``o_noise`` is 1 and their ``o_ratio`` zero.

With n_train = 1 the image columns are off from the plan on, so the ratio is
zero and the smoothed ratio is never used. est then makes neither the two ratio
divisions of step 1 nor the prefix passes of step 2. Step 3 waits instead for
the training noise quotient and for the last pair moment of every enabled chain,
because the stream shares the moment products, and step 4 needs no pass. The
pair-moment memory then keeps the moments unsummed, and the stream's ratio
read of it has no use. The outputs are the same as with the full sequence.

Within the stream the tone banks are read 5 clocks after the prefix sums of the
same beat, so that rho, which takes 10 clocks from the prefix read, meets the
channel terms at the products. The bank read is registered before the read-out
arithmetic, and T·Gq takes a clock of the shared multipliers, so the read-out
takes five clocks. A beat leaves ``o_est`` 12 clocks after its prefix read. est
returns to idle only when its last beat is out.

Every tone from fft waits one clock in an input register for its tone-map entry.
``make test BUILD=large TEST=est`` measures, for N = 64, four chains, 33 entries,
n_train = 2, smooth = 2, on-time phases and an eq that is ready in the clock after the pulse,
44 clocks from clock 0 to ``o_noise_vld`` and 66 to the first beat
(``MEASURE est_last_tone_to_noise_vld`` and ``est_last_tone_to_first_beat``). The
prefix pass of the last chain takes N/2 - 1 clocks of these. With n_train = 1 and
otherwise the same burst it measures 22 and 35 clocks (the same names with
``_ntrain1``), and the test fails at other values in either case. eq issues its
noise reciprocals one per clock from the clock after the pulse, so they are back
before the first beat in both cases. The same target measures the whole-burst pulse 18
clocks after the last tone of the burst with one chain and 51 with four
(``MEASURE est_bnoise_*``), runs bursts
whose phases of symbols t >= 1 arrive 20 and 60 clocks after the symbol's first
tone or only after the burst, with one chain and with every chain, and compares
every estimate with a double-precision model. Every smoothed ratio of the stream
is compared exactly with the steps of "Smoothing", taken on the window sums that
the design divides. It also runs the rotation at 0,
+20, -50 and +200 kHz for n_train 2, 3 and 4 at N = 64 and at the build's
largest N, and the increments of 62.5 and -187.5 kHz, at which u_t is constant
and the image columns must be off. The weights are ready at most 305 clocks
after the burst starts (``MEASURE est_weights_ready``), and the test fails above
the bound of 330.

Memories
--------

=================  ===============================  ==========================
memory             large build                      small build
=================  ===============================  ==========================
low tone bank      fgr_ram_2p, 1024 × 107           fgr_ram_2p, 64 × 107
high tone bank     fgr_ram_2p, 1024 × 107           fgr_ram_2p, 64 × 107
pair moments       fgr_ram_2p, 1024 × 132           fgr_ram_2p, 64 × 132
phase hold queue   fgr_fifo, 128 × 86               fgr_fifo, 128 × 86
=================  ===============================  ==========================

A hold-queue word is the tone (80 bits with its tag) and its tone-map entry
(6 bits).

A tone-bank word holds AP (2 × 26 bits), AQ (2 × 26 bits), the 2-bit training
code and a flag for a null tone.
Port A reads and port B writes. The read data is registered before any
arithmetic uses it, so a tone's read and write are two clocks apart. In the last
training symbol port A of the other bank also reads the first tone of a pair
that the current tone completes. When that tone is one or two places ahead in
the stream, its word is written after the read or in the clock of the read, so
the read is skipped and the word written one or two clocks before is forwarded
instead. The two ports therefore never touch one address in the same clock.

A pair-moment word holds num (2 × 44 bits) and den (44 bits) of one chain and
pair, at chain·2^(FFT_LOG2_MAX-1) + p. Port B writes the moments, and port A
reads for the prefix pass, which writes its sums back through port B. The stream
reads two sums per beat, one on each port.

Not built
---------

- A port for the count of lost training symbols, so that ctl can report it.
  The count of tones taken before their phase has no port either.
