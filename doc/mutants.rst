Mutation run
============

We plant one-line faults in the RTL and check that the unit tests find them. Every
mutant is a deliberate test bug. It is applied to a copy of the repository under
``build/mutants/<id>/`` and never to the product, and no switch or define in the RTL
turns one on. The mutants live in ``dv/mutants/table.tsv``, one row each with the
file, the recorded line number, the old and new text of the line, the unit test that
must catch it and the outcome of its run.

The draw
--------

``dv/mutants/draw.sh`` lists the candidate lines, splits them into control and
datapath lines and draws 15 of each with ``shuf``. The random source is the committed
file ``dv/mutants/random_source.bin`` (4096 bytes of SHA-256 over a counter, rebuilt the same
way by the script if it is missing), so the draw can be repeated on the tree it was
made from. The first draw was made once. A later draw only appends rows, with new ids, and
never takes a line whose text is already in the table. ``-f FILE``, given once per file,
limits a draw to the named files of ``rtl/``.

A candidate is a line of ``rtl/`` that holds an operator from the list below. These
are left out:

- ``rtl/pkg`` and the SRAM macro models in ``rtl/lib/sram``;
- generated constant tables (the FFT twiddle table);
- comments, module port lists, declarations, loop headers and instance parameters;
- everything inside ``ifndef SYNTHESIS``, which holds the assertions;
- generate conditions on parameters alone;
- the reset test ``if (!i_rst_n)`` itself, because holding a unit in reset is seen by
  every test and tells us nothing.

A line is control when it is in ``rtl/ctl``, when it is an ``if`` or ``case``
condition, or when it assigns a signal whose name contains state, cnt, count, vld,
valid, ready, rdy, ptr, busy, done, pend, first, last, start, flag, sel, ``_en`` or
``_we``. Every other candidate is datapath. A statement that spans lines is classed by
the signal it assigns.

Operators
---------

The fault of a drawn line is the first operator of this list that the line holds,
applied at its first place on the line. The target of an assignment is never changed,
only its value and conditions, and a nonblocking ``<=`` is never taken for a
comparison.

=====  ==========  ===========
order  old         new
=====  ==========  ===========
1      ``==``      ``!=``
2      ``!=``      ``==``
3      ``<``       ``<=``
4      ``<=``      ``<``
5      ``>``       ``>=``
6      ``>=``      ``>``
7      ``&&``      ``||``
8      ``||``      ``&&``
9      ``+``       ``-``
10     ``-``       ``+``
11     ``1'b1``    ``1'b0``
12     ``1'b0``    ``1'b1``
13     ``~``       removed
14     ``!``       removed
=====  ==========  ===========

Longer operators are not matched by a shorter one (``<<``, ``>>``, ``++``, ``+:``,
``-:``, ``===`` and ``!==`` stay as they are), and constant index or width arithmetic
such as ``[WIDTH-1:0]`` or ``(W + 1)'(x)`` is not mutated.

Running a mutant
----------------

``dv/mutants/run.sh`` copies ``rtl/``, ``dv/``, ``syn/`` and the Makefile into
``build/mutants/<id>/`` and looks for the old text as a whole line of the file,
ignoring indentation. Other work moves lines, so the recorded line number is only a
hint. If the text is found once the change is made there, if it is found several
times the place nearest the recorded line is used, and if it is not found the row is
marked ``line-gone``. The script then runs
``make test BUILD=large TEST=<test> OUT=build/mutants/<id>/out`` in the copy and writes
the outcome into the status column. A test written as ``<test>:<build>`` runs in that
build instead, for a line that only one build elaborates or a bench whose large build
takes long to compile.

An equivalent mutant survives every test, so such a row is decided by a proof
instead. There are two kinds of proof script.

- ``dv/mutants/sec/<id>.sec`` is read by ``dv/mutants/sec.py``. It names the unit, its
  sources and parameters, the registers that may differ (``free``), and the assertions
  that keep them harmless. The script flattens the original and the mutated unit, maps
  their memories to registers and brings every register out as a port. Both copies
  start from the state one reset clock leaves, and only the register bits that no
  reset sets are assumed equal at the start. The reset stays an input shared by both
  copies, so a reset in mid-run and the outputs during a reset are compared as well.
  A miter asserts in every clock, the first included, that each output and each
  register other than the free ones agree, together with the row's own assertions,
  and sby proves the miter by k-induction (smtbmc, or ABC where the row names it). A
  passing proof counts only when a cover run then finds a run of depth + 1 clocks that
  meets every assumption. An ``assume`` line may state an input rule of the documents
  and may read the original copy but never the mutated one, and an ``invariant`` line
  limits the start values of registers without a reset. The row's note below names
  each of them.
