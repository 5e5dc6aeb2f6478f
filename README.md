# Aachen-MLP

Aachen-MLP is the radiation-tolerant digital core of a calorimeter trigger
concentrator. Every bunch crossing (one strobe every fourteen cycles of a
560 MHz clock) it takes twelve 32-bit link words carrying 48 compressed cell
energies, calibrates them, finds up to three clusters on a hexagonal cell grid,
computes 24 features per cluster, evaluates a 24-32-16-2 integer network on 352
multipliers, corrects the cluster energy through a hyperbolic-CORDIC
exponential and sends four 32-bit words exactly ten crossings later.
Configuration and control state are triplicated and voted, slow control is an
I2C target, and fast commands arrive with every crossing.

```
 s_link_data ──► aa_rx ──► aa_cal ──► aa_seed ──► aa_clus ──► aa_feat ──┬──► aa_l1 ──► aa_l23 ──► aa_exp ──► aa_out ──► m_data
 (12 x 32)     delay,     decode,    local max,  rings,      24        │   192 MACs   128 + 32   CORDIC     order,     m_valid
 s_strobe      checks     gain,      top three   ownership,  features  │              MACs       exp, x E   triple
 s_fcmd          ▲        threshold    ▲         sums          ▲       └── sideband delay line ───────┴────► sampling
                 │            ▲        │           ▲           │               ▲          ▲          ▲          ▲
 i2c_scl/sda ─► aa_ctl ───────┼────────┼───────────┼───────────┼───────────────┼──────────┼──────────┼──────────┘
 (phase, BC, I2C,  │          │        │           │           │               │          │          │
  registers,       └──────► aa_wts: two triplicated banks of every constant, bank history per crossing
  counters)
```

