Mutant testing
==============

The mutants are deliberate test bugs. Each one is a single-line fault in the
RTL, applied to a copy of the committed tree and never to the product, and run
against the test that is expected to catch it. A mutant that makes that test
fail is killed. A mutant that survives needs a new test, a proof of equivalence
(eqy or mcy) or one of at most two written waivers.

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
a survivor and an anchor. The anchor is the nearest line above the drawn line
whose text was unique in its file at the draw. The first thirty rows were drawn
with the seed ``aachen-mlp`` and committed before any mutant ran.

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

``python3 dv/mutants/mutate.py relocate dv/mutants/mutants.tsv`` writes the
located line numbers into the table and marks the rows whose line is gone.

Running
-------

You run every live row with ``make mutants``. The runner copies the committed
tree (``git archive HEAD``) into ``build/mutants``, then runs every listed bench
once without a mutant, because a kill counts only against a bench that passes.
It applies each row to its own copy in ``build/mutants/<id>`` and runs the
row's tests there in order until one fails. It prints one line per run and a
summary.

=====================  =======  ===============================================
Variable               Default  Effect
=====================  =======  ===============================================
``MUTANT_PARALLEL``    4        rows and baseline runs at a time
``MUTANT_JOBS``        2        compile jobs of each run
``MUTANT_LIMIT``       900      wall-clock limit of one test run in seconds
``MUTANT_IDS``         all      rows to run, for example ``"m01 m02"``
``MUTANT_UNITS``       all      units to run, for example ``"seed clus"``
=====================  =======  ===============================================

A row counts as killed only when its test ends with a failing check, an
assertion, ``$fatal`` or the cycle watchdog of the testbench. A build error, a
wall-clock time-out or a test that stops without a verdict is reported as such
and is never a kill. The target fails when any row is neither killed nor a
survivor with an ``equivalent`` or ``waived`` verdict, when a bench fails
without its mutant, when a row's line is gone, and, for a whole-table run, when
the table does not hold exactly thirty live rows.

Results
-------

The table gives, for every row, its line located in the merged design, the
result of its last run and the wall-clock time of that run, which includes the
build of the bench. Rows m17 and m25 last ran with the runner described above
(``MUTANT_IDS="m17 m25"``) before the designers' rework was merged. Every other
live row last ran with the earlier runner, which had no baseline run and took a
row's line only at its recorded number or the nearest identical line, so those
results belong to the design before the rework.

