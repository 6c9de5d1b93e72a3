Equalizer (fgr_eq)
==================

fgr_eq solves every schedule entry jointly over the enabled chains once per
burst and then applies the solution to each data symbol. The solve pass turns
the estimate beats from est into the MMSE combiner

.. code-block:: text

   G   = sum_c A_c^H A_c / sigma_c² + I
   W_c = G^-1 A_c^H / sigma_c²
   X^  = sum_c W_c [Y_c(k); Y_c*(h)],    h = N - k

and a post-combining SNR per output, 1/[G^-1]_ii. The data pass reads each
chain's tone pair from the tone buffer, applies W with its image terms turned by
the known image rotation of the symbol, hands the pilot outputs to pilot, rotates
the data outputs by the pilot phase and sends them to demap. From the second data
symbol of a burst on, a decision-directed LMS then updates W from the errors of
that symbol's outputs, before the next symbol reads it.

Notation follows the estimation section: ``>>>`` is a floor shift,
``rnd(x, s) = (x + 2^(s-1)) >>> s`` for s > 0 and x for s = 0, ``satN``
saturates to N bits two's complement, and ``bitlen(x)`` is the number of bits of
``|x|`` for x >= 0 and of -x-1 for x < 0. The solve also uses

.. code-block:: text

   sh(x, k)  = x >>> k for k >= 0,   x·2^-k for k < 0
   rsh(x, d) = rnd(x, d) for d > 0,  x·2^-d for d <= 0

and two library blocks, which the library section defines bit-exactly:

- ``(m, e) = recip(x)`` is the pipelined reciprocal (``fgr_recip``) of
  max(x, 1). Its mantissa m lies in 2^17..2^18-1, its shift is
  e = bitlen(max(x, 1)) - 1, and 1/x is close to m·2^-(18+e).
- ``qmul(n, m, e)`` is the saturating multiply behind it (``fgr_recip_mul``)
  with NUM_W = 31, Q_W = 17, FRAC = 26 and SHIFT_W = 6, given the numerator n,
  a reciprocal mantissa m and the shift e on its ``i_shift``. It is close to
  n·2^26·m·2^-(18+e), rounded and limited to 65535. The shift passed below runs
  up to 40, so its field is wider than the 4-bit shift of the scale reciprocal.

Training exponent
-----------------

``i_texp`` (per-chain training exponent, signed 5 bits) comes from est's
``o_texp`` and is latched on ``i_noise_vld``.

Reciprocals
-----------

The solve has no divider. Every quotient comes from ``fgr_recip`` at up to one
per clock, and no product in the solve has an operand wider than 18 bits.

===========  =====  ================================  =====================
instance     DEN_W  inputs                            results
===========  =====  ================================  =====================
determinant  30     noise(c) after ``i_noise_vld``,   r(c), re(c), q, qe
                    then Dm once per entry
scale        15     G22', then G11' in the next       scale0, scale1
                    clock, once per entry             through qmul
===========  =====  ================================  =====================

An entry takes at least two clocks in either build, so both instances keep up.
The noise reciprocals are issued in the clocks after ``i_noise_vld`` and always
precede the first determinant, because the Gram stage takes no beat until they
are back.

Noise reciprocal
----------------

On ``i_noise_vld`` eq latches ``i_noise`` and ``i_texp`` and forms per chain

.. code-block:: text

   (rm, re(c)) = recip(noise(c))
   r(c)        = rm >> 1                 (2^16 <= r(c) < 2^17)

so 1/sigma² is close to r(c)·2^-(21+re(c)), since sigma² = 16·noise(c). A
noise of zero is taken as one. ``o_eq_ready`` is low only in the clock of
``i_noise_vld`` and while a solve runs or a data pass holds W, so est's beats
wait in the beat buffer for the reciprocals.

Gram matrix
-----------

Per beat (entry e, chain c) with A terms a11..a22 (16-bit components), the
exact terms

.. code-block:: text

   t11 = |a11|² + |a21|²                           (u32)
   t22 = |a12|² + |a22|²                           (u32)
   t12 = conj(a11)·a12 + conj(a21)·a22             (34 bits per component)

are brought to 18 bits one by one and weighted by the chain's noise reciprocal.
For each of t = t11, t22, t12.re and t12.im,

.. code-block:: text

   et = max(0, bitlen(t) - 17)
   tn = t >>> et                                   (18 bits)
   g  = sh(tn·r(c), 13 + re(c) - et)

which gives g11, g22, g12.re and g12.im. Over the enabled chains of the entry,
starting from the identity,

.. code-block:: text

   G11 = 256 + sum g11,  G22 = 256 + sum g22,  G12 = sum g12

so G is in units of 2^-8 (40 bits for G11 and G22, 41 bits per G12 component).

Inverse
-------

Per entry:

.. code-block:: text

   s    = max(0, bitlen(max(G11, G22)) - 15)
   G11' = max(1, G11 >> s),  G22' = max(1, G22 >> s)
   G12' = sat16(G12 >>> s) per component, limited to -32767..32767
   D'   = G11'·G22' - G12'.re² - G12'.im²
   Dm   = max(D', 2^(2·(8-s))) for s < 8, max(D', 1) otherwise
   (qm, qe) = recip(Dm),  q = qm >> 1             (2^16 <= q < 2^17)

The floor on Dm is the regularization. The true determinant of G is at least
one because of the identity, and the floor keeps D' there after the
truncations, so an entry whose chains are all deeply faded gets G close to I
and bounded outputs.

The floor of one on G11' and G22' keeps the identity alive once s reaches 9.
Without it a data tone whose mirror is null (a11 = a21 = 0, so G11 = 256 and
G12 = 0) loses its weights as soon as the other output's post-combining SNR
passes about 45 dB, because G11' becomes zero and the column solve returns
X = 0. With the floor, G11' cancels between adj(G') and D', so that output is
exact to the reciprocal's rounding. Its own scale (scale0 of a null tone k) is
then too large, but it is never used.

G' keeps 15 bits of the larger diagonal term only. An output whose own diagonal
term is a factor F below the other keeps about 15 - log2(F) bits of it, and its
relative error against an exact MMSE combiner grows to about 1/G11' for tone k
and 1/G22' for tone h (1.3% at G11' = 76). With one chain this is common,
because the two tones of a pair fade independently. A model that checks X
against a floating-point combiner must therefore form G' exactly as above and
may take the rest in floating point.

Combiner
--------

Per beat the determinant's reciprocal and the chain's noise reciprocal are
joined into one factor k. The adjoint products are exact, and each component is
cut to 18 bits before it meets k:

