Fine timing and symbol windows (fgr_sync)
=========================================

sync writes every derotated beat into its chain's ring and runs three jobs on the
stream. A 64-tap sign template correlator finds the first path of training symbol
0 and sets the timing point T. A window generator per slot then announces every
symbol window of the burst to fft once the window's last sample is in the rings.
A prefix correlator reads each training symbol's prefix and tail back from the
rings and hands the lag-N correlation to cfo, followed by a commit that tells cfo
where to change the NCO increment.

Every value below is an exact integer. Shifts of signed values round towards minus
infinity. Sample times (sidx) are 32-bit and wrap, and every comparison of two
sample times is the sign of their 32-bit difference. N = 2^fft_log2, and RING =
2·2^FFT_LOG2_MAX. The end of sample time u is the clock after the beat of u with
``last`` set. Every per-sample rule below is evaluated there, and the rules that
name a clock instead are evaluated in every clock.

sync registers i_cfg and i_template at its input and works only from those copies,
so a bank swap in ctl reaches sync one clock after ``o_cfg`` changes. This delay is
harmless because ctl swaps only while no burst is in flight, and its next
i_acq_vld comes no earlier than three clocks after the swap. The template is used
only for metric values of a search, which are produced long after the swap.

Ports
-----

====================  =========  =====================================================
port                  direction  use
====================  =========  =====================================================
i_cs_vld, i_cs        in         derotated stream from cfo
i_template            in         64 taps, bit 2t set for a negative real part of tap t,
                                 bit 2t+1 for a negative imaginary part
i_load, i_load_slot   in         coarse load of cfo; the slot becomes the owner
i_acq_vld             in         start of a timing search with the plan i_acq
i_acq, i_acq_start    in         plan and estimated preamble start A
i_flush               in         one bit per slot, drops everything of that slot
i_slip_vld, i_slip    in         move the owner slot's later windows by one sample,
                                 within the bound below
o_tim_vld             out        timing found, o_tim = T, o_tim_slot
o_tim_fail            out        no usable correlation peak, or after o_tim_vld the
                                 withdrawal of that timing, with o_tim_slot
o_win_vld, o_win      out        one symbol window
i_rd_vld              in         ring read of fft (chain, address)
o_rd_data             out        RING_RD_LAT = 2 clocks after i_rd_vld
o_cpc_vld, o_cpc      out        prefix correlation or commit, with slot and index
====================  =========  =====================================================

Rings
-----

Each chain has a two-port ring of RING words of 32 bits (``x.re`` in the upper half).
Every beat is written on port A at address ``sidx mod RING`` in the clock it arrives,
disabled chains included. Port B serves fft: a read of chain c at address a in clock
k gives the word on o_rd_data in clock k+2, and o_rd_data holds its value until the
next read. Port A reads for the prefix correlator use only clocks in which the chain
is not written. fft must not read the address that is being written in the same
clock. The ring holds a sample for RING sample times, so every window and every
prefix sample must be read within that time of its arrival. The latest timing point
(U = L2 + 65) comes at most 215 sample times after the prefix start of training
symbol 0, at N = 128, cp = 32 and backoff 0 with the third choice on the early
window's first start, so the prefix correlation keeps within the small build's ring
of 256.

Template correlation
--------------------

Each beat is reduced to ``q = (a, b)`` with ``a = max(x.re >> 6, -511)`` and
``b = max(x.im >> 6, -511)``, signed 10 bits, and kept in a 64-deep delay line per
chain. The template tap t is ``p_t = sr_t + j·si_t`` with
``sr_t = 1 - 2·i_template[2t]`` and ``si_t = 1 - 2·i_template[2t+1]``. For a start
sample s and chain c:

- ``R_c(s) = sum over t = 0..63 of q_c(s+t)·conj(p_t)``, with
  ``q·conj(p) = (a·sr + b·si) + j(b·sr - a·si)``, exact in signed 17 bits per
  component
- ``m_c(s) = |Re R_c(s)| + |Im R_c(s)|``
- ``M(s) = sum of m_c(s)`` over the chains whose beat at s+63 has ``en`` set,
  unsigned 20 bits

M(s) is produced after sample time s+63 and kept in a history of the 128 latest
values. The delay lines and the history are not cleared by reset, so M(s) is exact
only for starts s at or after r, the first sample time after reset. A search reads
M(s) from L1-127 on (below), and L1-127 >= A+32, so it reads exact values whenever
A >= r-32. Every start that det reports meets this, because det's lag-16 product is
zero before r+16.

Every M(s) is also written into a metric ring of 2·RING words of 20 bits at address
``s mod 2·RING``. It holds the starts up to two symbol periods and two starts back
at every N and cp of the build, which the repeat test reads. The ring is not cleared
by reset either. A read of a start before r gives 0, which sync keeps exact by counting
the metrics produced since reset. The ring is a single-port RAM, written in the
clock in which M(s) is produced and read in the two clocks after it, so sample ends
must be at least four clocks apart, as they are in both builds.

The correlator keeps ``u = a + b`` and ``v = a - b`` of every reduced sample
``q = (a, b)``. A tap then adds ±u to one component and ±v to the other, so each tap
costs a select and a conditional complement, and the complement's missing one is
added per group of eight taps. A group of eight taps is summed in 14 bits. The limit
at -511 keeps that sum in range, because a sample at (-512, -512) under eight taps
with both signs negative would add up to +8192. With the limit every tap term lies
within ±1022, so neither the group nor the correlation can wrap. In a build with one chain the 63 older taps of a start are
summed in the four clocks before its newest beat arrives, so beats must be at least
four clocks apart there, as fe issues them. An assertion checks this.

Search
------

i_acq_vld starts a search for slot ``i_acq.slot`` with the expected start of training
symbol 0's body ``E = A + 16·stf_reps + cp``. det places A up to 15 samples early, so
the body normally starts in E to E+15. A CW before the burst can move A further (34
samples early at 22.5 dB below the burst), and the body then starts as late as E+39.
We take the strongest path to lie at most min(cp, 16) samples behind the first path.
The search therefore has two windows of 64 starts:

- the early window, ending at ``L1 = E + 15 + min(cp, 16)``
- the late window, ending at ``L2 = L1 + 24``

Steps 1 and 2 are applied to each window, with L its last start:

1. The peak P is the largest M(s) over the 64 starts s = L-63 to L, and sp is the
   earliest s that reaches it.
2. The window passes when ``256·P > r·ΣM``, with ΣM the sum of M(s) over the same 64
   starts, r = 12 for N = 64 and r = 11 for N >= 128. The peak must therefore exceed
   the mean by TIM_RATIO = 3 at N = 64 and by 2.75 at larger N.

Four further values of a window decide whether its peak can be the body of training
symbol 0:

- The prior P0 is the largest M(s) over the history's starts before the window, from
  L1-127 to L-64. These are 64 starts for the early window and 88 for the late one.
- The repeat R is the largest of ``M(sp - N - cp + i)`` for i = -1 to 1, and the
  wide repeat Rw the same for i = -2 to 2. With n_train >= 3 both also take
  ``M(sp - 2·(N + cp) + i)`` for the same i. Starts before A or before r read as 0,
  and with n_train = 1 both are 0.
- The prior sum S0 is the sum of M(s) over the 64 starts L1-127 to L1-64. Only the
  early window uses it, and it is the same for every decision point.
- The energy Q(sp) is the sum of ``|a| + |b|`` over the reduced samples sp to sp+63 of
  the chains whose beat at sp+63 has ``en`` set. It is kept as a running sum per chain
  and is exact for the same starts as M.

A window is repeated when its peak lies one symbol period (or, with n_train >= 3,
two) after a start of similar height:

