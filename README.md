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
[doc/verification.rst](doc/verification.rst), the mutant table in
[doc/mutants.rst](doc/mutants.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Software sees the block through
[sw/aa_mlp_regs.h](sw/aa_mlp_regs.h).

## Release status

Release 1.0 is not declared. Every feature of the requirements is built, every
test of `make ci` passes, and no known issue below is a data corruption or a
hang. Two missed targets stand between the block and the release:

- Layout. Only aa_ctl and aa_out have a routed, DRC-clean layout with positive slacks at both corners from `make pnr` on the release tree, because the other runs ran out of memory, were stopped by hand or were not made.
- CI time. The last `.ci/run` took 84 minutes and 224 core-minutes on a machine shared with the layouts, against 30 minutes on 8 cores and 150 core-minutes, and no run on an idle machine was made.

The 200,000-crossing campaign, the sweep of every bank bit and the timing step
of `make synth` were not rerun on the release RTL.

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
and ABC, GCC and Python 3 with NumPy. The sign-off targets also need the
OpenROAD flow with ASAP7 and Icarus Verilog. The test command is

```
make ci
```

`.ci/run` checks the tools, installs ccache and NumPy where they are missing
and calls it (Aachen-MLP verification, Continuous integration).

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, AA_NO_EXP and AA_NO_SHAPE builds | yes |
| `make elab` | Yosys fails each build on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make formal` | SymbiYosys proofs of the protection cell, cluster ownership and sums, output order, bank history and crossing slot | yes |
| `make test` | every unit bench and top-level test, ending in a `N passed, N failed` line | yes, with `COVERAGE=1` |
| `make coverage` | judges the line, branch and cover-point data of the last instrumented run | yes |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` (deliberate test bugs), each row on a copy of the tree | yes |
| `make campaign` | the upset and glitch campaign, 8 seeds of 25,000 crossings | no |
| `make upset-sweep` | one flip of every bank bit, split over two processes | no |
| `make mutants-equiv` | the equivalence proofs of the mutant rows recorded as equivalent or waived | no |
| `make tmr_prop-faults` | three deliberate faults in copies of the protection cell, each caught by the register checker | no |
| `make synth`, `make synth-count` | full-size ASAP7 synthesis with the unit table, copy count, voter check and timing, or the table and count alone | no |
| `make pnr`, `make pnr-report` | every unit through the OpenROAD flow (`PNR_UNIT` picks one), and the table of the results | no |
| `make gate-top`, `make gate-reset` | the netlist against the C model in Verilator, and started from X in Icarus | no |

## Measured results

The simulation figures come from one `.ci/run` of the release tree before its
last changes, which added the three layout-size unit benches and changed
documents and layout scripts only. The sign-off runs and their figures per unit
are described in [doc/verification.rst](doc/verification.rst) (Sign-off runs).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB | `make run-top_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 8.73e-6 (2^-16.81) at z = -27407, none above 2^-14 | `make run-exp` |
| Bit-exact with the C model | every output word | 0 mismatches over 52,435 crossings of the accuracy run and 10,972 of the random run | `make run-top_accuracy`, `make run-top_random` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 valid crossings of full-occupancy showers carried three clusters, none dropped | `make run-top_full_occupancy` |
| No corrupted word with one upset and one glitch per crossing | 200,000 crossings | met on the RTL before the reset changes and not rerun: 200,000 crossings (8 seeds of 25,000), 0 corrupted words, 0 `m_valid` faults, 0 failed assertions, each of the 645 scanned control registers upset in every seed, each of the 10 glitch points about 2,500 times per seed | `make campaign` |
| Every glitch point paired with an upset of another copy | no corrupted word | 2,000 crossings, each of the 232 combinations of glitch kind, cycle and offset taken in each of 8 full rounds, 0 corrupted words, 0 `m_valid` faults, 0 failed assertions | `make run-top_campaign_valid` |
| Every control flop flipped once | no corrupted word | 5,107 flips (8 bits of each bank register), 0 corrupted words, exact upset counts per group; every bank bit: 104,971 flips over 136,375 crossings with 0 corrupted words, before the reset changes and not rerun | `make run-top_upset_flops`, `make upset-sweep` |
| Clock | 560 MHz at the ASAP7 slow corner | met before placement, on the RTL before the last change of aa_out: setup +287.2 ps, TNS 0, no failing endpoint, hold +71.9 ps with an ideal clock; reset paths +720.1 ps setup and +227.7 ps hold with the reset trees buffered, no net over a slew, capacitance or fanout limit | `make synth` (timing step `make synth-report`) |
| Size | none stated | 2,121,499 cells, 152,036 flops, 228,629 um2, no latch; 126 protected registers of 34,555 bits in 103,665 flops; 18 kept voters of 535 bits, each its own cells (synthesis step 85 minutes, 5.3 GB) | `make synth` |
| Layout at 560 MHz | every unit routed, no DRC, no negative slack at WC and BC | missed: 2 of 11 units pass on the release tree (aa_ctl and aa_out, whole), aa_cal and aa_exp passed in an earlier run on the same RTL, seven did not finish | `make pnr`, `make pnr-report` |
| Gate-level test | the netlist passes one top-level test | passed on the release netlist with aa_ctl, aa_out and the reset synchronizers as gates, the other units as RTL | `make gate-top` |
| Reset from X | control outputs and state known after reset | passed on the release netlist with aa_ctl, aa_out and the reset synchronizers as gates, the other units as RTL | `make gate-reset` |
| Formal proofs | every job proves | 9 of 9 jobs pass | `make formal` |
| Coverage | 90% of lines and branches, every cover point | 812 of 812 lines and 314 of 314 branches (100%), every cover point hit at least ten times (thinnest `cov_tb_upset_on_write`, 10), over 58 tests, the 43 top-level tests of the CI run and all 15 unit benches of the release tree with the three layout-size benches (811 of 811 lines in the CI run itself) | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows (deliberate test bugs): 28 killed, m04 proved equivalent, m30 waived with its reason, none open | `make mutants`, `make mutants-equiv` |
| CI time | at most 30 minutes on 8 cores and 150 core-minutes | missed: 84 min 1 s and 224 core-minutes (lint, elab and formal 616 s and 19 core-minutes, tests 5,027 s and 178 with a top-level build of 2,578 s and 67, mutants 3,194 s and 27), sharing the 8 cores with five unit layouts and the full synthesis at a load average of about 20 | `.ci/run` |

### Layout

The table is the output of `make pnr-report` after the `make pnr` runs of the
release tree (RTL column: the commit each run started from).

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

Each unit is laid out on its own from one config and one SDC, whole or, past
40,000 cells, at the reduced size of the specification (Aachen-MLP interface
specification, Layout sizes). A unit passes when every net is routed with no
router DRC violation and no negative setup or hold slack at the slow (WC) and
fast (BC) corners. Only aa_out and aa_ctl pass. aa_ctl started from an SDC
whose `wts_blocked` arrival was 150 ps earlier, and its slack covers the
difference. The other units did not finish, and the verification plan gives
the step each one reached with its best figures.

## Known issues

Every item is a missed target, a weakness or a part not built, with its
reason. A test that runs and fails is also listed in `dv/known_failing.txt`.

### Synthesis, layout and gate level

- Only aa_ctl and aa_out pass layout on the release tree, because the kernel stopped three routes for lack of memory when more layouts ran than `make pnr` sizes for this machine, three more were stopped by hand, and aa_cal and aa_exp were not run again (their earlier passes on the same RTL with the older SDC have no kept reports).
- aa_l23 misses WC setup by 2.1 ps (TNS -3.9 ps) after clock tree synthesis and aa_l1 meets it by 0.07 ps, and neither was routed, so whether the repair steps close these paths is not known.
- The reduced layouts have shallower folds, merges, sums and comparisons than the full units, and aa_feat leaves out the stages that no kept feature reads, because the depths follow the reduced sizes and those stages would take aa_feat past 35,000 cells.
- The default aa_feat is shown unchanged by its reduced-size defines only through cell counts and the unit benches, because its equivalence check did not finish.
- The reduced benches call the C model on the crossing padded to 48 cells, so a model fault shared by both sizes is not found, `feat_reduced` runs only the layout mask, the layout sizes of aa_cal, aa_l1, aa_l23 and aa_wts are not simulated, and no layout size is linted, because `make lint` covers the shipped builds only.
- `tb_seed_reduced` and `tb_clus_reduced` repeat most of `tb_seed` and `tb_clus`, because those benches do not follow the size defines as `tb_feat` does.
- The clus bench keeps the last crossing's total while it drives random energies after it, so `a_balance` holds on that extra crossing only by the values drawn.
- Nothing checks the size defines at elaboration, so a top-level build with the `AA_WTS_` defines would connect ports of different widths, an aa_seed cell count that is not a multiple of `AA_SEED_BCAST` drops its last cells, and an `AA_FEAT_KEPT` mask without features 4 to 8 makes `-Wall` warn.
- Input hold of every unit layout rests on the clock tree of the receiving unit, because every earliest arrival of the SDC is one clock-to-output (aa_rx needed 230 hold buffers).
- `make pnr-report` passes a unit laid out from a tree with local changes (a commit ending in `-modified`), so a pass does not show that the committed tree was laid out.
- The exports of `syn/config.mk` (`DESIGN_NAME` and the synthesis hierarchy options) reach every target, because the top Makefile includes `syn/*.mk`. The layout config sets those options itself.
- The whole netlist was not simulated, because it needs about 23 GB in Icarus and 60 GB in Verilator, so both gate-level checks ran 41,207 of 2,121,499 cells as gates.
- `gate_random` runs with every weight and scale zero, because a netlist has no bank backdoor and an I2C bank load takes millions of cycles, and without the upset injector, checkers and cover, reset and swap tests, because they name RTL internals.
- Only the Icarus bench checks reset from X, because Verilator starts registers at random values, and its expected values are typed from the specification, because Icarus has no DPI. Neither check uses cell timing.
- The timing step of `make synth` was not rerun on the release RTL, because it was stopped at 6.3 GB to free memory for the layouts, so the clock figures predate the last change of aa_out. The other figures come from `make synth-count`, because the run stopped at its copy check on a report-script fault, which is fixed.
- The clock figures are taken before placement with no wire load, an ideal clock and the reset paths timed only in a second pass, so placement will use part of the slack, and the full design was never placed.
- Reset tree 0 carries more load than trees 1 and 2, because every comparison and OR-tree stage resets from it.
- Nothing is optimized across unit boundaries, because the synthesis keeps every unit as a module, and the cost of this was not measured.
- The failure cases of the copy count were tried on a small design only, not on the full netlist.
- The layout SDC and `make synth` budget the chip pins differently, so neither checks the pins against the other's budget.
- Only `make synth` times the paths inside aa_top (sideband delay lines, reset vote, sideband shift decode), because no unit layout holds aa_top.

### Upsets and glitches

- `make campaign` and `make upset-sweep` were not rerun on the final RTL, whose comparison stages reset and whose ports are gated in reset. `top_campaign`, `top_campaign_valid`, `top_upset_flops` and the reset tests run on it in CI.
- The campaign flips control flops only, as the fault model says, so data flops that hold a constant for one beat or crossing (staged weight rows, requantization shifts, header bank bit, test-pattern words) are not flipped. The upset scan leaves out 266 cells, all loop variables of clocked `for` loops that synthesis removes.
- The campaign's traffic has the same timing in every seed, and only the data and the kind of bank burst vary, so upsets meet I2C writes only 27 to 37 times per seed within two cycles of a commit on the slow bus, and `top_cover_upset_write` covers that case directly.
- The aa_ctl checker catches an unrepaired phase copy one cycle late in a cycle that begins a crossing, because it cannot tell it from a new upset there.
- The campaign's counter bounds allow two events per synchronizer stage upset, because two such upsets in consecutive crossings can set both chains for a cycle.
- `top_upset_flops` flips 8 random bits of each bank register (about 1,700 of 101,176 bank flops), because flipping every bank bit takes `make upset-sweep` about 15 minutes.
- A renamed register shows only as a count mismatch or a swap check failure, because the testbench finds the counter groups, the active bank, the swap event and the `CNT_SWAP` copies by hierarchy name.
- An upset in the first I2C synchronizer stage is outvoted but not counted, because its copies may resolve a pin edge one cycle apart, and one in a link word, a delay line or the data behind counters 16 to 24 counts as a link error or changes one crossing's count, because these flops are data.
- An upset of one phase, lock or late-slot copy with a glitch on another copy's wire into aa_out defeats the vote, because it is two faults in one triplicated register outside the output path.
- The register checker would fail falsely on an injection in the first picosecond of a cycle (the testbench injects at 900 ps) and assumes two comparison stages, and the aa_tmr_reg proof does not use it.
- `top_reset_counters` shows that a reset empties the comparison stages only through its CTL flip and event-path flips in the first two stages, because its WTS and REG events reach the counters inside reset.

### Verification

- The ends of the blocked window are placed to the cycle only without a relock and with relocks at phase 9 of crossing n + 4 or phase 5 of crossing n + 9, and other relocks are checked by `top_relock_bank` for the bank only.
- The swap check does not judge a swap still open when a run ends or a reset comes, so a missing change, event or count in the last fourteen cycles before either is not reported.
- The top-level build and tests set most of the CI time, because Verilator cannot split five testbench coroutines (the largest 42,470 lines in 3.3 MB) or one scheduling function of 31,190 lines, every split file loads the 110 MB precompiled header again, and each of the four time points per cycle (about five in the campaign) evaluates the design again.
- On a shared machine the mutant step finishes later, because it waits for the unit benches, which run at nice 5 against nice -5 for the checks, and the memory guard of `make ci` reads the free memory only at the start.
- With any local change every mutant baseline runs in its own copy, because a baseline takes the test run's verdict only on a clean tree.
- A proof or a mutant row can time out on a loaded machine, because its wall-clock limit counts time lost to load.
- CI runs `top_reset_counters` from seed 7 only (`FULL=1` adds seeds 3 and 11), because a full I2C read of the control space takes about 222,000 cycles, which also makes `top_reset_ports` long.
- Only `top_mask_tp` drives I2C at irregular timing, because the other tests use the shortest timing of the specification, and the swap window tests and `top_reset_ports` cannot run at another.
- The testbench cannot tell at which cycle of the high SCL before a read byte the design fetched it, because it accepts the model's value at either end of that stretch, as the specification allows (Aachen-MLP interface specification, I2C target).
- `top_cover_upset_write` upsets 30 neighboring weights from a random start, because it writes them in one transfer, rather than 30 drawn anywhere in the layer-one array.
- `top_glitch_valid` spends most of its length reading counters 16 to 24 and `CNT_UPSET_CTL` in ten transfers, where one transfer could read counters 16 to 24.
- The extra hits of `cov_ctl_swap_executed` (12 for eleven swaps) and `cov_out_late_slot` (11 for ten relocks at phase 13) are explained as power-up values from the code and the test, not from a log.
- m30 is waived, because its proof cannot decide a planted fault in the same case statement, and m04 is proved equivalent with write data compared only under its write strobes and a stand-in pin filter proved by a lemma (Mutant testing).
- Continuous assignments are not in the line figure, because Verilator counts only procedural statements, toggle coverage is not run, and a test that ends in `$fatal` writes no data.
- Cluster sums are proved exactly on a reduced 12-cell grid only, because the full grid did not finish, and the unclustered energy is not asserted on its own.
- The aa_out proof does not prove the lock and late-slot terms of `m_valid`, because it feeds one phase copy to all three copies with the lock set and the late slot clear.
- No proof injects upsets into aa_clus, aa_out, aa_wts_swap or aa_ctl_phase, and these proofs apply reset only at the start.
- No assertion checks that the I2C bit counter is at the acknowledge slot on every SCL rise past the data bits, which the plain `else` of the SCL-rise decode assumes since its unreachable arm and that arm's proof were deleted.
- aa_ctl runs with the real aa_wts only at the top level, because the aa_ctl bench uses a stand-in bank store and checks only the bound where the specification gives one.
- The aa_wts bench does not check the section buses for crossings started before the last relock, because their outputs are flushed.
- `top_bank_i2c` loads only parts of each bank over I2C, because a whole bank takes about 18 million cycles, and no top-level test writes the neighbor table, `THR`, `SEED_THR`, `L1R` or `L2R` over I2C in traffic (Design review, case 9). Only `GAIN`, `ESHIFT`, `FEAT`, `L1W`, `L2W`, `HW` and `HR` bytes are, and the aa_wts bench checks both neighbor-table section buses.
- No directed top-level test alternates quality scores and saturating weights crossing by crossing (Design review, case 2) or drives the exponential stage at its clamp edges (Design review, case 3), so only `top_random` mixes the former, the mac bench checks the flags per cluster, and only random traffic with the `random_s1` weights reaches `cov_exp_input_low_edge` and `cov_exp_input_high_edge`.
- No test reads `CLEAR` after a write or the unused control addresses 0x0080 to 0x00FF, 0x0100 to 0x7FFF (0x4000 is only written) and 0xC000 to 0xFFFE, and read-as-zero is checked only at reset for 0x0000 to 0x007F and at 0x0005 and 0xFFFF in the aa_ctl bench.

### Specification

- The specification gives no bus-free time between a STOP and the next START, so the testbench leaves SDA high for 48 cycles, which the 32-cycle filter accepts.
- An asynchronous release of `rst` can leave the reset trees one cycle apart (Aachen-MLP interface specification, Reset), which loses a strobe, counts one correction and can drop a disagreement, and the reset tests drive `rst` synchronously only, because the checkers take the reset from the bench's view and `a_reset_trees` would fire.
- Registers can be read only after the phase locks, because the I2C target ignores the bus until then, a START one cycle before the first cycle after reset is taken like one in that cycle, and an SDA line held low with SCL high through the end of reset is taken as a START once the phase locks, because the filters restart high.
- The largest internal error of the exponential stage, 2^-16.81 (`make run-exp`), is a little above its budget of about 2^-17 (Exponential stage, Word lengths), although far inside the 2^-14 target.
- Data-path registers carry no reset (Aachen-MLP interface specification, Reset), so the ReLU and accumulator-bound assertions of aa_l1 and aa_l23 are held off for two crossings after power-up and every phase jump, while the fill counter masks their pipelines.