.. code-block:: text

   adj = [[G22', -G12'], [-conj(G12'), G11']]
   M   = adj · [[conj(a11), conj(a21)], [conj(a12), conj(a22)]]   (34 bits)
   K   = q·r(c)                                    (2^32 <= K < 2^34)
   kb  = bitlen(K) - 17,  k = K >> kb               (2^16 <= k < 2^17)

and per real component of the four terms

.. code-block:: text

   em  = max(0, bitlen(M) - 17)
   P   = (M >>> em)·k                               (35 bits)
   y   = em + kb - re(c)

For the entry,

.. code-block:: text

   n   = max over its chains and components of (bitlen(P) + y), minus 15
   W   = sat16(rsh(P, n - y))   per component
   SH  = min(63, max(0, 17 + qe + s - n))

W is stored per (entry, chain), SH per entry. The combined output below is then
X^ in Q2.13. W11 and W12 are the first row (output for tone k), W21 and W22 the
second row (output for conj of tone h). Each component is cut on its own, so a
term that is small against the rest of its word, such as G22'·conj(a11) of a
data tone whose mirror is null, keeps 17 bits until the last rounding. An
entry whose A terms are all zero gets W = 0.

Scales
------

Per entry, with (m22, e22) = recip(G22') and (m11, e11) = recip(G11'),

.. code-block:: text

   scale0 = qmul(Dm, m22, e22 + 26 - s)
   scale1 = qmul(Dm, m11, e11 + 26 - s)

which is Dm·2^s/G'_ii rounded to nearest and limited to 65535. scale0 belongs
to tone k (and to DC and N/2), scale1 to tone h. Both are 1/[G^-1]_ii in u8.8
and saturate at 255.996 (65535), which a post-combining SNR above about 24 dB
reaches.

Solve timing
------------

The solve takes est's beats in schedule order and shares its products over a
fixed number of clocks per beat. A beat waits in the beat buffer twice, first
for the Gram stage and then, once its entry's reciprocal is known, for the
combiner, which writes its W word. The normalization, determinant and
reciprocals run once per entry.

==========  ===============  ================  =====================  ==========================
build       clocks per beat  clocks per entry  Gram stage per clock   combiner per clock
==========  ===============  ================  =====================  ==========================
large       2                2·C               two t terms, each of   four W components, each of
                                               four products, two     three adjoint products and
                                               products with r(c)     one with k, and K in one
                                                                      clock of two
small       4                4                 one t term, one        two W components, and K in
                                               product with r(c)      one clock of four
==========  ===============  ================  =====================  ==========================

Four chains at N = 64 leave no more than two clocks per beat, and only because
a data symbol does not wait for the whole solve:

- eq keeps ``o_eq_ready`` high while the noise reciprocals are computed, so est
  streams from the clock after ``i_noise_vld`` on. The Gram stage starts on the
  buffered beats once every r(c) is known.
- A symbol of the burst being solved may request its pass as soon as est's last
  beat has arrived. Its walk then waits at each entry until that entry's W, SH
  and scale words are written. W, SH and scale are two-port memories, so the
  solve writes while the walk reads.

Read data of the beat buffer is registered before any arithmetic, both for the
Gram stage and for the combiner, because the buffer is an SRAM macro whose read
data arrives late in the clock. Every product is registered before anything
else is done with it, so each stage holds one multiply. The cuts to 18 bits (et
and em) take the clock after the sums they follow, and K is formed in the clock
of the combiner's read, from the chain that the mask gives for that beat. Each
weighted Gram term is shifted in a clock of its own before the chain sum, and
the combiner registers the largest bit length of each clock's products before it
forms n and SH.

The reciprocal takes 4 clocks, so the noise reciprocals are back a few clocks
after ``i_noise_vld`` and an entry's q follows its Gram sums by 8 clocks. The
scales take the reciprocal and its quotient after Dm, 7 clocks for scale0 and 8
for scale1, and their word is written before the entry's last W word. We
measured the solve in ``make test BUILD=large TEST=eq``, in clocks after est's
first beat of the burst:

=======================================  ===============  ==========
burst                                    first W word     solve end
=======================================  ===============  ==========
one chain, 26 entries                    37               89
four chains, 26 entries                  48               256
four chains, every tone used, 33 entries 49               313
=======================================  ===============  ==========

After the first entry one more follows every 2·C clocks in the large build, as
the table above gives. At N = 512 with four chains the 1,028 beats take 2,056
clocks, close to the symbol period of 2,080 clocks at cp = 8, so W is complete
shortly after the first data symbol is ready. The walk needs 4 clocks per entry
against the solve's 8 and starts about a symbol period behind it, so it never
waits. This follows from the clocks above and was not measured.

The closest case is data symbol 0 of a burst with one training symbol at N = 64
and four chains, whose window 0 is overdue (datapath, Latency budget), so that
fft transforms data symbol 0 right behind the training symbol. Its ``tb_done``
then comes 4·N + 1 = 257 clocks after the training symbol's last tone, and its
walk reads the last of 33 entries about 132 clocks after that, 389 clocks after
the tone. est's first beat comes 35 clocks after the tone with one training
symbol (``make test TEST=est``) and the solve ends 313 clocks after that beat
(table above), 348 clocks after the tone. The walk of data symbol 0 therefore
does not wait for the solve, with about 41 clocks to spare, and its latency is
set by the overdue window 0 ahead of eq. This is derived from the two unit
measurements and the FFT's rate. The top-level case is not a test of the lists.

eq keeps ``o_eq_ready`` low from the first beat until the last W, SH and scale
words are written. W is then owned by the burst's slot until that slot's symbol
with ``tag.last`` is released, the slot is flushed, or a tb_done of the other
slot arrives. A solve whose slot has been flushed since that slot's last
``i_plan_vld``, or is flushed in the clock of the last write, leaves W unowned.
est still streams a burst that is flushed during its divisions or its stream,
and without this rule the flushed burst would keep W, so that the slot's next
burst would wait for its estimate and walk its first symbols with the old W.

Memories
--------

======  ================================  ======================  ====================
memory  word                              large build             small build
======  ================================  ======================  ====================
W       W11, W12, W21, W22, 4 × 32 bits   1028 × 128, 2p          65 × 128, 2p
scale   scale1, scale0                    257 × 32, 2p            65 × 32, 2p
shift   SH                                257 × 6, 2p             65 × 6, 2p
beats   one estimate beat                 1024 × 141, 2p          128 × 141, 2p
output  tone, entry, scale, flags, X      1024 × 73, 2p           256 × 73, 2p
delay   W word, W address, b0 and b1      1028 × 219, 2p          128 × 215, 2p
update  m, SH, h, entry and two flags     257 × 23, 2p            65 × 23, flops
errors  g0, g0i, g1, g1i per entry,       2 × 257 × 72, 2p        2 × 65 × 72, 2p
        pilot and data records
part    entry, half, g and gi             257 × 46, 2p            65 × 46, flops
======  ================================  ======================  ====================

The W address is entry·NUM_CHAINS + chain. N = 512 can have 257 entries (255
pairs, DC and N/2), so the depths are one entry above a power of two. The beat
buffer holds the backlog of a burst, at most half of its beats plus the Gram
and reciprocal latency, so its depth is the power of two above
ENTRIES·NUM_CHAINS/2 + 64.

Data pass
---------

A ``tb_done`` with ``tag.drop`` set owns no half (fft kept it), so eq ignores it
and never releases a half for it. Every other ``tb_done`` enters a two-deep queue.
Two entries are enough, because fft has two halves and hands a half over only
after eq has released it. The head is handled in order:

1. A head whose slot was flushed while it waited, or whose own data window has
   not come on ``i_win`` since its slot's last ``i_plan_vld`` and last flush,
   is released with ``o_tb_rel`` and no request. Such a symbol belongs to a
   burst that has ended, whatever its index, and its W is gone. For this eq
   keeps per slot the index of the latest data window plus one, cleared by the
   slot's plan and by its flush, and a head is live only while its
   ``tag.idx`` is below that count. fft drops a flushed slot's work, so the
   rule meets only a ``tb_done`` in the clock of the flush, but eq does not
   rely on it.
2. Once W belongs to the head's slot, or the head's slot is being solved and
   est's last beat has arrived, or the active schedule has no entry
   (i_sc_count = 0), and the LMS update of the symbol before the previous one
   has ended and, when the previous symbol updates W, its last error is
   formed, eq pulses ``o_sym_req_vld`` with the tag,
   in the clock after the head entered the queue at the earliest, and accepts
   ``i_sym_go`` or ``i_sym_drop`` from the next clock on, however late it comes.
   On drop the half is released with no output. A schedule without entries
   (the reset bank) gets no estimate beat and no W, so its symbols are
   requested without them. Their walk visits no entry, makes no output and
   needs no phase, and the half is released as in step 7, two clocks after
   the go.
3. On go the walk visits entries 0 to i_sc_count-1 once. The pilot outputs of
   entries 0 to i_sc_pilots-1 go to pilot as they are made, and the data outputs
   enter the output queue, which holds them until the phase and slope
   (``i_pc_vld``) of this symbol have arrived. Pilot tones are not sent to demap.
   In a symbol that updates W they also pass the output queue and the rotation
   like data tones, because the update needs their error. With i_sc_pilots = 0
   there is no pilot, the slope is zero, the phase is the one of
   doc/datapath/pilot.rst, "Symbols without pilots", and nothing waits.
4. The output queue holds 2·2^FFT_LOG2_MAX outputs (1,024 in the large build
   and 256 in the small build). Data tones take its lower half and the pilots
   of an updating symbol its upper half, so each half holds every output of
   its kind that a map can make. The data half is read first, one output per
   clock once the phase is known. The pilots are read only after the walk has
   ended and the data half is empty, because only the update needs them and
   the last data tone sets the latency. The walk never pauses for the queue at
   a pilot entry, so every pilot is sent. Past the pilot entries it pauses
   while the phase is unknown and the queue holds 2·2^FFT_LOG2_MAX - 12
   outputs or more, which no map reaches. The phase always comes, so every
   pause ends.
5. A symbol that updates W keeps its delay-memory words and update-queue
   entries until the errors of its pilots are formed. Both memories hold every
   entry of the largest map at every chain count, so the walk never pauses for
   them and visits every entry once whatever the map.
6. While the update of the previous symbol runs, the walk reads entry e only
   after that update has written every word of entry e + 1 (or has ended), so
   every word it reads is updated.
7. The half is released in the clock after the walk has ended, the queue is
   empty and the last queued output has entered the rotation. A symbol that
   has entered the walk is always finished, also when its slot is flushed in
   mid-pass, and so is its LMS update.

The unit test announces a symbol of a flushed burst after the slot's next plan,
once with index 0 and once with index 2 and the update on, and checks that it is
released without a request and that the next burst walks only its own symbol.

The data pass takes one (entry, chain) beat per clock in the large build and
one beat every four clocks in the small build (NUM_CHAINS = 1), which shares
the multipliers of the data pass and of the LMS update over those four clocks.
A visited entry therefore takes max(C, 2) clocks in the large build and 4·C
clocks in the small build. eq reads the enabled chains in increasing order
through ``o_tb_rd_*``, one per beat in the first clock of the beat, with k = 0
for DC and for N/2 (the tone buffer then gives tone N/2 on the high bank). While the
burst's solve runs, the walk waits at an entry whose W, SH and scale words are
not yet written.

The schedule is read through a registered port (``o_sc_addr``, ``i_sc``), so the
walk presents the entry that it visits in the next clock, in the clock of go and
throughout the walk. In every other clock the port carries est's address
(``i_est_sc_addr``) for est's estimate stream, and ``o_sc_lent`` is high in the
clock after each such clock. The last data tone of a symbol is the entry
``i_sc_last`` from ctl, its upper tone when ``i_sc_last_hi`` is set.

Per chain, with the data exponent x(c) from the tb_done tag,
d = x(c) - texp(c) limited to -15..3, and b = y << d or y >>> -d per component
(20 bits) for the low tone b0 and the high tone b1. For a DC entry b0 is tone
0, for an N/2 entry b0 is tone N/2, and b1 = 0 in both.

.. code-block:: text

   acc0 = sum_c W11·b0 + W12s·conj(b1)          (42 bits per component)
   acc1 = sum_c W21s·b0 + W22·conj(b1)
   X(k) = sat16(rnd(acc0, SH)) per component
   X(h) = conj(sat16(rnd(acc1, SH))), the negation saturating at 32767

W12s and W21s are the image terms turned by the symbol's image rotation (below).
While the image terms of the burst are off they equal W12 and W21.

The combiner multiplies the 16-bit tone before its left shift. For d >= 0 the
products of y are shifted left by d before the chain sum, and for d < 0 the
products are taken of y >>> -d. Both give exactly the sums above with no
operand wider than 17 bits. The products, the lane sums with their shift by d,
the sum of each output row over its lanes and the accumulation over the chains
each take a clock of their own. The rounding bias of SH is added to the row sum
of the last chain.

Image rotation
--------------

After the derotator the image term of a pair turns against the wanted term by
psi = -2·phi, with phi the NCO phase. For data symbol s the pair model is
A(s) = D A D^H with D = diag(1, e^(-j·psi_s)), and the MMSE weights follow as
W(s) = D W D^H, so only W12 and W21 turn. est delivers A for data symbol 0 of
the burst, so psi_0 = 0, and W holds the weights of that reference symbol. The
solve and the LMS update both work in that frame, and the data pass turns the
image terms as it reads them.

psi is kept in NCO phase units (24 bits, a full turn is 2^24). eq sets psi to
zero at the ``i_sym_go`` of a data symbol with ``tag.idx`` = 0. At the go of
data symbol s it uses the current psi and forms the value of the next symbol,

.. code-block:: text

   psi_next = (psi - 2·inc_s·(N + cp) - 2^9·step_s) modulo 2^24

with inc_s the increment that derotated data symbol s, which is inc(wend_s) of
the CFO section, the NCO increment of the last sample time of data window s, and
step_s the carrier loop's phase step between windows s and s + 1 (below). A
data symbol that is dropped or released unread ends its burst in eq, so the
walked data symbols of a burst are consecutive and psi_s belongs to data symbol
s. The products are formed by shifts and adds.

Carrier loop steps
~~~~~~~~~~~~~~~~~~

A pilot correction adds dphase·2^8 to the NCO phase at sample time wend + 8 of
the window that released it, which lies before the next window of the slot. The
image term turns by twice that, so the step enters psi_next with the factor
2^9. eq takes the corrections from pilot's ``o_ncorr`` (``i_ncorr_vld``,
``i_ncorr``):