- the late window when ``3·R >= 2·P`` or ``4·Rw >= 3·P``
- the early window when ``R >= P``, or when ``256·R > r·S0`` and ``3·R >= 2·P`` at
  N = 64 (``5·R >= 4·P`` at N >= 128)

A window is clear when ``4·P0 < 5·P`` and it is not repeated. The early window is
coherent when ``2·P > Q(sp)``, and we call it good when it passes step 2, is clear and
coherent, and its sp is at or after E - 8. With Pe and Pl the peaks of the early and
the late window, the window is chosen in this order:

- the early window at once, when it is good at one of its decision points (Early
  decision below)
- otherwise the late window, when it passes step 2 and is clear, unless the early
  window is coherent, its sp lies before the late window's first start and
  ``9·Pe >= 8·Pl``
- otherwise the early window, when it passes step 2, is clear and coherent and
  ``Pe >= Pl``

The search fails when none of these holds. Steps 3 to 5 use L, P and sp of the taken
window:

3. The candidate f1 is the earliest s in sp - fp_window to sp with
   ``16·M(s) > fp_frac·P``. sp itself always qualifies.
4. The first path is ``f = max(f1, sp - cp + 1 + backoff)`` when backoff < cp, and
   ``f = f1`` otherwise.
5. ``T = f - backoff``.

Early decision. Before L1 the early window is also evaluated at each start L from
L1 - 23 to L1 - 1, once M(L) has arrived. At such an L, P, sp and ΣM are formed over
the n = L - L1 + 64 starts L1 - 63 to L, and step 2 reads ``4·n·P > r·ΣM``, which at
n = 64 is the usual ``256·P > r·ΣM``. P0 (starts L1 - 127 to L1 - 64), R and Q(sp)
are formed as for the full window, and coherence reads ``3·P > 2·Q(sp)`` there. The
early window is taken at once at the first such L where ``sp <= L - min(cp, 16)`` and
the window is good (it passes this step 2, is clear and coherent in this sense, and
sp >= E - 8). If there is no such L, the early window is
decided at L1 exactly as before: it is taken at once when good, and otherwise the
late window follows, with the second and third choices unchanged. Note that
sp >= E - 8 = L1 - 23 - min(cp, 16) and sp <= L - min(cp, 16) together need
L >= L1 - 23, so no earlier start can decide.

When the early window is taken at an L before L1, that L stands for L1 in everything
after the decision. Steps 3 to 5 use it, the report (o_tim_vld with T, and the time
U = L + 65 at which the timing is known) comes from it, the guard set of the early
take is placed relative to sp as in the table below, window 0 becomes overdue from the
clock after that o_tim_vld, and the last path l runs from sp to L (Prefix
correlation).

A stronger path more than min(cp, 16) samples behind sp lies outside the spread that
we allow between the first and the strongest path, and the early guard catches it as
after a take at L1. Every start from sp + 1 to L has been seen, and none of them
exceeds P. A window that is not good at any earlier L behaves exactly as a window
decided at L1. The stronger coherence is needed because a start placed about 30
samples early or more puts the body near L1. The template against the end of the
short training, the prefix and the start of the body then gives a partial overlap at
or after E - 8, and it can pass 2·P > Q(sp) before the body has arrived to outweigh
it. Such overlaps stayed below 2/3 of Q (0.51 to 0.56 in the
far_start cases of Results). The figures quoted in this document from top-level runs
(detect_6db, latency_gain_step and timing_early_cw_strong) were measured with the
decision at L1 only and have not been repeated.

The timing is reported as soon as the window is chosen, and a guard then checks a
set of later starts against the taken peak P. When one of them trips, the timing is
withdrawn (see Timing result and withdrawal). The guard set and its trip level are:

=====================================  ===================================  ===================
taken window                           guard set                            trips when
=====================================  ===================================  ===================
early at once, N = 64                  sp + min(cp, 16) + 1 to              ``2·M(s) >= 3·P``
                                       sp + N + cp - 4
early at once, N >= 128                sp + min(cp, 16) + 1 to sp + 83      ``2·M(s) >= 3·P``
late window (second choice)            L2+1 to L2+32, less the starts up    ``2·M(s) >= 3·P`` at
                                       to sp + 3                            N = 64,
                                                                            ``8·M(s) >= 9·P`` at
                                                                            N >= 128
early after the late (third choice)    L2+1 to L2+32                        as the second choice
=====================================  ===================================  ===================

A window must reach the body. When it ends before the body, the template's
correlation with the short training can pass step 2 and is then taken for a path.
With b the body start of a burst, the windows can hold two such partial overlaps:

- The short training correlates fully only at starts whose 64 samples all lie in
  it, and the last of those is b - cp - 64.
- The prefix repeats the body's last cp samples, and at N = 64 the template lined up
  N samples before the body matches them. This gives a partial peak at b - 64.

Both lie before E - 24 for every b up to E+39, which covers a CW before the burst. A
body at E to E+15 puts the peak at E or later, so only a window without its body is
turned down on the E - 8 test. The late window then reaches a body at up to E+39. Its
first start is ``E - 24 + min(cp, 16)``, so a strongest path up to 8 samples before E
(16 at cp = 8) is still found there.

We take every burst from the early window that does not need the late one, because at
N = 64 window 0 is overdue and the FFT of the training symbols waits for it. For the
same reason the early window is decided as soon as its peak is followed by min(cp, 16)
starts, rather than at L1 only. With one training symbol at N = 64, cp = 8 and four
chains, a start placed a few samples late otherwise kept the timing until L1, and data
symbol 0 missed the latency limit. A burst whose early window is not good gets its
timing at the late window's decision, 24 sample times after L1. The early window needs no more than coherence, because a
four-tap channel shares the body's energy among its taps, and such a body's peak
often stays below 3/4 of Q.

det does not always place A within 15 samples before the STF. It places A late after
an AGC step in the short training, because it triggers only after the blanking (about
18 samples late for a step 12 samples into the STF), when it is armed in mid-training,
and at 6 dB with one chain. A trigger on noise or under a CW can place A up to about 48
samples early. The tests above keep the search off the wrong peaks in these cases:

- A start more than 8 samples late puts the body's peak before E - 8, so the early
  window is not good. When the body lies before the late window but inside the
  history, any peak that the late window holds (a later training symbol, a sidelobe
  or data) is lower and fails the prior test. At N = 64 training symbol 1 can reach
  0.9 of the body's peak despite its cover, which the prior's margin does not catch,
  so a coherent early peak of 8/9 of the late one ahead of the late window also rules
  the late window out. The early window is taken as the third choice when it holds
  the body itself, and otherwise the search fails.
- A start placed more than ``N + cp - 40 - min(cp, 16)`` samples late puts the body
  ahead of the windows and training symbol 1 into them, one symbol period after the
  body, and with n_train >= 3 training symbol 2 can follow two periods after it. The
  cover on the upper tones keeps training symbol 1's peak below the body's on
  average, but at 6 dB with one chain noise lifts it above the body, and then it
  passes the prior test. The repeat test therefore turns down a peak that a start one symbol period
  earlier reaches 2/3 of. With n_train >= 3 it also looks two periods back, where
  training symbol t finds training symbol t - 2 with the same cover.
- Starts before A are left out of the repeat, because they hold whatever came before
  the burst. A previous burst with the same tone map whose training symbol lies one
  or two periods before the body would otherwise turn the body down. A late start
  still finds its body after A, and at N = 64 the start one period before a true
  body lies in the burst's own short training. With one training symbol nothing
  follows the body to repeat, so R and Rw stay 0.