- ``dv/mutants/eqy/<id>.eqy`` is an eqy script. It names the original tree ``@GOLD@``
  and the mutated copy ``@GATE@``. run.sh fills both in and runs
  ``eqy -f -j 2 -d eqy <id>.eqy`` in ``build/mutants/<id>/``.

A row with a ``.sec`` script runs that proof, and otherwise a row with an ``.eqy``
script runs eqy. A proof is also run against a copy with a fault that does change
the unit, where it must not pass, so that it cannot pass for a reason that has nothing
to do with the mutant. The rows' notes give that fault and the exceptions.

==========  ==========================================================================
status      meaning
==========  ==========================================================================
killed      the testbench failed (a ``RESULT FAIL`` line, including its cycle
            watchdog, or a failed assertion)
survived    the test passed with the mutant in place
equivalent  the row's proof showed the mutated unit equivalent to the original
not-proved  the proof failed or did not finish
waived      no test can show the fault and no proof was completed, with the reason in
            the ``waiver`` column
no-build    the copy did not build
timeout     the wall-clock limit of the Makefile ended the simulation
error       the simulation crashed or left no result
line-gone   the old text is no longer in the file
==========  ==========================================================================

Only ``killed`` counts as a kill. A build error, a time-out, a crash or a missing
result never does.

Rules for the table
-------------------

- The table is committed before any mutant is run.
- A row leaves the table only when it does not build or its line is gone. A row that
  was not killed when its line went comes back with the same fault on the line that
  now does the same job, so that its logic stays in the sample.
- A survivor gets a new test that kills it, or is proved equivalent by a tool.
  At most two rows may be waived, each with its reason in this document.
- A fault is never redrawn or rewritten, and the RTL and the documents are never
  changed, to lose a survivor.

The draw and a dry run, which applies a mutant to its copy and prints the diff without
building, are made with these commands:

.. code-block:: sh

   dv/mutants/draw.sh
   dv/mutants/run.sh -n m01

The mutants are run with ``dv/mutants/run.sh m01 m02 ...``, one after another, and
their outcomes are written into the table. A waived row is not run in this mode.

CI
--

In CI every row runs in parallel and the table is left as it is:

.. code-block:: sh

   dv/mutants/run.sh -c -j 3 all

``-c`` takes ids or ``all`` and runs at most four rows at a time unless ``-j N`` is
given. Outcomes go to ``build/mutants/ci.txt``, one row per line. A row marked
``equivalent`` runs its proof again, and every other row runs its test, the waived
rows too, so that a waived row that a test kills is seen. A waived row that survives
is reported as ``waived``. A row whose test is listed for its build in
``dv/tests/known_failures.txt`` would be skipped with the reason printed, and no row
is skipped at present. A row recorded as ``survived`` that survives again is
reported as ``survived-listed`` and does not fail the command, in the same way as a
test of ``dv/tests/known_failures.txt``, and such a row is listed in the README's
known issues. The command fails unless every other row is killed or proved
equivalent. It ends with one line of counts:

.. code-block:: text

   mutants: R rows, N run in T s: K killed, E proved equivalent, W waived, S listed survivors, X skipped, O other; outcomes in build/mutants/ci.txt

Each mutant builds its own Verilator model, and most of the compile time goes to C++
files that are the same in every copy (the Verilator runtime and the unchanged
modules). Verilator passes ``OBJCACHE`` to its compiler calls, so ccache can take
them. The copies lie under ``build/mutants/<id>/``, so ``CCACHE_BASEDIR`` at the
repository root covers them, and ``.ci/run`` sets it that way. Proofs and the rows of
the larger benches start first, so that the run does not end on one long row while
the other slots are idle.

Outcomes
--------