- a data window on ``i_win`` of slot S and data index s sets step_s of S to zero
- ``i_ncorr_vld`` in the clock after that window, with ``i_ncorr.slot`` = S, sets
  step_s of S to ``i_ncorr.dphase`` (signed 16 bits)
- a correction in any other clock is ignored

step_s is kept in a four-entry table per slot at ``tag.idx[1:0]``, next to the
increment, and the ``tb_done`` of data symbol s carries it to the go. The summed
corrections of a burst's last three data symbols (doc/datapath/pilot.rst,
"Release") arrive in no such clock and are ignored, because they reach the NCO
after the burst's last window. cfo applies every correction that eq keeps for a
walked symbol, because a correction is refused only once the next burst's coarse
load has begun, and every window of the old burst that ends after that point is
dropped.

``make test TEST=eq`` checks the loop steps with an LMS burst of seven data
symbols with the image terms on (``lms_loop_step``). Data windows 0, 3 and 6 are
followed by a correction of the burst's slot with a random step, windows 1 and 4
by the same and a second correction one clock later, and windows 2 and 5 by a
correction of the other slot. eq must ignore the late ones and those of the
other slot, and the outputs and W words must match the model bit-exactly.

The change of the increment at the same sample time is not part of the rule.
Window s + 1 has the new increment from its first sample, but the cp - 7 sample
times of the gap after the change advance the phase by inc_s + dinc and not by
inc_s, so psi_next is off by 2·dinc·(cp - 7) NCO units. A loop trim of 16 NCO
units at cp = 16 gives 288 units, about 0.006 degrees. Slips, which change the
distance between two windows by one sample, are not part of the rule either.

