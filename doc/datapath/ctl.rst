Control unit
============

fgr_ctl holds the APB registers, the two table banks, the descriptor queue, the
burst sequencer with its two burst slots, and the LLR buffer that feeds the
AXI4-Stream. The register-level behaviour is specified in the interface document
(Registers, Descriptors, Status records, Bursts and errors). This section gives the
timing at the unit's own ports, which the transaction-level model needs to place
events, and the buffer arithmetic.

The unit is split into six modules: ``fgr_ctl_regs`` (APB decode, counters,
interrupts), ``fgr_ctl_tables`` (banks, commit check, schedule builder),
``fgr_ctl_seq`` (queue, sequencer front, symbol admission), ``fgr_ctl_slot`` (one
per burst slot), ``fgr_ctl_loss`` (signal-loss check) and ``fgr_ctl_out`` (LLR
buffer and stream).

``fgr_ctl_regs`` decodes every APB access in its setup phase. A read is answered
from flops, and a write keeps its target register, data and strobes in flops, so
the access phase adds only the refusals that depend on the state (a pending
commit, an illegal bank, a full queue or an illegal descriptor). A write
therefore reaches the tables and the sequencer from flops alone, in the clock of
its access phase.

Sample counter
--------------

The sample counter is the ``sidx`` of the last chain-sample beat seen on
``i_fe_cs``, registered. A sample tick is a beat with ``last`` set. Every window
comparison, the grace period and the watchdog use this counter and these ticks,
so ctl sees a sample time one clock after fe emits its last beat.

Comparisons are signed differences modulo 2^32: a ≥ b means
``$signed(a - b) >= 0``.

Tables
------

CFG and TEMPLATE are flops, kept as an active copy that drives ``o_cfg`` and
``o_template`` and a shadow copy that firmware writes and reads. The two copies
exchange their contents at the swap, so the units see the new bank from the clock
after the swap, as the other tables, and no bank select sits in front of these
outputs. The tone maps of both banks share one ``fgr_ram_2p``, and the schedules
of both banks share another. Every read port of the datapath is registered: an
address presented in clock t gives its entry in clock t+1, from the bank that is
active in clock t. The bank select of the RAMs and the schedule counts is one
flop, ``bank``, which toggles in the clock of the swap.

===================  ================================================================
port                 content
===================  ================================================================
``o_cfg``            active CFG0 to CFG5 unpacked into ``fgr_cfg_t``
``o_template``       active TEMPLATE3..TEMPLATE0, word w in bits 32w+31:32w
``o_est_tm``         tone-map entry of ``i_est_tm_addr``, registered
``o_eq_sc``          schedule entry ``i_eq_sc_addr``, registered
``o_sc_count``       entries in the active schedule
``o_sc_pilots``      leading entries that hold a pilot
``o_sc_last``        the entry that holds the last data tone of a symbol
``o_sc_last_hi``     that tone is the entry's upper tone N-k
===================  ================================================================

A schedule entry (``fgr_sched_t``) has ``kind`` ENT_PAIR, ENT_DC or ENT_NYQ, ``k``
its lower tone and ``mirror`` its upper tone. For a pair, ``mirror`` is N-k,
``kind_lo`` and ``pilot_lo`` are the type and pilot value of tone k, and
``kind_hi`` and ``pilot_hi`` those of tone N-k. For DC and N/2, ``mirror`` is k,
the ``_lo`` fields describe the tone itself, ``kind_hi`` is TONE_NULL and
``pilot_hi`` is UV_P1. The pilot values are copied from the tone map whatever the
kind. Entries at or above ``o_sc_count`` hold stale values and must not be used.

Tone-map RAM
~~~~~~~~~~~~

A word holds four tones, tone 4w+i in bits 6i+5:6i, and bank b uses words
b·2^FFT_LOG2_MAX/4 upwards. Each word of each bank has a valid flop, cleared by
reset and set by the first firmware write to the word. A read of a word whose
flop is clear returns zero, so both banks read as all-null after reset without a
clearing pass.

- Port B belongs to est. It reads the active bank.
- Port A belongs to firmware and the schedule builder, and works on the inactive
  bank only.

An APB access to TMAP reads its word in the setup phase, so the old entry is
ready in the access phase for PRDATA, for the merge of a strobed write and for
the null and data counts of the commit check. The setup read uses the bank that
will be inactive in the next clock, so a swap in the setup clock is taken into
account. A write stores the merged word in the access phase. A write that will be
refused because a commit is pending does not read. TMAP accesses therefore keep
their single access phase with no wait state.

Schedule build
~~~~~~~~~~~~~~

