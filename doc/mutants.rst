Mutant testing
==============

The mutants are deliberate test bugs. Each one is a single-line fault in the
RTL, applied to a copy of the committed tree and never to the product, and run
against the test that is expected to catch it. A mutant that makes that test
fail is killed. A mutant that survives needs a new test, a proof of
equivalence or one of at most two written waivers.

Drawing the lines
-----------------

``dv/mutants/draw.sh`` draws lines with ``shuf`` on a fixed seed, fifteen from
the control pool (``rtl/ctl``, ``rtl/wts``, ``rtl/out``, ``rtl/rx``) and
fifteen from the data pool (``rtl/cal``, ``rtl/seed``, ``rtl/clus``,
``rtl/feat``, ``rtl/l1``, ``rtl/l23``, ``rtl/exp``). A line is a candidate when
its code, outside any trailing comment, holds one of the operators of the fixed
list in ``dv/mutants/mutate.py``. Declarations and ``for`` headers are not
candidates. The first operator of the list that matches the line gives its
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
number, old text, new text, the tests that are run against it, the verdict of
a survivor and an anchor. The first thirty rows were drawn with the seed
``aachen-mlp`` and committed before any mutant ran.

A row leaves the table only if it does not build or its line is gone. It then
stays in the file with a verdict that starts with ``left`` and is never run
again. ``dv/mutants/draw.sh SEED`` tops each pool up to fifteen live rows with
lines that no row holds yet, drawn with a new seed, and appends them. The table
is committed before the new rows run.

Each row runs the unit bench of its unit. ``ctl`` also contains the output
packer, ``mut_cal`` is the cell calibration bench and ``wts`` the banked store
bench. Top-level tests are listed only for units without a bench of their own.

Locating a row
^^^^^^^^^^^^^^

The RTL moves under the table, so the runner finds each row's line again before
it applies the fault:

1. where the old text occurs exactly once in its file, that line is used,
2. otherwise the first occurrence within forty lines below the anchor is used,
   provided the anchor itself is unique,
3. otherwise the line is gone.

The anchor is the nearest line above the row's line whose text is unique in
its file. ``python3 dv/mutants/mutate.py relocate dv/mutants/mutants.tsv``
writes the located line numbers and fresh anchors into the table and marks the
rows whose line is gone. You run it after every merge that touches the RTL and
commit the table.

Running
-------

You run every live row with ``make mutants``. The runner copies the committed
tree (``git archive HEAD``) into ``build/mutants`` and queues, for every bench
that a row names, one run of the bench without a mutant (its baseline) and then
the rows. Benches with the most rows go first, because their builds are the
longest. Each row is applied to its own copy in ``build/mutants/<id>``, and its
tests run in order until one does not pass. Baselines and rows share the
``MUTANT_PARALLEL`` slots. The runner prints one line per run, one result line
per row and a summary.

=====================  =======  ===============================================
Variable               Default  Effect
=====================  =======  ===============================================
``MUTANT_PARALLEL``    4        baseline and row runs at a time
``MUTANT_JOBS``        2        compile jobs of each run
``MUTANT_LIMIT``       900      wall-clock limit of one test run in seconds
``MUTANT_IDS``         all      rows to run, for example ``"m01 m02"``
``MUTANT_UNITS``       all      units to run, for example ``"seed clus"``
=====================  =======  ===============================================

Every bench prints ``<test>: running`` after its build, and only what follows
that line is judged. A run is judged as follows.

==================================================  ==========================
Run                                                 Result
==================================================  ==========================
exits with zero                                     pass
stopped by the wall-clock limit                     time-out
fails before ``<test>: running``                    build error
fails with a failing check, an assertion,           killed
``$fatal`` or ``$stop`` (the benches' cycle
watchdogs end in ``$fatal``)
fails in any other way                              no verdict
==================================================  ==========================

A row is killed by the first of its tests that kills it, and only if that
bench passed its baseline. A build error, a time-out or a run without a
verdict is never a kill. The target fails when any row is neither killed nor a
survivor with an ``equivalent`` or ``waived`` verdict, when a bench fails its
baseline, when a row's line is gone, and, for a whole-table run, when the table
does not hold exactly thirty live rows.

Equivalence proofs
------------------

``make mutants-equiv`` (``dv/mutants/equiv.sh``, by default rows m04 and m30)
proves a surviving row equivalent to the committed design. It is not part of
``make mutants``. For each row it copies the committed ``rtl`` folder, applies
the row to a copy of the mutated file and renames that copy's module with the
suffix ``_gate``. The row's miter ``dv/mutants/equiv/<id>_miter.sv``
instantiates the original and the mutant on shared inputs and asserts that
their ports agree. A file ``dv/mutants/equiv/<id>_<name>.v`` replaces the
original file ``<name>.v`` on both sides. Yosys flattens the miter into an
AIGER file with every register starting at zero, and ``yosys-abc`` runs
``dprove`` on it, which proves the assertions for every reachable state or
finds a difference. A row counts as proved only when ABC reports the networks
equivalent. A difference, a time-out (``EQUIV_LIMIT``, 1800 seconds) or a
Yosys error fails the target.

Results
-------

RESULTS_PLACEHOLDER

Survivors
---------

SURVIVORS_PLACEHOLDER

Running in CI
-------------

CI_PLACEHOLDER