Data symbol increment
~~~~~~~~~~~~~~~~~~~~~

cfo changes the increment only outside the windows of its owner (the commit at a
prefix start, pilot corrections in the gap after a window) and at the coarse load
of the next burst, so inc_s is the increment of every sample of window s. The
coarse load of the next burst can land between a window and its go, which is
why eq takes the increment per window and not at the go.

eq follows the NCO in sample time on the front end's stream, which is also
cfo's input. In the clock after a beat with ``first`` set and sample time u,
``i_nco_inc`` shows inc(u). eq keeps the current increment, the one before it
and the first sample time u_c of the current one, updated in every such clock in
which ``i_nco_inc`` differs from the current increment. A data window on
``i_win`` (``tag.train`` clear) takes the current increment when
``$signed(wend - u_c) >= 0`` and the one before it otherwise, and writes it into
a four-entry table of its slot at ``tag.idx[1:0]``. A change in the clock of the
window counts when wend is at or after its sample time. A ``tb_done`` that enters the queue reads the entry of its
slot and data index and carries the increment to its go. Until the first change
after reset the increment is zero.

Two conditions make the lookup exact, and eq asserts both:

- a data window reaches eq before the increment has changed twice after its last
  sample. sync sends a data window two clocks after the end of its last sample,
  about six sample times after that sample reached the NCO, and two changes are at
  least seven sample times apart (a commit at wend + 1 and the next pilot
  correction at wend + 8);
