Mutant testing
==============

The mutants are deliberate test bugs. Each one is a single-line fault in the
RTL, applied to a copy of the committed tree and never to the product, and run
against the test that is expected to catch it. A mutant that makes that test
fail is killed. A mutant that survives needs a new test, a proof of equivalence
(eqy or mcy) or one of at most two written waivers.

Drawing the lines
-----------------

``dv/mutants/draw.sh`` draws fifteen lines from the control pool (``rtl/ctl``,
``rtl/wts``, ``rtl/out``, ``rtl/rx``) and fifteen from the data pool
(``rtl/cal``, ``rtl/seed``, ``rtl/clus``, ``rtl/feat``, ``rtl/l1``,
``rtl/l23``, ``rtl/exp``) with ``shuf`` on a fixed seed. A line is a candidate
when its code, outside any trailing comment, holds one of the operators of the
fixed list in ``dv/mutants/mutate.py``. Declarations and ``for`` headers are
not candidates. The first operator of the list that matches the line gives its
fault.

==========  ==========
Operator    Becomes
==========  ==========
``==``      ``!=``
``!=``      ``==``
``&&``      ``||``
``||``      ``&&``
``+``       ``-``
``-``       ``+``
``&``       ``|``
``|``       ``&``
``<``       ``<=``
``>``       ``>=``
``1'b1``    ``1'b0``
``1'b0``    ``1'b1``
``~``       removed
==========  ==========

The table ``dv/mutants/mutants.tsv`` holds every row with its file, line
number, old text, new text, the tests that are run against it and, for a
survivor, its verdict. It was committed before any mutant ran. A row leaves the
table only if it does not build or its line is gone, and a later draw (with a
new seed) only appends rows.

Each row runs the unit bench of its unit where one exists (``ctl`` also
contains the output packer). Rows in ``rtl/cal`` and ``rtl/wts`` had no
committed unit bench when the table was drawn and were given top-level tests.
Before those rows ran, the cell calibration bench ``mut_cal`` was added and the
banked store bench ``wts`` was committed, and each was placed first in the test
list of its rows. The tests of a row run in order until one kills the mutant.

Running
-------

You run every row with ``make mutants``. The runner copies the committed tree
(``git archive HEAD``) into ``build/mutants``, applies each row to its own copy
in ``build/mutants/<id>`` and runs the listed tests there, four rows at a time
with two compile jobs each. It prints one line per row and a summary, and it
fails when any row is neither killed nor a survivor with an ``equivalent`` or
``waived`` verdict. You can select rows with ``MUTANT_IDS="m01 m02"`` or by
unit with ``MUTANT_UNITS="seed clus"``.

A row counts as killed only when its test ends with a failing check, an
assertion, ``$fatal`` or the cycle watchdog of the testbench. A build error, a
wall-clock time-out (``MUTANT_LIMIT``, 2400 s per test) or a test that stops
without a verdict is reported as such and is never a kill.

Results
-------

The table lists every row with the result of its last run and the wall-clock
time of that run on a shared machine under heavy load. Rows m17 to m27 of the
seed, cluster and exponential units ran first, on a copy of the tracked files
of the working tree, with an earlier runner that counted any failing exit as a
kill. Their logs were lost when the build folder was removed, so only the logs
of m17 and m20 were read (an assertion and a result mismatch). The other rows
ran with the runner described above on the committed tree. "Not run" means the
row had not finished when this table was written, and it is open.

RESULTS_TABLE

Survivors
---------

m04 fills the vacated low bit of the I2C read shift register with one instead
of zero. A read byte is shifted at most seven times before it is reloaded, so
the filled bits never reach bit 7, which drives SDA. The same register supplies
the write data, but a write shifts in all eight bits again before it commits.
The row is waived with this argument. No equivalence proof was run, because
the two designs differ in register state and a plain eqy run would not match
them.