After the rework was merged, the lines of m03, m13 and m14 in
``aa_ctl_phase.v`` were gone, and these rows left the table. m31, m32 and m33
replace them, drawn from the control pool with the seed ``aachen-mlp-2`` and
committed before they ran. The old text of m11 (``.we (1'b1),``) now occurs
once in ``aa_ctl_phase.v``, at the write enable of the triplicated decision
register, so m11 now disables that register's writes. On the merged design the
``ctl`` bench passes its baseline run. A whole-table run was started twice and
stopped, because the shared machine was overloaded (load average about 40 on 8
cores) and no bench build finished within thirty minutes, so the table has not
been run as a whole on the merged design.

Rows m11, m31, m32 and m33 were started on the merged design with one run at a
time and had not finished when this table was written, so they are listed as
not run.

===  =======  ==================  ====================  ===============  ====================  =====  =======
Row  Pool     Line                Fault                 Tests            Result                Time   Runner
===  =======  ==================  ====================  ===============  ====================  =====  =======
m01  control  aa_ctl_i2c.v:237    ``+`` to ``-``        ctl              killed by ctl         546s   earlier
m02  control  aa_wts_swap.v:179   ``1'b1`` to ``1'b0``  wts              killed by wts         1543s  earlier
m03  control  aa_ctl_phase.v:128  ``&&`` to ``||``      ctl              left, line gone
m04  control  aa_ctl_i2c.v:214    ``1'b0`` to ``1'b1``  ctl              survived, waived      549s   earlier
m05  control  aa_ctl_i2c.v:197    ``==`` to ``!=``      ctl              killed by ctl         348s   earlier
m06  control  aa_ctl_i2c.v:151    ``!=`` to ``==``      ctl              killed by ctl         349s   earlier
m07  control  aa_ctl.v:207        ``1'b0`` to ``1'b1``  ctl              killed by ctl         351s   earlier
m08  control  aa_wts_swap.v:191   ``1'b1`` to ``1'b0``  wts              killed by wts         97s    earlier
m09  control  aa_ctl.v:208        ``1'b0`` to ``1'b1``  ctl              killed by ctl         224s   earlier
m10  control  aa_ctl_i2c.v:155    ``+`` to ``-``        ctl              killed by ctl         218s   earlier
m11  control  aa_ctl_phase.v:104  ``1'b1`` to ``1'b0``  ctl              not run
m12  control  aa_wts_swap.v:84    ``&&`` to ``||``      wts              killed by wts         77s    earlier
m13  control  aa_ctl_phase.v:91   ``&&`` to ``||``      ctl              left, line gone
m14  control  aa_ctl_phase.v:130  ``&&`` to ``||``      ctl              left, line gone
m15  control  aa_ctl_regs.v:250   ``&&`` to ``||``      ctl              killed by ctl         243s   earlier
m16  data     aa_feat.v:173       ``1'b0`` to ``1'b1``  feat             killed by feat        30s    earlier
m17  data     aa_clus.v:276       ``+`` to ``-``        clus             killed by clus        234s   current
m18  data     aa_cal.v:117        ``<`` to ``<=``       mut_cal          killed by mut_cal     18s    earlier
m19  data     aa_feat.v:137       ``==`` to ``!=``      feat             killed by feat        35s    earlier
m20  data     aa_clus.v:246       ``&`` to ``|``        clus             killed by clus        42s    earlier
m21  data     aa_seed.v:182       ``==`` to ``!=``      seed             killed by seed        37s    earlier
m22  data     aa_feat.v:543       ``&`` to ``|``        feat             killed by feat        36s    earlier
m23  data     aa_seed.v:263       ``==`` to ``!=``      seed             killed by seed        36s    earlier
m24  data     aa_seed.v:180       ``1'b0`` to ``1'b1``  seed             killed by seed        34s    earlier
m25  data     aa_clus.v:316       ``-`` to ``+``        clus             killed by clus        233s   current
m26  data     aa_exp.v:113        ``1'b1`` to ``1'b0``  exp, exp_no_exp  killed by exp_no_exp  38s    earlier
m27  data     aa_clus.v:245       ``&`` to ``|``        clus             killed by clus        42s    earlier
m28  data     aa_cal.v:112        ``+`` to ``-``        mut_cal          killed by mut_cal     20s    earlier
m29  data     aa_exp_scale.v:82   ``&`` to ``|``        exp, exp_no_exp  killed by exp         22s    earlier
m30  data     aa_feat.v:162       ``1'b0`` to ``1'b1``  feat             survived, waived      72s    earlier
m31  control  aa_out.v:128        ``&&`` to ``||``      ctl              not run
m32  control  aa_ctl_regs.v:132   ``&&`` to ``||``      ctl              not run
m33  control  aa_ctl_regs.v:92    ``==`` to ``!=``      ctl              not run
===  =======  ==================  ====================  ===============  ====================  =====  =======

Survivors
---------

m04 fills the vacated low bit of the I2C read shift register with one instead
of zero. A read byte is shifted at most seven times before it is reloaded, so
the filled bits never reach bit 7, which drives SDA. The same register supplies
the write data, but a write shifts in all eight bits again before it commits.
``make mutants-equiv`` (``dv/mutants/equiv.sh``) runs eqy on aa_ctl_i2c
against its mutant, with the sby strategy, smtbmc and yices at depth 10. A run
before the rework was stopped after 500 seconds, having proved 298 of about
1,850 partitions, and reported the partition of ``shift_next`` not
equivalent, because the mutant really changes the shift register and with it
the ``reg_wdata`` and ``wts_wdata`` ports in read cycles. The two designs agree
only on outputs qualified by their write strobes and only in states reachable
from reset, which a partition-by-partition proof does not express. A sequential
miter of the two designs from reset with qualified outputs was tried with abc
pdr and did not decide in 21 minutes. The row therefore stays waived with the
argument above.

m30 puts all ones instead of zero on the energy that enters the reciprocal
divider in the phases in which no cluster enters it. The divider is a plain
pipeline without enables or feedback, so such a value leaves it only in cycles
whose quotient is never captured. Two eqy runs of aa_feat against the mutant gave
no result: the first was stopped while it read both designs, and the log of
the second was lost when the mutant work folder was cleared. The row stays
waived with this argument, and no proof exists. These two waivers are
the most the requirements allow, so a further survivor must get a new test or a
proof.

Running in CI
-------------

``make mutants`` runs with the defaults above, four runs at a time with two
compile jobs each, which uses the eight cores of a CI machine. Its run time
with these settings was not measured, because the machine was overloaded
throughout. The last measured times of the rows add up to 6,356 seconds on a
loaded machine, which is about 27 minutes at four rows at a time, and the eight
baseline runs add about one row time per bench. The twelve ``ctl`` rows and the
``wts`` rows take most of it, because their benches build slowly.