- a data symbol's ``tb_done`` arrives before the fourth later data window of its
  slot, which the control unit's window table requires of the request as well.

``make test TEST=eq`` checks this with an LMS burst of five data symbols with the
image terms on (``lms_inc_window``). Each window has its own increment, the NCO
moves again at wend + 1 before the window is reported, and an unrelated increment
is loaded between the window and the go. The outputs and W words must match the
model bit-exactly.

The angle is rounded to 128 steps per turn, j_psi = ((psi + 2^16) >> 17)
modulo 128, which is theta = psi >> 8 of the estimation section rounded to the
nearest step. The cosine and sine come from one quarter-wave table,

.. code-block:: text

   T(i) = round(128·sin(2·pi·i/128)),  i = 0..32
        = 0, 6, 13, 19, 25, 31, 37, 43, 49, 55, 60, 66, 71, 76, 81, 86, 91,
          95, 99, 103, 106, 110, 113, 116, 118, 121, 122, 124, 126, 127,
          127, 128, 128

For a 7-bit index j with quadrant j[6:5] and r = j[4:0]:

=========  ==========  ==========
quadrant   C(j)        S(j)
=========  ==========  ==========
0          T(32-r)     T(r)
1          -T(r)       T(32-r)
2          -T(32-r)    -T(r)
3          T(r)        -T(32-r)
=========  ==========  ==========

A complex value is turned by index j as

.. code-block:: text

   rot(v, j).re = rnd(v.re·C(j) - v.im·S(j), 7)
   rot(v, j).im = rnd(v.re·S(j) + v.im·C(j), 7)

which is the identity for j = 0. With jn = (128 - j_psi) modulo 128,

.. code-block:: text

   W12s = sat16(rot(W12, j_psi)) per component
   W21s = sat16(rot(W21, jn)) per component

The image terms of a burst are on when at least one of its estimate beats has
a non-zero component in a12 or a21. est sends both as zero on every beat when
its image columns are off (n_train = 1 or the conditioning rule of est), and
the solve then gives W12 = W21 = 0 exactly. With the image terms off nothing
turns and the LMS update leaves W12 and W21 at zero.

The table steps are 2.8 degrees, so the turned image term is off by at most
1.4 degrees, which leaves a residual about 32 dB below the image term itself.

Outputs
-------

Within an entry tone k is sent before tone h, and every used tone of an entry
is routed by its own type. Pilot outputs go to pilot with

.. code-block:: text

   z = X · conj(pilot value)

where multiplying by a unit value swaps and negates components, and every
negation saturates (-(-32768) gives 32767). ``first`` is set on the symbol's
first pilot and ``last`` on the last pilot of entry i_sc_pilots-1.

Data outputs leave in schedule order (so the data tones of pilot entries come
first) and are turned back by their pilot phase,

.. code-block:: text

   phi = (phase + ((slope·ks) >>> 4))  modulo 2^16
   jr  = ((phi + 2^5) >> 6)  modulo 1024

with ks = t for a tone t <= N/2 and t - N otherwise. jr is phi rounded to 1024
steps per turn, and its cosine and sine come from a second quarter-wave table,

.. code-block:: text

   P(i) = round(2^14·sin(2·pi·i/1024)),  i = 0..256

read as the 128-step table above, with quadrant jr[9:8], r = jr[7:0] and
P(256-r) in place of T(32-r). The rotation is

.. code-block:: text

   dt.x.re = sat16(rnd(X.re·C(jr) + X.im·S(jr), 14))
   dt.x.im = sat16(rnd(X.im·C(jr) - X.re·S(jr), 14))

The steps of 0.35 degrees leave an angle error of at most 0.18 degrees, a
residual about 50 dB below the tone.
dt.scale is scale0 for tone k and scale1 for tone h, dt.mod is the slot's plan
modulation and dt.last marks the symbol's last data tone. For DC and N/2
entries the tone type is taken from ``kind_lo``. The tone types, the pilot values
and the index N-k of the upper tone (``mirror``) are read from the schedule
entry, so eq has no tone-map port.

LMS tracking
------------

The update is a decision-directed, power-normalized LMS with leakage on every
component of W, per (entry, chain). Its step is 2^-S with S = ``lms_mu`` and its
leakage 2^-L with L = ``lms_leak``, both from the active configuration. As
usual for a leaky LMS the leakage is taken per unit step, so each update scales
W by 1 - 2^-(S+L). A leakage of 2^-L alone per update would shrink W by about
2^-(L-S-1) against the solved weights, 11% at the default S = 4 and L = 8,
which puts 64- and 256-QAM outputs off their decision levels.

- S = 0 turns the update off, and W keeps the solved values.
- L = 0 means no leakage.
- Data symbol 0 of a burst (``tag.idx`` = 0) never updates W, because its pass
  can overlap the solve, which writes W through the same port. Every later
  data symbol that enters the walk updates W once, so data symbol 1 uses the
  solved W and symbol s + 1 uses W as symbol s left it, for s >= 1.