The builder walks k = 0 to N/2 once, in ascending order, and reads for each k the
words that hold tone k and, for a pair, tone N-k. It keeps the last word read for
each side, so a new word is read about once every four values of k, and an entry
is formed in the clock in which both of its words are present. The first read is
issued in the clock of the commit write. An entry that holds a pilot is written
at the next free place from the bottom of the bank, any other non-null entry at
the next free place from the top, and a null pair is skipped. Entry e of the
schedule is then found at e for e below ``sc_pilots`` and at
ENTRIES - 1 - (e - ``sc_pilots``) above, with ENTRIES = 2^FFT_LOG2_MAX/2 + 1,
and ctl applies this mapping to ``i_eq_sc_addr``. The RAM keeps k (FFT_LOG2_MAX
bits) and the kinds and pilot values of both tones. ``kind`` and ``mirror`` are
formed from k and the N of the bank that was read, as the entry leaves the RAM. The schedule order seen at the
port is unchanged: entries holding a pilot first, then the others, each group in
ascending k.

A TMAP read in the setup phase takes port A from the builder for one clock. Setup
phases are at least two clocks apart and the builder needs at most N/4 + 1 reads,
so it is done within N + 1 clocks after the commit even when firmware reads TMAP
in every transfer. The schedule is declared ready N + 2 clocks after the commit,
as before, and an assertion checks that the builder has finished by then. It
works on the inactive bank only, which firmware cannot write while the commit is
pending.

The commit check needs the null and data tones among tones 0 to N-1, which a RAM
cannot count in the clock of the commit. Each bank therefore keeps both counts in
flops for four regions of tones (0 to 63, 64 to 127, 128 to 255 and 256 to 511,
the first two in the small build). After reset every region counts all its tones
as null. A TMAP write updates the region of its tone from the old entry, which the
setup read supplies, and the check adds the regions below N of the bank's own
CFG0. A change of fft_log2 after the TMAP writes is therefore counted right.

The data-tone count of a bank (tones 0 to N-1 of kind data) is fixed at the commit
from the same regions and used for every LLR reservation of bursts in that bank. ``o_sc_last`` and
``o_sc_last_hi`` are fixed when the build ends: the last entry whenever there is a
non-pilot entry, otherwise the last pilot entry that holds a data tone. Its upper
tone holds the last data tone when the entry is a pair whose ``kind_hi`` is data.

Readers
~~~~~~~

est presents the tone of every tone it receives from fft on ``i_est_tm_addr`` in
the clock of arrival and uses the entry one clock later, so est's own processing
starts one clock after the tone.

eq addresses the schedule for its data walk and lends the port to est's estimate
stream. ``o_sc_addr`` of eq is the walk's next entry during a walk and in the
clock of ``sym_go``, and est's ``o_sc_addr`` otherwise. ``sc_lent`` is high in the
clock after one in which est's address was selected, that is while the port shows
an entry that est asked for. est presents the next-state value of its entry
counter, so the entry of the beat it issues is on the port in the clock of the
issue. eq does the same for the walk.

The two users never need the port in the same clock. est issues its first beat
only in a clock in which ``eq_ready`` and ``sc_lent`` are high, and keeps
streaming without a gap. eq cannot start a walk while est streams, because a walk
needs either a solved burst that eq owns (``eq_ready`` requires that there is
none) or a burst whose last estimate beat has reached eq. Assertions check that
every beat est issues finds ``sc_lent`` high and that ``eq_ready`` implies it.

Burst control
-------------

=====================  ==================================================================
port                   behaviour
=====================  ==================================================================
``o_det_arm``          high in SEARCH and GRACE for the sample times whose
                       trigger would be taken (below)
``o_trig_slot``        the free slot chosen when the window opened
``o_plan_vld``         one clock, the clock after the ``i_qual`` that is taken
``o_acq_vld``          same clock as ``o_plan_vld``, same plan
``o_acq_start``        estimated start of the taken trigger
``o_flush[s]``         one clock, two clocks after slot s has ended other than DONE,
                       every request of a window before its cut C has been answered
                       and SAMPLE_CNT has reached C + 16, or the clock after its
                       timing search fails
``o_hold``             see below
``o_iq_freeze``        see below
``o_sym_go``           one clock, admits the requested symbol
``o_sym_drop``         one clock, refuses it
=====================  ==================================================================

A trigger at sample time n has the estimated start n - DET_LAG (DET_LAG = 32),
and ctl arms the detector only for the sample times whose trigger it would take.
``o_det_arm`` is high in a clock when the front is in SEARCH or GRACE and the
sample counter S of the previous clock satisfies, for the head's window::

    (S - DET_LAG - window_start) mod 2^32 < window_len

The test is registered from the counter, so it adds no logic in front of the
output. det takes ``i_arm`` for sample time n two clocks after the first beat of n
on ``i_cs``, and S is n in the clock before. det is therefore armed from
n = window_start + 32 to n = window_start + window_len + 31, and never in the
first 32 sample times of the window or in the last 48 sample times of the grace.