The specification is [doc/interface.rst](doc/interface.rst), with the
exponential stage in [doc/exp.rst](doc/exp.rst), the verification plan in
[doc/verification.rst](doc/verification.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Software sees the block through
[sw/aa_mlp_regs.h](sw/aa_mlp_regs.h).

## Release status

Release 1.0 is not declared. Every feature of the requirements is built, every
test of `make ci` passes, and no known issue below is a data corruption or a
hang. Two targets are missed and stand between the block and the release:

- Layout. Not every unit has a routed, DRC-clean layout with positive slacks
  at both corners from `make pnr` on the release tree (see Layout). The
  detailed routing of a 25,000 to 35,000-cell unit on ASAP7 takes about
  7.5 GB and an hour on two cores. The runs were started four and more at a
  time by hand, past the two that `make pnr` sizes for this machine's memory,
  and the kernel stopped three of them for lack of memory.
- CI time. The `.ci/run` of the release tree took 84 minutes and
  224 core-minutes on a machine shared with the layouts, against a budget of
  30 minutes on 8 cores and 150 core-minutes. No run on an idle machine was
  made, so the figure that CI itself would measure is not known.

The 200,000-crossing campaign and the sweep of every bank bit were measured on
the RTL before the reset changes and were not rerun, and the timing step of
`make synth` was not rerun on the release RTL (see Known issues).


## Features

| Feature | Unit |
|---|---|
| Link capture, odd parity and BC checks, per-link delay of 0 to 7 crossings, BC0 alignment, mask, test pattern | aa_rx |
| Exponent-mantissa decode, 12-bit gains, thresholds, 18-bit saturation, crossing total | aa_cal |
| Local maxima on a programmable neighbor table, ranking, three seeds, overflow | aa_seed |
| Three-ring footprints, ownership by seed rank, 24-bit sums and counts | aa_clus |
| 24 features per cluster through one pipelined reciprocal, standardization | aa_feat |
| Layer one on 192 multipliers, requantization with round half to even and ReLU | aa_l1 |
| Layer two on 128 and the head on 32 multipliers, log correction and quality | aa_l23 |
| Hyperbolic CORDIC exponential with merged early iterations, energy multiply | aa_exp |
| Ordering, quality cut, header, temporal triple sampling of the output | aa_out |
| Two triplicated banks of every constant, swap arming, ten-entry bank history | aa_wts |
| I2C target, register file, 30 counters, fast commands, phase lock and relock | aa_ctl |
| Reduced builds AA_NO_EXP (linear correction) and AA_NO_SHAPE | all |

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices
and ABC, GCC and Python 3 with NumPy. ccache is installed by `.ci/run` if it
is missing. The test command is

```
make ci
```

It runs the tests with coverage on beside lint, elab, formal and the mutant
table, and judges the coverage data as soon as the tests end. Each step is
sized from the number of cores, held to about 2 GB of free memory per core:
one top-level compile job and one test per core, half as many mutant runs and
a quarter as many proofs, and two compile jobs per unit bench (one below four
cores). The unit benches fill the cores while the top-level bench builds, at a
lower priority so that they do not slow that build down. Every top-level test
starts as soon as the top-level build ends, ahead of any unit bench still
queued, and none starts when that build fails. Each bench's mutant baseline
waits for that bench in the test run and, when the tree is exactly the
committed one, takes its verdict instead of running it again. The unit
benches, the mutant baselines and the mutant rows compile through one ccache
in `build/ccache`, which starts empty in every run, so a mutant copy
recompiles only the files that its fault changes. `.ci/run` checks the tools,
installs ccache and NumPy if they are missing, calls `make ci`, and prints the
wall time and the CPU time (user plus system of every child) at the end. The
last run took 84 minutes and 224 core-minutes on a machine shared with layout
and synthesis runs (see Measured results).

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, AA_NO_EXP and AA_NO_SHAPE builds | yes |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make formal` | SymbiYosys proofs of the protection cell, cluster ownership and sums, output order, bank history and the crossing slot | yes |
| `make test` | every unit bench and top-level test, ending in a `N passed, N failed` line; `COVERAGE=1` instruments every bench and writes one data file per test | yes, with `COVERAGE=1` |
| `make coverage` | judges the line, branch and cover-point data of the last instrumented run, or runs the list first when there is none | yes |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` (deliberate test bugs), each row on a copy of the tree; a surviving row fails | yes |
| `make campaign` | the upset and glitch campaign, 8 seeds of 25,000 crossings | no |
| `make synth` | ASAP7 synthesis through the OpenROAD flow with every unit kept as a module, the cells, flops and area of each unit, the copy count of every protected register (the phase, lock and late-slot copies included) and the check that every kept voter stays a cell of its own, then gain-based buffering, slow-corner timing and the reset synchronizer check | no |
| `make synth-count` | the unit table and copy count of an existing synthesis result, without timing | no |
| `make pnr` | every unit through the stock OpenROAD flow from one config (`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`), several at a time within the memory and cores found; `PNR_UNIT` picks one | no |
| `make pnr-report` | one table of every laid-out unit, judged on routing, router DRC and the slacks at both corners | no |
| `make gate-top` | the top-level testbench on the netlist of `make synth` with the ASAP7 cell models in Verilator, against the C model | no |
| `make gate-reset` | the netlist of `make synth` started from X in Icarus, through the shortest reset, with the control outputs and registers checked | no |
| `make upset-sweep` | one flip of every bank bit, split over two processes | no |
| `make mutants-equiv` | the equivalence proofs of the mutant rows recorded as equivalent or waived | no |
| `make tmr_prop-faults` | three deliberate faults in copies of the protection cell, each of which the register checker must catch | no |

Each test writes its log to `build/logs/`. A test that runs and fails but is
listed with its reason in `dv/known_failing.txt` is reported as a known failure
and does not fail the target.

Only the hardest units have a bench of their own: aa_seed, aa_clus, aa_feat,
the MAC arrays of aa_l1 and aa_l23, aa_exp, aa_wts, and aa_ctl together with
aa_out. aa_cal also has a small bench that carries its mutant rows. Every bench
takes its expected values from the C model or from a reference written from
the specification, as listed in [doc/verification.rst](doc/verification.rst).
aa_rx is checked by the top-level tests only.

## Measured results

All figures below come from the make targets named, run on this repository with
Verilator 5.052 and the OpenROAD flow of the machine. The simulation figures
come from one `.ci/run` of the release tree before its last changes, which
added the three layout-size unit benches and changed documents and layout
scripts only. `make campaign` and `make upset-sweep` were measured on the RTL
before the reset changes, as the known issues say.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB | `make run-top_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 8.73e-6 (2^-16.81) at z = -27407, none above 2^-14 | `make run-exp` |
| Bit-exact with the C model | every output word | 0 mismatches over 52,435 crossings of the accuracy run and 10,972 of the random run | `make run-top_accuracy`, `make run-top_random` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 valid crossings of full-occupancy showers carried three clusters, none dropped | `make run-top_full_occupancy` |
| No corrupted word with one upset and one glitch per crossing | 200,000 crossings | met on the RTL before the reset changes: 200,000 crossings (8 seeds of 25,000) with 0 corrupted words, 0 `m_valid` faults and 0 failed assertions, every one of the 645 scanned control registers upset in every seed, each of the 10 glitch points about 2,500 times per seed; not rerun on the final RTL | `make campaign` |
| Every glitch point paired with an upset of another copy | no corrupted word | 2,000 crossings, every one of the 232 combinations of glitch kind, cycle and offset taken in each of 8 full rounds of the bin list, 0 corrupted words, 0 `m_valid` faults, 0 failed assertions | `make run-top_campaign_valid` |
| Every control flop flipped once | no corrupted word | 5,107 flips over every scanned control flop (8 bits of each bank register), 0 corrupted words, exact upset counts per group; the sweep of every bank bit gave 104,971 flips over 136,375 crossings with 0 corrupted words on the RTL before the reset changes and was not rerun | `make run-top_upset_flops`, `make upset-sweep` |
| Clock | 560 MHz at the ASAP7 slow corner | on the RTL before the last change of aa_out, met before placement: worst setup slack +287.2 ps, TNS 0, no failing endpoint, after gain-based buffering (160,732 buffers) with no wire load; hold +71.9 ps with an ideal clock; with the reset trees buffered as well, reset paths +720.1 ps setup and +227.7 ps hold, no net over a slew, capacitance or fanout limit; the timing step on the release RTL was stopped in its first buffering pass to free memory for the layouts | `make synth` (timing step `make synth-report`) |
| Size | none stated | 2,121,499 cells, 152,036 flops, 228,629 um2, no latch; 126 protected registers of 34,555 bits held in 103,665 flops, the phase, lock and late-slot copies included; 18 kept voters of 535 bits, each its own cells (synthesis step 85 minutes, 5.3 GB) | `make synth` |
| Layout at 560 MHz | every unit routed, no DRC, no negative slack at WC and BC | missed: 2 of 11 units pass on the release tree (aa_ctl and aa_out, whole), aa_cal and aa_exp passed in an earlier run on the same RTL, and seven did not finish (see Layout) | `make pnr`, `make pnr-report` |
| Gate-level test | the netlist passes one top-level test | passed on the release netlist, with aa_ctl, aa_out and the reset synchronizers as gates and the other units as RTL (see Gate-level checks) | `make gate-top` |
| Reset from X | control outputs and state known after reset | passed on the release netlist, with aa_ctl, aa_out and the reset synchronizers as gates and the other units as RTL (see Gate-level checks) | `make gate-reset` |
| Formal proofs | every job proves | 9 of 9 jobs pass (engines, depths and times in the verification plan) | `make formal` |
| Coverage | 90% of lines and branches, every cover point | 812 of 812 lines and 314 of 314 branches (100%), every cover point hit at least ten times, the thinnest `cov_tb_upset_on_write` (10), over 58 tests: the 43 top-level tests of the CI run and all 15 unit benches of the release tree, the three layout-size benches included (811 of 811 lines in the CI run itself) | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows (deliberate test bugs): 28 killed, m04 proved equivalent, m30 waived with its reason, none open | `make mutants`, `make mutants-equiv` |
| CI time | at most 30 minutes on 8 cores and 150 core-minutes | missed as measured: 84 min 1 s wall and 224 core-minutes (lint, elab and formal 616 s and 19 core-minutes, tests 5,027 s and 178 core-minutes with a top-level build of 2,578 s and 67 core-minutes, mutants 3,194 s and 27 core-minutes), in a run that shared the 8 cores with five unit layouts and the full synthesis at a load average of about 20 throughout; no run on an otherwise idle machine was made | `.ci/run` |

The synthesis keeps every unit as a module of its own. Its cells, flops and
area per unit (`make synth`, with the submodules of each unit) are:

| Unit | Cells | Flops | Area (um2) |
|---|---|---|---|
| aa_rx | 25,418 | 4,180 | 3,504.3 |
| aa_cal | 61,599 | 3,446 | 7,003.6 |
| aa_seed | 63,785 | 4,606 | 7,566.8 |
| aa_clus | 69,447 | 3,650 | 8,280.4 |
| aa_feat | 133,380 | 12,043 | 16,942.7 |
| aa_l1 | 182,952 | 9,476 | 22,128.0 |
| aa_l23 | 136,205 | 7,038 | 16,596.2 |
| aa_exp | 13,972 | 1,717 | 1,920.0 |
| aa_wts | 1,393,534 | 102,094 | 140,165.9 |
| aa_out | 6,129 | 889 | 808.7 |
| aa_ctl | 33,364 | 2,505 | 3,412.0 |
| aa_top itself (sideband delay lines, reset synchronizers) | 1,714 | 392 | 300.6 |
| total | 2,121,499 | 152,036 | 228,629.2 |

### Layout

`make pnr` lays out every unit on its own through the stock OpenROAD flow on
ASAP7, from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`. It runs as many
units at once as the free memory (8 GB each) and the cores (2 each) allow, and
`PNR_UNIT` picks one. A unit of at most 40,000 cells in `make synth` is laid out
whole. A larger one is laid out at a reduced size given only as defines of the
shared header or of the unit's own source (`AA_SEED_BCAST` in aa_seed,
`AA_FEAT_CLUSTERS` and `AA_FEAT_KEPT` in aa_feat, the `AA_WTS_` defines in the
header of aa_wts), so every stage keeps its logic. The SDC gives every kind of
net between units one latest and one earliest arrival time with its reason.
The receiving unit takes it as its input delay and the driving unit must meet
it, so the two sides of a boundary always add up to one cycle. The earliest
arrivals are counted from the clock at a register of the unit, so that the
clock tree's insertion delay does not turn them into hold violations at every
input. No false path or multicycle exception is used. `make pnr-report` prints
the table from the flow's reports and fails a unit on a missing report or
corner, a stale or unnumbered result, an unparsed line, an unrouted net, a
router DRC violation, or a negative setup or hold slack at either corner.

