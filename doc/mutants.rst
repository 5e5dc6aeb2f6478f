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
again. ``dv/mutants/draw.sh SEED`` tops the control and data pools up to
fifteen live rows each with lines that no row holds yet, drawn with a new seed,
and appends them. The table is committed before the new rows run.

A later feature gets pools of its own, so that its new logic is drawn from
without changing the thirty rows of the two main pools.
``dv/mutants/draw.sh SEED POOL TARGET...`` tops one pool up from the candidate
lines of its targets. A target is a file, optionally limited to line ranges
(``FILE:FIRST-LAST[,FIRST-LAST]``) and optionally followed by ``=TESTS``, which
names the tests of the rows drawn from that file. ``dv/mutants/pools.tsv``
gives the number of live rows of every pool. The bank CRC readback has two
pools of three rows, drawn from its walker (``aa_wts_crc.v``), the walker tags
of ``aa_wts.v`` and the CRC snapshot lines of ``aa_ctl_regs.v``. The control
pool takes the walker, the tags, the flags and the decode, and the data pool
takes the CRC fold, its result and the byte path of the response register. The
draw ran on the committed design with the lines below, which it names as they
stood then::

    dv/mutants/draw.sh aachen-mlp-crc crc-control \
      rtl/wts/aa_wts_crc.v:92-110,134-157,185-187=wts rtl/wts/aa_wts.v:145-163=wts \
      rtl/ctl/aa_ctl_regs.v:287-292,348-348=ctl,top_crc_snapshot
    dv/mutants/draw.sh aachen-mlp-crc crc-data \
      rtl/wts/aa_wts_crc.v:61-90,112-121,159-183=wts rtl/wts/aa_wts.v:333-342,358-359=wts \
      rtl/ctl/aa_ctl_regs.v:316-328=ctl,top_crc_snapshot

The byte select of the CRC registers (``aa_ctl_regs.v`` lines 316 to 328) holds
no operator of the list, so no row can come from it. A first attempt of the
control draw named lines 345 to 349 of ``aa_ctl_regs.v`` and drew line 346,
the misalignment branch of release 1.0, which lies outside the CRC logic. That
draw was discarded before the table was committed and repeated with line 348
alone.

Each row runs the unit bench of its unit. ``ctl`` also contains the output
packer, ``mut_cal`` is the cell calibration bench and ``wts`` the banked store
bench. Top-level tests are listed only for units without a bench of their own.
The CRC draw named ``top_crc_snapshot`` after the control bench for the CRC
registers, whose snapshot needs a publication between the reads, but the
control bench kills both rows drawn there (m34 and m36), so they now name it
alone and no row waits for the top-level build.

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
tree (``git archive HEAD``) into ``build/mutants``. It first queues one run of
every named bench without a mutant (its baseline), the benches with the most
rows first, and then the rows, the benches with the fewest rows first. Each
row is applied to its own copy in ``build/mutants/<id>``, waits until its
bench's baseline has been built, and runs its tests in order until one does
not pass. A row needs only the baseline's objects in the cache, not its
verdict, so it starts as soon as the baseline's log shows ``<test>: running``
and the two run side by side. Baselines and rows share the
``MUTANT_PARALLEL`` slots. When ``ccache`` is on the path, every
copy compiles through one cache in ``build/mutants/ccache``, which the
baselines fill. Under ``make ci`` the runner keeps the cache that ``make ci``
sets up in ``build/ccache`` for the whole run, so the copies and the test run
share their objects. The runner prints one line per run, one result line per
row and a summary.

Baselines and rows are built exactly as the instrumented test run builds the
unit benches, with ``COVERAGE=1`` and the unit build options
``--output-groups 0 -CFLAGS -O1`` (``UNIT_BUILD_FLAGS`` in the Makefile).
Verilator otherwise concatenates the generated C++ files into one compile unit
per build job, so a one-line fault changes at least half of the bench's compile
input and ccache has little to reuse. With one compile unit per generated file a
row recompiles only the files that its fault changes (two of 29 for m04).
``-O1`` compiles one of the largest control-bench files in 3.4 seconds against
6.7 at ``-O2``. Because the options and the tree are those of the test run, a
baseline whose bench the test run has built already finds every object in the
cache. Neither the options nor the coverage counters change the benches'
checks, seeds or cycle watchdogs. ``MUTANT_COVERAGE=0`` builds the copies
without coverage, and ``MUTANT_VSIM_FLAGS`` adds Verilator options.

The control and store benches also split their generated C++ into small files
(``--output-split 5000 --output-split-cfuncs 1000`` in their ``bench.mk``), in
the test run as in the copies. A fault of m01 then changes three files of 38
with 0.39 MB of C++, against three of 30 with 1.55 MB at the default split.
Faults that change the schedule of the design, such as m02, still renumber
most of the store bench's functions and recompile most of it.