A trigger is taken when it arrives while the front is in SEARCH or GRACE and its
estimated start lies inside the head's window. The trigger reaches ctl a few sample
times after det took ``i_arm`` for it, when ``o_det_arm`` may already have fallen,
so the rule does not look at ``o_det_arm``. Every trigger that det gives is then
taken, unless the front has left SEARCH and GRACE in between, and a trigger whose
start lies before the window cannot occur. The front leaves them in between after a
flush, or when it takes the qualification of the trigger before and det's plateau
ends at once (on a blanked beat, for example), so that det triggers again on a
sample time armed just before. Such a trigger arrives in acquisition, is not taken,
and runs to its outcome during the burst's own acquisition. ``a_armed_trigger_taken``
checks, while the front searches, every trigger against the arm that det took for
its sample time. Only one trigger is pending
at a time, and a trigger that arrives while another is pending is ignored.
``i_qual`` or ``i_rej`` always ends the pending trigger.

``o_hold`` and ``o_iq_freeze`` rise in the clock after the ``i_trig`` that is
taken. They stay high while that trigger is pending, and a qualified trigger hands
over to its slot without a gap, because the slot enters acquisition in the clock
after ``i_qual``. A slot holds ``o_hold`` from then on and releases it in the
clock after the clock in which its last data window arrives, the burst ends or
the burst is done, also when the burst ends in acquisition. It holds
``o_iq_freeze`` from then on and releases it in the first clock in which its
record is ready, not counting the wait of a DONE record for its whole-burst noise
(below). For a DONE burst that is exactly the second clock after the later of
its ``i_evm_vld`` and the LLR beat with ``last`` of its last data symbol. For a
burst that ended otherwise it is the first clock in which SAMPLE_CNT has reached
C + 16, every request of a window before its cut C has been answered and the
beats of every admitted symbol are written. When the sample count comes last,
that is the clock in which SAMPLE_CNT changes to C + 16, one clock before a read
returns C + 16 in its access phase. Neither output waits for the
stream to accept the record. A rejected trigger, or one that the watchdog counts as
rejected, lowers both in the clock after ``i_rej`` (or the expiry) unless a slot
still holds them.

fe samples ``i_iq_freeze`` in the clock in which it issues a beat. Counting from the
clock t0 in which fe issues the first beat of the trigger sample, its last beat is
on ``o_cs`` at t0 + NUM_CHAINS + 11, det pulses ``o_trig`` 8 clocks later, and the
first beat issued with the applied w frozen is the first beat fe issues in clock
t0 + NUM_CHAINS + 20 or later.

A burst that ends as ABORTED with cause GAIN_STEP reports SAMPLE_CNT in the clock
in which ``i_gain_step`` is high for an enabled chain. fe raises ``o_gain_step``
one clock after the clock G in which the new gain is first on ``i_agc_gain``, and
SAMPLE_CNT then holds the sidx of the latest beat on ``o_cs`` in clock G or before,
which is the latest sample time whose first beat fe issued in clock G - 12 or
before.

While a slot waits for its timing point it keeps SAMPLE_CNT of the latest such
step. When ``i_tim_vld`` brings the timing point T (``i_tim``), the slot ends as
ABORTED GAIN_STEP with the kept index X if ``$signed(X + 4 - T) >= 0``. A step on
``i_gain_step`` in the clock of ``i_tim_vld`` counts as the latest.

Saturated beats between the timing point and its report are counted once the
report has named the point. ``fgr_ctl_seq`` keeps a running count of saturated
beats, and for each of the 256 latest sample times the value of that count at
the first beat of the sample time. In the clock of ``i_tim_vld`` the entry of
sample time F is copied to a register, and in the next clock the count is the
running count less that copy. It covers the beats from sample time F onwards
that reached ctl up to the clock of ``i_tim_vld``. With S the SAMPLE_CNT of that
clock, F is the latest of T, S - (N + cp - 1) and S - 254, so the count spans at
most one symbol period. The table, the running count and the copy take 2838
flops in the large build (11 bits each) and 2322 in the small build (9 bits
each). The slot then acts as follows:

- when the count exceeds sat_limit, the burst ends as SATURATED with sample
  index and cut T, so no data symbol is delivered;
- otherwise the count seeds the running count, which the saturated beats from
  that clock on add to until the next window arrives.

A gain step that ends the burst in the clock of ``i_tim_vld`` stands over this
count, which comes a clock later.

``i_tim_vld`` is taken only while the front waits for timing and only with
``i_tim_slot`` equal to the acquiring slot. ``i_tim_fail`` with that slot in that
state frees the slot without a record, sends ``o_flush`` for it and returns to
SEARCH in the next clock.

Measurements are routed as follows:

- ``i_iq_w`` is captured per chain at the burst's timing point;
- ``i_ratio`` and ``i_img_off`` at ``i_noise_vld`` go to the slot that most
  recently took a trigger;
