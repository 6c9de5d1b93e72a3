Datapath
========

This document gives every arithmetic step of the receiver bit-exactly, unit by
unit, so that the transaction-level model can be written from it without the RTL.
Each unit's section is its own file. Widths are in bits, ``sat_W`` saturates to a
W-bit two's-complement range and ``round`` adds half an LSB before an arithmetic
right shift unless a section says otherwise.

.. toctree::
   :maxdepth: 1

   datapath/lib
   datapath/fe
   datapath/det
   datapath/cfo
   datapath/sync
   datapath/fft
   datapath/est
   datapath/eq
   datapath/pilot
   datapath/demap
   datapath/ctl

Short-training timeline
-----------------------

The timeline below is for stf_reps = 8, a 128-sample STF whose first sample is
sample time s. The trigger and its estimated start are tied by ``DET_LAG`` = 32,
and qualification or rejection follows the trigger by exactly ``DET_Q`` sample
times, so the bound Q is 48 sample times.

=========================================  ==============================
event                                      sample time
=========================================  ==============================
STF starts                                 s
lag-16 window full of STF products         s + 31
trigger t, estimated start t - 32          s + 19 to s + 32
qualification or rejection, R16 closed     t + 48, at most s + 80
coarse NCO load takes effect               at most s + 90
first LTF prefix sample                    s + 128
=========================================  ==============================

R16 is summed over at most the 48 sample times after the trigger, so it closes inside the
STF, and the NCO is loaded at least 38 sample times before the first LTF prefix
sample reaches the derotator (DR-3). The trigger range and the load bound come
from the detector and CFO sections and were measured by ``make test TEST=det``
and ``make test TEST=cfo``.

Latency budget
--------------

All chains' windows of a symbol close at the same sample time T. The table gives
the budget per step for the large build in clocks after T, with C enabled chains.

==============================================  ===============================
step                                            clocks
==============================================  ===============================
fe, derotator and ring write                    24 at most
FFT input of C chains                           C·N
drain of the last chain, tone-buffer write      N + 40 at most
eq pass, pilot entries first                    schedule entries · max(C, 2)
                                                (small build: entries · 4)
rotation, slicing, demap, LLR buffer, stream    43 at most
==============================================  ===============================

Two symbol periods are 8·(N+cp) clocks. The worst legal case is N = 64, cp = 8,
four chains and a full tone map (31 pairs plus DC and N/2, 33 entries), which
gives 24 + 256 + 104 + 132 + 43 = 559 clocks against 576, so the fixed overhead
of 107 clocks has 17 clocks to spare. The pilot wait inside the eq pass counts against
the last row. In the small build, with one chain and four clocks per entry, the
sum is at most 24 + N + (N + 40) + 4·(N/2 + 1) + 43 = 4·N + 111 clocks, which
is below 8·(N + cp) at every legal N.

The table takes every window as taken when its last sample ends. At N = 64 window 0
is overdue, because sync takes it only when the timing is known, 9 clocks after the
end of sample time L+63, where L is the start at which the timing search decides
(fine timing, Search). The FFT then starts the training symbols late and works the
backlog off at 4·cp clocks per symbol with four chains. A good early window is
decided as soon as its peak sp is followed by min(cp, 16) starts, so L = sp +
min(cp, 16) for a peak from E - 8 on, and every start between sp and L adds 4 clocks
to the first data symbol. A window that is good only over all its starts is decided
at L1 = E + 15 + min(cp, 16). The first data symbol at N = 64, cp = 8 with four
chains and a full map takes 511 clocks (make test BUILD=large TEST=latency).

With one training symbol data symbol 0 comes one symbol period after window 0, so
the backlog has only one symbol's 4·cp clocks to shrink. At N = 64, cp = 8 with four
chains and det's start 3 or 8 samples after the STF's first sample, the search
decides at L = sp + 8 and data symbol 0 takes 516 clocks on the default map and 543
on a full map against 576 (make test BUILD=large TEST=latency_one_train). A window
decided at L1 with its peak more than 16 starts before L1 would still miss 576 on a
full map, and so does a burst whose early window is not good, by a CW ahead of the
burst or by a start that det places 9 or more samples late. That burst gets its
timing at the late window's decision, 24 sample times after L1, which adds at least
96 clocks (R3-3, listed in the known issues).

The first data symbol of a burst can also wait in its walk for the last entries
of the solve, which the table leaves out. In the equalizer's solve timing the
solve keeps ahead of the walk.