A kill needs one failing check, so every run of the runner passes
``+stop_at_first_error`` to the bench (``MUTANT_VSIM_RUN``). The control and
store benches then end with ``$fatal`` at their first error instead of after
twenty errors or at the end of the stimulus. The other benches ignore the
option. The test run passes no such option, so there every bench runs every
check.

=====================  ==========  ===============================================
Variable               Default     Effect
=====================  ==========  ===============================================
``MUTANT_PARALLEL``    4           baseline and row runs at a time
``MUTANT_JOBS``        2           compile jobs of each run
``MUTANT_LIMIT``       900         wall-clock limit of one test run in seconds
``MUTANT_COVERAGE``    1           build the copies with coverage, as the test run
``MUTANT_VSIM_RUN``    see text    run options of every bench, empty for none
``MUTANT_IDS``         all         rows to run, for example ``"m01 m02"``
``MUTANT_UNITS``       all         units to run, for example ``"seed clus"``
=====================  ==========  ===============================================

``make ci`` starts the runner together with the test run and sets three more
variables. ``MUTANT_WAIT_DIR`` names the test run's log folder, and each
baseline waits until that run has left a result for its bench (or until the
file ``MUTANT_WAIT_DONE`` marks the end of the test run). The bench's rows
start once that run's log of the bench shows ``<test>: running``, so the
copies find the bench's objects in ccache. ``MUTANT_BASELINE_FROM`` is set
only when the working tree is exactly the committed one (``git status`` lists
no change and no untracked file). A baseline then takes a passing result of
the test run instead of running the bench again, because that run built the
same files with the same options and seed. Such a baseline only waits, so it
waits outside the slots, and the rows have all ``MUTANT_PARALLEL`` slots to
themselves. A bench that failed or did not run in the test run gets its own
baseline in a copy, which then runs beside the rows outside the slots. No row
waits for anything other than the build of its bench.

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
does not hold exactly its number of live rows in every pool of
``dv/mutants/pools.tsv`` (fifteen each in the control and data pools, three
each in the CRC and position pools).

Equivalence proofs
------------------

``make mutants-equiv`` (``dv/mutants/equiv.sh``, by default rows m04, m30, m37
and m38)
proves a surviving row equivalent to the committed design. It is not part of
``make mutants``. For each row it copies the committed ``rtl`` folder, applies
the row to a copy of the mutated file and renames that copy's module with the
suffix ``_gate``. The row's miter ``dv/mutants/equiv/<id>_miter.sv``
instantiates the original and the mutant on shared inputs and asserts that
their ports agree. A file ``dv/mutants/equiv/<id>_<name>.v`` replaces the
original file ``<name>.v`` on both sides. Yosys flattens the miter into an
AIGER file with every register starting at zero, and ``yosys-abc`` runs
``dprove`` on it, which proves the assertions for every reachable state or
finds a difference. A file ``dv/mutants/equiv/<id>.abc`` lists other ABC
commands for the row, one per line, which are tried in order until one
decides. A row counts as proved only when ABC reports the networks
equivalent. A difference, a time-out (``EQUIV_LIMIT``, 1800 seconds per
command) or a Yosys error fails the target.

A stand-in must allow every behaviour of the file it replaces. Where this is
not plain from the stand-in, a lemma ``dv/mutants/equiv/<id>_lemma_<name>.sv``
(module ``lemma_<name>``) states it on the original file, and the script proves
it in the same way before the miter. The row is proved only when its lemmas are
proved as well.

A proof means little unless the same miter can also fail. ``EQUIV_MITER=<id>``
runs the miter, engines, lemmas and stand-ins of row ``<id>`` against the
faults of the rows named on the command line, which should be rows of the same
file that a bench kills, and ``EQUIV_ENGINES`` replaces the engines for one
run. ``EQUIV_TABLE`` reads the rows from another file in the format of the
mutant table, so that a planted fault can be run without a row in the mutant
table. Such a run is expected to report a difference, so it ends with a failing
status.

Results
-------

The table gives, for every row, its line in the current design, the result of
its last run and the wall-clock time of that run, which includes the build of
the bench. Rows m01 to m33 come from one whole-table run
(``make mutants MUTANT_PARALLEL=2 MUTANT_JOBS=2``) on the release 1.0 design,
in which every bench passed its baseline. Every row kept the verdict of the run
before, and every killed row was killed by the same bench.

The CRC readback moved m07 and m09 in ``aa_ctl.v`` and m15, m32 and m33 in
``aa_ctl_regs.v``. ``mutate.py relocate`` found each of them by its unique old
text at the line given below, with its anchor unchanged, so each plants the
same fault as before. No row of ``aa_wts_swap.v`` moved. These rows do not have
a result on the current design yet (see the rows of the CRC pools below), so
their results are still those of the release 1.0 run.