The table holds 72 rows. 56 are killed, 15 are proved equivalent by a tool and one is
waived, and no row survives. Every outcome below comes from ``dv/mutants/run.sh`` on
the present RTL, and ``dv/mutants/run.sh -c -j 3 all`` in ``.ci/run`` gives the same
outcomes (``doc/verification.rst``).

=====  ============  ==========  =============================================================
id     test          outcome     killed by, or proof
=====  ============  ==========  =============================================================
m01    ctl           killed      tb_ctl
m02    est           killed      tb_est, LS estimates against the model
m03    ctl           killed      tb_ctl
m04    ctl           killed      tb_ctl
m05    ctl           killed      tb_ctl
m07    eq            waived      see waived rows
m08    ctl           killed      tb_ctl, preamble on the last sample of the last data window
m10    ctl           killed      tb_ctl
m13    ctl           killed      tb_ctl, PSLVERR of a write to a register without a state rule
m15    demap         equivalent  ``eqy/m15.eqy``, through ``fgr_demap_beats``
m16    fft           killed      tb_fft, bit-exact tone check
m17    fft           killed      assertion ``a_idx_in_block`` in fgr_fft_bf
m19    det           equivalent  ``sec/m19.sec``
m20    eq            killed      tb_eq, takeover of W by the other slot
m21    eq            killed      tb_eq, symbol announced in the clock of a release
m24    pilot         killed      tb_pilot
m25    eq            equivalent  ``sec/m25.sec``
m26    eq            killed      tb_eq
m28    det           killed      tb_det
m31    eq            equivalent  ``sec/m31.sec``
m32    ctl           killed      assertion ``a_answer_to_request`` in fgr_ctl_seq
m33    demap         killed      tb_demap
m37    cordic        killed      tb_cordic
m38    cordic        killed      tb_cordic
m39    cordic        equivalent  ``sec/m39.sec``
m40    cordic        equivalent  ``sec/m40.sec``
m41    div           killed      tb_div
m42    div           killed      tb_div
m43    recip         killed      tb_recip
m44    recip         killed      tb_recip
m45    recip         equivalent  ``sec/m45.sec``
m46    recip         killed      tb_recip
m47    cfo           equivalent  ``sec/m47.sec``
m48    cfo           killed      tb_cfo
m49    cfo           equivalent  ``sec/m49.sec``
m50    cfo           killed      tb_cfo, empty-bin model on noise alone
m51    pilot         killed      tb_pilot
m52    pilot         equivalent  ``sec/m52.sec``
m53    demap         equivalent  ``eqy/m53.eqy``, through ``fgr_demap_beats``
m54    demap         killed      tb_demap
m55    sync:small    killed      tb_sync
m56    sync:small    killed      tb_sync, cases ``flush``, ``flush_cpc`` and ``flush_search``
m57    sync:small    killed      tb_sync, case ``late_tie``
m58    sync:small    killed      tb_sync
m59    sync          killed      assertion ``a_commit_after_cpc`` in fgr_sync
m60    sync:small    killed      tb_sync
m61    sync:small    killed      tb_sync, case ``lead_last``
m62    sync:small    equivalent  ``eqy/m62.eqy``
m63    ctl           killed      tb_ctl, flush clock of an abort on a window end
m64    ctl           killed      assertion ``a_build_while_pending`` in fgr_ctl_tables
m65    pilot:small   killed      assertion ``a_divider_free`` in fgr_pilot
m66    ctl           killed      tb_ctl, unexpected record beats
m67    eq:small      killed      tb_eq, case ``full_map_slow_est``
m68    eq:small      killed      assertion ``a_pass_after_solve`` in fgr_eq
m69    sync:small    equivalent  ``sec/m69.sec``
m70    sync:small    equivalent  ``sec/m70.sec``
m71    eq:small      killed      assertion ``a_window_inc_exact`` in fgr_eq_queue
m72    fe            killed      tb_fe, gate at its threshold
m73    det           equivalent  ``sec/m73.sec``
m74    det           killed      tb_det, events against the model
m75    ctl           killed      tb_ctl, hold released after the loss
m76    ctl           killed      tb_ctl, energy exactly at Θ
m77    ram_macro     killed      tb_ram, read data against the shadow array
m78    ram_macro     killed      assertion ``a_collision`` of the 2P macro model
m79    cordic        killed      tb_cordic
m80    cordic        killed      tb_cordic
m81    cordic        killed      tb_cordic
m82    cordic        killed      tb_cordic
m83    pilot:small   killed      tb_pilot
m85    pilot:small   killed      tb_pilot
m86    ctl           killed      tb_ctl, ID register read
m87    ctl           killed      tb_ctl, counter and IRQ read-back
=====  ============  ==========  =============================================================