- ``i_cfo_inc`` at ``i_cfo_vld`` with ``i_cfo_fine`` (cfo's ``o_tph_vld``) goes
  to the slot named by ``i_cfo_slot``, in acquisition or running, and replaces
  the slot's CFO;
- ``i_ncorr.dinc`` at ``i_ncorr_vld`` (fgr_pilot's correction) goes to the slot
  named by ``i_ncorr.slot`` while it runs and is added to the slot's CFO,
  modulo 2^24;
- ``i_evm`` goes to the slot named by ``i_evm_slot``;
- ``i_bnoise`` goes to the slot named by ``i_bnoise_slot`` (below).

The record's CFO therefore does not depend on when cfo applies the summed trim of
the last three data symbols, and a correction never reaches a slot's next burst,
because it precedes the data tones of its own burst's last symbol. The assertion
``a_trim_before_done`` checks that no correction reaches a slot after its DONE
decision.

Timing withdrawal
~~~~~~~~~~~~~~~~~

sync reports the timing point at its window decision and checks the guard
afterwards, so it can take the point back. A withdrawal is ``i_tim_fail`` whose
``i_tim_slot`` names a slot that is past its timing point (phase RUN). sync sends
at most one per burst, within G sample times of the burst's ``i_tim_vld`` (G is
given in "Fine timing and symbol windows", at most 100), never after ``o_flush``
of the slot and never after a later ``o_acq_vld`` for it. sync stops the slot's windows in the clock
of the withdrawal. In ctl the withdrawal acts on the slot alone:

- a burst without an outcome ends as TIMEOUT with cause NO_TIMING and sample
  index window_start + window_len - 1 of its descriptor, which the slot keeps
  from its start;
- its cut C is SAMPLE_CNT + 1 in the clock of the withdrawal. Every window that
  has reached ctl ends at or before SAMPLE_CNT, so the data windows that arrived
  up to and including that clock are admitted when requested, as after an abort,
  and sync sends no later one;
- ``o_flush``, ``o_hold``, ``o_iq_freeze`` and the record then follow the rules
  of any burst that ends early (the record is ready once SAMPLE_CNT has reached
  C + 16 and the admitted symbols' beats are written);
- the front does not move. The head took its next descriptor at the timing point
  and keeps it, whatever state it is in.

In the priority order of outcomes the withdrawal comes right after FW_ABORT. A
DONE, flush or firmware abort in the same clock stands, and an outcome decided
earlier is kept, so a withdrawal of a burst that has already ended changes
nothing. A qualification in the same clock starts the other slot as usual, and
the TIMEOUT stands over the truncation that the new preamble would have caused,
with its own cut. ``o_reject`` pulses for every ``i_tim_fail``, so CNT_REJECT
counts withdrawals with the failed searches.

A failure that names neither the acquiring slot in acquisition nor a slot in RUN
belongs to a burst that has already ended (an abort during acquisition, or a
watchdog release just before sync saw the flush) and is ignored. In
``fgr_ctl_slot``, ``a_withdraw_in_run`` and ``a_one_withdrawal`` check that a
withdrawal reaches a slot only in RUN and at most once per burst.

Record hand-over
~~~~~~~~~~~~~~~~

A record leaves in queue order, so a slot whose record is complete can still wait
for the record of an earlier descriptor. To keep the slot from holding the next
head back, a slot hands a finished record to its queue entry and is freed. Each
queue entry keeps the status, cause and sample index of a record, and for this
hand-over also its symbols delivered (12 bits) and LLR count (32 bits), which is
all a record other than DONE carries besides the descriptor's own fields. The
hand-over takes place in the first clock in which all of these hold for slot s:

- the burst has ended other than DONE and its record is ready;
- its ``o_flush`` pulse lies in an earlier clock (the third clock after the
  record became ready, at the earliest), because est and eq can still send a
  pulse or a request for the slot in the clock of the flush;
- none of its LLR beats is left in the buffer;
- no symbol request of the slot arrives in that clock or waits for its answer;
- the stream is not accepting the eighth beat of the slot's record in that clock.

The slot is free from the next clock, four clocks after its record became ready
at the earliest, and the entry then gives the same eight beats from the
queue. A head that waits in WAIT for a slot enters SEARCH in the clock after the
slot is free. A DONE record is not handed over, and neither is a record with LLR beats
still in the buffer, so a stall keeps the slot of every burst whose beats wait
behind it. A bank
swap also waits until every handed-over record has been accepted, so the swap
still follows every earlier burst's record. ``a_handover_finished`` checks that a
slot is handed over only with its record ready, its flush issued and no
reservation left.

For example, a firmware abort ends burst A in slot 0 during its data and burst A2
in slot 1 during acquisition. A2's record is ready in the clock in which SAMPLE_CNT
reaches C + 16, slot 1 is handed over three clocks later, and the next head is
in SEARCH five clocks after that change of SAMPLE_CNT, while A's record still waits
for the LLRs of its last admitted symbol.

Whole-burst noise
-----------------

The noise field of a DONE record is est's whole-burst noise of every chain, taken
from every null tone of the burst, training and data. est sends it once per burst
with a one-clock pulse on ``i_bnoise_vld``, together with ``i_bnoise_slot`` and
``i_bnoise`` (u16 per chain), after the last tone of the burst's last data symbol
has reached it.

A slot takes a pulse whose ``i_bnoise_slot`` is its own index while it runs (from
its timing point until its record has been accepted) and once its last data window
has arrived. The pulse always comes later than that window, because est needs the
window's tones from fft first. The slot keeps ``i_bnoise`` and sets a flag. Both
are cleared when the slot starts its next burst, and at most one pulse is taken
per burst.

The record of a DONE burst is ready from the first clock in which the burst is
DONE and the flag is set. The flag is set in the clock after the pulse, so the
record is ready in the clock after the DONE decision when the pulse came earlier,
and in the clock after the pulse otherwise. The noise of chain c in the record is
``i_bnoise[c]`` for chains in chain_mask and zero for the others.

==============================  ==================================================
case                            record
==============================  ==================================================
DONE, pulse before the DONE     ready as without the wait
decision
DONE, pulse after the decision  ready in the clock after the pulse
DONE, W passes with no pulse    ready when the watchdog expires, noise zero in
                                every chain
TRUNCATED, SATURATED, ABORTED   never waits and carries zero noise. A pulse that
                                reaches the slot first is taken and not used.
TIMEOUT                         never waits and carries zero noise. No slot ran, so
                                no pulse belongs to it.
failed timing search            no record. The slot is flushed before any data.
==============================  ==================================================

est sends the pulse for every burst that ends DONE. Such a burst has delivered
every data symbol, so its last symbol reached est from every enabled chain with
``tag.drop`` clear, after est had ended that burst's training. ctl flushes only
slots that end otherwise, so est's slot for the burst is still open, and the
chain mask cannot change in between, because the banks swap only while both slots
are free. A burst without data symbols cannot occur, because a descriptor with
n_sym = 0 is refused at the post. est closes a slot at its flush and sends no pulse
for it after the clock of the flush. The flush leaves ctl at most two clocks after
the record is ready, and the eight record beats take longer than that, so no pulse
can reach the slot's next burst.

est's pulse follows the last tone of the last symbol within 64 clocks. The LLRs
and the EVM of that symbol follow the same tones through eq and demap, so in most
bursts the pulse comes first and the record is not delayed. The wait holds the
record, its slot and the stream's head. The detector, the symbol admission and
the LLR stream of the burst do not depend on it, so neither the return to search
after an abort nor the latency to the last LLR changes. A later descriptor that
needs the slot, or a bank swap, waits for the record as it waits for any other.

While a DONE record waits, the slot's watchdog keeps counting from the burst's
last event. If W passes without the pulse, the record is released with zero noise,
so a fault in est cannot stall the stream. A pulse that comes after the release
is not taken, and the slot's next burst cannot take it before its own last data
window.

Two assertions in ``fgr_ctl_slot`` check the rule. A DONE record is accepted only
with its pulse taken or its watchdog expired, and every pulse is taken, which
means it finds its slot running, past its last data window and with no pulse
taken yet.

Symbol admission
----------------

``i_sym_req_vld`` is a one-clock pulse per data symbol, with ``i_sym_req_tag``
valid in that clock. Only one request may be outstanding: the next pulse must not
come before the answer. The request is registered, the decision is made in a
following clock, and the answer is registered again, so ``o_sym_go`` or
``o_sym_drop`` comes two clocks after the request at the earliest. A request
waits only while a trigger taken for the head is pending and the symbol's window
ends at or after its estimated start.

The window end of a requested symbol is looked up by ``tag.slot`` and
``tag.idx[1:0]`` in a four-entry table per slot, written by every data window
(``i_win`` with ``tag.train`` clear). A symbol must therefore be requested before
the fourth later data window of its burst arrives.

The decision, for a symbol of slot s with window end e:

1. drop when slot s is not running or is DONE, or has ended and e is not before
   its cut sample C (``$signed(e - C) >= 0``);
2. wait while the pending trigger rule holds;
3. drop when the room is below the data-tone count, and end the burst as
   ABORTED with cause OVERFLOW;
4. otherwise admit and reserve the data-tone count.

A bank with no data tone (only the reset bank) reserves nothing. Its symbols
produce no LLR, so the slot counts a symbol as delivered in the clock of its
``o_sym_go``, and its DONE decision does not wait for ``i_evm_vld``, because demap
sends no EVM for a burst without data tones.

An ended burst keeps admitting the symbols whose windows end before its cut
sample, whatever its outcome. A symbol of such a burst that finds no room moves
C back to its own window end, and its answer counts as the last one the record
waits for, because every later window ends after it. A window that ends just
before the cut can reach ctl up to 16 sample times after it, so the slot keeps counting such windows
until SAMPLE_CNT reaches C + 16. Its ``o_flush`` is held back until then and
until each of those requests has been answered, because eq drops a flushed slot's symbols without a request. Until then
sync can still emit the slot's later windows, and their requests are dropped. The
record follows the flush. A unit that drops an early symbol without a request
delays the record until the watchdog closes it.

Signal loss
-----------

The loss check runs on the front end's stream as ctl receives it. Each beat with
``en`` set gives ``q = x >>> 4`` per component (signed 12 bits, rounded towards
minus infinity) and ``e = q.re² + q.im²`` (unsigned 24 bits). Beats with ``en``
clear give e = 0. The block energy ``B(j)`` is the sum of e over every beat of the
sample times 16j to 16j+15, unsigned 30 bits. We square at this reduced width
because the check compares energies about 4 dB apart, and one multiply per
pipeline stage is enough (q.re² in the first stage, q.im² in the second).

For a data window s of a running slot, with window end wend_s:

- ``j = floor((wend_s + 1) / 16) - 1``, the last block that ends at or before
  wend_s;
- ``E = B(j-3) + B(j-2) + B(j-1) + B(j)``, unsigned 32 bits, the 64 sample times
  from 16(j-3) to 16j+15;
- ``Θ = 16 · sum of f_c`` over the chains c below NUM_CHAINS with bit c of
  chain_mask set, where f_c is ``i_noise_floor[c]`` in the clock of the
  ``i_qual`` that started the slot (the floors of the trigger's sample time,
  which det holds through qualification);
- the symbol is lost when ``E < Θ``.

Θ is taken when the slot starts and held for the burst, because the floors
creep up under a long burst once the detector is back in search. A floor unit is
16 units of mean |x|² per sample, and E counts |x|²/256 over 64 sample times, so
Θ is four times the floors' power in the units of E. The floors settle at 0.54
to 0.66 of the noise power, and noise alone then gives E 3.3 to 4.2 dB below Θ.
A burst at 6 dB SNR sits about 3 dB above Θ, and a fade of the channel ends the
burst only when the signal in the stretch falls to about 1 to 2 dB above the
noise. ``i_qual_energy`` is not used.

The history is read three clocks after the window's ``i_win_vld``, so that a window
arriving right after its last beat finds that beat's block complete, and E and Θ
are registered two clocks later. The loss
is then decided in the clock at the end of sample time wend_s + LOSS_LAG, with
LOSS_LAG = 16, where the end of sample time u is the clock after the beat of u
with ``last`` set on ``i_fe_cs``. sync takes a data window at the end of its last
sample, and 16 sample times cover the derotator and ring latency with room to
spare, so the decision is fixed in sample time. Events of sample times up to
wend_s + 16 are decided before it, and an event in the same clock yields to it
by the priority order. Exactly, the loss is decided in the later of two clocks,
the end of sample time wend_s + 16 and the seventh clock after the window's
``i_win_vld``. The second is later only for a window that sync emits overdue.

The block history holds the 16 latest blocks, so a data window may arrive at most
12 blocks (192 sample times) after its last block ends. An assertion checks this
bound and that the last block is complete when the window arrives.

When the symbol is lost, the slot ends with TRUNCATED, cause LOST and sample index
``X = wend_s - 2^fft_log2 + 1`` unless an outcome was decided earlier, and from
there it behaves as a preamble truncation at X. Windows ending before X (exactly
the data windows before s) are still admitted when requested, ``o_flush`` for the
slot is held back until each of those requests is answered, and the requests of
window s and later are dropped. Only the first lost symbol of a burst counts.

The energy is measured in every burst state, but only data windows of a slot that
is running and has no outcome are checked, so training windows, a burst after its
outcome and a burst of the other slot are never affected.

Bank swap and sample count
--------------------------

``o_cfg`` shows the new bank from the clock after the swap. fe takes a new
chain_mask between sample times without emptying its alignment FIFOs, because
every chain of the build keeps capturing its strobes while disabled, so the swap
drops no sample time and the sample counter stays equal to the number of ADC
sample periods since reset. ctl itself does nothing at the swap that touches the
sample counter.

LLR buffer
----------

The buffer is one ``fgr_ram_2p`` of 512 entries of 58 bits, written on port A and
read on port B, in both builds.

=======  =================================
bits     field
=======  =================================
47:0     ``llr`` of the beat
56:48    ``tone``
57       ``tag.slot``
=======  =================================

An LLR beat on ``i_llr`` is written when its slot is running and the slot has an
admitted symbol that is not yet complete. Other beats are discarded. A beat with
``last`` set completes one symbol. The record's LLR count adds the bits per tone of
the burst's modulation for every written beat.

Room is counted in entries:

- committed = reserved entries + stored entries, 0 to 512;
- an admitted symbol adds its data-tone count to committed;
- a beat read out of the buffer subtracts one;
- room = 512 - committed.

Written beats therefore never exceed the room, and the buffer cannot overflow.

Stream
------

Beats leave the buffer through an output register file of four entries that drives
``o_tdata``, ``o_tuser`` and ``o_tlast``. A read is issued when fewer than three
entries are occupied or in flight, so the stream carries one beat per clock while
``i_tready`` is high, and every output holds its value while ``o_tvalid`` is high
and ``i_tready`` low.

=============================================================  ==========
step                                                           clocks
=============================================================  ==========
``i_llr_vld`` to the buffer write                              0
write to the read of that entry, at the earliest               1
read to the output register                                    1
output register to ``o_tvalid``                                1
=============================================================  ==========

With the stream idle a beat is offered three clocks after its ``i_llr_vld``
(``make test TEST=ctl`` measured 3 in the large build, ``ctl_llr_to_tvalid_clocks``).

The stream serves the descriptor at the head of the queue. While that descriptor's
slot has beats in the buffer, they are sent. When its record is ready and none of
its beats remain, the eight record beats are sent on consecutive clocks, after the
last buffer read has landed. The queue entry, and the slot unless the record
was handed over, are free from the clock after the one in which the eighth beat is
accepted, so a head whose window opens in the acceptance clock takes the other
slot. The next descriptor's beats
follow from the next clock, so a record costs eight beats and at most three idle
clocks.

The unit test held ``i_tready`` low through a 256-QAM burst at N = 128 in the large
build (88 data tones). The buffer took five symbols, 440 of its 512 entries
(``ctl_stalled_beats``), and the sixth symbol was refused with OVERFLOW, as the
room rule requires.

Table storage in the small build
--------------------------------

In the small build the tone maps of both banks (64 words of 24 bits, 1,536 bits)
and the schedules of both banks (130 entries of 15 bits, 1,950 bits) lie below
the 4,096-bit threshold of the RAM wrappers and are built from flops. A flop table
costs a flop, a write mux and a read tree for every bit, and the tone map has a
second read tree for est's port. We therefore build only the ports that each
table uses (``A_READ`` and ``B_WRITE`` of ``fgr_ram_2p``) and store a schedule
entry without its kind and mirror.

Flops are still not the cheapest storage for these tables. Either table fits one
2-port 256 × 32 macro of IHP SG13G2, which measures 702.83 µm × 136.97 µm
(0.096 mm²) before its halo, less than either table takes in flops. Using macros
here needs a lower threshold for these two instances and two more macros in the
small floorplan, and it has not been done. The large build already places both
tables in macros.

Verification
------------

``make test TEST=ctl`` runs the unit testbench ``tb_ctl`` in either build. It drives
APB accesses and behavioural models of the datapath events (sample stream, detector,
timing, windows, equalizer requests, LLR beats), builds the expected schedule of
each tone map itself, and checks every stream beat against expectations written
from the interface document. It covers:

- reset values, access rules and every PSLVERR case of posts and commits;
- a write and a read of one address with no idle clock between them, in both
  orders, on DESC3, CFG2, TEMPLATE, TMAP, IRQ_ENABLE, IRQ_STATUS, CTRL and ID;
- schedules, ``o_sc_last`` and the registered schedule and tone-map reads for
  N = 64, 128 and, in the large build, 512, with 24 TMAP reads by firmware during
  each schedule build (``a_build_in_time`` checks the N + 2 clocks);
- TMAP reads of zero after reset, next to the first tone written in a word, and in
  an access whose setup phase is the last reset clock of a reset in mid-traffic;
- DONE, TIMEOUT and TIMEOUT with cause NO_TIMING records, in queue order;
- a commit ordered against queued descriptors, with the bank swap at the first
  marked descriptor;
- random TREADY backpressure, a full stall, and the OVERFLOW abort;
- a firmware abort after windows 5 and 6 of a 256-QAM burst at N = 128 have
  ended, with symbols 0 to 4 in the stalled buffer (symbol 5 is dropped for room,
  and symbol 6, requested once the stream has drained, is dropped too);
- flush, firmware abort, a gain step, saturation and the watchdog in mid-burst,
  each admitting exactly the symbols whose windows end before the cut;
- gain steps between the timing point and the timing report at t0 + 2, t0 - 4
  (both ABORTED) and t0 - 5, t0 - 12 (both DONE), where t0 is the timing point;
- a preamble inside the last data window (TRUNCATED), one right after it (DONE),
  and a rejected trigger inside the last data window (DONE);
- data windows whose energy equals the loss threshold exactly, with every
  chain's floor at 0x40 and samples of 0x40 (the burst ends DONE);
- a firmware abort in a clock in which SAMPLE_CNT equals the end C of a data
  window that arrives afterwards (``o_flush`` follows exactly two clocks after
  the later of SAMPLE_CNT reaching C + 16 and the answer to the earlier window's
  request, before the request of the window that ends at C);
- the arm as det takes it, two clocks after the first beat of each sample time,
  with every trigger of the detector model checked to fall on an armed sample
  time: no arm for a chance trigger two samples before the next burst's window
  (that burst is then taken), the arm from window_start + 32 exactly, the arm of a
  window without a burst exactly from window_start + 32 to window_start +
  window_len + 31, and a trigger of that last sample time that arrives
  NUM_CHAINS + 7 clocks after its first beat, with ``o_det_arm`` already low,
  taken and the burst DONE;
- a second trigger in the clock of a qualification, which is ignored while
  ``o_hold`` stays high in every clock from the taken trigger to the timing
  point;
- a carrier-loop trim with every admitted data symbol, and a burst whose last
  trim arrives after the next burst in the other slot has qualified and sent its
  fine estimate, with a cfo correction report of the first slot in between (each
  DONE record holds its own estimate plus its own trims);
- the whole-burst noise of a DONE burst arriving 2,000 clocks after its EVM (the
  record waits for it, and ``o_iq_freeze`` falls exactly two clocks after the
  EVM), the same with a firmware abort during the wait (the record stays DONE),
  the noise never arriving (the record follows W sample times after the EVM
  with zero noise), and the noise arriving at a burst aborted after its last
  window (taken, record noise zero);
- a firmware abort and a flush in acquisition with the stream stalled (``o_hold``
  falls in the clock after the CTRL write, ``o_iq_freeze`` in the clock in which
  SAMPLE_CNT reaches C + 16, and both stay low until the record is accepted);
- STATUS.seq in every clock while the head passes from a burst's timing point to
  a queued descriptor and from a TIMEOUT to the next head (never IDLE);
- saturated samples before the timing report at T + 5 to T + 13 (SATURATED at T),
  at T - 1 to T + 7 and at T - 9 to T - 1 (both DONE), and five before the report
  with four after it before the first window (SATURATED at the ninth);
- a timing report at T + N + cp + 40 with nine saturated samples at T + 5 to
  T + 13 (DONE, because they lie more than a symbol period back) and at T + 45 to
  T + 53 (SATURATED at T);
- an abort with burst A in its data in one slot, its last symbol's request held
  back, burst A2 in acquisition in the other slot and the next descriptor's window
  open: the head is armed exactly five clocks after SAMPLE_CNT reaches C + 16,
  while A's record still waits, and the records follow in queue order
  (``ctl_abort_to_arm_samples``, 17 in both builds);
- timing withdrawals before any data window (TIMEOUT NO_TIMING at the window's
  last sample, no LLR, one flush, and the next head received in the other slot
  with STATUS.seq unchanged in WAIT), after data window 1 (two symbols
  delivered), in the clock in which data window 2 arrives (three delivered), in
  the clock of a firmware abort and of a flush (ABORTED stands), in the clock of
  the next burst's qualification (TIMEOUT, not TRUNCATED, and the next burst
  DONE), in the clock in which the stream accepts the other slot's record, and
  after a firmware abort but before its flush (the ABORTED record and its cut
  stand), with CNT_REJECT, CNT_TIMEOUT and CNT_ABORT read afterwards;
- reset in mid-traffic and an APB access in the first clock after reset.

Its estimation model sends the whole-burst noise of every burst whose last data
window was emitted, (NUM_CHAINS + 1)·N + 65 clocks after that window unless the
slot has been flushed, and every DONE record is expected to carry it. With the
stream idle, the record of a DONE burst whose noise came late is offered 2 clocks
after the pulse in both builds (``ctl_bnoise_to_record_clocks``).

In the event tests the testbench decides every symbol request itself, from the time
of the request against the injected event and the window end against the preamble,
and then expects the admitted symbols' beats and the record.

The signal-loss cases transmit a burst at a fixed energy through the sample
stream, stop it in the middle of a data symbol (or, in the third case, drop it
to a level above the floor term and below the qualification-energy term) and
expect TRUNCATED with cause LOST, the first sample time of the first window whose energy stretch holds no
signal, the symbols before it delivered and a matching LLR count.

``make test TEST=regs`` checks every constant of the software header against
``fgr_regs_pkg`` and ``fgr_pkg`` through DPI-C.

ADC and tone-buffer overruns and the front watchdog (a trigger or a timing search
that never resolves) are implemented but have no unit test yet.