That run followed these changes to the RTL:

* The I2C target lost its ``enable`` input and now answers from the end of
  reset, whether the phase is locked or not. The control bench was extended
  to match.
* Elaboration size checks were added to aa_top, aa_rx, aa_cal, aa_seed,
  aa_clus, aa_feat, aa_l1, aa_l23, aa_wts and aa_mac_array.
* SDA and the output port are held quiet from the first cycle of reset, and
  the copy comparisons and OR-tree stages are reset from reset tree 0.
* aa_out zeroes its data port in reset after the data vote.
* The gain compensation of aa_exp moved into the energy multiply.
* The word counts of the banked store became parameters per section.

They moved the rows in aa_ctl_i2c (m01, m04 to m06 and m10), aa_ctl (m07 and
m09), aa_feat (m16, m19, m22 and m30), aa_seed (m21, m23 and m24), aa_clus
(m17, m20, m25 and m27), aa_cal (m18 and m28), aa_out (m31), aa_exp (m26) and
aa_exp_scale (m29), and no row lost its line. The anchor of m06 moved to a
nearer line, which became unique in its file when the enable branch was
removed. Its old text still occurs exactly once in ``aa_ctl_i2c.v``, at the
same branch of the transfer state machine, so m06 plants the same fault as
before. The rows whose lines did not move (m02, m08, m11, m12, m15, m32 and
m33) were run again as well, because their benches or the banked store changed
under them. The run reported m04 and m30 as survivors with the verdicts that
the table records.