Error
~~~~~

Every used tone of the data pass of an updating symbol gives one error, data
tones and pilot tones alike. Let y be its rotated output (dt.x for a data tone,
formed the same way for a pilot) and phi = (phase + ((slope·ks) >>> 4)) modulo
2^16, which is minus the angle it was rotated by.

.. code-block:: text

   d  = hard decision of y (demap section), slot's plan modulation, data tone
      = 8192 · pilot value (Q2.13), pilot tone
   q  = sat8(rnd(d - y, 5)) per component
   j  = ((phi + 2^8) >> 9) modulo 128

The error is taken back into the combiner's frame with the table above. For
the low tone (tone k, or the tone of a DC or N/2 entry) and the high tone (h),

.. code-block:: text

   g0  = rot(q_k, j_k)                  g1  = conj(rot(q_h, j_h))
   g0i = rot(q_k, j_k - j_psi)          g1i = conj(rot(q_h, j_h - j_psi))

with index differences modulo 128. Every component of g is within -182..182.
g of an unused tone (null, or the high tone of a DC or N/2 entry) is zero, and
g0i and g1i are zero while the image terms of the burst are off.

Observation
~~~~~~~~~~~

The update uses the top bits of the aligned observations b0 and b1 of the data
pass (20 bits, b1 before its conjugation). Over the enabled chains of the entry,

.. code-block:: text

   m  = max over chains and the four components of b0 and b1 of bitlen
   k  = max(0, m - 7)
   v0 = b0 >>> k,  v1 = b1 >>> k          (8 bits per component)

Update
~~~~~~

Per chain of the entry, with the W word as the data pass read it (W12 and W21
not turned) and the entry's SH,

.. code-block:: text

   D11 = g0 · conj(v0)       D12 = g0i · v1
   D21 = g1i · conj(v0)      D22 = g1 · v1          (exact, 17 bits)
   t   = S + 2·m - k - SH - 5
   w   = sat18(rnd(D, t)) for t > 0,  sat18(D · 2^-t) for t <= 0
   u   = W - rnd(W, S + L) + w for L > 0,  W + w for L = 0
   W'  = satB(u) for h = 0,  satB(rnd(u, 1)) for h = 1

per real component of the four terms, where satB limits to the bound
-32767..32767 and h is the entry's halving flag below. The step is normalized
by 2^(2m), the power of the strongest observation component, so the change of
an output per update is at most 4·C·2^-S times its error and typically
C·2^-(S+1). S >= 2 + log2(C) keeps it below one. W' is written back to the W
memory at the same address. Every component that the update writes lies within
the bound. The solve can write -32768, and the first update of that word brings
it inside.

Entry halving
~~~~~~~~~~~~~

SH is the exponent of the entry's W, and the update moves it so that W can
follow a channel that falls by more than the headroom of its 16 bits. The flag
h of an entry is set when its SH is above zero and at least one component of
the W words of its enabled chains, as the data pass read them, is 24576 or more
in magnitude (W >= 24576 or W <= -24576). With h set, every component of every
chain of the entry is halved as above, and SH - 1 is written for the entry. The
step w is formed with the SH that the data pass used.

The next symbol then forms X = sat16(rnd(acc, SH - 1)) from the halved words,
which gives the same outputs to within the rounding of the halving. Without the
halving a falling channel would drive the largest components into the bound.
Each component is limited on its own, so a limited term turns and its outputs
shrink, and the decisions of the next symbols then push the term further into
the bound. An entry whose SH has reached zero is not halved and is limited as
before.

Order of reads and writes
~~~~~~~~~~~~~~~~~~~~~~~~~

- The walk of a symbol reads W before the update of that symbol writes it. The
  update writes (entry, chain) after the data pass has read it, in schedule
  order, one word per clock at most.
- The next symbol may enter its walk while the update of the previous symbol
  runs. It reads entry e only after that update has written the last word of
  entry e + 1, so every word it reads is updated, and its request waits until
  the update of the symbol before has ended. The request of a symbol behind an
  updating one also waits until that symbol's last error is formed, because the
  error uses the image turn that the next go replaces.
- The SH word of a halved entry is written when the update starts that entry,
  after the data pass of the symbol has read it, and before the next symbol
  reads it.
- A data-pass read and an update write therefore never meet on one W address
  in one clock. The update and the solve never write in one clock, because the
  solve ends before data symbol 1 is released (an assertion checks both), and
  ``o_eq_ready`` stays low while an update runs.
- The delay memory is written on port A as the data pass reads and read on port
  B as the update runs. Its two pointers meet only when it is empty or full. It
  is full only after the last write of a symbol whose every entry holds a
  pilot, because the walk behind a running update keeps the two symbols' words
  one entry short of it, so a word is never read in the clock it is written.

Delay memory
~~~~~~~~~~~~