- The peak of training symbol 1 need not lie exactly N + cp starts after the body's
  own peak. Its cover splits its metric into two lobes, one start before and one
  after each path, and under a four-tap channel its strongest lobe can lie two
  starts or more from the start one period after the body's strongest path. The
  late window therefore also compares its peak with the wide repeat over five
  starts. That span reads more of the short training before a true body, so it needs
  3/4 of P. The span stops at two starts, because the short training's metric peaks
  every 16 starts and a wider span meets those peaks too often. In make test
  BUILD=small TEST=timing_far_early_decide, run with a display of the repeats that
  the RTL does not keep, the short training's metric at ``sp - N - cp - 3`` reached
  0.90 of a faded body's peak at 35 dB. The early window keeps three starts, because every
  further start of the short training raises R for a true body there, and a single
  start one before the body's peak can read as little as 0.11 of it.
- The history holds only 128 starts, which reach one symbol period back at N = 64
  alone, and the prior's largest start is often the short training rather than the
  body. The repeat therefore reads a metric ring at fixed offsets. At N >= 128 a
  start placed at least ``N + cp - 40 - min(cp, 16)`` samples late needs an STF of
  11 or more repetitions, and training symbol 2 at N = 64 needs one of 12 or more,
  but the ring covers them at every N and cp.
- For a body in the early window the repeat's starts lie in the short training, whose
  metric at 6 dB can also reach 2/3 of a faded body's peak. The early window holds
  nearly every burst, so it is turned down on that height only when R also stands
  out of the 64 starts before the window as a peak does (``256·R > r·S0``). The body
  of a late start does, and the short training does not. At N >= 128 the template
  covers only part of the body and the peak stands less far above the short
  training's metric, so there the early window needs R at 4/5 of P. A late window
  holds a body only after a start placed about 16 to 23 samples late or a CW before
  the burst, so it is turned down on height alone.
- A start placed far early can put a partial overlap in the early window at or
  after E - 8, and such a window is taken at once when the overlap passes step 2 and
  is coherent. In the far_start cases (Results) A lay 30 to 60 samples early, the
  overlaps reached 0.51 to 0.56 of Q, and the body's peak lay 38 to 55 starts after
  sp. The early guard therefore covers every start from the end of the taken peak's
  own spread up to training symbol 1. It leaves out sp + 1 to sp + min(cp, 16),
  where a stronger path of a true body can lie when the early window took its first
  path (a body at E+30 with its main path 5 samples on did this in the large build).
  At N = 64 it ends 4 starts before sp + N + cp, where training symbol 1 of a true
  body lies, which can reach 1.47 of the body's peak at 6 dB. At larger N it ends at
  sp + 83, which covers the overlap at b - cp - 64 for cp up to 16 and keeps G
  (Timing result and withdrawal) within 83 sample times.
- When the body lies in the late window, its peak is higher than the partial
  overlaps and is taken there. When it lies beyond the late window, both windows hold
  only partial overlaps, and their peak can pass steps 1 and 2 and be clear. The
  late guard then sees the body's own peak among the next 32 starts, which cover a
  strongest path up to E + 71 + min(cp, 16), and the timing is withdrawn. Coherence
  does not tell these peaks apart, because at 6 dB a faded body's peak reached only
  0.30 of Q. The margin of the late guard is wider at N = 64 because training
  symbol 1 of a start placed late falls among its starts, and there the guard's
  starts reached 1.47 of the body's peak at 6 dB. At larger N the guard's starts
  after a body hold only data. In make test BUILD=small TEST=detect_6db
  PLUSARGS="+bursts=1500 +max_cycles=20000000" with the test's N set to 128 (a change
  that the test does not keep), the 97 bursts that took the late window saw at most
  0.70 of their peak there. In make test BUILD=small TEST=timing_early_cw_strong a
  body beyond the late window under a CW 4 dB below the burst reached only 1.24 times
  a sidelobe that the late window had taken, so the margin there is 1.125.
- When the body's first path lies at the end of the late window and a stronger path
  just beyond it, the late peak is that first path. The late guard leaves out the
  three starts after sp so that the stronger path does not withdraw the body. No
  partial overlap lies within three starts before a body, and the nearest one seen
  lay 11 starts before it.

The early guard's starts after a true body hold the body's own sidelobes at N = 64
(the template against the end of training symbol 0 and the prefix of symbol 1) and
data-like sidelobes at larger N. Training symbol 1's first path lies at
``sp + N + cp - d`` for a first path d samples ahead of the strongest, and it falls
among the early guard's starts at N = 64 only for d >= 4. At 6 dB the sidelobes and
noise of a faded body come close to its peak: in make test BUILD=small
TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000" (N = 64, cp = 16), run
with a display of the guard's values that the RTL does not keep, the 1,971 early
takes reached at most 1.20 of P in their early guard's starts, and 4 of them 1.0 or
more. The trip level is therefore 3/2, as for the late guard at N = 64. It lies below
the body's peak over the taken overlap in the far_start cases (1.64 to 2.22), but
above the 1.41 that an overlap of 0.71 of Q would leave against a body near Q at
about 37 dB.

The short training's own metric sets the margins of both tests. In make test
BUILD=small TEST=detect_6db PLUSARGS="+bursts=2000 +max_cycles=14000000" (6 dB, one
chain) the prior of the early window reached 1.08 times a faded body's peak, and the
start one symbol before the body reached 0.76 of it, so the prior test allows 1.25.
With the three starts of the repeat, the same run with the display of the guard's
values gave R up to 0.83 of P for the 1,971 early takes and 0.89 for the 15 late
ones, and no timing of the run was withdrawn. That run was made before the repeated
test of the Search section was built, and it shows why the early window also needs
R to stand out of S0. In extra two-path cases of the unit testbench at about 37 dB
with A up to 12 samples late the body's peak was 1.8 to 3.1 times the prior. A gain
step that lowers the gain by more than about 7 dB inside the prior's starts can
therefore cost a burst its timing, because the short training before the step is
then stronger than the body, and a saturated run there does the same
(full_scale_run in Results).

The search can still take a wrong peak in these cases:

- A partial overlap exceeds a faded body's own peak in the window that holds the
  body, or a far-early overlap is taken at once and the body's peak stays below 3/2
  of it in the early guard's starts (an overlap above 2/3 of Q at high SNR). At 6 dB one burst of 2,000 was taken this way
  before this guard existed (Results).
- A is placed so early that the body's strongest path lies beyond the guards, more
  than ``71 + min(cp, 16)`` samples early for a late take, or beyond sp + N + cp - 4
  (N = 64) or sp + 83 for an early take. At N = 64 the overlap at b - cp - 64 puts
  the body at sp + N + cp, among the starts that the early guard leaves out, but it
  lies in the early window only with A at least 64 samples early, beyond what det
  gives on noise or under a CW.
- A start placed far early puts a partial overlap at or after E - 8 and the body
  near L1, and the overlap reaches 2/3 of Q. The early window is then taken on it at
  a decision point before the body has arrived, and the body withdraws the timing only
  when it reaches 3/2 of the overlap, where a decision at L1 would have taken the body
  itself.
- A peak of a true body is withdrawn when a later start of its early guard reaches
  3/2 of it. This needs a stronger path more than min(cp, 16) samples behind the
  taken one or a sidelobe or noise at that level, which reached 1.20 at 6 dB.
- The body lies beyond the late window, and its peak stays below the late guard's
  margin over the taken peak (1.5 at N = 64, 1.125 at larger N).
- A start placed late puts a later training symbol in a window, and noise lifts it
  above 3/2 of R and 4/3 of Rw in the late window (its lobe three or more starts
  off the body's strongest path), or above 3/2 of R (5/4 at
  N >= 128) in the early window, or the earlier symbol does not stand out of S0
  there.