Rows m03, m13 and m14 left the table because their lines in
``aa_ctl_phase.v`` are gone: the fast-command word is now decoded into a
triplicated decision register, and the ``command_valid`` terms of m03 and m14
no longer exist. The strobe term of m13 survives in changed form
(``s_strobe && at_start``), but its old text and its anchor are both gone.
m31, m32 and m33 replace them, drawn from the control pool with the seed
``aachen-mlp-2``. The old text of m11 (``.we (1'b1),``) occurs once in
``aa_ctl_phase.v``, at the write enable of the decision register, so m11 now
disables that register's writes.

===  =======  ==================  ====================  ===============  ====================  ====
Row  Pool     Line                Fault                 Tests            Result                Time
===  =======  ==================  ====================  ===============  ====================  ====
m01  control  aa_ctl_i2c.v:234    ``+`` to ``-``        ctl              killed by ctl         19s
m02  control  aa_wts_swap.v:179   ``1'b1`` to ``1'b0``  wts              killed by wts         138s
m03  control  aa_ctl_phase.v:128  ``&&`` to ``||``      ctl              left, line gone
m04  control  aa_ctl_i2c.v:211    ``1'b0`` to ``1'b1``  ctl              survived, equivalent  38s
m05  control  aa_ctl_i2c.v:194    ``==`` to ``!=``      ctl              killed by ctl         17s
m06  control  aa_ctl_i2c.v:147    ``!=`` to ``==``      ctl              killed by ctl         18s
m07  control  aa_ctl.v:220        ``1'b0`` to ``1'b1``  ctl              killed by ctl         33s
m08  control  aa_wts_swap.v:191   ``1'b1`` to ``1'b0``  wts              killed by wts         142s
m09  control  aa_ctl.v:221        ``1'b0`` to ``1'b1``  ctl              killed by ctl         30s
m10  control  aa_ctl_i2c.v:151    ``+`` to ``-``        ctl              killed by ctl         16s
m11  control  aa_ctl_phase.v:115  ``1'b1`` to ``1'b0``  ctl              killed by ctl         20s
m12  control  aa_wts_swap.v:84    ``&&`` to ``||``      wts              killed by wts         42s
m13  control  aa_ctl_phase.v:91   ``&&`` to ``||``      ctl              left, line gone
m14  control  aa_ctl_phase.v:130  ``&&`` to ``||``      ctl              left, line gone
m15  control  aa_ctl_regs.v:269   ``&&`` to ``||``      ctl              killed by ctl         18s
m16  data     aa_feat.v:215       ``1'b0`` to ``1'b1``  feat             killed by feat        18s
m17  data     aa_clus.v:290       ``+`` to ``-``        clus             killed by clus        9s
m18  data     aa_cal.v:127        ``<`` to ``<=``       mut_cal          killed by mut_cal     9s
m19  data     aa_feat.v:179       ``==`` to ``!=``      feat             killed by feat        15s
m20  data     aa_clus.v:260       ``&`` to ``|``        clus             killed by clus        10s
m21  data     aa_seed.v:214       ``==`` to ``!=``      seed             killed by seed        7s
m22  data     aa_feat.v:606       ``&`` to ``|``        feat             killed by feat        13s
m23  data     aa_seed.v:307       ``==`` to ``!=``      seed             killed by seed        11s
m24  data     aa_seed.v:212       ``1'b0`` to ``1'b1``  seed             killed by seed        26s
m25  data     aa_clus.v:330       ``-`` to ``+``        clus             killed by clus        10s
m26  data     aa_exp.v:152        ``1'b1`` to ``1'b0``  exp, exp_no_exp  killed by exp_no_exp  16s
m27  data     aa_clus.v:259       ``&`` to ``|``        clus             killed by clus        10s
m28  data     aa_cal.v:122        ``+`` to ``-``        mut_cal          killed by mut_cal     11s
m29  data     aa_exp_scale.v:112  ``&`` to ``|``        exp, exp_no_exp  killed by exp         12s
m30  data     aa_feat.v:204       ``1'b0`` to ``1'b1``  feat             survived, waived      16s
m31  control  aa_out.v:192        ``&&`` to ``||``      ctl              killed by ctl         24s
m32  control  aa_ctl_regs.v:151   ``&&`` to ``||``      ctl              killed by ctl         29s
m33  control  aa_ctl_regs.v:111   ``==`` to ``!=``      ctl              killed by ctl         18s
===  =======  ==================  ====================  ===============  ====================  ====

Rows of the CRC pools
^^^^^^^^^^^^^^^^^^^^^

Rows m34 to m39 were drawn and committed before any of them ran. On the design
as first drawn, no bench that they name passed its baseline. The store bench
did not build (Verilator 5.052 stopped with an internal error on a
``typedef`` inside a task of ``tb_wts.sv``), the control bench still expected
``REVISION`` 0x01, and ``top_crc_snapshot`` was not yet in the test list. A
hand-built copy of the store bench with its ``typedef`` moved to module scope
and two sample variables declared ``automatic`` still failed its baseline, and
with m35 or m39 applied it stopped earlier on a checker assertion. Those runs
are no kills and give no verdict.

After the benches were fixed, the store and control benches pass their
baselines in the runner (``MUTANT_PARALLEL=2 MUTANT_JOBS=1``, with
``MUTANT_IDS`` naming m34 to m39 and every row of ``aa_ctl``, ``aa_out`` and
``aa_wts``). The table gives its results. Every relocated row of ``aa_ctl``,
``aa_ctl_regs`` and ``aa_wts`` in the same run (m01, m02, m05 to m12, m15, m31
to m33) was killed again, and m04 passed its bench as before.

===  ===========  ==================  ====================  ======================  =====================
Row  Pool         Line                Fault                 Tests                   Result
===  ===========  ==================  ====================  ======================  =====================
m34  crc-control  aa_ctl_regs.v:292   ``==`` to ``!=``      ctl                     killed by ctl
m35  crc-control  aa_wts_crc.v:143    ``&&`` to ``||``      wts                     killed by wts
m36  crc-control  aa_ctl_regs.v:349   ``||`` to ``&&``      ctl                     killed by ctl
m37  crc-data     aa_wts_crc.v:68     ``-`` to ``+``        wts                     passes wts, equivalent
m38  crc-data     aa_wts_crc.v:83     ``1'b0`` to ``1'b1``  wts                     passes wts, equivalent
m39  crc-data     aa_wts.v:420        ``&`` to ``|``        wts                     killed by wts
===  ===========  ==================  ====================  ======================  =====================

The order rule of the bank space (a byte above the first of a constant taken
only after its lower byte) moved m39 from line 363 to line 420 of
``aa_wts.v``. ``mutate.py relocate`` found it by its unique old text, with its
anchor unchanged, so it plants the same fault as before. The rule changed no
line of ``aa_wts_swap.v`` or ``aa_wts_crc.v``, so no other row of the store
bench moved. All seven rows of the store bench ran again on that design
(``make mutants MUTANT_IDS="m02 m08 m12 m35 m37 m38 m39" MUTANT_PARALLEL=2
MUTANT_JOBS=2``), in which the bench passed its baseline. No ccache was on
the path, so every copy compiled the bench in full, and the run took 1,082 s.
Each row got the verdict that the table records, and every killed row was
killed by the store bench. The time is the runner's time of the row, copy and
build included.

===  ====================  ======
Row  Result                Time
===  ====================  ======
m02  killed by wts         227s
m08  killed by wts         215s
m12  killed by wts         158s
m35  killed by wts         187s
m37  passes wts            362s
m38  passes wts            351s
m39  killed by wts         183s
===  ====================  ======

The miters of m37 and m38 hold two copies of ``aa_wts_crc`` and nothing else
from the store, and the order rule did not change that file. Both proofs were
run again anyway with ``dv/mutants/equiv.sh m37 m38`` (the script of ``make
mutants-equiv``, limited to these rows). Yosys wrote each AIGER file of 752
registers in 8 seconds, and ``dprove`` reported both miters equivalent within
a second.

Rows of the position pools
^^^^^^^^^^^^^^^^^^^^^^^^^^

The cluster-position head has two pools of three rows of its own, drawn from
its new logic only. The control pool takes the POS flag of aa_exp and the
LAYER_SAT term and the POS event pair of aa_out. The data pool takes the
second head beat, the U and V rule of aa_out and the du and dv path of
aa_exp. Every row names the cheapest bench that sees its fault: ``exp`` for
aa_exp and ``ctl`` for aa_out, whose reference models U and V, the POS flag in
LAYER_SAT and the event pair.

The control pool was drawn on the design of the interface commit, with the
lines of that design, and committed before any of its rows ran::

    dv/mutants/draw.sh aachen-mlp-pos pos-control \
      rtl/exp/aa_exp.v:212-212,214-214=exp rtl/out/aa_out.v:216-216,421-421=ctl

Line 213 of ``aa_exp.v`` sets the OUT saturation flag, which is release 1.0
logic in a new line break, so it is not a target. Line 421 of ``aa_out.v``
was the last arm of the event flag select. When the corrected aa_out was
merged, that arm was split into a separate line for pair 7, and m40 left the
table with its line gone. Its only run, on the interface design, was killed
by ``ctl``. m43 replaces it, drawn on the merged design with a new seed from
the same logic as it now stands::

    dv/mutants/draw.sh aachen-mlp-pos-2 pos-control \
      rtl/exp/aa_exp.v:212-212,214-214=exp rtl/out/aa_out.v:226-226,432-433=ctl

The data pool was drawn on the design with the second head beat merged,
with the lines of that design, and committed before any of its rows ran::

    dv/mutants/draw.sh aachen-mlp-pos pos-data \
      rtl/l23/aa_l23.v:194-194=mac \
      rtl/common/aa_mac_array.v:213-213,260-260,462-462,468-468,475-475,511-511=mac \
      rtl/common/aa_requant.v:100-100=mac \
      rtl/out/aa_out.v:160-161,168-168,171-171=ctl \
      rtl/exp/aa_exp.v:131-131,220-221=exp

The second beat lives in aa_l23 and in the neuron beats of the shared MAC
array: the bias select, the weight row index, the narrow range select of a
lane that holds both a 16-bit and a 10-bit output, and the result load of each
neuron beat. The MAC bench (``mac``) runs all of them. Some candidate lines of
the new logic are not targets. In lines 156 and 157 of ``aa_out.v`` and lines
29 and 32 of ``aa_requant.v`` the first operator of the list lies in the count
of a zero or sign replication, and the assignment cuts the longer result back
to the same bits, as for m37. Lines 252 and 253 of ``aa_mac_array.v`` are the
bound and step of a ``for`` header that the formatter splits over lines, and
line 454 is a generate condition whose fault selects a register bit beyond
the select vector. Line 162 of ``aa_out.v`` only marks the dropped fraction
bits as unused.

The merges of the position head moved m15, m32 to m34 and m36 in
``aa_ctl_regs.v``, m26 in ``aa_exp.v``, m31 in ``aa_out.v`` and m39 in
``aa_wts.v``. ``mutate.py relocate`` found each of them by its unique old
text, or for m26 by its unchanged anchor ``u_linear_delay``, so each plants the
same fault as before. The tables above give their current lines. m15, m26,
m31 to m33 and m39 ran again on the design with the second head beat
(``make mutants MUTANT_IDS="m15 m26 m31 m32 m33 m39" MUTANT_PARALLEL=2``), in
which every bench passed its baseline, and each was killed by the same bench
as before. m34 and m36 were not run again, because their test list would build
the top-level bench for ``top_crc_snapshot``, so their results are still those
of the run described above.

===  ===========  ==================  ====================  ======  =====================
Row  Pool         Line                Fault                 Tests   Result
===  ===========  ==================  ====================  ======  =====================
m40  pos-control  aa_out.v:421        ``==`` to ``!=``      ctl     left, line gone
m41  pos-control  aa_out.v:226        ``||`` to ``&&``      ctl     killed by ctl
m42  pos-control  aa_exp.v:212        ``&`` to ``|``        exp     killed by exp
m43  pos-control  aa_out.v:433        ``==`` to ``!=``      ctl     killed by ctl
m44  pos-data     aa_l23.v:194        ``&`` to ``|``        mac     killed by mac
m45  pos-data     aa_out.v:160        ``+`` to ``-``        ctl     killed by ctl
m46  pos-data     aa_mac_array.v:260  ``+`` to ``-``        mac     killed by mac
===  ===========  ==================  ====================  ======  =====================

Every row ran with ``make mutants MUTANT_IDS="..." MUTANT_PARALLEL=2``, in
which every bench passed its baseline. m40 and m41 ran on the interface
design with the control bench and its position packing test, m41 to m43 on
the design with the corrected aa_exp and aa_out, and m44 to m46 on the design
with the second head beat. m41 was killed in both runs. No row of the
position pools survives, so the pools need no proof and no waiver.

Survivors
---------

Two rows of the release 1.0 run survive their benches. m04 is proved
equivalent, and m30 is waived for the reason given below. m37 and m38 of the
CRC data pool are proved equivalent as well. The bench cannot kill either of
them, and their proofs stand whatever the bench does.

m04 fills the vacated low bit of the I2C read shift register with one instead
of zero. A read byte is shifted at most seven times before it is reloaded, so
the filled bits never reach bit 7, which drives SDA, and every write shifts in
all eight bits again before it commits. The same register drives ``reg_wdata``
and ``wts_wdata``, so the mutant changes those ports in read cycles, and the
two modules are not equal at every port in every cycle. The register file takes
``reg_wdata`` only with ``reg_wr``, and aa_wts uses its captured write data only
for a request with its write bit set. The miter ``m04_miter.sv`` therefore
compares every other port of aa_ctl_i2c in every cycle, and the two write data
ports whenever ``reg_wr``, or ``wts_req`` with ``wts_we``, is asserted, after
four cycles of reset. The pin filter is replaced on both sides by the stand-in
``m04_aa_ctl_filter.v``, which takes every pin change at once. The lemma
``m04_lemma_filter.sv`` proves on the real filter, from the same start state
and reset, that its upset output stays zero and that it gives only output
sequences that the stand-in gives for some pin sequence: the level is high
after every reset cycle, and outside reset a rise or a fall is flagged exactly
when the level changes at the next edge. A proof with the stand-in therefore
holds for the real filter. The miter connects both sides by the ports of the
current target, which has no ``enable`` input, and compares the same ports
under the same conditions as before. ``make mutants-equiv`` proves the lemma
at once and the miter in 38 seconds (``dprove``, closed by property directed
reachability with an inductive invariant of 196 clauses), so m04 stays
recorded as equivalent.

The qualification that remains is the write data, which is compared only under
its strobes. Removing it would need aa_ctl_regs and aa_wts inside the miter,
and aa_wts alone holds over 100,000 flops, so this was not tried.

m30 puts all ones instead of zero on the energy that enters the reciprocal
divider in the phases in which no cluster enters it. The divider is a pipeline
without enables or feedback, and the results behind it are taken only by
phase-decoded loads (the slot registers when ``slot_cluster`` names the
cluster, the output registers at ``output_load``), which fall in the cycles
that carry a cluster while the phase counts by one. The miter ``m30_miter.sv``
drives the phase of both sides from its own counter, which counts by one from
the first cycle, holds both sides in reset for four cycles and then compares
every port of aa_feat in every cycle. Both sides start from the same state,
with every register at zero. Yosys writes an AIGER file of 26,058 registers
and 342,567 gates in about four minutes, and the first engine of ``m30.abc``
(``dprove -a``) proves it in 10 seconds. Its phase abstraction unrolls the
fourteen phases of a crossing into one step, in which every divider stage
either carries a cluster or idles, and retiming and latch correspondence then
close the proof. The proof holds for a phase that counts by one. On the
current aa_feat, with its size checks, ``make mutants-equiv`` gave an AIGER
file of the same size in 233 seconds and the same proof in 8 seconds. The runs
with the planted fault below were not repeated on it.

The proof does not cover a phase jump. At the first lock and at a relock that
moves the phase, a load can take a stage that carries the idle value, and the
outputs of the crossings in flight are then flushed by the fill counter, as the
specification requires. An earlier run of this miter gave every register of
the two sides its own free initial value and found a difference in the first
frame, which is why both sides now start from the same state.

No change of the m30 line alone can make the two sides differ in this miter.
The line sets only the value that enters the reciprocal divider in the idle
phases, and that value is exactly what the proof shows to be unobservable while
the phase counts by one. To check that the miter and its proof flow can fail at
all, a fault is planted in the same ``case`` statement instead, on the cluster
2 branch (line 158 when the runs below were made, line 200 now), so that the
branch gives the divider all ones instead of the cluster's energy. This is a
deliberate test bug. It is kept as row m30p of
``dv/mutants/equiv/m30_planted.tsv``, in the format of the mutant table, and
equiv.sh applies it to a copy of ``aa_feat.v`` when ``EQUIV_TABLE`` names that
table. The runs below use the m30 miter, the same AIGER flow and the same start
state and reset, and differ only in the engine::

    EQUIV_TABLE=dv/mutants/equiv/m30_planted.tsv EQUIV_MITER=m30 \
      EQUIV_ENGINES="dprove -v -a" EQUIV_LIMIT=960 dv/mutants/equiv.sh m30p
    EQUIV_TABLE=dv/mutants/equiv/m30_planted.tsv EQUIV_MITER=m30 \
      EQUIV_ENGINES="sim3 -F 120 -W 8 -T 600 -v" dv/mutants/equiv.sh m30p

Times are the CPU time of the whole script (Yosys and ABC) and its wall-clock
time, on a machine at a load average of about 30.

================================  ====================================================  =====  ==========
Engine                            Result                                                CPU    Wall clock
================================  ====================================================  =====  ==========
``dprove -v -a``                  undecided, stopped by the 960-second limit            495 s  29.6 min
``sim3 -F 120 -W 8 -T 600 -v``    difference, the miter output asserted in frame 35     297 s  18.9 min
                                  after 3.3 s of random simulation
================================  ====================================================  =====  ==========

Writing the AIGER file took 277 seconds of CPU time in the second run. Frame 35
falls in the third crossing of the miter's phase counter, so the difference
shows at the first output load that can carry a cluster which entered the
divider after the reset. The miter is therefore not vacuous for a fault in this
statement. The proof engine ``dprove -a`` itself did not find the difference
within its limit, because its bounded check covers only the first 20 frames
before it starts induction. Because the proof set-up was not shown to fail on a
fault of the m30 line itself, m30 is waived with that reason, although
``dprove -a`` closes its proof. It is one of the two waivers the mutant table
allows.

An earlier check ran this miter with the fault of m16
(``EQUIV_MITER=m30 EQUIV_ENGINES="bmc3 -F 60 -v" dv/mutants/equiv.sh m16``).
Bounded model checking passed the first 20 frames at once and was stopped by
the 900-second limit on frame 21. The same flow with the m04 miter finds the
fault of m05 in frame 22 and that of m10 in frame 21 (``EQUIV_MITER=m04
dv/mutants/equiv.sh m05 m10``, run again on the target without its
``enable`` input).

m37 and m38 lie in the constant functions of ``aa_wts_crc.v`` that build the
fold masks of the CRC register. m37 widens the zero field in front of the data
byte from 24 to 40 bits, and the assignment to the 32-bit ``value`` cuts the
result back to the same bits. m38 starts the mask from all ones instead of all
zeros, and the loop that follows sets every bit of the mask. Both faults
therefore give the same masks, and the elaborated walker is the same. The
miters ``m37_miter.sv`` and ``m38_miter.sv`` hold the original and the mutant
on shared inputs, keep both in reset for four cycles and then compare every
port of aa_wts_crc in every cycle. Yosys writes an AIGER file of 752
registers and about 7,000 nodes in 4 seconds, and ``dprove`` reports the
networks equivalent in under a second. No stand-in or lemma is needed.

The same miter finds a difference for a fault on a line of the fold that the
bench is expected to catch and for a fault of the flags. The planted row m37p
of ``dv/mutants/equiv/m37_planted.tsv`` is a deliberate test bug that turns
the ``&`` of the polynomial step (line 70) into ``|``. Both runs below end
with a failing status, as they should, and ``dprove`` reports the miter output
asserted in frame 6 in both::

    EQUIV_TABLE=dv/mutants/equiv/m37_planted.tsv EQUIV_MITER=m37 dv/mutants/equiv.sh m37p
    EQUIV_MITER=m37 dv/mutants/equiv.sh m35

Running in CI
-------------

``make mutants`` runs with the defaults above. Most of its time goes into the
rows of the control bench (17 rows) and the store bench (7 rows), each of which
builds its bench again in a copy and runs it until the kill.

The control bench used to generate 21.8 MB of C++ with ``COVERAGE=1``, because
Verilator inlines a module task at every call, and every I2C byte of the
stimulus carried its own copy of the bit tasks. Its I2C, register and packing
helpers are now static tasks of classes, which Verilator compiles once, and the
bench generates 2.6 MB. The store bench inlined the bank map lookups of its
reference, with their group loop unrolled, and the section bus checks of every
cycle. These are class functions now as well, and the bench generates
21.6 MB instead of 36.8 MB. Both benches print the same log as before, line
for line, and reach the same coverage points (``dv/scripts/cover_compare.py``
on the data of ``make run-ctl`` and ``make run-wts`` with ``COVERAGE=1``,
before and after).

The cold builds below ran side by side on the same machine, at a load average
of 20 to 55 on 8 cores, each as ``make run-<test> COVERAGE=1 JOBS=2`` without
its run and without ccache. The time is the CPU time (user plus system) of the
build.

=====  ==================  ===========  ==================  ===========
Bench  C++ before          Build        C++ after           Build
=====  ==================  ===========  ==================  ===========
ctl    21.8 MB, 46 files   345 s        2.6 MB, 38 files    76 s
wts    36.8 MB, 35 files   370 s        21.6 MB, 82 files   251 s
=====  ==================  ===========  ==================  ===========

The table below gives every row of the two benches in two runs of
``make mutants MUTANT_IDS="<the 24 rows>" MUTANT_PARALLEL=2``, the first on
the tree before these changes and the second after them, both at a load
average of 17 to 25 on 8 cores shared with other builds. In both, ccache
already held the objects of the test run's instrumented build of the bench,
as it does in CI. The time is the runner's time of the row, copy and build
included. The first run took 4,473 s and 3,273 s of CPU time in all (user
plus system of the runner and every process below it) and failed, because m11
and m34 were still compiling their copies of the control bench when the
900-second limit stopped them. Their faults change the schedule of the design,
so their copies recompiled most of the 21.8 MB. The second run took 1,502 s
and 1,776 s of CPU time and passed. Every row got the verdict that the table
records, m11 and m34 included, and every killed row was killed by the same
bench as in the earlier runs. The rows took 8,272 s before and 2,647 s
after, the control rows 5,288 s and 925 s, the store rows 2,984 s and 1,722 s.

===  =====  ====================  ======  ====================  ======
Row  Test   Result before         Time    Result after          Time
===  =====  ====================  ======  ====================  ======
m01  ctl    killed by ctl           138s  killed by ctl            28s
m02  wts    killed by wts           684s  killed by wts           394s
m04  ctl    equivalent              251s  equivalent               68s
m05  ctl    killed by ctl           163s  killed by ctl            17s
m06  ctl    killed by ctl           126s  killed by ctl            20s
m07  ctl    killed by ctl           136s  killed by ctl            36s
m08  wts    killed by wts           706s  killed by wts           453s
m09  ctl    killed by ctl           193s  killed by ctl            31s
m10  ctl    killed by ctl           150s  killed by ctl            25s
m11  ctl    time-out                901s  killed by ctl           159s
m12  wts    killed by wts           291s  killed by wts           101s
m15  ctl    killed by ctl           206s  killed by ctl            26s
m31  ctl    killed by ctl           226s  killed by ctl            76s
m32  ctl    killed by ctl           311s  killed by ctl            30s
m33  ctl    killed by ctl           200s  killed by ctl            28s
m34  ctl    time-out                901s  killed by ctl           117s
m35  wts    killed by wts           276s  killed by wts           107s
m36  ctl    killed by ctl           192s  killed by ctl            42s
m37  wts    equivalent              383s  equivalent              292s
m38  wts    equivalent              389s  equivalent              304s
m39  wts    killed by wts           255s  killed by wts            71s
m41  ctl    killed by ctl           207s  killed by ctl            54s
m43  ctl    killed by ctl           804s  killed by ctl           104s
m45  ctl    killed by ctl           183s  killed by ctl            64s
===  =====  ====================  ======  ====================  ======

The equivalent rows m37 and m38 run the whole store bench, whose run of
about 120 s of CPU time is now most of their time. m02 and m08 change the
schedule of the store, so their copies still recompile most of the bench.
The older runs below used the build options of the time.

The runs below were made with ``MUTANT_PARALLEL=2 MUTANT_JOBS=2 make mutants``
under one of the shared build slots, on 8 cores shared with other builds,
each from an empty ``build/mutants`` and so with an empty ccache. The first two
ran on the same RTL, before the per-copy output valid decode, and the third
after it. The time is the runner's own total.

==========================  ===========  ============  =============  ==============
Build options               RTL          Load average  Time           Control rows
==========================  ===========  ============  =============  ==============
grouped, ``-O2``            before       8 to 11       2,151 s        132 to 341 s
``--output-groups 0 -O1``   before       13 to 16      646 s          12 to 122 s
``--output-groups 0 -O1``   after        10 to 13      1,110 s        29 to 230 s
==========================  ===========  ============  =============  ==============

Every run killed 28 rows and left m04 and m30 as accepted survivors, with no
open row. The third run spent longer in four rows (m01, m02, m08 and m11, 185
to 230 seconds each). m01 took 90 seconds in the second run with the same
fault on the same file, and the cause was not investigated.

The whole-table run of the Results table, on the current design, took 606 s
at a load average of 5 to 11, with the control rows at 16 to 38 s. Its copies
compiled through a ccache that other builds on the machine share and that was
not empty, so its time is not comparable with the runs above.
