Aachen-MLP implementation
=========================

The block is implemented for the ASAP7 PDK through the OpenROAD flow at
560 MHz, a cycle of 1,786 ps. ``make synth`` synthesizes and times the full
design as one netlist, ``make pnr`` places and routes every unit on its own,
and the gate-level checks simulate synthesized netlists against the C model
and from X. None of these runs is part of CI. They need the flow, whose folder
you name in ``FLOW_HOME``, and the reset check also needs Icarus Verilog. The
figures of the last runs are given in full under Measured results, each with
its make target and the tree it ran on, and those of the release runs, unit by
unit, in the verification plan (Aachen-MLP verification, Sign-off runs). The
weaknesses of these runs are listed in Aachen-MLP known issues (Synthesis,
layout and gate level).

Synthesis
---------

``make synth`` runs the flow's synthesis step on the default build of
``rtl/aa_top.f``, with the config ``syn/config.mk`` and the SDC
``syn/constraint.sdc``, and then the two steps below. Both also run on the
results of an earlier synthesis, so you can repeat them without the long step.

=======================  ==================================================================
Target                   Effect
=======================  ==================================================================
``make synth``           synthesis step with the slang front end and the area script of
                         ABC, then the two targets below
``make synth-count``     cells, flops and area of every unit, the copy count of every
                         protected register and the check that every kept voter stays a
                         cell of its own
``make synth-report``    gain-based buffering and slow-corner timing, a second pass with
                         the reset trees buffered, and the check of the reset
                         synchronizers
=======================  ==================================================================

Mapping uses the area script of ABC, because the speed script ran for over
ten minutes on the layer-one array alone and then failed. Every unit is kept
as a module, so that the cell statistics give a size for each unit. Nothing is
therefore optimized across unit boundaries, and what this costs in cells or
slack was not measured. The failure cases of the copy count were tried on a
small design only, not on the full netlist.

The synthesis step of the full design took 57 minutes and 5.8 GB on commit
50d63d5, whose RTL is that of the release, and the timing step 25 minutes and
6.6 GB beside one layout. The timing step ran with the script of commit
3dea4a7, which corrects the expected number of reset tree nets after the
reset trees moved behind their voters.

Timing
^^^^^^

The timing is taken before placement, with no wire load and an ideal clock, so
placement will use part of the slack. The full design is never placed, because
the layout runs unit by unit. The main figures leave the reset paths out. A
second pass buffers the three reset trees, repairs the design again and then
times the reset paths as well. Every comparison and OR-tree stage of the copy
checks resets from tree 0, so tree 0 carries more load than trees 1 and 2.

The chip pins get 30 percent of the cycle at the latest and 5 percent at the
earliest in ``syn/constraint.sdc``, while the layout SDC gives them fixed
times (see Constraints). Neither run checks the pins against the budget of the
other. The paths inside aa_top (the sideband delay lines, the reset vote and
the sideband shift decode, and the paths from the aa_feat sideband into the
delay lines) are timed only here, because no unit layout holds aa_top.

Build settings
^^^^^^^^^^^^^^