The repeated test can also turn a true body down, when the short training one symbol
period before it (or two with n_train >= 3) reaches 2/3 of its peak and, in the
early window, stands out of S0. A CW before the burst raises the short training's
metric in this way, for a body in the late window after a start placed 30 to 40
samples early. The search then ends without timing.

TIM_RATIO is lower for N >= 128 because the template then covers only part of the
body. Away from the peak the metric is that of random data rather than of the
body's own cyclic shifts, and a four-tap channel spreads the peak over four starts,
so the peak to mean falls to about three at N = 512 (2.81 in the worst case of the
sweep below).

Step 4 keeps T inside the prefix of the strongest path (``T >= sp - cp + 1``)
whatever passes step 3, so a sidelobe can move T only as far as the start of that
prefix. The metric has sidelobes near the peak, highest for N > 64 where the
template covers only part of the body, and they can pass step 3 at any fp_frac
that still finds a weak first path. T is no later than the body start b of the
first path as long as two conditions hold:

- the strongest path is less than cp samples behind b (``sp - b < cp``)
- f1 is at most backoff samples behind b, which is true when the first path passes
  step 3 or when the strongest path is at most backoff samples behind b

Firmware should therefore set backoff to at least the delay spread it expects
between the first and the strongest path, plus one, because on a flat channel the
search now and then lands one sample late. fp_window may exceed cp.

Timing result and withdrawal
----------------------------

From here on L is the last start of the window that decides the search. It is the
decision point of an early window taken at once (L1 - 23 to L1), and L2 otherwise. M(L) is produced 2 clocks
after the end of sample time L+63. o_tim_vld (with o_tim = T and o_tim_slot) or
o_tim_fail pulses exactly 8 clocks after the end of sample time L+63. With four
clocks per sample that is no later than the end of ``U = L + 65``, and U is used
below as the time at which the timing is known. An early window that is not taken at
once gives no pulse, and neither does a decision point before L1 at which the early
window is not taken. A flush of the slot, or an i_acq_vld, that comes 2 or more clocks
before the pulse ends the search without it.

The guard of a search starts with its o_tim_vld. Let s be the first start of the
guard set whose metric trips. The timing is then withdrawn: o_tim_fail pulses with
o_tim_slot set to the slot, in the clock 4 clocks after the end of sample time s+63,
or in the clock after o_tim_vld when that is later. When the next search's o_tim_vld
or o_tim_fail falls in that clock, the withdrawal follows in the next clock. The
latest guard start is sp + 83 of an early take at N >= 128 with sp = L1, so a
withdrawal comes at most G = 83 sample times after o_tim_vld. A search gives at most
one withdrawal, and none without its o_tim_vld. A guard ends without a withdrawal
when no start of its set trips, and it is dropped without one when i_flush[slot], or
i_acq_vld for its slot, comes in any clock before the withdrawal. The guard uses the
metric as it is produced and not the history, so it runs on while ctl starts the
next search for the other slot.

The withdrawal acts on the slot's windows, prefix correlations and commit exactly as
i_flush[slot] in the clock of the withdrawal would. With T within cp of sp, as step 4
keeps it when backoff < cp, the withdrawal comes before the window of data
symbol 0 is taken when n_train >= 2 or N >= 128. With one training symbol at N = 64
data symbol 0 can end before the early guard's last start (sp + N + cp - 4) or the
late guard's (L2 + 32), so some data windows can have been emitted.

P, sp, ΣM, P0, R, Q(sp) and the last path l (see Prefix correlation) of both windows
are formed while their metrics arrive, and only step 3 reads the history afterwards.
i_acq_vld must therefore come no later than the clock before M(L1-63) is produced,
2 clocks after the end of sample time L1. If it comes later, the search fails at the
next sample end. ctl starts a search at the qualification, about 80 sample times
after A, while L1-63 is at least A+96. The history is frozen from the clock after
M(L) is produced at every decision point L of the early window (L1 - 23 to L1), and
from the clock after M(L2) is produced when the late window is searched. A decision
point at which the early window is not taken releases it after 3 clocks, when step 3
has read it and before the next sample end can come, so nothing is dropped. The f and
l of the decision at L1 are kept for the third choice. A
window that ends the search holds it for 5 clocks, and the values produced meanwhile
are dropped, so two searches must end at least 128 sample times apart. The history
runs on from the end of the hold. A new i_acq_vld replaces a search in progress
without a result, and a flush of the slot ends it without a result. Step 4 needs
backoff < cp. The reset value of backoff is 8, so cp = 8 with that backoff is legal
and runs without the hold.

Symbol windows
--------------

Symbol s of the burst (training symbols 0 to n_train-1, then data symbols) has its
window at ``start_s = T + s·(N+cp)`` to ``wend_s = start_s + N - 1``, with one sample
added or taken away for every slip accepted before the window is emitted. The window
is taken in the first clock k with:

- k at or after the end of sample time wend_s, so the last sample is in every ring
- k after the clock of o_tim_vld, so the timing is known
- k after the clock in which the slot's previous window was taken
- no window of slot 0 taken in k, when the window belongs to slot 1

A window that is not overdue is therefore taken at the end of wend_s. Overdue windows
(window 0 in practice) are taken one per clock from the clock after o_tim_vld, so
window 0 is taken 9 clocks after the end of sample time L+63, with L as defined for the timing result. Let u be the latest
sample time that has ended by clock k. o_win_vld pulses in clock k+2 with:

============  ============================================================================
field         value
============  ============================================================================
tag.slot      slot of the burst
tag.train     s < n_train
tag.idx       s for a training symbol, s - n_train for a data symbol
tag.last      set on data symbol n_sym - 1
tag.drop      0
tag.exp       0
wend          wend_s
base          start_s mod RING
lead[c]       see below, 0 for chains the build does not have
============  ============================================================================

The window lead is a block exponent for fft. Per sample and chain,
``λ = 15 - bitlen(max(|re|, |im|))``, floored at 0, with ``|-32768| = 32768`` and
``bitlen(0) = 0``. ``lead[c]`` is the smallest λ of chain c over the sample times from
``16·floor(start_s/16)`` to ``min(u, 16·floor(wend_s/16) + 15)``, so the window is
widened to 16-sample block boundaries, never narrowed, and never beyond u. Beats of
the sample time after u are not included, even when some of them have arrived by
clock k. The window's start must lie within 63 blocks (1008 sample times) of u.

A slot emits n_train + n_sym windows and then stops. i_flush[slot] and a withdrawal of
the slot's timing stop it at once.

Slip
----

fgr_pilot sends a slip when its drift estimate passes half a sample. A slip is
taken when all of these hold:

- ``i_slip.slot`` equals the owner slot (the slot of the last i_load)
- the slot still has windows to emit
- the net offset n of the slot stays within ``backoff - cp <= n <= backoff`` after
  the slip, where n counts the slips taken since the slot's i_acq_vld (late +1,
  early -1)

A taken slip moves every window of the slot that has not been emitted by one
sample, later when ``i_slip.late`` is set and earlier otherwise, so
``start_s = T + s·(N+cp) + n``. Every other slip is dropped. The bound keeps the
start of every window between the prefix start ``T + backoff - cp + s·(N+cp)``
and the body start ``T + backoff + s·(N+cp)`` of the training grid, so a slip never
moves a window outside the prefix or into the next symbol. fgr_pilot applies the
same bound before it sends a slip. The prefix correlation and the commit of a
training stretch are not moved.

fgr_pilot sends the slip decided on data symbol d in the clock after the window of
data symbol d + 3 is taken, so the window of data symbol d + 4 is the first that
moves. A slip that arrives in the clock in which a window of its slot is taken
moves the windows after that one.

