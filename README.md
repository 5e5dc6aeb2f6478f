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
exponential stage in [doc/exp.rst](doc/exp.rst). Synthesis, layout and the
gate-level checks are described in
[doc/implementation.rst](doc/implementation.rst), the verification plan is
[doc/verification.rst](doc/verification.rst), the mutant table
[doc/mutants.rst](doc/mutants.rst) and the design review
[doc/design_review.rst](doc/design_review.rst). Software sees the block through
[sw/aa_mlp_regs.h](sw/aa_mlp_regs.h).

## Release status

Release 1.0 is not declared, because `make synth` was not rerun on the final
RTL and the gate-level checks are incomplete (see Known issues). Every feature
is built, every test of `make ci` passes, every unit passes `make pnr`, the
campaign and the bank-bit sweep pass on the final RTL, and no known issue is a
data corruption or a hang.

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
| Hyperbolic CORDIC exponential with merged early iterations, CORDIC gain folded into the raw energy, one energy multiply | aa_exp |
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

The simulation figures come from one `.ci/run` of a clean clone of commit
f76c724, the final RTL, on an otherwise idle machine. The sign-off figures per
unit are in the verification plan (Aachen-MLP verification, Sign-off runs).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB | `make run-top_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 7.88e-6 (2^-16.95) at z = -27373 for each of six raw energies from 1 to 2^24 - 1, none above 2^-14 | `make run-exp` |
| Bit-exact with the C model, accuracy run | every output word | 0 mismatches over 52,435 crossings | `make run-top_accuracy` |
| Bit-exact with the C model, random run | every output word | 0 mismatches over 10,971 crossings | `make run-top_random` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 valid crossings of full-occupancy showers carried three clusters, none dropped | `make run-top_full_occupancy` |
| No corrupted word with one upset and one glitch per crossing | 200,000 crossings | met on the final RTL: 200,000 crossings (8 seeds of 25,000), 0 corrupted words, 0 `m_valid` faults, 0 failed assertions, 197,330 corrections counted, each of the 660 scanned control registers upset in every seed, each of the 10 glitch points about 2,500 times per seed | `make campaign` |
| Every glitch point paired with an upset of another copy | no corrupted word | 2,000 crossings, each of the 232 combinations of glitch kind, cycle and offset taken in each of 8 full rounds, 0 corrupted words, 0 `m_valid` faults, 0 failed assertions | `make run-top_campaign_valid` |
| Every control flop flipped once | no corrupted word | 5,158 flips (8 bits of each bank register) over 13,640 crossings, 0 corrupted words, exact upset counts per group | `make run-top_upset_flops` |
| Every bank bit flipped once | no corrupted word | on the final RTL: 105,022 flips over 135,562 crossings, 0 corrupted words | `make upset-sweep` |
| Clock | 560 MHz at the ASAP7 slow corner | met before placement, on the RTL before the last change of aa_out: setup +287.2 ps, TNS 0, no failing endpoint, hold +71.9 ps with an ideal clock | `make synth` (timing step `make synth-report`) |
| Clock, reset paths | 560 MHz at the ASAP7 slow corner | +720.1 ps setup and +227.7 ps hold with the reset trees buffered, no net over a slew, capacitance or fanout limit | `make synth` (timing step `make synth-report`) |
| Size | none stated | 2,121,499 cells, 152,036 flops, 228,629 um2, no latch (synthesis step 85 minutes, 5.3 GB) | `make synth` |
| Protected registers | configuration and control state triplicated and voted | 126 protected registers of 34,555 bits in 103,665 flops, 18 kept voters of 535 bits, each its own cells | `make synth` (count step `make synth-count`) |
| Layout at 560 MHz | every unit routed, no DRC, no negative slack at WC and BC | met: all 11 units routed with no DRC violation, worst WC setup +32.1 ps (aa_wts), worst hold +3.1 ps (aa_rx at WC), TNS 0 (see Layout) | `make pnr`, `make pnr-report` |
| Gate-level test, unit netlists | the netlist passes one top-level test | aa_rx, aa_cal, aa_seed, aa_clus and aa_exp (final RTL) each as gates from the layout flow's synthesis of that unit, every other unit as RTL, with the random and the all plus-or-minus-127 weights, 300 crossings and 8,929 slots each, 0 mismatches, on the testbench of commit d19bfe5 | `make gate-top GATE_FROM=unit GATE_UNIT=<unit> GATE_WEIGHTS="random_s1 pm127"` |
| Gate-level test, final testbench | the netlist passes one top-level test | fails with aa_exp as gates (see Known issues) | `make gate-top GATE_FROM=unit GATE_UNIT=exp` |
| Reset from X, unit netlist | control outputs and state known after reset | passed with aa_rx as gates from its own synthesis (137,114 cycles) | `make gate-reset GATE_FROM=unit GATE_UNIT=rx` |
| Reset from X, `make synth` netlist | control outputs and state known after reset | passed on the earlier `make synth` netlist with aa_ctl, aa_out and the reset synchronizers as gates | `make gate-reset` |
| Formal proofs | every job proves | 9 of 9 jobs pass | `make formal` |
| Coverage | 90% of lines and branches, every cover point | 827 of 827 lines and 314 of 314 branches (100%), every cover point hit, the thinnest `cov_tb_upset_on_write` (10), over the 59 data files of the CI run | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows (deliberate test bugs): 28 killed, none open | `make mutants` |
| Mutant survivors | every row killed or proved equivalent, at most two waived | m04 proved equivalent, m30 waived with its reason | `make mutants-equiv` |
| CI time | at most 30 minutes on 8 cores and 150 core-minutes | met: 11 min 21 s wall and 78 core-minutes on an otherwise idle 8-core machine (checks 408 s, tests 3,545 s with a top-level build of 928 s, mutants 736 s of CPU) | `.ci/run` |
| CI time beside two layouts | at most 30 minutes on 8 cores and 150 core-minutes | an earlier run took 17 min 55 s and 86 core-minutes | `.ci/run` |

### Layout

Each unit is laid out on its own from one config and one SDC, whole or, past
40,000 cells, at the reduced size of the specification (Aachen-MLP interface
specification, Layout sizes). The table is the output of `make pnr-report`
over the `make pnr` runs of the final RTL. The RTL column gives the commit each
run started from, and both hold the RTL of this release for the units laid out
from them (Aachen-MLP implementation, Runs).

| Unit    | Size used                                                                                                                                       | Cells  | Area (um2) | Util. | WC setup (ps) | WC TNS (ps) | BC setup (ps) | BC hold (ps) | WC hold (ps) | Unrouted | DRC | RTL     | Result |
| ------- | ----------------------------------------------------------------------------------------------------------------------------------------------- | ------ | ---------- | ----- | ------------- | ----------- | ------------- | ------------ | ------------ | -------- | --- | ------- | ------ |
| aa_rx   | whole                                                                                                                                           | 22,734 | 3,428      | 39%   | +302.5        | 0.0         | +377.1        | +8.9         | +3.1         | 0        | 0   | bf309da | pass   |
| aa_cal  | AA_NUM_CELLS=16 AA_NUM_LINKS=4 AA_CODES_W=112 AA_ES_W=288                                                                                       | 21,110 | 2,424      | 42%   | +216.4        | 0.0         | +374.5        | +36.0        | +56.0        | 0        | 0   | bf309da | pass   |
| aa_seed | AA_NUM_CELLS=24 AA_NUM_LINKS=6 AA_ES_W=432 AA_NBR_W=576 AA_SEED_BCAST=2                                                                         | 26,217 | 3,199      | 42%   | +148.3        | 0.0         | +377.4        | +21.4        | +31.6        | 0        | 0   | bf309da | pass   |
| aa_clus | AA_NUM_CELLS=8 AA_NUM_LINKS=2 AA_ES_W=144 AA_NBR_W=64 AA_RINGS_W=16                                                                             | 17,672 | 2,115      | 42%   | +310.4        | 0.0         | +385.5        | +30.1        | +47.3        | 0        | 0   | bf309da | pass   |
| aa_feat | AA_NUM_CELLS=24 AA_ES_W=432 AA_RINGS_W=48 AA_FEAT_CLUSTERS=1 AA_FEAT_KEPT=65                                                                    | 34,772 | 4,358      | 41%   | +108.7        | 0.0         | +388.3        | +21.5        | +27.2        | 0        | 0   | bf309da | pass   |
| aa_l1   | AA_L1_N=4 AA_L1W_W=768 AA_L1_ACTS_W=40                                                                                                          | 27,885 | 3,282      | 42%   | +206.3        | 0.0         | +384.0        | +27.8        | +39.8        | 0        | 0   | acd8d5d | pass   |
| aa_l23  | AA_L2_N=2 AA_L2W_W=512 AA_L2_ACTS_W=20 AA_HEAD_IN=2 AA_HW_W=32                                                                                  | 27,258 | 3,261      | 41%   | +226.2        | 0.0         | +334.4        | +21.6        | +31.0        | 0        | 0   | acd8d5d | pass   |
| aa_exp  | whole                                                                                                                                           | 20,232 | 2,696      | 41%   | +312.2        | 0.0         | +380.7        | +11.8        | +6.9         | 0        | 0   | acd8d5d | pass   |
| aa_wts  | AA_WTS_CAL_CELLS=1 AA_WTS_NBR_ROWS=1 AA_WTS_FEAT_N=1 AA_WTS_L1_N=1 AA_WTS_L1_IN=2 AA_WTS_L2_N=1 AA_WTS_L2_IN=1 AA_WTS_HEAD_N=1 AA_WTS_HEAD_IN=1 | 33,753 | 3,499      | 40%   | +32.1         | 0.0         | +149.5        | +28.4        | +65.2        | 0        | 0   | bf309da | pass   |
| aa_out  | whole                                                                                                                                           | 5,675  | 841        | 42%   | +90.4         | 0.0         | +258.2        | +25.6        | +36.0        | 0        | 0   | acd8d5d | pass   |
| aa_ctl  | whole                                                                                                                                           | 32,185 | 3,376      | 40%   | +216.0        | 0.0         | +372.6        | +23.6        | +38.3        | 0        | 0   | acd8d5d | pass   |

## Known issues

Every item is a missed target, a weakness or a part not built, with its
reason. A test that runs and fails is also listed in `dv/known_failing.txt`.

### Synthesis, layout and gate level

- `make synth` was not rerun on the final RTL, because its 85-minute, 5.3 GB run could not sit beside the layouts, so its figures predate the changes of aa_exp and the MAC arrays, and its clock figures also the last change of aa_out.
- The whole netlist was not simulated, because it needs about 23 GB in Icarus and 60 GB in Verilator, so both checks of the `make synth` netlist ran 41,207 of 2,121,499 cells as gates.
- aa_l1, aa_l23 and aa_feat have not run as gates, because their unit synthesis did not fit beside the layouts, and aa_wts runs as RTL in every gate run, because it is estimated (not measured) at about 15 GB to compile in Icarus.
- `make gate-top` fails on the final testbench (297 of 8,927 slots with aa_exp as gates), because its netlist build was not adapted to two time points per cycle.
- The earlier Verilator run of the `make synth` netlist does not count until it is rerun, because it used the flow's flop models, which race in Verilator.
- `gate_random` runs without the upset injector, the checkers and the cover, reset and swap tests, because they name RTL internals.
- Only the Icarus bench checks reset from X, because Verilator starts registers at random values, its expected values are typed from the specification, because Icarus has no DPI, and neither check uses cell timing.
- The clock figures are taken before placement with no wire load and an ideal clock, so placement will use part of the slack, and the full design was never placed, because the layout runs unit by unit.
- Reset tree 0 carries more load than trees 1 and 2, because every comparison and OR-tree stage resets from it.
- Nothing is optimized across unit boundaries, because the synthesis keeps every unit as a module, and the cost of this was not measured.
- The failure cases of the copy count were tried on a small design only, not on the full netlist.
- The layout SDC and `make synth` budget the chip pins differently, so neither checks the pins against the other's budget.
- Only `make synth` times the paths inside aa_top, such as the sideband delay lines and the reset vote, because no unit layout holds aa_top.
- Input hold of every unit layout rests on the clock tree of the receiving unit, because every earliest arrival of the SDC is one clock-to-output.
- The reduced layouts are shallower than the full units, and the reduced aa_feat leaves out the stages that no kept feature reads, because the depths follow the reduced sizes and those stages would take it past 35,000 cells.
- The default aa_feat is shown unchanged by its reduced-size defines only through cell counts and the unit benches, because its equivalence check did not finish.
- Only the layout sizes of aa_seed, aa_clus and aa_feat are simulated, against the C model padded to 48 cells, so a model fault shared by both sizes is missed, `feat_reduced` runs the layout mask only, and no layout size is linted, because `make lint` covers the shipped builds only.
- `tb_seed_reduced` and `tb_clus_reduced` repeat most of `tb_seed` and `tb_clus`, because those benches do not follow the size defines as `tb_feat` does.
- Nothing checks the size defines at elaboration, so a wrong set can connect ports of different widths, drop cells of aa_seed or make `-Wall` warn.
- The exports of `syn/config.mk` reach every make target, because the top Makefile includes `syn/*.mk`.

### Upsets and glitches

- The campaign flips control flops only, as the fault model says, so data flops that hold a constant for one beat or crossing are not flipped, and the upset scan leaves out 272 cells, loop variables that synthesis removes.
- The campaign's traffic has the same timing in every seed, so upsets meet an I2C write within two cycles of its commit only 27 to 37 times per seed, and `top_cover_upset_write` covers that case directly.
- The aa_ctl checker catches an unrepaired phase copy one cycle late in a cycle that begins a crossing, because it cannot tell it from a new upset there.
- The campaign's counter bounds allow two events per synchronizer stage upset, because two such upsets in consecutive crossings can set both chains for a cycle.
- `top_upset_flops` flips 8 random bits of each bank register, because flipping every bank bit takes `make upset-sweep` about 15 minutes.
- A renamed register shows only as a count mismatch or a swap check failure, because the testbench finds the counters, the active bank and the swap signals by hierarchy name.
- An upset in the first I2C synchronizer stage is outvoted but not counted, because its copies may resolve a pin edge one cycle apart, and one in a link word, a delay line or the data behind counters 16 to 24 counts as a link error or changes one crossing's count, because these flops are data.
- An upset of one phase, lock or late-slot copy with a glitch on another copy's wire into aa_out defeats the vote, because it is two faults in one triplicated register outside the output path.
- The register checker would fail falsely on an injection in the first picosecond of a cycle, because it samples the copies there, and it assumes two comparison stages and is not used by the aa_tmr_reg proof.
- `top_reset_counters` shows that a reset empties the comparison stages only through its CTL flip and event-path flips in the first two stages, because its WTS and REG events reach the counters inside reset.

### Verification

- The ends of the blocked window are placed to the cycle only without a relock and with relocks at phase 9 of crossing n + 4 or phase 5 of crossing n + 9, and other relocks are checked for the bank only, by `top_relock_bank`.
- The swap check does not judge a swap still open when a run ends or a reset comes, so a missing change, event or count in the last fourteen cycles before either is not reported.
- The top-level build and tests set most of the CI time, because Verilator cannot split five testbench coroutines or one scheduling function, and every split file loads the precompiled header again.
- On a shared machine the mutant step finishes later, because it waits for the unit benches, which run at a lower priority, and the memory guard of `make ci` reads the free memory only at the start.
- With any local change every mutant baseline runs in its own copy, because a baseline takes the test run's verdict only on a clean tree.
- A proof or a mutant row can time out on a loaded machine, because its wall-clock limit counts time lost to load.
- CI runs `top_reset_counters` from seed 7 only (`FULL=1` adds seeds 3 and 11), because a full I2C read of the control space takes about 222,000 cycles, which also makes `top_reset_ports` long.
- Only `top_mask_tp` and `top_bank_map_i2c` drive I2C at drawn timing, because the other tests use the shortest timing of the specification, and the swap window tests and `top_reset_ports` cannot run at another.
- The testbench cannot tell at which cycle of the high SCL before a read byte the design fetched it, because it accepts the model's value at either end, as the specification allows (Aachen-MLP interface specification, I2C target).
- `top_cover_upset_write` upsets 30 neighboring weights from a random start rather than 30 drawn anywhere in the layer-one array, because it writes them in one transfer.
- `top_glitch_valid` spends most of its length reading counters 16 to 24 and `CNT_UPSET_CTL` in ten transfers, where one transfer could read counters 16 to 24.
- The extra hits of `cov_ctl_swap_executed` and `cov_out_late_slot` are explained as power-up values from the code and the test, not from a log.
- m30 is waived, because its proof cannot decide a planted fault in the same case statement, and m04 is proved equivalent with write data compared only under its write strobes and a stand-in pin filter proved by a lemma (Mutant testing, Survivors).
- Continuous assignments are not in the line figure, because Verilator counts only procedural statements, toggle coverage is not run, and a test that ends in `$fatal` writes no data.
- Cluster sums are proved exactly on a reduced 12-cell grid only, because the full grid did not finish, and the unclustered energy is not asserted on its own.
- The aa_out proof does not prove the lock and late-slot terms of `m_valid`, because it feeds one phase copy to all three copies with the lock set and the late slot clear.
- No proof injects upsets into aa_clus, aa_out, aa_wts_swap or aa_ctl_phase, and these proofs apply reset only at the start.
- aa_ctl runs with the real aa_wts only at the top level, because the aa_ctl bench uses a stand-in bank store and checks only the bound where the specification gives one.
- The aa_wts bench does not check the section buses for crossings started before the last relock, because their outputs are flushed.
- The clus bench keeps the last crossing's total while it drives random energies after it, so `a_balance` holds on that extra crossing only by the values drawn.
- FEAT scales and shifts and the requantization multipliers and shifts are not written over I2C at the top level, because a whole bank takes about 18 million cycles.
- `top_quality_alternate` does not make FEAT, layer-two, head or output saturation alternate, and `top_exp_clamp_round` puts head rounding ties on the clamp edges with a shift of 1 and a multiplier of 1 only.
- The tie and k-mask branches of the output rounding of aa_exp are exercised only by `exp_no_exp`, because no exact tie can reach it in the default build.
- The campaign-style tests spend over 95% of each run on bank loading, the wait for the I2C transfer in flight and the counter reads, because every run starts from its own reset.
- No test reads `CLEAR` after a write or the unused control addresses, and read-as-zero is checked only at reset and at two addresses in the aa_ctl bench.

### Specification

- A START sooner than the bus-free time (33 cycles) after a STOP that ended a write makes the target write the next device address to the register at the pointer, because the spike filter hides the short STOP, as the specification states (Aachen-MLP interface specification, I2C target), and the RTL has no guard against it.
- An asynchronous release of `rst` can leave the reset trees one cycle apart, which loses a strobe, counts one correction and can drop a disagreement (Aachen-MLP interface specification, Reset), and the reset tests drive `rst` synchronously only, because the checkers take the reset from the bench's view and `a_reset_trees` would fire.
- Registers can be read only after the phase locks, because the I2C target ignores the bus until then, a START one cycle before the first cycle after reset is taken like one in that cycle, and an SDA held low through the end of reset is taken as a START, because the filters restart high (Aachen-MLP interface specification, Reset).
- The largest error of the exponential stage, 2^-16.95 (`make run-exp`), is a little above the architecture's budget of about 2^-17, inside the stage's own bound of 2^-16 (Exponential stage, Error budget) and far inside the 2^-14 target.
- The ReLU and accumulator-bound assertions of aa_l1 and aa_l23 are held off for two crossings after power-up and every phase jump, because data-path registers carry no reset (Aachen-MLP interface specification, Reset).