Rows killed by a check added for them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- m56 is the clear of ``cpc_act_r`` on ``i_flush[s]`` in fgr_sync, not a reset value.
  With the mutant a flush sets the flag, so the prefix correlator keeps producing
  results for a flushed slot (index 2 about 52 clocks after the flush, then 3 to 7,
  0 and 1). ``doc/datapath/sync.rst`` ends a slot's prefix correlations within one
  clock of its flush, and tb_sync now fails any ``o_cpc_vld`` of the slot after the
  clock that follows the flush. The case ``flush`` already had the stimulus but
  stopped before looking, and the new cases ``flush_cpc`` (mid-burst) and
  ``flush_search`` (during the search) add two more.
- m57 makes the peak test of the late timing window inclusive, so a later start with
  the same metric takes the peak position. ``doc/datapath/sync.rst`` takes the
  earliest start that reaches the peak. The case ``late_tie`` sends a period-16 Frank
  sequence at ±4096 from E + 36 with zeros ahead of it. The template follows its signs
  with the last 16 taps inverted, which gives P at E + 36 and E + 52 and P/2 at E + 20
  and E - 12. The early window peaks at E - 12 and is turned down, and its peak is too
  low to rule out the late window, which is then taken with two equal peaks. The mutant
  moves T by 16 samples against the model. ``peak_tie`` killed the row until the search
  got its present choice order, under which that case takes the early window.
- m13, back on the state-error decode (see the history below), is killed by tb_ctl's
  PSLVERR checks on writes to the descriptor and interrupt registers.

Equivalent rows
~~~~~~~~~~~~~~~

Each proof below passes with the committed script. Every script was also run against
a copy with a real change on the same line or register, where it does not pass, except
that the proof run for m31 gave no verdict. The times of the miter scripts are sby's
elapsed seconds for the proof and its cover run in ``dv/mutants/run.sh <id>``, on one
core of a shared machine.

- m15 sets ``s1_last_r`` in reset in fgr_demap, and m53 does the same to
  ``s2_last_r`` one stage later. The flags reach ``o_llr.last`` only in clocks with
  ``o_llr_vld`` low and the EVM path only under ``s2_vld_r``. Every consumer reads a
  beat only under its valid, so the scripts compare the demapper through
  ``fgr_demap_beats``, which passes the payload only under ``o_llr_vld``, with the
  last and valid flags of stages 1 and 2, ``o_llr`` and ``burst_end`` unmatched. eqy
  proves both (about seven minutes each). The proofs hold under the stream
  convention of the architecture document and not for the raw payload. Both scripts
  end in FAIL on a copy that also inverts the flag where it is loaded
  (``!i_dt.last`` for m15, ``!s1_last_r`` for m53).
- m62 makes the 15-bit test of fgr_sync_lead inclusive, and both versions give lead
  0 at 15 and at 16 bits. ``eqy/m62.eqy`` compares the unit with NUM_CHAINS = 1, its
  partitions grouped into one, in 59 CPU-seconds. The same script fails against a
  copy with ``bits >= 14``.
- m19 sets ``clip_r`` in reset in fgr_det. ``clip_r`` is read only by a beat without
  ``first``, and the first beat of every sample time overwrites it. Only a sample
  time cut by a reset reads the reset value, and its ``t1_clip_r`` is loaded while
  det is in SEARCH and replaced before ``k_r`` takes it in QUAL. The script frees
  ``clip_r`` and ``t1_clip_r``, states both facts as assertions and assumes the
  chain-sample stream rule of the architecture document (a beat without ``first``
  follows a beat without ``last``, except in reset and while det is idle). It takes
  79 s with NUM_CHAINS = 4. It does not pass with ``clip_r <= b2_clip_r`` in place of
  ``b2_clip_any``.