Prefix correlation
------------------

For training symbol t the prefix starts at ``P_t = T + backoff - cp + t·(N+cp)``,
cp samples before the body start f of the first path, and the symbol's last body
sample is ``e_t = P_t + N + cp - 1``.

A path d samples behind f (0 <= d <= cp) delivers prefix sample
``k - d`` of symbol t at ``P_t + k`` and the matching body sample at ``P_t + N + k``.
For k < d the prefix sample belongs to the previous symbol (the short training for
t = 0), so that pair adds noise and no signal. The tail samples always belong to
symbol t. The first D prefix samples are therefore left out, where D reaches the
last path that the search sees and has a floor for the paths it cannot see:

- The last path l is the latest s from sp to L1 with ``16·M(s) > fp_frac·P``, with
  M, P and sp of the taken window, or sp when sp > L1. An early window taken at a
  decision point L before L1 runs it from sp to L instead. sp itself always
  qualifies.
- ``D = min(max(l - f, cp >> 2), cp - 4)``, fixed per burst.

l stops at L1, the early window's end, because a start after it lies further behind a
body at E+15 than the channel is taken to reach. In those starts only
sidelobes pass the threshold, and they would hold D at its limit.

The floor is needed because a path too weak to pass the threshold still spoils its
samples at high SNR, and a strongest first path would otherwise give D = 0. The
pairs spoiled by any path up to cp/4 behind f are therefore left out, whichever
path is strongest. The floor stays at cp/4 rather than cp/2 because a timing point
that lands a few samples late at low SNR spoils the last pairs instead, and a
larger floor leaves too few clean pairs to outweigh them (a floor of cp/2 put the
fine CFO of ``stf8_cfo`` 5.4 deviations off in the small build). The limit keeps at
least four pairs per symbol and chain. At cp = 8 the rule gives D from 2 to 4.
Because f <= sp <= l, D is never negative. Note
that a path ahead of f (a first path that step 3 missed or that step 4 held back)
spoils the last prefix samples instead, because its tail sample then lies in the
next symbol. D does not cover that case.

The correlation is

``cpc_t = sum over enabled chains c and k = D..cp-1 of x_c(P_t+N+k)·conj(x_c(P_t+k))``

with ``(a+jb)·conj(c+jd) = (ac+bd) + j(bc-ad)``, signed 42 bits per component and
exact. The enabled chains are those in ``chain_mask``. o_cpc is cpc_t shifted right
by ``max(0, w - 24)`` with w the number of bits that the larger component needs as
a signed value, so both components fit 24 bits. Only the angle of o_cpc is used.

The correlation of training symbol 0 starts in the clock after o_tim_vld, and that
of symbol t > 0 in the clock after symbol t-1 has finished. Each enabled chain reads
the prefix and tail sample of each k in turn on port A, in the clocks in which the
chain is not written, and reads neither before the end of sample time P_t+N+k. The
pairs of all chains go to one shared complex multiplier, made of four real
multipliers in the large build and of one in the small build. It forms one product
per clock in the large build and one every four clocks in the small build, which is
the rate at which the stream delivers samples. This gives two cases:

- The timing is known before the first tail sample P_t+N+D ends. This holds for
  every t > 0, and in practice for t = 0 when N >= 256, or N = 128 with the early
  window taken at once.
  o_cpc_vld then pulses at most 10 clocks after the end of sample time e_t.
- Otherwise (training symbol 0 at N = 64, or at N = 128 once the early window was
  not taken at once) the pairs that have already arrived are worked off at that rate, and o_cpc_vld pulses at most
  ``4·(cp - D) + 8`` clocks after o_tim_vld or after the previous symbol's
  o_cpc_vld, whichever is later. Because o_tim_vld comes no later than the end of U,
  this is before the commit even when ``q = R``.

o_cpc_vld carries o_cpc_slot and ``o_cpc_idx = t``. A result that meets a commit in
the same clock follows it in the next clock. A flush of the slot, or a new
i_acq_vld for it, stops a correlation in progress without a result, and neither a
correlation nor the commit of the slot starts in the clock of its flush.

Commit
------

After the last training symbol sync tells cfo where to apply the fine estimate. It
is ready at ``R = max(e_{n-1}, U) + n_train·cp + 2`` with n = n_train, a bound on the
time that the prefix correlations need. The commit goes out at the end of the first
sample time q >= R with ``q = P_u - FINE_LAG`` for a data symbol u (prefix start
P_u as above with u in place of t, FINE_LAG = 16). It is an o_cpc_vld with
``o_cpc_idx = 7`` (CPC_COMMIT), o_cpc = 0 and the slot, in the clock after the end
of q, which is two clocks after the beat of q with ``last`` set in both builds. cfo
then applies the new increment from sample time P_u = q + 16, the first prefix
sample of data symbol u - n_train, by the commit rule of the cfo section. P_u and
P_u + 1 both lie in the prefix, so no window contains the change. If the burst has
no such data symbol the commit is not sent.

Ownership, flush and reset
--------------------------

The owner slot follows i_load and is used for slips only. i_flush[slot] ends the
slot's search, guard, windows, prefix correlations and commit within one clock, and a
withdrawal ends the windows, prefix correlations and commit in the same way. Reset
clears every search, window generator and correlation. The metric history and the
correlator's delay lines keep their contents (see Template correlation). The rings
are not cleared, so fft must read only windows that sync has announced.

Results
-------

The unit testbench (dv/unit/sync) drives bursts through a two-path channel (a first
path at half amplitude, the main path 5 samples later) at about 37 dB SNR, with a
different gain and phase per chain, fp_frac = 6, fp_window = min(cp, 16) and
backoff = cp/2. Its integer model recomputes the metric (every one of the 128
values in the history when the result goes out), the peak, the first path and its
hold, T, every window field including lead and its emission clock, every
ring word that an fft-like reader gets back, every prefix correlation and the
commit sample, and every withdrawal with its clock, after which the slot's windows and
prefix correlations must stop as at a flush. All of them matched exactly in the runs
below. Three cases put
fgr_cfo in front of sync with a CFO in the channel and det's R16, so the whole loop
runs: coarse load, derotation, timing, prefix correlations, fine estimate, residual
phases and the commit, which must move the NCO increment at exactly the prefix
start P_u. The NCO phase is also checked to advance by the old increment into P_u
and by the new one from P_u to P_u + 1.

Two cases at N = 64, cp = 16 cover what the others miss. In lead_last every window
after the first has -32768 on the real part of its last sample, written once the
timing is known, so the lead of each window comes from the sample whose end takes
the window. In the small build that is the only beat between two idle stretches of
the stream. The cw_early cases add a CW 22.5 dB below the burst from 200 samples
before it, at 1.3, -3.1 and 5.2 MHz, and give sync a start A 34 samples before the
STF. The large build adds one at N = 512, cp = 32.

Two late_start cases at N = 64 give sync a start placed late, by 20 samples at
cp = 16 and by 22 at cp = 8, as det places it after a gain step in the short
training. In both the early window is not good on its sp, the late window is not
taken and the early window is taken as the third choice at L2, and the late guard
does not withdraw it.
The first path lay at the body start (cp = 16) and was held 2 samples after it
(cp = 8), T lay 8 and 2 samples before the body, and every checked value matched the
integer model in both builds.

The off_start cases place A further off, each with its own random seed. Four place it
late, three in the middle of the 128-sample STF and two early. Each must end with T
in the prefix of the body or with no timing, which the testbench checks on o_tim
as well as against the model. T is given in samples from the body start.

