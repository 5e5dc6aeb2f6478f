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
time of that run, which includes the build of the bench, on a shared machine
under heavy load. A row that reuses compiled objects from an earlier row
builds in well under a minute. Rows m17 to m27 first ran with an earlier runner
whose logs were lost when the build folder was removed, and every one of them
was run again with the runner described above. The table gives that second
run. All 30 rows ran on copies of the committed tree, but not all on the same
commit, because the banked store and the phase logic changed between runs
while their drawn lines stayed in place. The top-level tests listed after
``mut_cal`` and ``wts`` were never reached, because those benches killed
every row first.

===  =======  ==================  ====================  =====================================  ====================  =====
Row  Pool     Line                Fault                 Tests                                  Result                Time
===  =======  ==================  ====================  =====================================  ====================  =====
m01  control  aa_ctl_i2c.v:244    ``+`` to ``-``        ctl                                    killed by ctl         546s
m02  control  aa_wts_swap.v:177   ``1'b1`` to ``1'b0``  wts, top_swaps, top_bank_i2c           killed by wts         1543s
m03  control  aa_ctl_phase.v:125  ``&&`` to ``||``      ctl                                    killed by ctl         538s
m04  control  aa_ctl_i2c.v:221    ``1'b0`` to ``1'b1``  ctl                                    survived, waived      549s
m05  control  aa_ctl_i2c.v:204    ``==`` to ``!=``      ctl                                    killed by ctl         348s
m06  control  aa_ctl_i2c.v:158    ``!=`` to ``==``      ctl                                    killed by ctl         349s
m07  control  aa_ctl.v:204        ``1'b0`` to ``1'b1``  ctl                                    killed by ctl         351s
m08  control  aa_wts_swap.v:189   ``1'b1`` to ``1'b0``  wts, top_swaps, top_bank_i2c           killed by wts         97s
m09  control  aa_ctl.v:205        ``1'b0`` to ``1'b1``  ctl                                    killed by ctl         224s
m10  control  aa_ctl_i2c.v:162    ``+`` to ``-``        ctl                                    killed by ctl         218s
m11  control  aa_ctl_phase.v:106  ``1'b1`` to ``1'b0``  ctl                                    killed by ctl         235s
m12  control  aa_wts_swap.v:83    ``&&`` to ``||``      wts, top_swaps, top_bank_i2c           killed by wts         77s
m13  control  aa_ctl_phase.v:91   ``&&`` to ``||``      ctl                                    killed by ctl         248s
m14  control  aa_ctl_phase.v:127  ``&&`` to ``||``      ctl                                    killed by ctl         245s
m15  control  aa_ctl_regs.v:250   ``&&`` to ``||``      ctl                                    killed by ctl         243s
m16  data     aa_feat.v:171       ``1'b0`` to ``1'b1``  feat                                   killed by feat        30s
m17  data     aa_clus.v:274       ``+`` to ``-``        clus                                   killed by clus        45s
m18  data     aa_cal.v:115        ``<`` to ``<=``       mut_cal, top_random, top_max_exponent  killed by mut_cal     18s
m19  data     aa_feat.v:135       ``==`` to ``!=``      feat                                   killed by feat        35s
m20  data     aa_clus.v:244       ``&`` to ``|``        clus                                   killed by clus        42s
m21  data     aa_seed.v:180       ``==`` to ``!=``      seed                                   killed by seed        37s
m22  data     aa_feat.v:541       ``&`` to ``|``        feat                                   killed by feat        36s
m23  data     aa_seed.v:261       ``==`` to ``!=``      seed                                   killed by seed        36s
m24  data     aa_seed.v:178       ``1'b0`` to ``1'b1``  seed                                   killed by seed        34s
m25  data     aa_clus.v:314       ``-`` to ``+``        clus                                   killed by clus        38s
m26  data     aa_exp.v:111        ``1'b1`` to ``1'b0``  exp, exp_no_exp                        killed by exp_no_exp  38s
m27  data     aa_clus.v:243       ``&`` to ``|``        clus                                   killed by clus        42s
m28  data     aa_cal.v:110        ``+`` to ``-``        mut_cal, top_random, top_max_exponent  killed by mut_cal     20s
m29  data     aa_exp_scale.v:80   ``&`` to ``|``        exp, exp_no_exp                        killed by exp         22s
m30  data     aa_feat.v:160       ``1'b0`` to ``1'b1``  feat                                   survived, waived      72s
===  =======  ==================  ====================  =====================================  ====================  =====

Survivors
---------

m04 fills the vacated low bit of the I2C read shift register with one instead
of zero. A read byte is shifted at most seven times before it is reloaded, so
the filled bits never reach bit 7, which drives SDA. The same register supplies
the write data, but a write shifts in all eight bits again before it commits.
The row is waived with this argument. No equivalence proof was run, because
the two designs differ in register state and a plain eqy run would not match
them.

m30 puts all ones instead of zero on the energy that enters the reciprocal
divider in the phases in which no cluster enters it. The divider is a plain
pipeline without enables or feedback, so such a value leaves it only in cycles
whose quotient is never captured. The row is waived with this argument, and
no equivalence proof was run. These two waivers are the most the requirements
allow, so a further survivor must get a new test or a proof.

Running in CI
-------------

A unit's rows can join CI once its own tests pass, with
``make mutants MUTANT_UNITS="..."``. The times below were measured with
``make mutants`` on the shared machine and are the time of one row, which
includes the build of its bench.

==============  ====  ==============================  ===========================
Unit            Rows  Test                            Time per row
==============  ====  ==============================  ===========================
aa_seed         3     ``seed``                        34 s to 37 s
aa_clus         5     ``clus``                        38 s to 45 s
aa_exp          2     ``exp``, ``exp_no_exp``         22 s to 38 s
aa_cal          2     ``mut_cal``                     18 s to 20 s
aa_feat         4     ``feat``                        30 s to 72 s
aa_ctl          12    ``ctl``                         218 s to 549 s
aa_wts          3     ``wts``                         77 s to 1543 s
==============  ====  ==============================  ===========================