- m39 makes the lower clamp of ``round_sat`` in fgr_cordic_post inclusive. When
  ``shifted`` equals the most negative word, the clamp and the plain truncation give
  the same word. The top ``dv/unit/cordic/cordic_post_sets.sv`` holds the stage once
  for every parameter set that either build and tb_cordic use, read from Yosys on
  both file lists (11 s). It does not pass with ``< ... + 2``.
- m40 resets ``vector_r`` of fgr_cordic_iter to one. The register is loaded by every
  ``take_in`` that sets ``busy_r`` and is read only while ``busy_r`` is set, which the
  script asserts (1 s). It does not pass with ``vector_r <= !i_vector``.
- m45 saturates fgr_recip_mul's quotient at a right shift of one. fgr_recip delivers
  a mantissa of at least 2^17, so the product of two mantissas is at least 2^34 and
  the quotient rounded at a shift of one is at least 2^33, already saturated for
  every Q_W up to 34 (the largest in use is 28). The top
  ``dv/unit/recip/recip_chain_sets.sv`` chains fgr_recip into fgr_recip_mul as the
  callers do, once per parameter set of the design and of tb_recip, and the script
  asserts and proves the normalized mantissa with the rest (49 s). It does not pass
  with ``right_prod_r < 21``. The argument needs Q_W of at most 34, and
  ``doc/datapath/lib.rst`` allows 35.
- m47 leaves ``commit_pend_r`` of fgr_cfo set by reset. The pending commit adds
  ``resid_r`` to the increment. Before the first coarse load no training event is
  taken, so ``resid_r`` is still zero, and the load clears the pending commit in both
  versions. The script asserts that state of the unit until the first load (26 s).
  It does not pass when the commit is never cleared.
- m49 resets ``bin1_vld_r`` of fgr_cfo_bins to one. The extra beat after reset
  carries zero samples with n = 0 into chain 0, whose sums are still zero, rewrites
  them with zero and never sets ``bin3_vld_r``. The unit's only instance is in
  fgr_cfo, and the script also asserts that every twiddle level stays at most 8, the
  size of the twiddle table (22 s). It does not pass with the stage valid in every
  clock.