The top Makefile includes every ``syn/*.mk`` file, so the exports of
``syn/config.mk`` (``PLATFORM``, ``DESIGN_NAME``, the file lists and the
synthesis hierarchy options) reach every make target, not only the synthesis.
The layout config sets the hierarchy options itself, because the keep list of
the full design names modules that a single unit does not have.

Bank CRC walker
^^^^^^^^^^^^^^^

The CRC readback adds 176 protected bits, each in an aa_tmr_reg. The walker
holds 115 of them (offset and bank 13, accumulator 32, flags 6, the two
results 32 each), the request, decision and response registers of the store
carry 11 more as walker tags, and the two snapshots of aa_ctl_regs hold 50.
``make synth`` on 9678623 agrees: 136 protected registers of 34,745 bits in
104,235 flops, 176 bits more than the release RTL, and 571 more flops in all
(2,156,444 cells and 231,703 um2 against 2,152,954 cells and 231,244 um2).

The fold is a fixed XOR network. Each accumulator bit is the parity of 3 to
14 of the 40 bits of the voted accumulator and the voted response byte, so
the path from the response register into the accumulator copies is a few XOR
levels and one select. The other new paths are the I2C request from aa_ctl,
which now also enables the walker register and chooses between an I2C and a
walker request, and the publish decode into the two result registers. None of
these paths is among the worst fifteen of ``make synth`` on 9678623, whose
worst setup slack is +442.6 ps into aa_feat, and the worst listed path ending
in aa_wts has +773.4 ps. The aa_wts layout on 53a0a14, at its reduced size,
passes with WC setup +45.3 ps (release RTL +32.1 ps) in 38,996 cells (33,753
before), with a routing step of 35 minutes and 9.3 GB. The reduced layout sizes
of aa_wts keep the whole walker, because the pass length comes from the bank
map and not from the size defines.

Bank write order
^^^^^^^^^^^^^^^^

A byte above the first of a bank constant is taken only when the bank write
before it was the byte below it, taken (Aachen-MLP interface specification,
Bank space). aa_wts follows the constant in progress in ``u_chain_reg``, an
aa_tmr_reg of 15 bits (the bank and offset of the next byte and a valid bit)
that every bank write loads. The request register compares an I2C request
with it as it captures the request, so the judge cycle sees one registered
match bit. The arrays gate the commit of a multi-byte constant with that bit
alone, and the refusal, the holding lanes, the chain and the CRC spoil take
it together with the decode of the byte position. The offset decode therefore
stays out of the write enables of the banks, which fan out to every bank
flop. The registered match relies on at least two cycles between two bank
requests, which the request protocol gives (one request at a time, three
cycles each).

The aa_wts layout at its reduced size passes on caecaa4 with WC setup
+38.9 ps in 39,632 cells (+34.0 ps in 38,921 before the rule).

Position head
^^^^^^^^^^^^^

The head of aa_l23 keeps its 32 multipliers, 16 inputs by two outputs, and
runs them in two beats per cluster. Beat 0 multiplies the rows of outputs 0
and 1 in cycle 88 + 4c, as in release 1.0, and beat 1 multiplies the rows of
outputs 2 and 3 in the next cycle. The row and bias select of the head is a
beat select decoded one cycle ahead and registered in an aa_tmr_reg, like the
operand selects of layer one and layer two, so no phase decode lies in front
of a multiplier. Multiply and accumulate stay in separate stages in both
beats, and the requantization of beat 1 runs one cycle behind that of beat 0.
The multipliers are busy in six of the fourteen cycles of a crossing, so the
block keeps its 352.

The other additions are small. aa_exp carries *du*, *dv* and the position
clip (21 bits) in a delay line one stage shorter than that of the quality,
valid bit and flags. aa_out forms U and V in front of its centroid registers
from the 9-bit sideband means and the captured *du* and *dv*, with one
11-bit add, the drop of the three low bits and a clip per coordinate. The
sideband delay lines of aa_top grow by three bits per mean and cluster, and
the flags that travel with each cluster by one bit.

The aa_l23 layout at its reduced size (two layer-two neurons, a head of four
outputs of two inputs) passes on 0d8928d with WC setup +228.1 ps in 27,447
cells (release RTL +226.2 ps in 27,258), so the second beat, the bias select
and the switch of lane 0 between 16-bit and 10-bit saturation cost almost no
margin there. The aa_wts layout on 9aeb4da passed with WC setup +34.0 ps in
38,921 cells (+45.3 ps in 38,996 on the CRC RTL). Its reduced size keeps one
head output, placed in the position rows above OUT, so that every head array
keeps the decoder of its second base. The aa_out layout on f7ec903 passes
with WC setup +76.3 ps in 6,413 cells (+90.4 ps in 5,675 on the release RTL),
with the U and V adders and clips in front of the centroid registers.
``make synth`` on bc7bce5 times the new paths with the rest of the design,
before placement (see Runs).

Layout
------

``make pnr`` runs the stock flow on every unit with the config
``syn/pnr/config.mk`` and the SDC ``syn/pnr/constraint.sdc``. It runs as many
units at once as the cores and the free memory allow (``PNR_CORES``, 2 cores
each by default, and ``PNR_GB``, 8 GB each), and ``PNR_UNIT`` picks one unit.
Each run records the commit it started from, with the suffix ``-modified``
when ``rtl`` or ``syn`` has local changes, and ``make pnr-report`` then prints
one table from the flow's reports.

A unit passes when every net is routed with no router DRC violation and no
negative setup or hold slack at the slow (WC) and the fast (BC) corner.
``make pnr-report`` also fails a unit on a missing report or corner, a stale
or unnumbered result, an unparsed line, or a start from a tree with local
changes, because such a pass would not show that a committed tree was laid
out.

Sizes
^^^^^

A unit of at most 40,000 cells in ``make synth`` is laid out whole. A larger
one is laid out at the reduced size of the interface specification (Aachen-MLP
interface specification, Layout sizes), whose defines the config holds in its
``PNR_SIZE_`` lines. The flow reads only the shared blocks and the sources of
the unit, because the front end checks every module it reads and a reduced
size is legal only for the unit it is meant for. The reduced units land
between about 17,000 and 35,000 cells in the flow's report.

The folds, merges, sums and comparisons of a reduced unit are shallower than
at full size, because their depths follow the reduced counts. The full depths
are therefore timed only by ``make synth``, before placement. All six merge
levels of aa_seed would need more than 32 cells, and 36 cells with 3 per beat
gave 43,059 cells in the flow's synthesis step, so aa_seed is laid out at 24
cells with 2 per beat and five merge levels. The reduced aa_l23 keeps both
head beats with four head outputs of 2 inputs (``AA_HEAD_IN=2`` and
``AA_HW_W=64``), so the beat select and the second requantization are laid
out. The reduced aa_feat keeps
features 0 and 6 and leaves out the stages that no kept feature reads, because
those stages would take it past 35,000 cells.

The reduced-size defines of aa_feat leave its default build unchanged as far
as the cell counts and the unit benches show. A formal equivalence check of
the two builds was started and did not finish. The layout sizes of aa_seed,
aa_clus and aa_feat are also simulated by their benches (Aachen-MLP
verification, Layout sizes). Those of aa_cal, aa_l1, aa_l23 and aa_wts are not
simulated, and no layout size is linted, because ``make lint`` covers the
shipped builds only. Nothing checks the size defines at elaboration, and the
interface specification (Layout sizes) gives what a wrong set does.

Constraints
^^^^^^^^^^^

The layout SDC gives every kind of net between units one latest and one
earliest arrival time, each with its reason in the file. The receiving unit
takes them as input delays and the driving unit must meet them, so the two
sides of a boundary add up to one cycle. The chip pins get a latest arrival of
400 ps at the inputs and 1,000 ps at the outputs.

The earliest arrivals are counted from the clock pin of a register of the
unit, because from the ideal edge every input of a unit with a deep clock tree
fails hold by the whole insertion delay (255 ps on the link inputs of aa_rx at
the slow corner), and the repair runs out of buffers. Each earliest arrival is
a single clock-to-output of 20 or 40 ps, so input hold of every unit rests on
the clock tree of the receiving unit. aa_rx needed 230 hold buffers after
clock tree synthesis.

Results
^^^^^^^

The table gives the last run of every unit as ``make pnr-report`` prints it,
with the commit that the run started from in the RTL column (see Runs). Every
unit passes. Sizes and cell counts are those of the flow's report, so a
reduced unit is given at its layout size.

=======  =================================  ======  =====  =====  ========  ======  ========  =======  =======  ========  ===  =======  ======
Unit     Size used                          Cells   Area   Util.  WC setup  WC TNS  BC setup  BC hold  WC hold  Unrouted  DRC  RTL      Result
                                                    (um2)         (ps)      (ps)    (ps)      (ps)     (ps)
=======  =================================  ======  =====  =====  ========  ======  ========  =======  =======  ========  ===  =======  ======
aa_rx    whole                              22,734  3,428  39%    +302.5    0.0     +377.1    +8.9     +3.1     0         0    030e862  pass
aa_cal   AA_NUM_CELLS=16 AA_NUM_LINKS=4     21,110  2,424  42%    +216.4    0.0     +374.5    +36.0    +56.0    0         0    030e862  pass
         AA_CODES_W=112 AA_ES_W=288
aa_seed  AA_NUM_CELLS=24 AA_NUM_LINKS=6     26,217  3,199  42%    +148.3    0.0     +377.4    +21.4    +31.6    0         0    bf309da  pass
         AA_ES_W=432 AA_NBR_W=576
         AA_SEED_BCAST=2
aa_clus  AA_NUM_CELLS=8 AA_NUM_LINKS=2      17,672  2,115  42%    +310.4    0.0     +385.5    +30.1    +47.3    0         0    030e862  pass
         AA_ES_W=144 AA_NBR_W=64
         AA_RINGS_W=16
aa_feat  AA_NUM_CELLS=24 AA_ES_W=432        34,785  4,357  41%    +109.7    0.0     +388.6    +22.5    +33.6    0         0    bc7bce5  pass
         AA_RINGS_W=48 AA_FEAT_CLUSTERS=1
         AA_FEAT_KEPT=65
aa_l1    AA_L1_N=4 AA_L1W_W=768             27,885  3,282  42%    +206.3    0.0     +384.0    +27.8    +39.8    0         0    acd8d5d  pass
         AA_L1_ACTS_W=40
aa_l23   AA_L2_N=2 AA_L2W_W=512             27,447  3,285  41%    +228.1    0.0     +367.5    +22.8    +29.4    0         0    0d8928d  pass
         AA_L2_ACTS_W=20 AA_HEAD_IN=2
         AA_HW_W=64
aa_exp   whole                              20,689  2,875  41%    +312.1    0.0     +384.9    +13.5    +6.7     0         0    bc7bce5  pass
aa_wts   AA_WTS_CAL_CELLS=1                 39,632  4,104  40%    +38.9     0.0     +153.5    +34.2    +84.9    0         0    caecaa4  pass
         AA_WTS_NBR_ROWS=1 AA_WTS_FEAT_N=1
         AA_WTS_L1_N=1 AA_WTS_L1_IN=2
         AA_WTS_L2_N=1 AA_WTS_L2_IN=1
         AA_WTS_HEAD_N=1 AA_WTS_HEAD_POS=1
         AA_WTS_HEAD_IN=1
aa_out   whole                              6,413   929    41%    +76.3     0.0     +246.5    +23.4    +32.7    0         0    f7ec903  pass
aa_ctl   whole                              34,470  3,619  40%    +254.4    0.0     +381.6    +31.0    +48.7    0         0    7f7e209  pass
=======  =================================  ======  =====  =====  ========  ======  ========  =======  =======  ========  ===  =======  ======

Runs
^^^^

The layouts ran through ``make pnr`` one or two at a time, with three cores
each, beside other work. Each took 6 to 48 minutes, and its detailed routing
peaked at 2.6 to 9.4 GB. Six units first started from commit bf309da and five
from commit acd8d5d, after the changes of aa_exp and of the MAC arrays. The
two commits hold the same RTL, config and SDC for the first six units.

Two later changes touched unit RTL. The I2C target of aa_ctl lost its lock
input, so aa_ctl was laid out again from commit 6d9525b (45 minutes, routing
peak 8.0 GB). The size checks added generate branches that a supported build
does not take to aa_rx, aa_cal, aa_seed, aa_clus, aa_feat, aa_l1, aa_l23 and
aa_wts. aa_rx, aa_cal, aa_clus and aa_l23 were laid out again from commit
030e862, which holds them, and each gave the figures of its earlier run to the
last digit (27 to 42 minutes, routing peaks 5.7 to 8.3 GB). The run of aa_seed
from 030e862 was killed in detailed routing when the machine ran out of
memory, and aa_feat, aa_l1 and aa_wts were not laid out again for lack of
time, so their rows are those of bf309da and acd8d5d. aa_exp and aa_out have
not changed since acd8d5d.

The CRC readback changed aa_wts and aa_ctl. aa_wts was laid out from commit
53a0a14 (about 66 minutes, routing 35 minutes with a peak of 9.3 GB) and
aa_ctl from commit 6f25866 (routing 41 minutes, peak 8.5 GB), both beside a
``make synth`` run and testbench builds. A second run of aa_seed, started from
the release RTL at the start of that work, was stopped in detailed routing to
free memory for the synthesis, so aa_seed keeps its row of bf309da.

The position head changed aa_l23, aa_wts, aa_ctl, aa_exp, aa_out and aa_feat.
aa_ctl was laid out from the interface commit 7f7e209, whose aa_ctl is that of
the final tree (about 70 minutes with routing peaks near 8 GB, beside testbench
builds), aa_wts from 9aeb4da and aa_l23 from 0d8928d, two at a time, and
aa_out from f7ec903 beside the end of the aa_wts run. The
first run of aa_l23, from 0045f5c, stopped in synthesis because the layout SDC
gave no budget to the new ports. 0d8928d adds them (``l23_du``, ``l23_dv``,
``exp_du`` and ``exp_dv`` with the crossing records, ``l23_pos_clip`` with the
gated layer-one flags). ``make synth``, whose 80 to 90 minutes and 5.8 GB could
not run beside the layouts, which may have nothing above 2 GB beside them, ran
after them on bc7bce5 (synthesis step 42 minutes and 5.4 GB), and aa_feat,
whose change is the width of the sideband means, and aa_exp were laid out from
the same commit. aa_l23, aa_out and aa_feat were synthesized alone at full
size on f7ec903 (``make gate-syn``, 154,080, 6,507 and 154,780 cells), and
``make gate-top`` ran the three as gates on bc7bce5 (build 6.6 GB).

The bank write order changed aa_wts alone. aa_wts was laid out from commit
caecaa4 with four cores, with testbench builds beside it, in 65 minutes
(routing 42 minutes with a peak of 9.9 GB).

The position head also changed the MAC array and requantization files that
aa_l1 shares with aa_l23 (``aa_mac_array.v``, ``aa_requant.v`` and the new
``aa_mac_pick.v``), but aa_l1 was not laid out again, so its row is still
that of acd8d5d and its current array is timed only by ``make synth``.

Gate level
----------

``make gate-top`` builds the top-level testbench on a netlist in Verilator and
runs ``gate_random`` against the C model. ``make gate-reset`` starts a netlist
from X in Icarus, runs it through the shortest reset and checks the control
outputs and registers. Neither check uses cell timing. The variables that
choose the netlist and the units run as gates are listed in the verification
plan (Aachen-MLP verification, Gate level).

Netlists
^^^^^^^^

Neither simulator here can hold the whole netlist of ``make synth``. From the
memory per cell measured on unit netlists it needs about 23 GB in Icarus and
60 GB in Verilator, and the Verilator build of aa_feat with aa_l23 as gates
took 5.8 GB and 25 minutes for about 280,000 cells. The checks therefore run part of the design as gates and
the rest as RTL, in one of two ways:

* ``GATE_FROM=synth`` takes the ``make synth`` netlist and swaps units for their
  RTL. Without ``GATE_UNIT`` it keeps aa_ctl, aa_out and the logic of aa_top
  (reset synchronizers and tree voters included) as gates, and
  ``GATE_UNIT`` names the units to keep as gates instead.
* ``GATE_FROM=unit`` takes the netlist of each unit of ``GATE_UNIT`` from the
  flow's synthesis of that unit alone at full size (``make gate-syn``) and
  splices it into the RTL top level.

Every data-path unit has run as gates from the ``make synth`` netlist of
50d63d5, in groups that fit in memory, with the random and the
plus-or-minus-127 weight sets. aa_wts (1,395,776 cells) runs as RTL in every
gate run. Its netlist is estimated, not measured, at about 15 GB to compile in
Icarus and about 29 GB in Verilator, and the weight sets need it as RTL anyway,
because they are loaded through the backdoor bound into its RTL store.
On the RTL with the position head, aa_feat, aa_l23 and aa_out ran as gates
from their own synthesis (bc7bce5, see Measured results).

Cell models
^^^^^^^^^^^

The Verilator build takes its flops from ``dv/gate/aa_gate_flops.v`` instead
of the flow's models, because the sequential primitive of those models runs as
blocking logic in Verilator, so a flop can take the new value of the flop
before it on the same edge. A netlist with any other sequential cell stops
that build. Icarus keeps the flow's models.

Testbench
^^^^^^^^^

The netlist build of the testbench (``AA_TB_GATE``) leaves out the upset
injector, the bound checkers and the cover, reset and swap tests, because they
name RTL internals. Verilator starts registers at random values, not X, so only
the Icarus bench checks reset from X. Icarus has no DPI to the C model, so the
expected values of that bench (register defaults, ``STATUS`` after lock and
fill, the header of an empty crossing) are typed from the interface
specification.

The ASAP7 cell models set a time unit of 1 ns, and in the netlist build they
came before the testbench files, so the bank backdoor's waits for the middle
of a cycle shrank to zero and the banks kept their reset values (297 of 8,927
slots mismatched). The netlist build now runs every file in the testbench's
time unit (``--timescale-override``), and ``gate_random`` reads every constant
of both banks back from the RTL store after loading and fails on a difference.

Measured results
----------------

The table gives every measured result in full, and the README gives one short
row per target. The figures of the CI targets come from one ``.ci/run`` of a
clean clone of commit f7ec903, the RTL with the position head, on a machine
that also ran a layout, the campaign, the bank-bit sweep and a gate-level
build. The CI run passed lint, elaboration, the proofs, all 93 tests, the
coverage judgement and the mutant table, and it missed the CI time limits. The
campaign and the sweep ran on the same commit. The later commits change no
RTL. They change the documents, the build of the aa_wts bench, the tests named
by mutant rows m34 and m36 and a script that compares the cover points of two
runs. Every other figure names the tree it ran on.

.. list-table::
   :header-rows: 1
   :widths: 18 18 46 18

   * - Target
     - Requirement
     - Measured
     - Make target
   * - Corrected energy accuracy
     - 99% of 100,000 clusters within 2 LSB of float64
     - 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB; with the
       fitted position weights 10,271 clusters, 100.000% within 2 LSB
       (``top_pos_accuracy``)
     - ``make run-top_accuracy``, ``make run-top_pos_accuracy``
   * - Exponential stage error
     - at most 2^-14 relative over all 65,536 inputs
     - largest 7.88e-6 (2^-16.95) at z = -27373 for each of six raw energies
       from 1 to 2^24 - 1
     - ``make run-exp``
   * - Bit-exact with the C model
     - every output word
     - 0 mismatches over 52,435 crossings of the accuracy run and 11,218 of the
       random run, and in every position test, U and V exact on every cluster
     - ``make run-top_accuracy``, ``make run-top_random``,
       ``make run-top_pos_*``
   * - Position correction (a figure of the feature, not a target)
     - none
     - RMS residual of U and V against the generator's true shower position on
       showers the fit did not use: 0.2726 and 0.2709 cell with the plain
       centroid, 0.2305 and 0.2179 with the head and the fitted weights (91,981
       clusters of the C model); from the words the RTL sent in
       ``top_pos_accuracy`` on f7ec903, 0.2831 and 0.2821 against 0.2442 and
       0.2296 (9,583 clusters), with U and V exact on all 10,271 clusters
     - ``make position-residual``, ``make run-top_pos_accuracy``
   * - Three clusters per crossing at full occupancy
     - no drops
     - 502 of 502 valid full-occupancy crossings carried three clusters
     - ``make run-top_full_occupancy``
   * - One upset and one glitch per crossing
     - no corrupted word in 200,000 crossings
     - on the RTL of the bank write order (caecaa4, testbench of 6659dcf):
       200,000 crossings (8 seeds of 25,000), 0 corrupted words, 0 ``m_valid``
       faults, 0 failed assertions, 197,464 corrections counted (12 minutes
       wall, 3 runs at a time); on f7ec903, 197,634 corrections with each of
       the 700 scanned control registers upset in every seed
     - ``make campaign``
   * - Every glitch point paired with an upset of another copy
     - no corrupted word
     - 2,000 crossings, each of the 232 combinations of glitch kind, cycle and
       offset in each of 8 rounds, 0 corrupted words
     - ``make run-top_campaign_valid``
   * - Every control flop flipped once
     - no corrupted word
     - 5,805 flips (8 bits of each bank register, every reset chain stage,
       every register of the CRC walker, the snapshots and the head's selects)
       over 14,347 crossings, 0 corrupted words, exact upset counts per group
     - ``make run-top_upset_flops``
   * - Every bank bit flipped once
     - no corrupted word
     - on the RTL with the position head (f7ec903): 107,615 flips over 138,542
       crossings, 0 corrupted words, 0 failed flips
     - ``make upset-sweep``
   * - Clock
     - 560 MHz at the ASAP7 slow corner
     - met before placement on caecaa4 (the RTL of the bank write order):
       setup +469.6 ps, TNS 0, no failing endpoint, hold +71.9 ps with an
       ideal clock, worst path ending in aa_wts +675.4 ps (request register to
       a holding lane, through the order decode); reset trees buffered
       +588.4 ps setup and +287.2 ps hold; on bc7bce5 +423.6 ps and
       +581.1 ps; no net
       over a slew, capacitance or fanout limit once the reset trees are
       buffered
     - ``make synth`` (timing step ``make synth-report``)
   * - Size
     - none stated
     - on caecaa4: 2,175,214 cells, 156,093 flops, 234,422 um2; on bc7bce5
       2,184,383 cells, 156,040 flops, 235,711 um2, no latch
       (synthesis step 42 minutes and 5.4 GB); the RTL with the CRC readback
       (9678623) had 2,156,444 cells and 153,336 flops
     - ``make synth``
   * - Protected registers
     - configuration and control state triplicated and voted
     - on caecaa4: 138 protected registers of 35,425 bits in 106,275 flops
       (bc7bce5: 137 of 35,409 bits in 106,227 flops); 21
       kept voters of 538 bits, among them the three reset tree voters over six
       kept synchronizer chains
     - ``make synth`` (count step ``make synth-count``)
   * - Layout at 560 MHz
     - every unit routed, no DRC, no negative slack at WC and BC
     - met by all 11 units; aa_wts on caecaa4 (the RTL of the bank write
       order); on the RTL with the position head aa_l23 (0d8928d), aa_out
       (f7ec903), aa_ctl (7f7e209, whose aa_ctl is that of this tree), aa_feat
       and aa_exp (bc7bce5); worst WC setup +38.9 ps (aa_wts), worst hold
       +3.1 ps (aa_rx at WC), TNS 0; the other units keep earlier rows (see
       Layout, Results)
     - ``make pnr``, ``make pnr-report``
   * - Gate-level test
     - the netlist passes one top-level test
     - on bc7bce5, aa_l23, aa_out and aa_feat as gates from their own synthesis
       at full size (154,080, 6,507 and 154,780 cells, build 6.6 GB), every
       other unit as RTL, with the pos_random and pos_pm127 banks, 300
       crossings and 9,174 slots per run, 0 mismatches (475 and 838 clusters);
       earlier, every data-path unit as gates from the ``make synth`` netlist
       of 50d63d5 in three builds, and aa_ctl, aa_out and the logic of aa_top
       from that of 9678623, 0 mismatches
     - ``make gate-top GATE_UNIT=<units> GATE_WEIGHTS="random_s1 pm127"``
   * - Reset from X
     - control outputs and state known after reset
     - passed on the ``make synth`` netlist of bc7bce5 with aa_rx, aa_ctl,
       aa_out and aa_top's own logic (reset synchronizers and tree voters) as
       gates, 70,284 cells: from X through the shortest reset, 9,894
       ``m_valid`` pulses checked after the lock, 57 minutes and 0.38 GB
     - ``make gate-reset``
   * - Formal proofs
     - every job proves
     - 9 of 9 jobs pass, the aa_out proof with the U and V rule, the POS flag
       and the event counts
     - ``make formal``
   * - Coverage
     - 90% of lines and branches, every cover point
     - 871 of 871 lines and 342 of 342 branches (100%) over the 89 data files
       of the CI run of f7ec903, every cover point hit at least ten times, the
       nine of the position head among them (clip of *du* or *dv* at each
       limit, U and V clipped at 0 and at 63, carries into U and V, an empty
       slot beside a POS flag)
     - ``make coverage``
   * - Mutants
     - every row killed or proved equivalent, at most two waived
     - 42 live rows (deliberate test bugs), six of them from the two pools of
       the position head (second head beat, U and V rule, POS flag): 38 killed,
       m04, m37 and m38 proved equivalent, m30 waived with its reason, none
       open, in the CI run of f7ec903
     - ``make mutants``, ``make mutants-equiv``
   * - CI time
     - at most 30 minutes on 8 cores and 150 core-minutes
     - missed: the run of f7ec903 took 57 min 14 s wall and 277 core-minutes
       (checks 712 s, tests 12,418 s of which the top-level build 4,140 s,
       mutants 3,522 s of CPU) with an empty compiler cache, on a machine that
       also ran a layout, the campaign, the sweep and a gate-level build; the
       run of the CRC tree on the CI machine took 35 min 8 s (Aachen-MLP known
       issues, Verification)
     - ``.ci/run``