Each data-pass read of an updating symbol puts its W word, its W address, b0
and b1 into the delay memory, and each visited entry puts m, SH, a flag for a
pilot entry and a flag for the symbol's last entry into the update queue.

The errors arrive in two streams, first every data tone in schedule order and
then every pilot in schedule order. The errors of an entry without a pilot are
gathered into one record of the data record queue when its last data tone has
its error. The error of the data tone of a pilot entry (it has at most one) is
kept in the part queue with its entry and half. The pilots of a pilot entry
then complete its record, with the head of the part queue when that head
belongs to the same entry, and the record enters the pilot record queue. Both
streams are in schedule order, so the part queue's head is never an earlier
entry.

The update takes the entries of the update queue in order and the head record
of the pilot or data record queue as the entry's flag says, so it updates every
entry in schedule order, starting once the first pilot record is complete. It
reads the entry's chains from the delay memory, one per beat (one clock in the
large build, four in the small build), and the next entry starts in the clock
after the last beat.

The memories hold every entry of the largest map, because nothing of a symbol
is updated before its pilots' errors are formed. The delay memory holds
max(128, NUM_CHAINS·ENTRIES) words and the update queue, both record queues and
the part queue max(64, ENTRIES) entries (1,028 and 257 in the large build, 128
and 65 in the small build). No queue holds more than the update queue, and
behind a running update the walk keeps the two symbols' entries one short of
the depth (data pass, step 6), so none overflows.

The update is pipelined over six clocks after the delay-memory read, nine in
the small build, where the products of one beat take four clocks. The read
data is registered first, because the delay memory is an SRAM macro. The
observation shift and the operand sums, the products, the step and leakage, and
the bound with the W write follow one clock each. The errors take five clocks
after the rotation, because the products of the turn are registered before
their sums. The update of a symbol with pilots starts when the first pilot
record is complete, after its last data tone, and an entry takes C beats, so the
last W word is written about as many clocks later as the walk took. The next
symbol therefore does not wait for it, and its walk follows the update instead
(step 6 of the data pass). By these clocks the update of a symbol with a pilot
in every tone pair at N = 512 and four chains ends about 2,600 clocks after its
go, well before the request of the symbol after next, two symbol periods
(4,160 clocks) later. This figure was derived and not measured.

Timing
------

eq registers the tone-buffer words before it aligns them, because they come
straight from fft's SRAM macros. When the phase arrives before the walk ends,
the last data tone leaves 17 clocks after the last entry of the walk. ``make
test TEST=eq`` measures the time from ``i_tb_done_vld`` to the last
``o_dt_vld`` with ctl's shortest answer of two clocks, with four chains in the
large build and one in the small build:

=====================================================  =====  =====
case, N = 64                                           large  small
=====================================================  =====  =====
every tone used (33 entries)                           152    152
26 entries                                             124    124
every tone used, 31 pilot entries                      178    178
every tone used, 31 pilot entries, update on           178    178
every tone used, symbol right after est's last beat    200    157
=====================================================  =====  =====

The 152 clocks contain the 132 clocks of the walk, the request and answer
(3 clocks) and the pipeline (17 clocks). With 31 pilot entries the phase comes
after the walk has passed most entries, and the queued outputs then leave one
per clock. In the last case the walk also waits for the solve. The other cases
run with the update off, except the fourth, whose data symbols 1 and 2 update W
and take no clock more, because their pilots are rotated after the last data
tone. The image terms are turned and the update is prepared without a clock of
their own. The unit test fails when an updating symbol takes longer than data
symbol 0 of its burst or reads an entry more than once per chain. From the last
sample of a symbol to its last LLR, with the update on (lms_mu = 4), ``make test
TEST=latency`` measured 511 clocks in the large build and 307 in the small
build.

The same unit test runs eight bursts of three to eight data symbols with the
update on: image terms on and turning (inc = 3000), the same with a new increment
per window, the same with carrier loop steps, image terms off, maps with 22 and 31 pilot entries, a map without
pilots, and pilots sent at a quarter of their value with S = 1 and no leakage,
which keeps raising their weights, so that their entries are halved. It takes
the W and SH words at every go and checks every data output, every pilot output
and every W and SH word of the next go bit-exactly against a model of the steps
above.

Four more bursts on the map without pilots check the phase of
doc/datapath/pilot.rst, "Symbols without pilots", at every go and in every data
output:

- a fine residual of 664 with the commit after data symbol 0, n_train = 2 and
  the update on
- residuals of 200000 and -150000, beyond the limit of step 3, one burst with
  n_train = 3 and the commit after data symbol 1, the other without a commit
- a residual of zero with n_train = 4, whose slot had a commit phase only before
  its plan, so the phase must be zero

Each burst first gets a fine estimate and a commit phase of its slot before the
plan, which must be cleared, and the other slot's values after its own, which
must not count.

Not built
---------

- MMSE bias removal. X^ is shrunk by SNR/(1+SNR), which matters only at the
  lowest SNR.