- m69 removes the inversion of ``neg_im`` in fgr_sync_xcorr, which negates every
  group sum of the imaginary part. The metric adds magnitudes, so it changes only
  where a group sum reaches -8192 and wraps, and the input limit of -511 keeps
  every group within 8,184. The script leaves the imaginary partial sums out of the
  comparison, asserts that the mutant's are the negation of the original's, and
  states as invariants that every stored reduced sample is at least -511 (about
  170 s, NUM_CHAINS = 1 and FFT_LOG2_MAX = 7 as in the small build, with the metric
  ring's RAM wrapper mapped to registers). It also assumes that beats come at least four clocks apart, as
  ``doc/datapath/sync.rst`` requires of this build, and asserts that the registered
  turn bits of each group pair follow the beat's stage markers, so that no two
  pairs sum their taps in the same clock. The delay line has no reset, so the invariants are assumed in the
  start state: the proof covers runs whose stored samples passed the limiter. At
  power-up a tap may hold -512, and the mutant then changes the metric of starts
  that reach back before the reset. ``doc/datapath/sync.rst`` never lets a search
  read those starts, but no tool checks that. It does not pass with
  ``neg_im = sign[0]`` or without the limit.
- m70 resets ``se_r`` of fgr_sync_xcorr to one. The register is written in every
  clock and read only in S_FAIL, and every reset clock also puts the search in
  S_IDLE, which the script asserts (about 100 s, NUM_CHAINS = 1 and FFT_LOG2_MAX = 7,
  with the metric ring mapped to registers). It does not pass when
  ``se_r`` follows ``i_cs_vld``.
- m73 makes the lower clamp of det's new floor inclusive. A floor that comes out at
  FLOOR_MIN is set to FLOOR_MIN again. The miter of fgr_det with NUM_CHAINS = 4
  passes by induction of depth 1 in 14 s. It does not pass with ``> FLOOR_MIN``.
- m31 makes the test ``slot_bits > max_r`` of fgr_eq_comb inclusive. On a tie both
  arms of the select give the same value. The script compares the combiner with the
  large build's parameters and assumes a chain count of at most NUM_CHAINS, because
  the count is the number of chains in the mask (``doc/datapath/eq.rst``, solve
  timing) and a larger one would read the delay line out of range, which gives each
  copy its own arbitrary word. smtbmc did not finish the induction step through the
  two copies of each multiplier, so the script runs ABC's signal correspondence,
  which merges the copies, and then PDR (351 s). The proof run against a real fault
  on the same line (``slot_bits < max_r``) gave no verdict in 1,200 s. A bounded check
  of 24 clocks from reset with the script's miter and assumption, on a copy with the
  select's two arms swapped, found the difference at clock 9, so the assumption does
  not hide a real fault there.
- m52 resets ``tot_multi_r`` of fgr_pilot to one. The flag is loaded in every clock
  that sets ``tot_vld_r`` and read only under it, which the script asserts with the
  large build's parameters, again with signal correspondence and PDR (504 s).
  It does not pass when the flag is also set where it is loaded (PDR finds the trace
  in frame 19).
- m25 sets ``q_flushed_r[1]`` on a push in the clock of a pop while both queue
  entries are held. The entries are the tone-buffer halves that eq owns, and fft gets
  a half back only in the clock after its release (``doc/datapath/fft.rst``, tone
  buffer and ownership, and ``doc/datapath/eq.rst``, data pass), so it never hands one
  over while eq holds both. The script assumes exactly that rule, no push while the
  second entry is held, and proves fgr_eq_queue in 5 s. It does not pass with the flag
  set on a pop, and without the assumption the mutant fails from reset at step 3.
  The queue's assertion ``a_queue_overflow`` still allows the push that the rule
  forbids.

Waived rows
~~~~~~~~~~~

m07 is the only waived row. It sets ``e0_first`` in reset in fgr_eq_solve. The flag is
rewritten in every clock out of reset and enters the beat buffer only in a write that
``e0_vld`` enables, which the reset clears, so no output or stored beat changes. A
miter of fgr_eq_solve with the large build's parameters, ``e0_first`` free and
asserted equal whenever ``e0_vld`` is set, passed its induction step in about 55 s
with Boolector, but its base case took 13.5 minutes for the first clock and had not
finished the second after 30 minutes. With the small build's parameters the same
script passed in 51 s on an earlier version of the flow, whose start state assumed
more. On the present flow its induction fails for a reason outside the mutant: with
NUM_CHAINS = 1 a held beat whose chain field is 1 to 3 reads the reciprocal registers
out of range, which legal est beats never do, and no invariant over the 128 words of
the beat buffer was written. eqy (6,526 partitions) did not finish either. CI runs the
row's test with the others, and the mutant survives it.

Open points of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

- An ``assume`` line may read registers of the original copy, so it can keep the
  inputs away from a state in which a fault would show. The flow refuses an
  assumption on the mutated copy, but each assumption still rests on the reading of
  its document rule, given in the row's note (m19, m25 and m31).
- An ``invariant`` line narrows the start state of registers without a reset, so the
  proof says nothing about other start values (m69).
- The cover run after every passing proof shows that the assumptions leave a run of
  depth + 1 clocks. Assumptions that cut a run off later would not be caught.
- At the depth of most scripts a real fault often gives an inconclusive result (the
  induction fails) rather than a trace from reset, so the checks against real faults
  were run at larger depths where a trace was wanted.
- We also ran the flow on 17 rows that tests kill (m33, m37, m38, m41 to m44, m46,
  m54, m60, m61, m77 to m82), with throwaway scripts and no free registers. None
  passed. m77 and m78 needed a wrapper, because fgr_ram_2p has no reset input.

History of the table
--------------------

The first draw gave m01 to m30, 15 control and 15 datapath rows. Later draws added
rows on files that had been rebuilt, each with ``dv/mutants/draw.sh -f <file>`` and
committed before its first run: m37 to m62 (one control and one datapath line in each
of the 13 files of the area rebuild), m63 to m72 (five of each class over 13 rebuilt
files), m73 to m84 (about two rows on each of six files that had none) and m86 and m87
(the rewritten register file). No fault was ever rewritten. The old and new text of
every row is the one it was drawn with.

Rows left the table only when their line went, or, once, when a row did not build. The
table below gives the draw that followed each departure. m31 to m36 were drawn one for
one in place of the rows before them, and the later draws covered every rebuilt file.

=====  ==========  ================================================================  ===========
id     outcome     why the line went                                                 next draw
=====  ==========  ================================================================  ===========
m29    killed      eq's solve was split, and the Gram product is gone                m31
m09    killed      est's drain test went with the LMS, smoothing and noise changes   m32
m22    killed      eq's output FIFO push went with the same changes                  m33
m27    killed      est's noise accumulation went with the same changes               m34
m30    killed      det's second-stage sum went with det's new pipeline stages        m35
m34    killed      an accumulation of fgr_eq_apply went with the data pass's stages  m36
m18    killed      the CORDIC's angle update became a continuous assignment          m37 to m62
m23    killed      a product of fgr_eq_comb went with the rebuilt solve              m37 to m62
m36    killed      an accumulation of fgr_eq_apply went with the rebuilt data pass   m37 to m62
m14    killed      fe resets its valid pipeline in one grouped statement             m63 to m72
m19    equivalent  det's stage-1 clip flag lost its reset                            m63 to m72
m35    killed      det's sum was rebuilt                                             m63 to m72
m84    no-build    ``mutate.py`` read a two-label case item as a comparison          m85
m06    killed      the register file decodes a write in its setup phase              m86, m87
m11    killed      the sequencer's CFO credit moved to the slot tag                  m86, m87
m12    killed      the register file decodes a write in its setup phase              m86, m87
m13    equivalent  the register file decodes a write in its setup phase              m86, m87
=====  ==========  ================================================================  ===========

m84 never ran, so it was never a survivor. ``mutate.py`` now reads a list of labels
before the colon, and m85 was drawn in the same limb branch of fgr_pilot_fit. The
renumbering of m35 and m36 was made by hand, because the script numbers a new row
after the highest id in the table and would have given m34 again.

Two of the rows that left had not been killed, m13 and m19, both proved equivalent
by eqy on the lines of the time. Under the present rules they came back with their
ids and their faults on the lines that now do the same jobs:

- m13 was the default of the write error (``wr_err = 1'b0``) ahead of the old
  register file's decode. The rewritten file forms the write error from the address
  error and a state error, and the default arm of the state-error decode
  (``default: state_err = 1'b0;``) is now the no-error default. The same fault set
  on that line is killed by tb_ctl, which expects no PSLVERR on writes to the
  descriptor and interrupt registers.
- m19 was the reset value of the stage-1 clip flag ``t1_clip_r``, which now has no
  reset. The flag is loaded from ``b2_clip_any``, which reads ``clip_r``, and the
  reset of ``clip_r`` is the line that gives the clip flag its value after reset. The
  same fault set there survives tb_det and is proved equivalent by ``sec/m19.sec``.

m83 followed its line when the phase fit was rewritten. It was set on the selector
of the fit's last result, ``res_r == JOB_NC_R``. The common phase is now the mean
residual angle, whose last job is ``JOB_SD_RP``, and the same fault is set on that
selector.

Other rows followed their statements when a file was split: m02 into
``fgr_est_out.sv``, m21 and m25 into ``fgr_eq_queue.sv``, m22 into ``fgr_eq_out.sv``,
m23 into ``fgr_eq_comb.sv``, m37 into ``fgr_cordic_pre.sv``, m39 into
``fgr_cordic_post.sv`` and m51 into ``fgr_pilot_fit.sv``. The test field of m59,
m65, m67, m68, m69, m70, m71, m83 and m85 was set before their first run to the
build that elaborates the line, or to the small build of a bench that is slow to
compile.

Survivors that were later killed by new checks: m08, m20, m21, m32, m09 (before its
line went), m50, m61, m63, m67, m69 (killed by ``full_scale_run`` until the input
limit of the correlator made it equivalent), m72, m76, m56 and m57. m22 timed out
once and was killed after tb_eq got its cycle watchdog.

The eqy scripts of m13, m19 and m31 stopped passing when their files were rebuilt
(m13's and m19's with their lines, m31's because eqy no longer finished on the rebuilt
combiner), and m73's eqy proof took 771 CPU-seconds, so it ran outside CI while CI ran
the row's test. m31 and m73 are now proved by miters in CI, and their eqy scripts were
removed. Until this revision m31, m39, m40, m45, m47, m49, m52, m56, m57, m69 and m70
were survivors listed in the README, and m25 was waived. Each is now killed or proved.