The table below is the output of `make pnr-report` after the `make pnr` runs
of the release tree (RTL column: the commit each run started from).

| Unit    | Size used | Cells  | Area (um2) | Util. | WC setup (ps) | WC TNS (ps) | BC setup (ps) | BC hold (ps) | WC hold (ps) | Unrouted | DRC | RTL     | Result |
| ------- | --------- | ------ | ---------- | ----- | ------------- | ----------- | ------------- | ------------ | ------------ | -------- | --- | ------- | ------ |
| aa_rx   | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | b6b88fe | FAIL   |
| aa_cal  | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | -       | FAIL   |
| aa_seed | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | 1c8bd10 | FAIL   |
| aa_clus | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | b6b88fe | FAIL   |
| aa_feat | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | b6b88fe | FAIL   |
| aa_l1   | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | b6b88fe | FAIL   |
| aa_l23  | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | b6b88fe | FAIL   |
| aa_exp  | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | -       | FAIL   |
| aa_wts  | -         | -      | -          | -     | -             | -           | -             | -            | -            | -        | -   | b6b88fe | FAIL   |
| aa_out  | whole     | 5,675  | 841        | 42%   | +90.4         | 0.0         | +258.2        | +25.6        | +36.0        | 0        | 0   | b6b88fe | pass   |
| aa_ctl  | whole     | 32,185 | 3,376      | 40%   | +216.0        | 0.0         | +372.6        | +23.6        | +38.3        | 0        | 0   | 1c8bd10 | pass   |