==========  ============  ==================  ==================
N/cp        A             T, make test        T, make test
                          BUILD=large         BUILD=small
                          TEST=sync           TEST=sync
==========  ============  ==================  ==================
128/16      48 late       no timing           no timing
128/31      60 late       no timing           no timing
64/16       28 late       -8                  -8
64/8        40 late       -2                  -2
128/16      64 late       no timing           no timing
128/31      64 late       no timing           no timing
64/16       64 late       no timing           no timing
128/16      44 early      -8                  -8
128/31      48 early      -15                 -15
==========  ============  ==================  ==================

The far_start cases place A 30 to 70 samples early at N = 64, cp = 16 and at
N = 128, cp = 31, each with a random draw that took a partial overlap with the rules
before the guards (T 48 to 77 samples before the body). They are checked as the
off_start cases are, and a withdrawn timing counts as no timing.

==========  ============  ====================  ====================
N/cp        A             T, make test          T, make test
                          BUILD=large           BUILD=small
                          TEST=sync             TEST=sync
==========  ============  ====================  ====================
64/16       30 early      -8                    withdrawn (early)
64/16       45 early      -8                    withdrawn (early)
64/16       60 early      withdrawn (early)     withdrawn (early)
64/16       70 early      no timing             no timing
128/31      56 early      no timing             withdrawn (late)
==========  ============  ====================  ====================

The withdrawn timings lay 48 to 77 samples before the body, and the guard saw the
body's peak at 1.64 to 2.22 times the taken one, 38 to 55 starts after sp. The
withdrawal came 3 to 33 sample times after o_tim_vld. In the large build the draw at
30 early took the body's first path from the early window at once, and its main path
5 starts later (1.91 times it) lies among the starts that the early guard leaves out.
With 2·P > Q(sp) at the decision points before L1 this draw was taken at L1 - 18 on
an overlap at 0.51 of Q, 33 samples before the body, and withdrawn. 3·P > 2·Q(sp)
leaves it to the decision at L1, and every far_start case gave the same result as
with the decision at L1 only.

The near_end cases put the body's first path (0.6) at L2 - 1 or L2 and its main path
(1.0) two samples later, beyond the late window. The late window is taken on the
first path, and the late guard must leave the main path out. Each case must give T
in the prefix.

==========  ============  ==================  ==================
N/cp        A             T, make test        T, make test
                          BUILD=large         BUILD=small
                          TEST=sync           TEST=sync
==========  ============  ==================  ==================
64/16       55 early      -12                 -14
128/31      54 early      -27                 -27
128/16      55 early      -15                 -15
128/31      55 early      -26                 -26
==========  ============  ==================  ==================

In guard_copy (N = 128, cp = 8) the template's own signs are placed twice over the
body, at ±4096 from E - 12 and at ±4864 from E + 52. The early window peaks before
E - 8 and is not good, and the late window takes the first copy. The second copy
reaches 1.19 times it among the late guard's starts, so the timing must be
withdrawn. In both builds it was withdrawn 16 clocks after o_tim_vld. In early_copy
(N = 128, cp = 16) the template's signs lie at ±4096 from E and at ±8704 from
L1 + 1 = E + 32. The early window takes the first copy at the decision point
E + 16 = L1 - 15, and the second reaches 1.65 times it at L1 + 1. The timing must be
withdrawn, and in both builds it was withdrawn 60 clocks after o_tim_vld. In
guard_copy and in the far_start cases a search of the other slot starts right after
o_tim_vld, as ctl starts the next one, and the guard must still withdraw. The
deferral of a withdrawal that meets the next search's result in the same clock is
not exercised by the testbench.

The spread_body cases draw 16 four-tap channels at N = 64, cp = 8, backoff 4 and
check them as the sweep does. In make test BUILD=large TEST=sync 4 of them had a
good early window below 3/4 of Q (0.72 to 0.75), and in make test BUILD=small
TEST=sync 2 (0.73 and 0.74). All 16 draws of each build were taken at once before
L1, at L1 - 7 and L1 - 6 in the large build and at L1 - 7 to L1 - 4 in the small one,
and the case fails when no draw lies below 3/4 of Q.

The ahead cases check the early decision at N = 64 unless noted. The copy cases put
the template's own signs (±4096) in place of the burst around the body. Each decision
point below is that of the integer model, and o_tim_vld came 8 clocks after the end of
sample time L + 63 in every case, in both builds. The random signs of ahead_ratio are
set to the lowest level, in steps of 64, at which its window fails step 2 at L1 - 1
and passes it at L1. The testbench finds that level from the samples before they are
sent (263 in the large build, 244 in the small one).

==================  ===========================================  =======================
case                stimulus                                     decision
==================  ===========================================  =======================
ahead_first         cp = 8, one training symbol, single path,    L1 - 23 (n = 41)
                    A 8 samples late
ahead_later_peak    cp = 16, two-path channel, A 8 samples late  L1 - 18, 16 starts after
                                                                 the main path
ahead_ratio         cp = 8, copy at L1 - 9 after random signs    L1, taken at once
                    from L1 - 63
ahead_incoherent    cp = 16, copy with taps 0 to 15 inverted,    not taken, late window
                    so that 2·P = Q(sp)                          taken at L2
ahead_guard         N = 128, cp = 16, copy at E and a stronger   L1 - 15, withdrawn in
                    copy added from E + 17                       the clock after o_tim_vld
ahead_flush         as ahead_first, flush of the slot 5 clocks   no result
                    after the end of sample time L + 63
ahead_acq           as ahead_first, i_acq_vld of the other slot  no result
                    3 clocks after that end
ahead_flush_other   as ahead_first, flush of the other slot 5    L1 - 23
                    clocks after that end
==================  ===========================================  =======================

In ahead_first window 0 was taken 59 clocks after the end of its last sample, 92
clocks before a decision at L1 would have allowed. In ahead_guard the second copy is
added at the lowest level (107, in steps of 64) at which the first copy still reaches
2/3 of Q and the second reaches 3/2 of the first at sp + 17, the first start of the
early guard. It reached 1.51 times the taken peak there in both builds.
Run against the revision that decides at L1 only, ahead_first, ahead_later_peak,
ahead_flush_other, ahead_guard and early_copy fail, and ahead_ratio, ahead_incoherent,
ahead_flush and ahead_acq pass there as well.

In repeat_offset (N = 64, cp = 16, A 35 samples late) the body is built from the
template's signs as two paths at b and b + 1 (±4096 and ±2048), and training symbol
1 as two paths at b + 80 and b + 81 (±2048 and ±3800), with zeros around them. The
late window's peak is training symbol 1 at b + 81 (0.92 of the body's), which the
prior test allows, and M(sp - N - cp) is the body's weaker path. The three starts of
the repeat include the body's own peak, so the late window is not clear and the
search ends without timing in both builds. The revision before this one took
training symbol 1 there, with T 72 samples after the body.

The late_repeat cases give sync a start placed late, with the training symbols
replaced by copies of the template's signs and zeros around them. A copy at ±4096
gives a metric of 8192 at its start, ±4600 gives 9088, ±3700 gives 7296 and ±1024
gives 2048. Copies are given by their offset from the body start. Each case must end
without timing, and late_repeat_one may also give T in the prefix.

==================  ======  =======  ========  ==========================  ==============
case                N/cp    n_train  A         stimulus                    result, both
                                                                           builds
==================  ======  =======  ========  ==========================  ==============
late_repeat_taller  64/16   2        38 late   0: ±4096, 80: ±4600         no timing
late_repeat_lower   64/16   2        38 late   0: ±4096, 80: ±3700         no timing
late_repeat_one     64/16   1        38 late   burst, two-path channel     no timing
late_repeat_n128    128/8   2        120 late  0: ±4096, 136: ±4600        no timing
late_repeat_two     64/16   3        120 late  0: ±4096, 80: ±1024,        no timing
                                               160: ±4600
