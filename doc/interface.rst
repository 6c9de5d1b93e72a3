Interface
=========

This document gives everything that is seen at the ports and registers of
``fgr_top``. A testbench written from it alone must be able to predict every beat
on the output stream.

Air interface
-------------

A burst is a short training field (STF), n_train long training symbols (LTF) and
n_sym data symbols. N = 2^fft_log2 and every LTF and data symbol carries a cp-sample
cyclic prefix. Tone k (0 to N-1) is the k-th output of an N-point DFT, so tones
above N/2 are negative frequencies.

Short training
~~~~~~~~~~~~~~

The STF is a 16-sample sequence repeated ``stf_reps`` times without a prefix. It is
the 16-point inverse DFT of S(k), scaled to the same average power as the data
symbols:

======  =====  =====  =====  =====  =====  =====  =====  =====
k       0      1      2      3      4      5      6      7
S(k)    0      -1-j   -1-j   1+j    1+j    1+j    1+j    0
k       8      9      10     11     12     13     14     15
S(k)    0      0      1+j    -1-j   1+j    -1-j   -1-j   1+j
======  =====  =====  =====  =====  =====  =====  =====  =====

Bins 0, 7, 8 and 9 are empty, so a shift of one bin (1.25 MHz) moves energy into
them. The receiver uses this to resolve the CFO ambiguity at ±625 kHz.

Long training
~~~~~~~~~~~~~

Every non-null tone has a training value v(k) from {+1, -1, +j, -j} in the tone
map. Training symbol t (0 to n_train-1) carries v(k) on tones 0 to N/2 and
(-1)^t·v(k) on tones N/2+1 to N-1. Null tones carry nothing. The 64-tap
fine-timing template loaded by firmware is the start of the body of training
symbol 0, each tap quantized to (±1 ±j) by the signs of its real and imaginary
parts.

Data
~~~~

Data tones carry Gray square QAM, pilot tones carry their tone-map value in every
data symbol and null tones carry nothing. Constellations are normalized to unit
average energy (1/√2, 1/√10, 1/√42 and 1/√170 for QPSK to 256-QAM).

