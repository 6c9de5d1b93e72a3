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