The units that did not finish stopped at these points. The WC setup slacks
after clock tree synthesis and global routing come from the flow's reports of
those steps.

| Unit | Full cells | Size used (flow synthesis cells) | Furthest step | Best figures |
|---|---|---|---|---|
| aa_rx | 25,418 | whole (21,590) | detailed routing, stopped twice by the kernel for lack of memory, in its first pass at 60% with 1,721 violations | after clock tree synthesis no setup violation and 230 hold buffers; after global routing WC setup +260.8 ps, TNS 0 |
| aa_seed | 63,785 | 24 cells, 2 per broadcast beat (25,588) | detailed routing, third pass, still running when the session ended | 508 violations at 50% of the third pass; WC setup +163.0 ps after clock tree synthesis and +120.2 ps after global routing, TNS 0 |
| aa_feat | 133,380 | 24 cells, 1 cluster slot, features 0 and 6 (35,086) | detailed routing, stopped once by the kernel for lack of memory and started again, first pass still running when the session ended | 612 violations at 30% of the first pass; WC setup +90.7 ps after clock tree synthesis and +66.5 ps after global routing, TNS 0 |
| aa_wts | 1,393,534 | one word per section, two layer-one weights, one neighbor row of 48 bits (34,157) | detailed routing, stopped by the kernel for lack of memory after its first pass | 3,938 violations after the first pass; WC setup +27.0 ps after clock tree synthesis and +15.9 ps after global routing, TNS 0 |
| aa_clus | 69,447 | 8 cells, 2 links (17,066) | global routing, stopped by hand | WC setup +307.5 ps after clock tree synthesis, no hold violation |
| aa_l1 | 182,952 | 4 neurons (24,461) | global routing, stopped by hand | WC setup +0.07 ps after clock tree synthesis, TNS 0, no hold violation |
| aa_l23 | 136,205 | 2 layer-two neurons, head of 2 inputs (23,935) | global routing, stopped by hand | WC setup -2.1 ps after clock tree synthesis, TNS -3.9 ps, no hold violation |
| aa_cal | 61,599 | 16 cells, 4 links (21,950) | not run on the release tree | passed in an earlier run on the same RTL with the SDC before the earliest-arrival change: WC setup +132.0 ps, BC setup +282.8 ps, BC hold +23.1 ps, WC hold +36.2 ps, no unrouted net, no DRC |
| aa_exp | 13,972 | whole (15,590) | not run on the release tree | passed in the same earlier run: WC setup +138.3 ps, BC setup +295.7 ps, BC hold +26.3 ps, WC hold +46.8 ps, no unrouted net, no DRC |

The full cell counts come from `make synth`, and the counts in parentheses
from the flow's synthesis step at the reduced size. aa_ctl and aa_seed started
from a commit whose SDC gave `wts_blocked` the 650 ps budget of the other bank
status outputs, and aa_rx and aa_feat took their steps up to global routing
from that run and were started again at detailed routing, with the time of
the SDC set back so that the flow kept those steps. The release SDC gives it 800 ps, because aa_wts
closes the flag in the cycle of the crossing start that it decodes from the
voted phase, and that path failed by 73 ps at clock tree synthesis of aa_wts.
The later input delay only lowers the slack of the paths from that one input
of aa_ctl, by 150 ps, and the worst setup slack of the whole aa_ctl layout is
above that at both corners, so the aa_ctl layout meets the release SDC. aa_seed,
aa_rx and aa_feat have no such port.

aa_feat is reduced by two defines of its own besides the cell count.
`AA_FEAT_CLUSTERS` is the number of cluster slots that it computes (the others
are captured as empty), and `AA_FEAT_KEPT` is a mask of the features that keep
their standardization lane (bit *i* for feature *i*). A dropped feature is zero,
a dropped mean feature also drops its centroid from the sideband, and the
projections, weighted sums and ratios that no kept feature reads are not built.
The layout keeps features 0 and 6 (`AA_FEAT_KEPT=65`, log_e and var_u), so it
holds the whole reciprocal, the widest ratio multiply (SUU), one log and two
standardization lanes at full width and depth, and the column projection and
the SU and SUU weighted sums with all three adder levels in use. At their
defaults the new parameters give the same cell statistics after
`proc; flatten; opt` in Yosys as before they were added. The flow's synthesis
step of the default aa_feat gave 155,134 cells before and 154,783 after, with
the same 12,531 flops and the same submodule counts, so the 351 cells lie in
the mapping of the unit's own logic. A formal equivalence check of the two was
started and did not finish, so the default build is shown unchanged by these
counts and the unit benches only.


### Gate-level checks