late_repeat_lobe    64/16   2        38 late   0: ±4096, 82: ±4600         no timing
==================  ======  =======  ========  ==========================  ==============

The results are those of make test BUILD=large TEST=sync and make test BUILD=small
TEST=sync. In late_repeat_taller the late window's peak is training symbol 1 at 1.11
times the body among its prior starts, which the prior test allows. In
late_repeat_n128 the body lies 120 samples before E, ahead of every start that the
history holds. In late_repeat_two training symbol 1 reaches only 0.23 of training
symbol 2, so only the look two periods back turns training symbol 2 down. In
late_repeat_lobe training symbol 1 peaks two starts later than one period after the
body, as a lobe of its metric can, and only Rw turns it down. Run with the
testbench of this revision against the revision before the repeated test (make
unit-sync BUILD=small), late_repeat_taller, late_repeat_n128, late_repeat_two and
late_repeat_lobe took the later training symbol, with T 72, 132, 152 and 74 samples
after the body, and late_repeat_lower and late_repeat_one ended without timing there
as well. The repeated test also turns down the late window of far_start at 70
samples early, which that revision took on a partial overlap and withdrew.

Runs of make test BUILD=small TEST=sync with extra cases, which the testbench does not
keep, printed the window values of the integer model in every search, and we applied
the search rules to them. These runs were made with a strong test on the early
window, a guard at 1.25 for N >= 128 that held the report, without the three
left-out starts and without the early guard, and they have not been repeated:

- 390 searches at about 37 dB with A 30 to 70 samples early in steps of 2, at 64/8,
  64/16, 128/16 and 128/31 with five draws each (64/8 only up to 58, because the
  testbench starts the search later than that). Those rules gave T in the prefix
  in 200 and no timing in 190. The rules without the strong test, the guard and the
  coherence of the third choice gave T in the prefix in 231, no timing in 134 and a
  wrong peak in 25. The partial overlaps that were taken reached 0.38 to 0.71 of Q.
- 1,200 searches at 6 dB with one chain, the four-tap channel, N = 64 and 128, cp = 8
  and 16, and A on time, 16 to 23 samples late or 16 to 45 early, 400 of each. Those
  rules gave T in the prefix in 1,186 and no timing in 14, against 1,182, 13 and
  5 wrong peaks before. With A on time both gave 396 of 399. Bodies' peaks reached
  0.30 to 1.35 of Q, and 120 of the 399 with A on time took the late window.

Two further cases at N = 64, cp = 16 put 20 samples at (-32768, -32768) in every
chain ahead of the search window, under taps 0 to 7 with the signs (+1, -1) in
full_scale_run and (-1, -1) in full_scale_wrap. Their groups reach -8176 and +8176,
and the history check compares those metrics with the integer model. Without the
limit at -511 the second group would wrap to -8192. The run lies among the prior
starts of both windows and its metrics exceed the body's peak, so both searches end
without timing.

In peak_tie a period-16 Frank sequence at ±4096 starts at E - 9 with the template set
to its signs, so the metric reaches the same peak at E - 9, E + 7, E + 23, E + 39 and
E + 55 and is zero between them. The early window peaks before E - 8 and is turned
down. The late window's four equal peaks are not clear, because the peak at E - 9 lies
among its prior starts, so the early window is taken as the third choice with sp at
E - 9, the earliest of its three equal peaks. The sequence replaces the body, so this
case does not check T against the prefix. In late_tie the same kind of sequence starts
at E + 36, and the template's last 16 taps are inverted, so the metric reaches P at
E + 36 and E + 52 and P/2 at E - 12 and E + 20. The early window peaks before E - 8 at
P/2 and is turned down, and the late window is clear and is taken on the first of its
two equal peaks, which puts T 13 samples after the body's start. The sequence runs
on past the late guard's starts, where the metric reaches P and no more. Three flush
cases (flush after the third window, flush_cpc during the prefix correlations and
flush_search during the search) fail on any o_cpc_vld of the slot after the clock that
follows its i_flush, and a flush during the search must give no timing, window or
prefix correlation.

=====================================  ===========================  ===========================
measured                               make test BUILD=large        make test BUILD=small
                                       TEST=sync                    TEST=sync
=====================================  ===========================  ===========================
numerologies (N/cp)                    64/16, 128/32, 64/8, 512/32  64/16, 128/32, 64/8
first path found, samples from body    0, -9, 2, 0                  0, 0, 2
peak to mean of the taken window       5.4 to 7.0                   5.4 to 6.3
peak to mean without long training     2.53 (fails as it should)    2.46 (fails as it should)
window 0, end of its last sample to    127 clocks at 64/16,         127 clocks at 64/16,
o_win_vld                              71 at 64/8, 2 at 128/32,     71 at 64/8, 2 at 128/32
                                       2 at 512/32
later windows, same delay              2 clocks                     2 clocks
late i_acq_vld                         fails                        fails
slip later, earlier, foreign slot      +1, -1, 0                    +1, -1, 0
12 slips later, 12 earlier at          +8, -8                       +8, -8
cp = 16 and backoff = 8
flush after the third window           3 windows                    3 windows
coarse and fine error at +200 kHz      -91 Hz, 119 Hz               291 Hz, 358 Hz
coarse and fine error at -200 kHz      91 Hz, -76 Hz                510 Hz, 79 Hz
coarse and fine error at +625 kHz      57 Hz, 62 Hz                 -57 Hz, 57 Hz
lead_last, every window                lead 0, as the model         lead 0, as the model
cw_early, first path from body         0, 0, 0 at 64/16,            0, 0, 0 at 64/16
                                       5 at 512/32 (T = body - 11)
cw_early, window taken                 late in all four             late in all three
other cases, window taken              early, except for A off      early, except for A off
                                       the preamble, peak_tie,      the preamble, peak_tie,
                                       late_tie, guard_copy,        late_tie, guard_copy and
                                       repeat_offset and 1 of the   repeat_offset
                                       sweep
=====================================  ===========================  ===========================

The twelve slips are sent in consecutive clocks, and the window moves stop at the
bound of the Slip section (backoff later, cp - backoff earlier). Every window of
every case is checked to start within that bound of its training grid, and the
sync assertion checks the same for every window it emits.

At 64/8 the first path at the body start passes step 3, and step 4 holds it 2
samples later at sp - cp + 1 + backoff, so T is 2 samples before the body.

In the two-path cases D is l - f or the floor, except in two cases of the large build
(+200 kHz, and N = 128 with mask 9). There a sidelobe 15 and 17 samples after the
peak passes the threshold, and D is held at the limit of 12. A sidelobe can only
remove pairs in this way and adds no bias. With one chain, N = 64 and 16 pairs
over two training symbols, the fine estimate is not always closer than the coarse
one.

In the large build (make test BUILD=large TEST=sync, seed 1) five further cases run
with chain_mask other than 1, and the disabled chains carry signal and noise with
``en`` clear, which sync must ignore. Every checked value matched the integer model
in all five.

==================  =====  ======================================  ======================
case                mask   first path, samples from body           timing in the prefix
==================  =====  ======================================  ======================
N = 128, cp = 32    2      0                                       yes
N = 128, cp = 16    9      -2 (candidate -10, held)                yes (T = body - 10)
N = 512, cp = 32    2      5 (the main path)                       yes
N = 512, cp = 16    9      0                                       yes
N = 128, -200 kHz   6      0, fine error 45 Hz                     yes
==================  =====  ======================================  ======================