Bits are mapped per axis. With b bits on an axis (b = 1 for BPSK on I alone, b/2 of
the tone's bits per axis otherwise), the first bit is the sign (0 for positive)
and the remaining b-1 bits are the Gray code g = m XOR (m >> 1) of the magnitude
index m, where the level is 2m+1, most significant bit first. The tone's bits are
the I axis's bits followed by the Q axis's bits.

Numerology and tone map
~~~~~~~~~~~~~~~~~~~~~~~

==============  ==============================================
field           legal values
==============  ==============================================
fft_log2        6 to FFT_LOG2_MAX
cp              8 to N/4
chain_mask      any non-zero mask of the build's chains
stf_reps        8 to 16
null tones      at least 4, DC and N/2 counted when null
==============  ==============================================

Output stream
-------------

The output is a 64-bit AXI4-Stream. ``o_tuser`` marks status-record beats and
``o_tlast`` ends every record, so each descriptor's LLRs and record form one
packet. A burst's LLR beats precede its record.

LLR beats
~~~~~~~~~

There is one beat per data tone. Within a symbol the data tones follow the pair
schedule: entries in schedule order, and within a pair entry tone k before tone
N-k. The schedule lists the entries that hold a pilot first, then the others, each
group in ascending k, with DC as k = 0 and N/2 as k = N/2. Entries with no data
tone produce no beat.

=========  ===================================================================
bits       field
=========  ===================================================================
6j+5:6j    LLR of bit j of the tone (j = 0 to 7), two's complement, positive
           when the bit is more likely 0; zero above the tone's bit count
56:48      tone index
63:57      zero
=========  ===================================================================

Status records
~~~~~~~~~~~~~~

Every record is REC_BEATS = 8 beats with ``o_tuser`` set, the last with
``o_tlast``. The layout is given with the register map below.

Ports
-----

The block has one clock and one synchronous active-low reset. Every input is
sampled on the rising edge of ``i_clk`` and every output changes after it. C is
NUM_CHAINS, four in the large build and one in the small build, and the two
builds have the same ports otherwise.

=================  =========  ===========  =====================================================
port               direction  width        function
=================  =========  ===========  =====================================================
``i_clk``          in         1            80 MHz clock
``i_rst_n``        in         1            synchronous reset, active low
``i_psel``         in         1            APB4 select
``i_penable``      in         1            APB4 enable, high in the access phase
``i_pwrite``       in         1            APB4 write
``i_paddr``        in         12           APB4 byte address
``i_pwdata``       in         32           APB4 write data
``i_pstrb``        in         4            APB4 byte strobes
``i_pprot``        in         3            APB4 protection, ignored
``o_pready``       out        1            APB4 ready, high except in reset
``o_prdata``       out        32           APB4 read data, zero outside a read access phase
``o_pslverr``      out        1            APB4 error, only in an access phase
``i_adc_stb``      in         C            per-chain sample strobe, one per 50 ns
``i_adc_i``        in         C × 12       per-chain I sample, two's complement
``i_adc_q``        in         C × 12       per-chain Q sample, two's complement
``i_agc_gain``     in         C × 7        per-chain AGC gain from the RF
``o_agc_hold``     out        1            asks the AGC to hold its gain during a burst
``o_tvalid``       out        1            AXI4-Stream valid
``i_tready``       in         1            AXI4-Stream ready
``o_tdata``        out        64           AXI4-Stream data
``o_tuser``        out        1            set on status-record beats
``o_tlast``        out        1            set on the last beat of a record
``o_irq``          out        1            interrupt, level, active high
=================  =========  ===========  =====================================================

Chain c of the per-chain ports is bits ``c·12+11:c·12`` (``c·7+6:c·7`` for the
gain). The stream has no TKEEP, TSTRB, TID or TDEST, and every beat is a full
64-bit word.

Registers
---------

Firmware reaches the registers over APB4. Every access is a 32-bit word at a
word-aligned address and completes with no wait state. An access is refused with
``o_pslverr`` when its address is not mapped, when it writes a read-only register,
or for the register-specific reasons given below. A refused access changes
nothing, except that a refused post or commit increments ``CNT_REFUSED`` and sets
the ``refused`` interrupt.

Writes honour ``i_pstrb``. A byte whose strobe is low keeps its value in a
read-write register and counts as zero in CTRL and IRQ_STATUS. A write to PUSH
posts whatever its data and strobes. Reads of write-only registers return zero
without an error. Unused bits read as zero and are ignored on writes.

Read data is taken in the setup phase and returned from a register in the access
phase, so ``o_prdata`` and ``o_pslverr`` have no path from the APB inputs. A write
is decoded in its setup phase as well, and its address, direction, data and
strobes are held in flops for the access phase, so no APB input reaches the
sequencer in the clock of the write. ``i_paddr``, ``i_pwrite``, ``i_pwdata`` and
``i_pstrb`` must therefore be stable from the setup phase on, as APB4 requires, and
an access phase is taken as the one that follows a setup phase. The rules for
firmware and for a testbench are:

- A read returns the value that the register holds in its setup phase, one clock
  before the access phase. STATUS, SAMPLE_CNT, QSTAT, IRQ_STATUS, the counters and
  the CHAIN registers can therefore show a value one clock older than the access
  phase.
- CFG, TEMPLATE and TMAP are read from the bank that is inactive in the access
  phase, also when the banks swap in the setup clock.
- A write takes effect at the end of its access phase. A read whose setup phase
  follows that access phase at once returns the written value, and a read just
  before a write returns the old value.
- No register changes when it is read.
- PSLVERR of a read depends on the address only. PSLVERR of a write, and whether it
  acts, are decided from the state in its access phase.

CFG0 to CFG5, TEMPLATE0 to TEMPLATE3 and the tone map exist twice, as two banks.
The datapath uses the active bank. Firmware reads and writes the inactive bank,
and a commit makes it active for the descriptors posted after the commit (see
Banks and commit below).

Register map
~~~~~~~~~~~~

=======  ===============  ======  ==============  ===============================================
offset   register         access  reset           content
=======  ===============  ======  ==============  ===============================================
0x000    ID               RO      see below       magic, version, build
0x004    CTRL             WO      0               commit, abort, flush, clear counters
0x008    STATUS           RO      0               commit pending, bank, busy, hold, sequencer
0x00C    SAMPLE_CNT       RO      0               sample counter
0x010    CFG0             RW      0x000A_1106     numerology, chains, STF repetitions
0x014    CFG1             RW      0x1060_1030     detection, blanking
0x018    CFG2             RW      0x0CFC_0008     saturation limit, image CFO limit, first path
0x01C    CFG3             RW      0x0284_0820     first path, backoff, LMS, smoothing
0x020    CFG4             RW      0x0400_0084     IQ corrector, DC tracker, watchdog
0x024    CFG5             RW      0x0003_0362     carrier loop, drift, slip
0x030    TEMPLATE0..3     RW      0               fine-timing template, 16 taps per word
0x040    DESC0            RW      0               window_start
0x044    DESC1            RW      0               window_len
0x048    DESC2            RW      0               mod, n_train, n_sym
0x04C    DESC3            RW      0               tag
0x050    PUSH             WO      0               posts DESC0..DESC3 to the queue
0x054    QSTAT            RO      0x0000_0020     queue count, full, empty
0x060    IRQ_STATUS       W1C     0               interrupt status
0x064    IRQ_ENABLE       RW      0               interrupt enable
0x070    CNT_REFUSED      RO      0               refused posts and commits
0x074    CNT_ADC_OVR      RO      0               clocks with an ADC alignment FIFO overrun
0x078    CNT_BUF_OVR      RO      0               FFT tone-buffer overruns
0x07C    CNT_FFT_SAT      RO      0               saturated FFT outputs
0x080    CNT_TRIG         RO      0               detector triggers
0x084    CNT_REJECT       RO      0               rejected triggers, failed and withdrawn timings
0x088    CNT_TIMEOUT      RO      0               TIMEOUT records sent
0x08C    CNT_ABORT        RO      0               ABORTED records sent
0x0C0    CHAIN_W(c)       RO      0               IQ corrector w of chain c, at 0x0C0 + 8·c
0x0C4    CHAIN_NF(c)      RO      0               detector noise floor of chain c, at 0x0C4 + 8·c
0x800    TMAP(t)          RW      0               tone-map entry of tone t, at 0x800 + 4·t
=======  ===============  ======  ==============  ===============================================

The CHAIN registers exist for c = 0 to 3 in both builds and read zero for chains
at or above NUM_CHAINS. TMAP exists for t = 0 to 2^FFT_LOG2_MAX - 1, so the small
build maps 0x800 to 0x9FC only. The counters are 32 bits, saturate at 2^32 - 1
and are cleared together by CTRL.clr_cnt.

ID
~~

=======  =============  =====================================
bits     field          value
=======  =============  =====================================
2:0      chains         NUM_CHAINS
7:4      fft_log2_max   FFT_LOG2_MAX
15:8     version        0x01
31:16    magic          0x4647
=======  =============  =====================================

ID reads 0x4647_0194 in the large build and 0x4647_0171 in the small build.

CTRL
~~~~

A 1 requests the action, a 0 does nothing, and CTRL reads as zero.

=====  ========  ==================================================================
bit    field     action
=====  ========  ==================================================================
0      commit    makes the inactive bank the pending configuration
1      abort     ends every burst in flight as ABORTED with cause FW_ABORT
2      flush     ends every queued descriptor as ABORTED with cause FLUSH
3      clr_cnt   clears the eight counters
=====  ========  ==================================================================

A write that sets ``commit`` is refused while a commit is pending, and when the
inactive bank is illegal. The bank is legal when all of these hold, with
N = 2^fft_log2:

- fft_log2 from 6 to FFT_LOG2_MAX;
- cp from 8 to N/4;
- chain_mask non-zero, with no bit at or above NUM_CHAINS;
- stf_reps from 8 to 16;
- watchdog non-zero;
- at least MIN_NULL_TONES = 4 null tones among tones 0 to N-1, DC and N/2
  included;
- at least one data tone among tones 0 to N-1.

When the commit is refused, the other bits of the same write take no effect
either.

STATUS
~~~~~~

=====  ===========  ==========================================================
bits   field        meaning
=====  ===========  ==========================================================
0      commit_pend  a commit was accepted and the banks have not swapped yet
1      bank         the active bank
2      busy         the queue is not empty
3      hold         ``o_agc_hold`` is requested
7:4    seq          state of the descriptor at the head of the sequencer
9:8    slot_busy    one bit per burst slot holding a burst or its record
=====  ===========  ==========================================================

======  =======  =========================================================
seq     state    meaning
======  =======  =========================================================
0       IDLE     no descriptor waits to be received
1       SWAP     the descriptor needs the committed bank
2       WAIT     its window has not opened, or no burst slot is free
3       SEARCH   the window is open and a detection is searched for, or for
                 one clock the window closed before the head could search
4       GRACE    the window has closed and a trigger from its last sample
                 times can still arrive
5       ACQ      a detection was accepted and fine timing is searched
======  =======  =========================================================

In the clock in which the sequencer takes up a new head, seq already shows SWAP
or WAIT, so it reads IDLE only while no descriptor waits.

Configuration
~~~~~~~~~~~~~

The fields below are written to the inactive bank and take effect at the bank
swap. Fixed-point formats are those of the units that use them.

========  =====  ===============  =============================================
register  bits   field            meaning
========  =====  ===============  =============================================
CFG0      3:0    fft_log2         N = 2^fft_log2
CFG0      11:4   cp               cyclic prefix, samples
CFG0      15:12  chain_mask       enabled chains
CFG0      20:16  stf_reps         STF repetitions
CFG1      7:0    det_thresh       trigger ratio, u4.4
CFG1      15:8   det_plateau      samples above threshold to qualify
CFG1      23:16  det_cw           weight of the lag-8 CW term, u1.7
CFG1      31:24  blank_len        samples blanked after a gain step
CFG2      7:0    sat_limit        saturated samples allowed per symbol
CFG2      23:8   img_cfo_limit    image columns off when the training LS system's
                                  D is below img_cfo_limit/2^16 of its value at
                                  zero CFO, at least 0x1000
CFG2      27:24  fp_frac          first-path fraction of the peak, u0.4
CFG3      5:0    fp_window        first-path search, samples before the peak
CFG3      13:8   backoff          window backoff into the prefix, samples
CFG3      19:16  lms_mu           LMS step 2^-lms_mu, 0 turns the LMS off
CFG3      23:20  lms_leak         LMS leakage 2^-lms_leak, 0 for none
CFG3      26:24  smooth           smoothing half-width, pairs
CFG4      3:0    iq_mu            IQ corrector step 2^-(iq_mu+8)
CFG4      7:4    dc_shift         DC tracker time constant 2^dc_shift samples,
                                  held during bursts
CFG4      31:16  watchdog         sequencer bound, units of 16 sample times
CFG5      3:0    loop_kp          carrier loop proportional gain 2^-loop_kp
CFG5      7:4    loop_ki          carrier loop integral gain 2^-loop_ki
CFG5      11:8   drift_shift      drift filter 2^-drift_shift per symbol
CFG5      16     loop_en          carrier loop corrections reach the NCO
CFG5      17     slip_en          drift slips the symbol windows
========  =====  ===============  =============================================

img_cfo_limit must not be set below 0x1000, the lowest value at which the image
tests were run (``make test TEST=iq_cfo`` and ``TEST=iq_cfo_wide``, see the
estimation section). With 0 or a value near it the image columns stay on at every
CFO, also where the image lies far off its mirror tone or the training's LS system
is nearly singular, and such bursts come out as noise with DONE. The commit does not check
this field, so the limit is firmware's to keep.

TEMPLATE word w holds taps 16·w to 16·w+15. Tap t of the word is at bits 2t
(real part negative) and 2t+1 (imaginary part negative), and the tap value is
(±1 ±j).

TMAP
~~~~

=====  =====  =============================================================
bits   field  meaning
=====  =====  =============================================================
1:0    kind   0 null, 1 data, 2 pilot
3:2    pilot  pilot value: 0 is +1, 1 is -1, 2 is +j, 3 is -j
5:4    ltf    long-training value, same code
=====  =====  =============================================================

A write with kind = 3 in a strobed byte 0 is refused. Writes to the tone map, CFG
and TEMPLATE are refused while a commit is pending.

Interrupts
~~~~~~~~~~

IRQ_STATUS bits are set by their events and cleared by writing 1. An event in the
same clock as the clearing write leaves its bit set. ``o_irq`` is high while any
bit of IRQ_STATUS & IRQ_ENABLE is set.

=====  ========  ===========================================================
bit    name      set when
=====  ========  ===========================================================
0      record    the last beat of a status record is accepted by the stream
1      refused   a post or a commit is refused
2      adc_ovr   an ADC alignment FIFO overruns (``CNT_ADC_OVR``)
3      buf_ovr   a tone-buffer half is still owned at hand-over (``CNT_BUF_OVR``)
4      fft_sat   an FFT output saturates (``CNT_FFT_SAT``)
5      commit    the banks swap
6      empty     the queue count falls to zero, in the clock after the
                 acceptance that empties the queue (the first clock in
                 which QSTAT.count reads zero)
=====  ========  ===========================================================

Chain readback
~~~~~~~~~~~~~~

CHAIN_W(c) holds the applied IQ corrector coefficient of chain c, real part in
bits 31:16 and imaginary part in bits 15:0, both signed Q1.15. CHAIN_NF(c) holds the
detector's noise floor of chain c in bits 15:0. Both follow the units' outputs
with one clock of delay.

Sample counter
~~~~~~~~~~~~~~

Every ADC sample time is issued by the front end exactly once and numbered in
order from 0 after reset, so sample time n is the n-th sample period that the
chains strobed. SAMPLE_CNT shows the number of the latest sample time that has
reached fgr_ctl. Window starts, record sample indexes and the watchdog all use
this numbering.

A bank swap never changes the count, also when it changes chain_mask. The new
mask applies from the first sample time whose first beat fe issues in or after
the clock after the swap, and no sample time is dropped or repeated.
A chain enabled by the swap contributes its own sample of that sample time when
its strobe comes no later in the four-clock period than its beat. A chain whose
strobe comes later carries the previous period's sample from then on, until the
next reset. A chain disabled by the swap contributes zero samples from then on.
This relies on every chain of the build strobing in step with the others, enabled
or not.

DC hold
~~~~~~~

The front end holds every chain's DC estimate through each burst, so that the
tracker does not notch the tone that the derotator moves to minus the CFO. A
chain's sample time is held when ``o_agc_hold`` is high in the clock after fe
issues its beat, and the tracker resumes from the held value after the hold.
At the first held sample the estimate goes back to a copy taken 65 to 128
sample times earlier, so the start of the short training is not in it. The
front-end datapath section gives the rule bit-exactly and the tolerance between
the whole-burst noise of a DONE record and the burst's training noise.

Banks and commit
~~~~~~~~~~~~~~~~

We keep two banks so that firmware can prepare the next configuration while
bursts are received with the current one. A commit does three things:

- it checks the inactive bank as listed under CTRL;
- it builds the inactive bank's pair schedule in the N + 2 clocks that follow
  the commit's access phase;
- it marks every descriptor posted after it with the new configuration.

The banks swap in one clock when a marked descriptor reaches the head of the
sequencer, the schedule is built, no burst slot is busy and every earlier burst's
record has been accepted by the stream, also a record that its slot has handed
over to the queue (see the slot rule under Bursts and errors). The swap takes the
first clock that these conditions allow:

- N + 3 clocks after the commit's access phase at the earliest;
- two clocks after the access phase of a post that makes the marked descriptor
  the head, or after the clock in which the previous head reaches its timing
  point or times out;
- one clock after the acceptance of the last record of an earlier burst.

IRQ_STATUS.commit is set and STATUS.commit_pend clears in that clock. Until then
the inactive bank cannot be written and a second commit is refused. A commit with
no later post stays pending. The swap leaves the sample count as it is (see
Sample counter).

Both banks reset to the CFG reset values, an all-null tone map and a zero
template, so firmware must commit a legal bank before the first post. Descriptors
posted before the first commit are received with the reset configuration, which
has no data tone. Such a burst sends no LLR beat. Each of its data symbols that is
admitted counts as delivered, and it ends DONE without waiting for an EVM, which
its record gives as zero.

The schedule lists one entry per tone pair that holds a pilot or a data tone
(pairs k and N-k for k = 1 to N/2-1, DC and N/2 as single entries). Entries that
hold a pilot come first, then the other non-null entries, each group in ascending
k with DC as k = 0 and N/2 as k = N/2.

Descriptors
-----------

Firmware writes a descriptor into DESC0 to DESC3 and posts it by writing PUSH. The
DESC registers keep their values, so a series of similar descriptors needs only
the changed words written.

========  =====  ============  ==============================================
register  bits   field         meaning
========  =====  ============  ==============================================
DESC0     31:0   window_start  first sample time of the arrival window
DESC1     31:0   window_len    window length in sample times
DESC2     2:0    mod           0 BPSK, 1 QPSK, 2 16-QAM, 3 64-QAM, 4 256-QAM
DESC2     6:4    n_train       long training symbols
DESC2     27:16  n_sym         data symbols
DESC3     15:0   tag           returned in the status record
========  =====  ============  ==============================================

A post is refused, and the descriptor is neither queued nor given a record, when:

- the queue already holds eight descriptors (QSTAT.full);
- n_train is 0 or above 4;
- n_sym is 0;
- mod is above 4;
- window_len is 0.

The window is the sample times from window_start to window_start + window_len - 1,
compared with the sample counter modulo 2^32 as a signed difference, so a window
may lie at most 2^31 - 1 sample times ahead. A window that has already begun opens
at once. A queued descriptor keeps its queue entry until its record's last beat
has been accepted by the stream.

=====  ========  ==============================
bits   field     meaning
=====  ========  ==============================
3:0    count     queued descriptors, 0 to 8
4      full      count is 8
5      empty     count is 0
=====  ========  ==============================

Status records
--------------

Every queued descriptor returns exactly one record, in queue order. A record is
eight beats with ``o_tuser`` set and ``o_tlast`` on the eighth. The LLR beats of a
burst come before its record and after the previous record.

=====  ===========  =====================================================================
beat   bits         field
=====  ===========  =====================================================================
0      15:0         tag
0      18:16        status (``fgr_status_e``)
0      23:20        cause (``fgr_cause_e``)
0      63:32        sample index
1      11:0         symbols delivered
1      18:16        mod of the descriptor
1      22:20        n_train of the descriptor
1      63:32        LLR count
2      31:0         CFO as an NCO increment, sign-extended from 24 bits (DONE)
2      47:32        EVM (DONE)
2      48           image columns were zeroed for this burst (DONE)
3+c    31:0         w of chain c, real part in 31:16, imaginary part in 15:0 (DONE)
3+c    63:32        residual image ratio of chain c, real in 63:48, imaginary in 47:32
                    (DONE)
7      16c+15:16c   whole-burst noise of chain c, scale b in 16c+15:16c+14 and mantissa m
                    in 16c+13:16c, read as m·4^b (DONE)
=====  ===========  =====================================================================

Bits not listed are zero. The fields marked DONE are zero in every other record,
and in a DONE record they are zero for chains outside chain_mask. The symbols
delivered are the data symbols whose LLRs were all sent. The LLR count is the
number of LLRs in the burst's beats, which is always symbols delivered × data
tones × bits per tone. The formats of CFO, EVM, w, ratio and noise are those of
the units that measure them (cfo, demap, fe and est).

The CFO of a DONE record is the burst's own carrier estimate, modulo 2^24:

- the coarse estimate plus the residual of the burst's last fine estimate, as
  cfo reports it after the last training symbol;
- plus the increment trim (dinc) of every carrier-loop correction that
  fgr_pilot sends for the burst, which includes the summed trim of the last
  three data symbols (doc/datapath/pilot.rst, "Release").

Because the loop's integrator J starts at zero in every burst, the trims add up
to J >>> 8 after the burst's last data symbol. The summed trim counts also when
cfo no longer applies it to the NCO, because the next burst has already
qualified or loaded. Every estimate and every correction carries the slot of its
burst, and a burst takes only those of its own slot, so a correction never moves
to another burst. fgr_pilot sends the summed trim before eq releases the data
tones of the last data symbol, so it always reaches ctl before the DONE decision
and never delays the record.

The noise of a DONE record is the noise variance of each chain measured on every
null tone of the burst, in its training and its data symbols. est delivers it
after the burst's last data symbol, and a DONE record is not sent before it has
arrived. Only a DONE record that the watchdog closes first (see Watchdog) carries
zero noise.

=============  ================  =================================================
status         cause             sample index
=============  ================  =================================================
DONE           NONE              last sample time of the last data window
TIMEOUT        NONE              window_start + window_len - 1
TIMEOUT        NO_TIMING         same, after a fine-timing search failed in the
                                 window, or when fine timing withdrew the
                                 burst's timing point
TRUNCATED      PREAMBLE          estimated start of the new preamble
TRUNCATED      LOST              first sample time of the lost data symbol's window
SATURATED      NONE              sample time of the saturated sample over the limit,
                                 or the timing point when the limit was passed
                                 before the timing report
ABORTED        FW_ABORT, FLUSH   sample counter in the clock of the CTRL write
ABORTED        WATCHDOG          sample counter when the watchdog expired
ABORTED        OVERFLOW          sample counter when the symbol found no room
ABORTED        ADC_OVR, BUF_OVR  sample counter at the overrun
ABORTED        GAIN_STEP         sample counter at the gain step
=============  ================  =================================================

The sample counter is the value SAMPLE_CNT shows in that clock.

Bursts and errors
-----------------

The sequencer takes the descriptors in queue order. For the descriptor at its
head it:

1. swaps the banks if the descriptor was posted after a commit;
2. waits until the window has opened and one of the two burst slots is free. A
   head whose window closes while it waits for a slot shows WAIT until a slot is
   free. It then searches for what is left of its grace and times out, unless a
   trigger taken in that time qualifies;
3. searches, with the detector armed only for the sample times whose trigger
   it would take (below);
4. takes a trigger whose estimated start lies inside the window, and on its
   qualification hands the burst to the datapath with the descriptor's plan and
   the estimated start;
5. on the timing point moves on to the next descriptor, while the burst
   continues in its slot until its record. A later withdrawal of that timing
   point ends the burst and leaves the head where it is.

A burst has trained and received data when its last data symbol has been
delivered and its EVM measured, and it then ends as DONE. Two bursts can be in
flight at once, the earlier in the back end and the later in acquisition. Every
other outcome is listed below.

========================================  =========================================
event                                     outcome
========================================  =========================================
window and grace end with no qualified    TIMEOUT, cause NO_TIMING if a timing
detection                                 search failed in the window, else NONE
trigger rejected, or fine timing fails    back in search in the same window, the
                                          detector back in its own search within
                                          64 sample times
fine timing withdraws the timing point    TIMEOUT, cause NO_TIMING, the symbols
of a burst in flight                      whose windows reached ctl before the
                                          withdrawal delivered, the later ones
                                          dropped
qualified preamble of the next burst      TRUNCATED if the estimated start is not
while a burst is in flight                after the last sample of that burst's
                                          last data window, else no effect
data symbol energy below the loss         TRUNCATED, cause LOST, that symbol and
threshold (signal loss)                   the later ones dropped
saturated samples over sat_limit in one   SATURATED, remaining symbols dropped
symbol period
gain step on an enabled chain             ABORTED, cause GAIN_STEP
ADC alignment FIFO overrun                counter, interrupt, ABORTED with cause
                                          ADC_OVR for every burst in flight, and
                                          the chains stay out of step until the
                                          block is reset
tone-buffer overrun                       counter, interrupt, ABORTED with cause
                                          BUF_OVR for every burst in flight
CTRL.abort                                ABORTED, cause FW_ABORT, every burst in
                                          flight
CTRL.flush                                ABORTED, cause FLUSH, every queued
                                          descriptor
watchdog                                  ABORTED, cause WATCHDOG
no room in the LLR buffer for a symbol    ABORTED, cause OVERFLOW
========================================  =========================================

Every chain's ADC must strobe from the clock in which the reset ends. After an
``adc_ovr`` interrupt firmware must reset the block, because the alignment FIFOs
keep their oldest samples and the chains then carry samples up to three sample
periods apart until the next reset. Later bursts then lose EVM and CFO accuracy,
and no register shows it.

Signal loss
~~~~~~~~~~~

We check every data symbol of a burst for signal, so that a burst whose
transmitter stops early ends at once instead of filling the stream with noise.
A symbol counts as lost only when its energy has fallen close to the noise floor
that the detector tracks. A fade of the channel, however deep against the
training, does not end the burst while the symbol stays clear of the noise.
fgr_ctl measures the energy of the front end's output at the end of each data
window and compares it with a threshold taken from the detector's floors at the
burst's own qualification. The arithmetic and the clock of the decision are given
in the control unit's datapath section. In short:

- the energy E of data symbol s sums the squared samples, each component shifted
  right by four bits first, over the 64 sample times of the four complete
  16-sample blocks that end last at or before its window end wend_s, and over the
  chains in chain_mask;
- the threshold Θ is 16 times the sum of the floors of the chains in chain_mask
  (CHAIN_NF units), as they were in the clock of the burst's qualification, and
  it is held for the whole burst;
- the symbol is lost when E < Θ. A floor unit is 16 units of mean |x|² per
  sample and E counts |x|²/256 over 64 sample times, so the rule compares the
  symbol's mean power with four times (6 dB above) the floors' power;
- the floors settle at 0.54 to 0.66 of the noise power, which puts Θ 3.3 to 4.2
  dB above the energy of noise alone. A symbol is therefore lost when the signal
  in its stretch lies less than about 1 to 2 dB above the noise, while noise
  alone passes with a probability below 10^-12 per symbol;
- a lost symbol ends the burst as TRUNCATED with cause LOST and sample index
  wend_s - N + 1, the first sample time of that window;
- the data symbols before it are delivered, and it and every later symbol are
  dropped, so symbols delivered is the number of data symbols before the lost
  one whose LLRs were all sent;
- training windows are not checked.

The check holds nothing in the sequencer. The descriptor at the head keeps its own
window and search, and it searches as soon as its window is open and a burst
slot is free, so with the other slot free the truncated burst delays no
search. The truncated burst stops asking for the AGC hold in the clock after the
decision. Its record is ready once the requests of the symbols before the lost
one have been answered and their beats written, which takes at most two symbol
periods after the decision, or 2·W if a unit drops a symbol without a request
(see Watchdog). Its queue entry is free when the record has been accepted, and
its slot as the slot rule below gives.

Timing withdrawal
~~~~~~~~~~~~~~~~~

Fine timing reports a burst's timing point at its window decision and checks the
point against later correlations afterwards. When the check finds the peak wrong,
it withdraws the point, at most once per burst and at most G sample times after
the report. G is given in the Datapath document ("Fine timing and symbol
windows") and is at most 100. The sequencer has already taken up the next descriptor at the report, and it
keeps it, so the descriptors behind are received as if the burst had ended there.
The withdrawn burst:

- ends as TIMEOUT with cause NO_TIMING and sample index window_start +
  window_len - 1 of its descriptor, unless it has an outcome already;
- has as its cut C the sample counter plus one in the clock in which ctl
  receives the withdrawal. A window reaches ctl only after its last sample, and
  the timing unit emits no window of the burst after that clock, so the data
  symbols whose windows reached ctl up to and including that clock are
  delivered (when they find room) and no later one;
- sends its LLR beats, if any, and its record in queue order, with symbols
  delivered and LLR count as for any other record.

Every failure and every withdrawal that fine timing reports counts in CNT_REJECT,
also one that reaches a burst after its outcome. The record of a withdrawn burst
counts in CNT_TIMEOUT.

The rules below decide the cases where events meet.

- Window membership is decided by the estimated start alone. A trigger is taken
  when its estimated start s satisfies window_start ≤ s ≤ window_start +
  window_len - 1, in modulo-2^32 arithmetic, and ignored otherwise, also when it
  qualifies.
- The detector is armed for sample time n only while the sequencer is in SEARCH
  or GRACE and (n - DET_LAG - window_start) mod 2^32 < window_len, with
  DET_LAG = 32. A trigger at n has the estimated start n - DET_LAG, so every
  trigger that the detector gives has its estimated start in the window and is
  taken, and the detector never spends a qualification on a trigger that the
  sequencer ignores. The
  detector is armed from window_start + 32 to window_start + window_len + 31.
  A flush that ends the search after the detector triggered is the one exception:
  that trigger runs to its outcome in the detector and is ignored.
- After the window's last sample the sequencer keeps searching for DET_LAG + DET_Q =
  80 more sample times (GRACE), whether or not a trigger is pending, so that a
  trigger from the last armed sample time is resolved. TIMEOUT is decided at the
  first sample time after the grace with no trigger pending, so a trigger that is
  pending then is always resolved first.
- While a trigger taken for the head is pending, a data symbol of a burst in flight
  whose window ends at or after the trigger's estimated start does not enter the
  equalizer. If the trigger qualifies, every such symbol is dropped. If it is
  rejected, they go on.
- A burst is TRUNCATED only when the new preamble's estimated start is at or
  before the last sample of its last data window. A burst whose last data window
  ended before the estimated start finishes as DONE, however late its record is.
- Gain steps count from the burst's timing point until its last data window
  reaches the sequencer, about six sample times after the window's last sample,
  on chains in chain_mask. A step just after that window therefore ends a burst
  that has all its symbols as ABORTED GAIN_STEP. The sample time of a step is
  the record's sample index plus 4. A step counts when its sample time is at or
  after the timing point, also when fine timing reports that point only later. Of the steps between the
  qualification and the timing report only the latest is kept, and the burst ends
  at it when it counts. From the report on, the first step ends the burst.
- Saturated samples (``sat`` on an enabled chain's sample) are counted from the
  timing point until the last data window reaches the sequencer. The count
  restarts in the clock in which each symbol window reaches the sequencer, about
  six sample times after the window's last sample, so a saturated sample counts
  toward the last window that arrived before it. The sample that makes the count
  exceed sat_limit ends the burst, also when it comes just after the last window
  and the burst has all its symbols. The samples from the timing point T up to
  the clock of its report are counted in the clock after the report. The count
  covers at most one symbol period, so it starts at T or at N + cp - 1 sample
  times before SAMPLE_CNT of the report's clock, whichever is later, and never
  more than 254 sample times before it. When more than
  sat_limit of them are found, the burst ends SATURATED with T as its sample
  index and cut, and otherwise they stay in the count.
- Every outcome other than DONE has a cut sample C. A data symbol whose window
  ends before C (``$signed(wend_s - C) < 0``) is delivered, however late its
  request reaches the controller, if the request finds room in the LLR buffer.
  Without room it is dropped, the burst keeps its first outcome, and C moves to
  that symbol's window end, so every later symbol is dropped too and the
  delivered symbols stay consecutive. This also holds when the first outcome is
  decided in the clock of the drop and its cut lies after that window end. Every
  data symbol whose window ends at or after C is dropped. C is the record's sample index, with four exceptions: for
  GAIN_STEP it is the step's sample time (the index plus 4), for OVERFLOW it is
  the window end of the symbol that found no room, for a withdrawal it is the
  sample counter plus one when ctl receives it, and a burst closed by the
  watchdog (below) delivers only the symbols whose LLRs were all sent by then.
  A move of C by a later drop does not change the record's sample index. The record
  is ready once SAMPLE_CNT has reached C + 16, every request of a symbol before C
  has been answered and their beats are written.
- A data symbol that has entered the equalizer is always finished and counted, so
  the stream stops only at symbol boundaries. Any symbol that entered it before the
  outcome ended before C.
- A burst holds its queue entry until its record has been accepted. It holds its
  slot until then as well, with one exception. A burst that has ended other than
  DONE, whose record is ready and none of whose LLR beats remain in the buffer,
  hands its record to its queue entry and frees its slot. The slot is free four
  clocks after the record is ready when no symbol request of the burst is
  outstanding, and a head that waits for a slot searches from the next clock. The
  record keeps its place in queue order. After an abort with both slots busy and
  the later burst still in acquisition, the next head therefore searches from
  five clocks after the sample counter reaches C + 16.
- A data symbol enters the equalizer only with room for all of its LLR beats
  (its data tones) reserved in the 512-beat LLR buffer. When the room is missing
  the symbol is dropped and the burst ends as ABORTED with cause OVERFLOW.
- Signal loss of data symbol s is decided after every event of sample times up to
  wend_s + 16, so a saturation or gain step in those sample times stands over it.
- When several outcomes are decided for one burst in the same clock, the first in
  this order stands: DONE, FLUSH, FW_ABORT, TIMEOUT (NO_TIMING, a
  withdrawal), ADC_OVR, BUF_OVR, TRUNCATED
  (PREAMBLE), TRUNCATED (LOST), SATURATED, GAIN_STEP, OVERFLOW, WATCHDOG. An
  outcome decided earlier is never replaced.

Watchdog
~~~~~~~~

The watchdog period W is CFG4.watchdog × 16 sample times of the active bank. Every
state that waits for another unit restarts its own watchdog count at each event
it receives:

- a pending trigger that W passes without qualification or rejection counts as
  rejected, without counting in CNT_REJECT;
- an accepted detection that W passes without a timing point or a timing failure
  counts as a timing failure, without counting in CNT_REJECT;
- a burst in flight that W passes without its timing point, a window, an answered
  symbol request, an LLR beat or its EVM ends as ABORTED with cause WATCHDOG;
- a burst whose end is decided and that W passes with symbols still in the
  equalizer is closed, and its record is sent with the symbols delivered so far;
- a DONE burst that W passes after its last event without its whole-burst noise
  sends its record with zero noise in every chain.

A running burst's count restarts in the clock of each of these events and
advances with every later beat that has ``last`` set on the front end's stream,
that is, once per sample time. The burst expires at the W-th such beat. With S
the SAMPLE_CNT of the event's clock, that is the last beat of sample time S + W
when the last beat of S came in or before that clock, and of S + W - 1 when it
comes later.

The sequencer is therefore back in search for its head within W + 64 sample times
of any event that fails to arrive, and a burst in flight has its record ready
within 2·W sample times of its last event. Sending the record then depends only on
``i_tready``. After any end of a burst the sequencer is back in SEARCH at most three
clocks after the first clock in which the next head's window is open and a slot is
free (both slots, and the new schedule built, when the head needs a bank swap), and
``make formal`` proves this bound together with the W bounds and the 2·W bound
above.

Reset
-----

Reset is one synchronous, active-low input for the whole block, so there is no
partial reset. While ``i_rst_n`` is low:

- ``o_pready`` is low, so no APB transfer completes, and ``o_prdata`` and
  ``o_pslverr`` are zero;
- ``o_tvalid`` is low, so no stream beat is offered, and ``o_tuser``, ``o_tlast``
  and ``o_tdata`` are zero;
- ADC strobes are ignored and the AGC gain inputs are not compared;
- ``o_irq`` and ``o_agc_hold`` are low.

Reset empties the queue and the LLR buffer, drops every burst in flight without a
record, clears the counters, IRQ_STATUS and IRQ_ENABLE, returns both banks to
their reset values with bank 0 active and no commit pending, and restarts the
sample counter. Descriptors queued before reset are lost and return no record.

In the first clock with ``i_rst_n`` high every register holds its reset value and
``o_pready`` is high, so an APB access whose access phase falls in that clock
completes at once. A read whose setup phase was in reset returns the reset value
of its register. An ADC strobe in that clock is taken.

Concurrent requests
-------------------

The APB port takes one access at a time, so two firmware requests are always
ordered by their access phases. The table gives the outcome wherever a request
meets another request or an internal event on the same state in the same clock.

=========================================  ===================================================
requests                                   outcome
=========================================  ===================================================
post and flush                             a post in any access after the flush write is a
                                           new descriptor and is received normally, behind
                                           the flushed records
post and record accepted, queue full       the post is refused, because fullness is taken at
                                           the start of the clock
commit and post                            a post in any access after the commit is marked
                                           with the new configuration, earlier posts keep
                                           the old one
commit, abort and flush in one CTRL write  all three act, and the commit stays pending until
                                           a descriptor posted after it reaches the head
table write and bank swap                  the write is refused, because a commit is pending
                                           in the clock of the swap; from the next clock the
                                           new inactive bank can be written
abort and completion                       a burst whose DONE is decided in the same clock
                                           as the abort stays DONE
flush and completion                       same as abort
trigger and window end                     order is free: membership depends on the
                                           estimated start only
qualification and window end               a trigger taken for the window is resolved before
                                           TIMEOUT can be decided
symbol request and pending trigger         the answer waits for the qualification or
                                           rejection, if the symbol's window ends at or
                                           after the estimated start
gain step or saturation and abort          the first outcome in the priority order stands
timing withdrawal and abort or flush       the abort or flush stands, with its own cause
                                           and cut
timing withdrawal and DONE                 DONE stands
timing withdrawal after another outcome    the earlier outcome, its cut and its record
                                           stand
timing withdrawal and a data window of     the window has reached ctl before the cut, so
the same burst                             its symbol is delivered when it finds room
timing withdrawal and qualification of     both act: the next burst starts in the other
the next burst                             slot, and the withdrawn burst ends as TIMEOUT
                                           NO_TIMING (not TRUNCATED) with the cut of a
                                           withdrawal
timing withdrawal and the other slot's     both act: the other slot's record is sent or
record                                     handed over as without the withdrawal
record ready and a slot waited for         the slot is handed over and freed even when the
                                           record waits behind an earlier one, except for
                                           DONE and for a record with beats in the buffer
counter clear and counter event            the clear wins, the event is lost
IRQ_STATUS clear and interrupt event       the event wins, the bit stays set
read and event in the read's setup clock   the read shows the value before the event,
                                           which the next read shows
read and bank swap in its setup clock      the read sees the bank that is inactive after
                                           the swap
LLR beat written and read on one entry     a beat is read at the earliest in the clock
                                           after it is written, so the two never meet
=========================================  ===================================================