Neither simulator here can hold the whole netlist of `make synth`, so both
checks swap units of the netlist for their RTL with `GATE_RTL`. Both checks
below used the netlist of `make synth` on the release RTL with aa_ctl, aa_out,
the reset synchronizers and the logic of aa_top as gates (41,207 cells) and the
other nine units as RTL.

| Check | Result | Make target |
|---|---|---|
| `gate_random` against the C model in Verilator | passed on the release netlist: 300 crossings of random, shower and full-occupancy traffic with link errors, BC0, resync and link reset, then `STATUS` and all 30 counters read over I2C and checked by the model while traffic went on, 8,929 output slots in all with 0 mismatches | `make gate-top` |
| Reset from X in Icarus | passed on the release netlist: from X through the shortest reset (two high samples), `m_valid`, `i2c_sda_oe` and `m_data` known and zero from the first cycle of reset, no acknowledge before the lock, lock at the first strobe, ID, REVISION, CTRL and `STATUS` (0x05, locked and fill done) read over I2C, all 30 counters read back zero, 9,629 `m_valid` pulses checked after the lock; 137,114 cycles in 41 minutes on a loaded machine | `make gate-reset` |


## Known issues

Every item below is a missed target, a weakness or a part not built, with its
reason. A test that runs and fails is also listed in `dv/known_failing.txt`.

### Layout and gate level

- `make pnr` has not produced the layouts a release needs. Only the units
  marked pass in the Layout table have a routed, DRC-clean layout with
  positive slacks at both corners on the release tree. The others stopped at
  the steps that the second table of Layout gives, with their best figures.
  The detailed routing of a 25,000 to 35,000-cell unit takes about 7.5 GB on
  ASAP7, and the routes of aa_rx, aa_wts and aa_feat were stopped by the
  kernel for lack of memory when four or more layouts ran beside the
  synthesis and the CI run, past the two at a time that `make pnr` sizes for
  this machine. aa_l1, aa_l23 and aa_clus were stopped by hand at global
  routing to free the machine.
- After clock tree synthesis aa_l23 misses setup at WC by 2.1 ps (TNS
  -3.9 ps), on the input from aa_l1 into the layer-two input register and on
  the phase input into the head requantization, and aa_l1 meets it by
  0.07 ps. Neither was routed, so whether the later repair steps close these
  paths is not known.
- aa_cal and aa_exp were not laid out on the release tree. They passed in an
  earlier run on the same RTL with the SDC before the earliest arrivals were
  counted from a register of the unit, and the reports of that run were not
  kept.
