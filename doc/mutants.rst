Mutation run
============

We plant one-line faults in the RTL and check that the unit tests find them. Every
mutant is a deliberate test bug. It is applied to a copy of the repository under
``build/mutants/<id>/`` and never to the product, and no switch or define in the RTL
turns one on. The 30 mutants live in ``dv/mutants/table.tsv``, one row each with the
file, the recorded line number, the old and new text of the line, the unit test that
must catch it and the outcome of its run.

The draw
--------

``dv/mutants/draw.sh`` lists the candidate lines, splits them into control and
datapath lines and draws 15 of each with ``shuf``. The random source is the committed
file ``dv/mutants/random_source.bin`` (4096 bytes of SHA-256 over a counter, rebuilt the same
way by the script if it is missing), so the draw can be repeated on the tree it was
made from. The draw was made once. A later draw only appends rows, with new ids, and
never takes a line whose text is already in the table.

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
the outcome into the status column.

==========  ==========================================================================
status      meaning
==========  ==========================================================================
killed      the testbench failed (a ``RESULT FAIL`` line, including its cycle
            watchdog, or a failed assertion)
survived    the test passed with the mutant in place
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
- A row leaves the table only when it does not build or its line is gone.
- A survivor gets a new test that kills it, or is proved equivalent with eqy or mcy.
  At most two survivors may be waived, each with its reason in this document.
- A unit's mutants join CI once that unit's own tests pass.

The draw and a dry run, which applies a mutant to its copy and prints the diff without
building, are made with these commands:

.. code-block:: sh

   dv/mutants/draw.sh
   dv/mutants/run.sh -n m01

The mutants are run with ``dv/mutants/run.sh m01 m02 ...``, one after another. No
mutant has been run yet, so the table has no outcomes.