In the N = 128, cp = 16 case a sidelobe 10 samples before the body passes step 3.
Without step 4 it put T 18 samples before the body, outside the 16-sample prefix.

The testbench then sweeps every N of the build at cp = 8 and cp = N/4, with every
chain mask of the build, each case through its own four-tap Rayleigh channel
(delays 0 to 3 with powers 0.5, 0.25, 0.15 and 0.1, drawn per chain). n_train is
drawn from 1 to 4, backoff from 3 to min(cp - 1, 63), fp_frac from 4 to 10 and
fp_window from 0 to 63. Every case runs all the checks above and checks that T lies
in the prefix of the body start at delay 0. The large build runs 15 masks per
numerology and the small build one. The table gives seed 1 of make test
BUILD=large TEST=sync, with make test BUILD=small TEST=sync in parentheses.

=======  =====  =====================  =====================  ==========================
N        cp     cases                  first paths held       T before the body, samples
=======  =====  =====================  =====================  ==========================
64       8      15 (1)                 7 (0)                  3 to 7 (2)
64       16     15 (1)                 2 (1)                  3 to 15 (15)
128      8      15 (1)                 7 (0)                  3 to 7 (3)
128      32     15 (1)                 2 (0)                  4 to 31 (4)
256      8      15                     6                      3 to 7
256      64     15                     2                      9 to 63
512      8      15                     7                      3 to 7
512      128    15                     0                      17 to 85
=======  =====  =====================  =====================  ==========================

Every case of the sweep found its timing point. The lowest peak to mean is 2.81, at
N = 512, cp = 8 with mask 10, where the four taps reach 0.71 to 1.0 of the peak in M.
It passes the 2.75 of step 2 for N >= 128 and would fail the 3 that step 2 keeps at
N = 64. That case took the late window, because its early window did not pass step
2. In 16 further cases of the large build's sweep the early peak was good but below
3/4 of Q (0.63 to 0.75), because the four taps share the body's energy, and the
early window was taken at once. The windows without long training (2.53 and 2.46,
the late window after the early one failed) are at N = 64. No case without long
training runs at N >= 128, so how often such a window passes 2.75 has not been
measured.

Over every case of both builds the timings kept in the prefix reached at most 0.79
of P in the early guard's starts (large build, 0.67 in the small one) and 0.83 in
the late guard's (small build, 0.75 in the large one).

We traced the search in make test BUILD=small TEST=detect_6db
PLUSARGS="+bursts=2000 +max_cycles=14000000" (one chain, 6 dB, seed 1). It found
1,983 of 2,000 bursts, against 1,974 with the late window alone, and 15 ended
TIMEOUT with cause NO_TIMING:

- 8 had their peak at the body in both windows, but below the ratio of step 2 (2.42
  to 3.00 against 3).
- 4 had no peak near the body in either window, all at a CFO above 540 kHz in
  magnitude. Their coarse CFO estimates were not traced.
- 3 had A placed 19 to 22 samples late. Their early windows held the body's peak and
  passed step 2 (3.16 to 5.04), but the peak lay before E - 8. A fourth late start
  (23 samples) was found with T 56 samples after the body, because its late window
  passed step 2 on a later peak.

Lowering r to 11 at N = 64 would have kept 5 of the 8 below the ratio. We left it at
12, because the windows without long training (2.46 and 2.53) would keep little
margin, and in a shorter run of the same test the late window of a late start passed
2.75 on training symbol 1 (2.97), which would have given T one symbol late.
This trace was made before the third choice and the tests on P0, R and Q of the
Search section were built, and it has not been repeated.

Before the early decision, make test BUILD=small TEST=detect_6db PLUSARGS="+bursts=2000
+max_cycles=14000000" (seed 1) found 1,983 of 2,000 bursts, 1,982 of them with T in
the prefix. Fourteen ended TIMEOUT and three TRUNCATED. The
revision before the withdrawal, run on the same branch with the same options, found
the same 1,983 bursts, and the only difference was one burst at 605 kHz that ended
TIMEOUT with NO_TIMING here and TRUNCATED there. With PLUSARGS="+bursts=300" both
found 297 of 300, all with T in the prefix. These runs used a ctl that does not yet
act on a withdrawal, so a withdrawn burst would have shown up as a burst not found
or with its windows cut. The burst outside the prefix had its start placed 9
samples early, as usual, but its peak lay 11 samples before the body, where the
template meets the body shifted through the prefix. That metric (0.70 of Q) lies in
both windows and exceeded the faded body's own peak, so it is still taken, and step
4 then put T 26 samples before the body. make test BUILD=large TEST=detect_6db with
the same options found 1,998 of 2,000 bursts, all with T in the prefix, as on the
revision before the withdrawal.

With the repeated test, make test BUILD=small TEST=detect_6db PLUSARGS="+bursts=2000
+max_cycles=14000000" (seed 1) found 1,982 of 2,000 bursts, the same bursts as the
revision before the repeated test run with the same options, and 1,981 of them with T
in the prefix (the one outside is the burst 26 samples early described above). Three
bursts that the revision before ended TRUNCATED with cause LOST, after it had timed
them, end TIMEOUT with cause NO_TIMING, and the other 15 are the same TIMEOUT records
in both runs.

A burst timed from the late window now gets its timing at L2. In make test
BUILD=large TEST=latency_gain_step (N = 64, cp = 8, four chains, A about 18 samples
late, so the early window is taken as the third choice) data symbols 0 to 2 took 735,
703 and 671 clocks from their last sample to their last LLR, against 863, 831 and 799
while the report waited for the guard. The limit of 576 clocks is still missed on
this path.

Five fixed channels check the prefix skip D. All of them use N = 64, n_train = 2,
fp_frac = 6 and fp_window = 16, and the first three also run through fgr_cfo at
+100 kHz. Every prefix correlation matched the integer model in both builds.

=================================  ====  ========  ==  ==  ==  =================  =================
paths (delay: amplitude)           cp    backoff   f   l   D   fine error, make   fine error, make
                                                               test BUILD=large   test BUILD=small
                                                               TEST=sync          TEST=sync
=================================  ====  ========  ==  ==  ==  =================  =================
0: 1.0, 10: 0.6 (first strongest)  16    8         0   10  10  7 Hz               -12 Hz
0: 0.6, 10: 1.0 (later strongest)  16    5         0   10  10  212 Hz             -7 Hz
0: 1.0 (single path)               16    8         0   0   4   -50 Hz             -50 Hz
0: 1.0, 14: 0.8                    16    8         0   14  12  not run            not run
0: 1.0, 10: 0.6                    8     4         0   0   2   not run            not run
=================================  ====  ========  ==  ==  ==  =================  =================

f and l are given in samples from the body start. At cp = 8 the early window is taken
at sp + 8, before the path 10 samples on arrives, so l stays at the first path and D
at the floor. Over the other cases of make test BUILD=large TEST=sync (seed 1),
lead_last, cw_early and far_start left out, D was the floor (l - f at most cp/4) in
89 of 180, the limit (l - f at least cp - 4) in 27 and l - f in 64. Where l - f went
above the floor, a path or a metric sidelobe passed the threshold, up to 28 samples
after the body start (the last tap is at 3) or up to 44 samples before it.

The prefix correlations were timed over every case of both builds (seed 1).

================================================  ==================  ==================
longest delay                                     make test           make test
                                                  BUILD=large         BUILD=small
                                                  TEST=sync           TEST=sync
================================================  ==================  ==================
end of e_t to o_cpc_vld, timing known before      10 clocks           10 clocks
the tail
o_tim_vld or the previous result to o_cpc_vld     7 clocks            8 clocks
beyond ``4·(cp - D)``, timing known later
================================================  ==================  ==================