- The reduced aa_wts (34,157 cells in the flow's synthesis step) shrinks only
  the word counts of its sections. Its byte-position and read folds are
  therefore at most one level deep instead of ten (768 layer-one weights), and
  its copy comparison has a widest fan-in of 13 (the read bytes) instead of 79
  (a bank of layer-one weights).
- The reduced aa_feat computes cluster slot 0 and features 0 and 6 only, and
  leaves out the stages that no kept feature reads, because they would take
  the layout past 35,000 cells. These are the SUV subtraction with the diagonal
  projection and its weighted sum, the ring-sum fetch of the ring fractions,
  the seed coordinate table, the count capture and the whole v side, and its
  column adder trees (5 of 8 slots at 24 cells) are three levels deep but not
  full.
- The reduced aa_seed (24 cells, 2 per broadcast beat) ORs 2 losing compares
  per cell instead of 4 and merges in five tree levels instead of six. Six
  merging levels need more than 32 cells, and 36 cells with 3 per beat
  synthesize to 43,059 cells in the flow's synthesis step, over the
  40,000-cell limit.
- At reduced size the aa_l23 head sums 2 terms instead of 16, and aa_cal and
  aa_clus sum 2 and 1 group totals instead of 6, because these depths follow
  the sizes that were reduced.
- The layout sizes of aa_seed, aa_feat and aa_clus are simulated by
  `seed_reduced`, `feat_reduced` and `clus_reduced`, which call the C model on
  the reduced crossing padded to 48 cells, so a model fault shared by both
  sizes cannot be found by them. `feat_reduced` runs only the layout mask
  (`AA_FEAT_KEPT=65`, one cluster slot). The layout sizes of aa_cal, aa_l1,
  aa_l23 and aa_wts are not simulated, and `make lint` covers the shipped
  builds only.
- `tb_seed_reduced` and `tb_clus_reduced` repeat most of `tb_seed` and
  `tb_clus` (the instance, the padding of the model call and the directed
  cases) instead of one bench of each unit following the size defines, as
  `tb_feat` does.
- The clus bench drives random cell energies after its last crossing but keeps
  that crossing's total, so its `a_balance` check holds on that extra crossing
  only because of the values drawn.
- The `AA_WTS_` size defines are meant for a unit layout only. aa_top sizes the
  section buses from the shared defines, so a top-level build with them set
  would connect ports of different widths.
- An `AA_FEAT_KEPT` mask that keeps none of features 4 to 8 (for example 1)
  leaves the cell energies of the moments unread, and Verilator `-Wall` then
  warns on them.
- aa_seed accepts only sizes that divide the cells evenly into at most 13
  beats and fit six merge levels (at most 64 cells). Nothing checks this at
  elaboration, and a cell count that is not a multiple of `AA_SEED_BCAST`
  leaves its last cells out of the broadcast without a warning.
- Every earliest arrival of the SDC is a single clock-to-output of 20 or
  40 ps after a register clock of the unit, so input hold rests on the clock
  tree of the receiving unit. aa_rx needed 230 hold buffers at its link inputs
  after clock tree synthesis, and the other units that reached that step none.
- `make pnr-report` passes a unit laid out from a tree with local changes
  (a commit ending in `-modified`).
- The top Makefile includes `syn/*.mk`, which also reads `syn/config.mk`, so
  its exports (`DESIGN_NAME` and the synthesis hierarchy options) reach the
  environment of every target. The layout config sets those options itself.
- The whole `make synth` netlist was not simulated. From the memory per cell
  measured on unit netlists it needs about 23 GB in Icarus and 60 GB in
  Verilator. Both gate-level checks ran aa_ctl, aa_out, the reset synchronizers
  and the logic of aa_top as gates (41,207 of 2,121,499 cells) and the other
  nine units as RTL.
- The timing step of `make synth` (`make synth-report`) was not rerun on the
  release RTL. Its run was stopped after 20 minutes in the first buffering
  pass, at 6.3 GB, because the machine was short of memory for the layouts
  beside it, so the clock figures are those of the RTL before the last change
  of aa_out (the reset gate of `m_data` after the data vote and one more kept
  voter). The synthesis step and the copy count were rerun on the release RTL.
- `gate_random` runs with the reset banks, because a netlist has no bank
  backdoor and loading a bank over I2C takes millions of cycles, so every
  weight and scale is zero. The gate build leaves out the upset injector, the
  bound checkers and the cover, reset and swap tests, because they name RTL
  internals. Verilator starts registers at random values, not X, so only the
  Icarus bench checks reset from X, and neither simulator uses cell timing.
- The expected values of the Icarus reset bench (register defaults, `STATUS`
  after lock and fill, the header of an empty crossing) are typed from the
  specification, because Icarus has no DPI to the C model.

### Synthesis and timing

- The timing of `make synth` is taken before placement. OpenROAD buffers every
  net by gain (160,732 buffers in 192,126 nets), wire load is not modelled and
  the clock is ideal, so placement will use part of the slack. The tightest
  stages are the requantization of layer one and layer two (+287 ps and
  +328 ps), whose multiplier select is decoded from a phase copy in the same
  cycle, and the standardization multiply of aa_feat (+477 ps). No placement
  or routing of the full design was run.
- The main figures are taken with the three reset trees unbuffered and leave
  the reset paths out. The tree drivers are the three nets over the
  capacitance limit (about 318.8 fF against 184.32 fF), and 1,544 nets are
  over their slew limit. A second pass buffers the reset trees and repairs the
  design again (27,599 more buffers in 89,522 nets), after which no net is over
  a limit and the reset paths are timed, among them the combinational path
  that the port gating in reset adds from the reset trees through a kept vote
  to `m_data`, `m_valid` and `i2c_sda_oe`.
- Every comparison and OR-tree stage resets from tree 0, so tree 0 carries more
  load than trees 1 and 2.
- The synthesis keeps every unit as a module, so nothing is optimized across
  unit boundaries. Its cost was not measured. The sideband delay lines are
  dissolved into aa_top and count in its own row of the unit table. The copy
  count's failure cases were tried on a small design only, not on the full
  netlist.
- The figures of `make synth` come from `make synth-count` and
  `make synth-report` on the results of the synthesis step of `make synth`,
  because that run stopped at its copy check on a report-script fault (the
  liberty decompression notes in the cell statistics), which is fixed.
- The layout SDC and the synthesis SDC budget the chip pins differently. The
  unit layouts give the pin inputs a latest arrival of 400 ps and the pin
  outputs 1,000 ps, while `make synth` sets every pin delay to 30 percent of
  the cycle at the latest and 5 percent at the earliest.
- The paths from the aa_feat sideband into the delay lines of aa_top, and those
  from the reset vote and the sideband shift decode of aa_top, lie in aa_top,
  which no unit layout holds, so only `make synth` times them.

### Upsets and glitches

- `make campaign` (200,000 crossings) and `make upset-sweep` were not rerun on
  the final RTL, whose comparison stages now reset and whose ports are gated in
  reset. `top_campaign`, `top_campaign_valid`, `top_upset_flops` and the reset
  tests run on it in CI.
- The campaign flips configuration and control flops only, as the fault model
  says. Flops that the specification counts as data are not flipped, among
  them the staged weight rows, the requantization shifts, the header bank bit
  and the test-pattern link words, which hold a copy of a constant for one beat
  or one crossing. A flip there changes one cluster or one header of one
  crossing.
- The campaign's traffic has the same timing in every seed, and only the data
  and the kind of bank burst vary. Upsets meet I2C writes 27 to 37 times per
  seed within two cycles of a write commit, because the bus itself is slow.
  `top_cover_upset_write` covers the case directly.
- In a cycle that begins a crossing the aa_ctl checker cannot tell a new upset
  of a phase copy from an unrepaired one, so an unrepaired copy is caught one
  cycle later there.
- The counter bounds of the campaign still allow two events for each
  synchronizer stage upset, although one stage upset resets nothing, because
  two such upsets in consecutive crossings can set both chains for a cycle.
- `top_upset_flops` flips 8 random bits of each bank register by default (about
  1,700 of 101,176 bank flops). `make upset-sweep` flips every bank bit in two
  processes and takes about 15 minutes, outside CI.
- The upset scan leaves out 266 cells, all of them loop variables of clocked
  `for` loops that synthesis removes, so no hardware flop is left out. The
  testbench sorts flops into the counter groups by hierarchy name, and the
  swap check reads the active bank, the swap event and the `CNT_SWAP` copies by
  hierarchy name, so a renamed register shows as a count mismatch or a check
  failure.
- The first stage of the I2C synchronizer is three voted flops that are not
  compared, because its copies may resolve a pin edge one cycle apart, so an
  upset there is outvoted but not counted.
- An upset in a captured link word or a delay line shows as a parity error of
  that link and is counted in `CNT_LINK` and `LINK_ERR_STICKY`. Counters 16 to
  24 are fed from data registers, so an upset in data can change one crossing's
  count along with its words.
- An upset of one phase, lock or late-slot copy together with a glitch on the
  wire of another copy into aa_out defeats the vote, because it is two faults
  in one triplicated register. The specification places these wires outside
  the output path.
- The register checker reads every copy 1 ps after the clock edge and takes
  any later change as an upset, so an injection in the first picosecond of a
  cycle would fail it falsely (every injection of the testbench is at 900 ps).
  It names the comparison stages of the protection cell and assumes two of
  them, and the aa_tmr_reg proof has its own harness and does not use it.
- `top_reset_counters` flips its WTS and REG copies three and two cycles
  before `rst` rises, so their events reach the counters at A2 and A3, inside
  reset. Only the CTL flip one cycle before the rise, and an event-path flip
  that lands in the first two stages of a group, show that a reset empties the
  comparison stages.

### Verification

- The ends of the blocked window are placed to the cycle only without a relock
  and with a relock at phase 9 of crossing n + 4 or at phase 5 of crossing
  n + 9. Relocks at other phases and a swap carried by a relock strobe are
  checked for the bank of every crossing (`top_relock_bank`) but not at the
  ends of the window.
- The swap check never judges a swap that is still open when a run ends or a
  reset comes, so a missing bank change, event or count in the last fourteen
  cycles before either is not reported.
- The top-level build and tests set most of the CI time against its budget of
  30 minutes on 8 cores and 150 core-minutes. The five largest functions of
  the build are coroutines of the testbench's processes, which Verilator
  cannot split (the largest has 42,470 lines in a 3.3 MB file), and
  `--output-split-cfuncs` does not split one scheduling function of 31,190
  lines either, so they set the floor of the build's wall time on many cores.
- The split of the generated top-level code into files can shorten the wall
  time of the build only on many cores and not its CPU time, because every
  file compiles on its own and loads the 110 MB precompiled header again.
- Every testbench time point makes Verilator evaluate the design again, and
  most tests still have four time points per cycle and the campaign about five
  (see Aachen-MLP verification, Time points in a cycle).
- The mutant table starts with the tests, so the wall time of its CI step
  includes the wait for the unit benches. A mutant baseline takes the test
  run's verdict only when `git status` shows a clean tree, and with any local
  change every baseline runs in its own copy.
- The unit benches run at nice 5 during `make ci`, and the checks at nice -5,
  so on a machine shared with other work the unit benches and the mutant rows
  that wait for them finish later. The memory guard of `make ci` reads the
  free memory once at the start.
- The wall-clock limits of the proofs (900 s in `aa_clus.sby`, `FORMAL_LIMIT`
  of 1,200 s) and of the mutant runs (900 s, bench build included) count time
  lost to machine load, so a proof or a mutant row can time out on a loaded
  machine.
- `top_reset_counters` and `top_reset_ports` are long, because a full read of
  the control space over I2C takes about 222,000 cycles even at the shortest
  bus timing that the specification allows. CI runs `top_reset_counters` from
  initial-state seed 7 only, and `make run-top_reset_counters FULL=1` runs
  seeds 3, 7 and 11.
- The top-level testbench drives the I2C bus at the shortest timing of the
  specification (SCL low and high for 96 cycles, SDA changed 48 cycles after
  each SCL fall). Only `top_mask_tp` draws every SCL phase, START hold, SDA
  hold and bus-free time up to 160 cycles, and the swap window tests and
  `top_reset_ports` plan their cycles from the regular timing and cannot run
  at another.
- The testbench checks each I2C read byte against the model's values at the
  SCL rise of the acknowledge before it and after that SCL falls, because the
  specification lets a read fetch anywhere while SCL is high there (Aachen-MLP
  interface specification, I2C target). A counter's low byte may lie between
  the two values. A fetch at another cycle of that stretch is therefore not
  found.
- `top_cover_upset_write` upsets 30 neighboring weights from a random start
  rather than 30 weights drawn anywhere in the layer-one array.
- `top_glitch_valid` reads counters 16 to 24 and `CNT_UPSET_CTL` in ten
  transfers, which make up most of its length, where one transfer could read
  counters 16 to 24.
- Two cover points of `top_cover_control` counted one hit more than the test
  has events, `cov_ctl_swap_executed` 12 against eleven swaps and
  `cov_out_late_slot` 11 against ten relocks at phase 13. Each extra hit is
  explained from the cover code and the test, not from a log, as a power-up
  value before the first reset (of the swap event register, and of the phase,
  lock and late-slot copies), which the cover points now ignore because they
  count only after the first full reset and outside reset, as the bench sees
  `rst`.
- m30 is waived. Its proof by phase abstraction from a common all-zero state
  holds for a phase that counts by one, but no change of its own line can
  differ under the miter, and a planted fault on line 158 of the same case
  statement was found by random simulation of the miter but not decided by the
  proof engine. m04 is proved equivalent with write data compared only under
  its write strobes, and its stand-in pin filter is justified by a proved
  lemma.
- Verilator's line coverage counts only statements in procedural blocks, so
  continuous assignments are not measured, and toggle coverage is not run. A
  test that ends in `$fatal` writes no coverage data.
- Cluster sums are proved exactly on a reduced 12-cell grid only, because the
  full grid did not finish, and the unclustered energy is not asserted on its
  own in the proof.
- The aa_out proof feeds one phase copy to all three output copies and holds
  the lock copies set and the late-slot copies clear, so it does not prove the
  lock and late-slot terms of `m_valid`. It presents the aa_exp results only
  through cycle 129 + 4c, one cycle less than aa_exp holds them (130 + 4c),
  and is sound for the full window.
- No proof injects upsets into aa_clus, aa_out, aa_wts_swap or aa_ctl_phase,
  and these proofs apply reset only at the start.
- The SCL-rise decode of `rtl/ctl/aa_ctl_i2c.v` no longer has its arm for a
  bit counter past the acknowledge slot, and the reachability proof of that
  arm was deleted with it. No assertion checks that the bit counter is at the
  acknowledge slot on every SCL rise past the data bits, which the plain
  `else` now assumes.
- Where the specification gives only a bound, the aa_ctl bench checks the bound
  (`fill_done`, `locked`, the delay of a bank upset event). In the aa_ctl bench
  the bank store is a stand-in, so aa_ctl with the real aa_wts is exercised
  only at the top level.
- The aa_wts bench does not check the section buses for crossings started
  before the last relock, because their outputs are flushed.
- `top_bank_i2c` loads only parts of each bank over I2C and the rest through
  the testbench backdoor, because a whole bank takes about 18 million cycles.
  No top-level test writes the neighbor table, `THR`, `SEED_THR`, `L1R` or
  `L2R` over I2C in traffic (Design review, case 9). Only `GAIN`, `ESHIFT`,
  `FEAT`, `L1W`, `L2W`, `HW` and `HR` bytes are written at the top level, and
  the aa_wts bench checks both neighbor-table section buses.
- No top-level test alternates high and low quality scores and saturating
  weights crossing by crossing (Design review, case 2). `top_random` mixes them
  at random, and the mac bench checks the flags per cluster.
- No directed top-level test drives the exponential stage at its clamp edges
  (Design review, case 3). `cov_exp_input_low_edge` and
  `cov_exp_input_high_edge` are reached only by random traffic with the
  `random_s1` weights.
- No test reads `CLEAR` after a write to it, or the unused control addresses
  0x0080 to 0x00FF, 0x0100 to 0x7FFF (apart from 0x4000, which is only
  written) and 0xC000 to 0xFFFE. The read-as-zero rule is checked only at
  reset for 0x0000 to 0x007F, and at 0x0005 and 0xFFFF in the aa_ctl bench.

### Specification

- The specification gives no bus-free time between a STOP and the next START.
  The testbench leaves SDA high for 48 cycles, its figure for SDA around an
  SCL edge, which the 32-cycle filter accepts.
- With an asynchronous release of `rst` the three reset trees can leave reset
  one cycle apart, as the specification allows (Aachen-MLP interface
  specification, Reset). A strobe in that cycle is then lost and one
  correction is counted, and a disagreement in that cycle is dropped when
  tree 0 leaves reset last.
- The reset tests drive `rst` synchronously only. The aa_ctl and aa_out
  checkers and the control and output cover points take the reset from the
  bench's own view of `rst`, delayed by the two synchronizer edges of the
  specification, so `a_reset_trees` would fire on an asynchronous release
  that leaves the trees one cycle apart.
- After a reset the registers can be read only once the phase has locked,
  because the I2C target ignores the bus until then. A START one cycle before
  the first cycle after reset is taken like one in that cycle, and an SDA line
  held low through the end of reset while SCL is high is taken as a START once
  the phase has locked, because the filters restart high.
- The largest internal error of the exponential stage is 2^-16.81
  (`make run-exp`), a little above its budget of about 2^-17 (Exponential
  stage, Word lengths), although far inside the 2^-14 target.
- Data-path registers carry no reset (Aachen-MLP interface specification,
  Reset), for example the CORDIC iterations of aa_exp, the requantization
  stages and the pipelines of aa_l1 and aa_l23. The pipelines of aa_l1 and
  aa_l23 are rebuilt from the phase within two crossings and are masked by the
  fill counter, and their ReLU and accumulator-bound assertions are held off
  for two crossings after power-up and after every phase jump.
