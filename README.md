# Aachen-MLP

Aachen-MLP is the radiation-tolerant digital core of a calorimeter trigger
concentrator. Every bunch crossing (one strobe every fourteen cycles of a
560 MHz clock) it takes twelve 32-bit link words carrying 48 compressed cell
energies, calibrates them, finds up to three clusters on a hexagonal cell grid,
computes 24 features per cluster, evaluates a 24-32-16-4 integer network on 352
multipliers, corrects the cluster energy through a hyperbolic-CORDIC
exponential and the cluster centroid through the network's position outputs,
and sends four 32-bit words exactly ten crossings later.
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
  registers,       └──────► aa_wts: two triplicated banks of every constant, bank history per crossing, CRC of each bank
  counters)
```

The specification is [doc/interface.rst](doc/interface.rst) with
[doc/exp.rst](doc/exp.rst). [doc/implementation.rst](doc/implementation.rst),
[doc/verification.rst](doc/verification.rst), [doc/mutants.rst](doc/mutants.rst)
and [doc/design_review.rst](doc/design_review.rst) cover synthesis and layout,
the verification plan, the mutant table and the design review. Software sees
the block through [sw/aa_mlp_regs.h](sw/aa_mlp_regs.h), which also gives the
CRC registers, the length of a bank's readback image and the mask of every
bank byte (`aa_mlp_bank_mask`), so that you can form the expected CRC of a
bank you have loaded.

## Release status

Release 1.0 (af5a293) met every target of the requirements: `make ci`
passed, `make synth` met the clock, every unit passed `make pnr`, every
data-path unit passed the gate-level test as gates, and the campaign and the
bank-bit sweep passed. No known issue is a data corruption, a hang or a
missing feature.

The tree also holds the first later feature, the CRC readback of the banks
(`REVISION` 0x02), with its specification, tests, synthesis, layouts of the
two changed units, gate-level run, campaign and sweep (see Measured results).
At reset values it changes no release 1.0 output word. Its CI run missed the
CI time limits on a shared machine (see Known issues).

The tree also holds the second later feature, the cluster-position head
(`REVISION` 0x03), with its specification, design review cases, tests, layouts
of every changed unit, synthesis, gate-level runs, campaign and sweep (see
Measured results). It
turns the network into 24-32-16-4, whose two new head outputs correct the
centroid in the cluster word, flags a clip of those outputs in `LAYER_SAT` and
counts it in `CNT_POS_SAT`. At the reset values of its constants, and with a
release 1.0 bank image padded with zeros, it changes no release 1.0 output
word. Each row of the measured results names the tree it ran on.

## Features

| Feature | Unit |
|---|---|
| Link capture, odd parity and BC checks, per-link delay of 0 to 7 crossings, BC0 alignment, mask, test pattern | aa_rx |
| Exponent-mantissa decode, 12-bit gains, thresholds, 18-bit saturation, crossing total | aa_cal |
| Local maxima on a programmable neighbor table, ranking, three seeds, overflow | aa_seed |
| Three-ring footprints, ownership by seed rank, 24-bit sums and counts | aa_clus |
| 24 features per cluster through one pipelined reciprocal, standardization, the means ubar and vbar with six fraction bits in the sideband | aa_feat |
| Layer one on 192 multipliers, requantization with round half to even and ReLU | aa_l1 |
| Layer two of the 24-32-16-4 network on 128 multipliers, and the head on 32 in two beats: log correction and quality, then the position corrections du and dv | aa_l23 |
| Hyperbolic CORDIC exponential with merged early iterations, CORDIC gain folded into the raw energy, one energy multiply | aa_exp |
| Ordering, quality cut, header, temporal triple sampling of the output | aa_out |
| Cluster-position head: the centroid U = sat(floor((ubar + du) / 8), 0, 63) and V likewise, a clip of du or dv in `LAYER_SAT` and `CNT_POS_SAT`, the head rows at new bank offsets up to 0x09E9, `REVISION` 0x03 | aa_l23, aa_out, aa_wts, aa_ctl |
| Two triplicated banks of every constant, swap arming, ten-entry bank history | aa_wts |
| I2C target from the end of reset, register file, 31 counters, fast commands, phase lock and relock | aa_ctl |
| CRC-32 of both banks by a background walker in the store cycles that I2C leaves free, `CRC_A` and `CRC_B` with their FRESH bits and byte-0 snapshots, `REVISION` 0x02 | aa_wts, aa_ctl |
| Three reset synchronizers of two chains each, voted for every reset tree | aa_top |
| Reduced builds AA_NO_EXP (linear correction) and AA_NO_SHAPE, both with the position head | all |

## Building and testing

You need Verilator 5.052, slang, Yosys, SymbiYosys, GCC and Python 3 with
NumPy, and for sign-off the OpenROAD flow with ASAP7 and Icarus. The test
command is

```
make ci
```

It runs `make lint`, `make elab`, `make formal`, `make test` with coverage,
`make coverage` and `make mutants` (deliberate test bugs, each on a copy of the
tree). `.ci/run` checks the tools, installs ccache and NumPy where they are
missing and calls it. Outside CI you run `make campaign`, `make upset-sweep`,
`make mutants-equiv`, `make tmr_prop-faults`, `make size-checks`, `make synth`,
`make pnr` with `make pnr-report`, and `make gate-top` with `make gate-reset`
(Aachen-MLP verification, Continuous integration and Sign-off runs).

## Measured results

The simulation figures come from one `.ci/run` of a clean clone of commit
f7ec903, the RTL with the position head, on a machine that also ran a layout,
the campaign, the bank-bit sweep and a gate-level build. That run passed
lint, elaboration, the proofs, all 93 tests, the coverage judgement and the
mutant table, and missed the CI time limits (see Known issues). The later
commits change documents and the known-issues list only. The implementation
document describes the sign-off runs (Aachen-MLP implementation).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB; with the fitted position weights 10,271 clusters, 100.000% within 2 LSB (`top_pos_accuracy`) | `make run-top_accuracy`, `make run-top_pos_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 7.88e-6 (2^-16.95) at z = -27373 for each of six raw energies from 1 to 2^24 - 1 | `make run-exp` |
| Bit-exact with the C model | every output word | 0 mismatches over 52,435 crossings of the accuracy run and 11,218 of the random run, and in every position test, U and V exact on every cluster | `make run-top_accuracy`, `make run-top_random`, `make run-top_pos_*` |
| Position correction (a figure of the feature, not a target) | none | RMS residual of U and V against the generator's true shower position on showers the fit did not use: 0.2726 and 0.2709 cell with the plain centroid, 0.2305 and 0.2179 with the head and the fitted weights (91,981 clusters of the C model); from the words the RTL sent in `top_pos_accuracy` on f7ec903, 0.2831 and 0.2821 against 0.2442 and 0.2296 (9,583 clusters), with U and V exact on all 10,271 clusters | `make position-residual`, `make run-top_pos_accuracy` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 valid full-occupancy crossings carried three clusters | `make run-top_full_occupancy` |
| One upset and one glitch per crossing | no corrupted word in 200,000 crossings | on the RTL with the position head (testbench and RTL of f7ec903): 200,000 crossings (8 seeds of 25,000), 0 corrupted words, 0 `m_valid` faults, 0 failed assertions, 197,634 corrections counted, each of the 700 scanned control registers upset in every seed, each of the 10 glitch points about 2,500 times per seed | `make campaign` |
| Every glitch point paired with an upset of another copy | no corrupted word | 2,000 crossings, each of the 232 combinations of glitch kind, cycle and offset in each of 8 rounds, 0 corrupted words | `make run-top_campaign_valid` |
| Every control flop flipped once | no corrupted word | 5,805 flips (8 bits of each bank register, every reset chain stage, every register of the CRC walker, the snapshots and the head's selects) over 14,347 crossings, 0 corrupted words, exact upset counts per group | `make run-top_upset_flops` |
| Every bank bit flipped once | no corrupted word | on the RTL with the position head (f7ec903): 107,615 flips over 138,542 crossings, 0 corrupted words, 0 failed flips | `make upset-sweep` |
| Clock | 560 MHz at the ASAP7 slow corner | met before placement on bc7bce5 (the RTL with the position head): setup +423.6 ps, TNS 0, no failing endpoint, hold +71.9 ps with an ideal clock; reset trees buffered +581.1 ps setup and +293.3 ps hold; no net over a slew, capacitance or fanout limit once the reset trees are buffered | `make synth` (timing step `make synth-report`) |
| Size | none stated | on bc7bce5: 2,184,383 cells, 156,040 flops, 235,711 um2, no latch (synthesis step 42 minutes and 5.4 GB); the RTL with the CRC readback (9678623) had 2,156,444 cells and 153,336 flops | `make synth` |
| Protected registers | configuration and control state triplicated and voted | on bc7bce5: 137 protected registers of 35,409 bits in 106,227 flops; 21 kept voters of 538 bits, among them the three reset tree voters over six kept synchronizer chains | `make synth` (count step `make synth-count`) |
| Layout at 560 MHz | every unit routed, no DRC, no negative slack at WC and BC | met by all 11 units; on the RTL with the position head aa_l23 (0d8928d), aa_wts (9aeb4da), aa_out (f7ec903), aa_ctl (7f7e209, whose aa_ctl is that of this tree), aa_feat and aa_exp (bc7bce5), worst WC setup +34.0 ps (aa_wts), worst hold +3.1 ps (aa_rx at WC), TNS 0; the other units keep earlier rows (see Layout and Known issues) | `make pnr`, `make pnr-report` |
| Gate-level test | the netlist passes one top-level test | on bc7bce5, aa_l23, aa_out and aa_feat as gates from their own synthesis at full size (154,080, 6,507 and 154,780 cells, build 6.6 GB), every other unit as RTL, with the pos_random and pos_pm127 banks, 300 crossings and 9,174 slots per run, 0 mismatches (475 and 838 clusters); earlier, every data-path unit as gates from the `make synth` netlist of 50d63d5 in three builds, and aa_ctl, aa_out and the logic of aa_top from that of 9678623, 0 mismatches | `make gate-top GATE_UNIT=<units> GATE_WEIGHTS="random_s1 pm127"` |
| Reset from X | control outputs and state known after reset | passed on the `make synth` netlist of bc7bce5 with aa_rx, aa_ctl, aa_out and aa_top's own logic (reset synchronizers and tree voters) as gates, 70,284 cells: from X through the shortest reset, 9,894 `m_valid` pulses checked after the lock, 57 minutes and 0.38 GB | `make gate-reset` |
| Formal proofs | every job proves | 9 of 9 jobs pass, the aa_out proof with the U and V rule, the POS flag and the event counts | `make formal` |
| Coverage | 90% of lines and branches, every cover point | 871 of 871 lines and 342 of 342 branches (100%) over the 89 data files of the CI run of f7ec903, every cover point hit at least ten times, the nine of the position head among them (clip of *du* or *dv* at each limit, U and V clipped at 0 and at 63, carries into U and V, an empty slot beside a POS flag) | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 42 live rows (deliberate test bugs), six of them from the two pools of the position head (second head beat, U and V rule, POS flag): 38 killed, m04, m37 and m38 proved equivalent, m30 waived with its reason, none open, in the CI run of f7ec903 | `make mutants`, `make mutants-equiv` |
| CI time | at most 30 minutes on 8 cores and 150 core-minutes | missed: the run of f7ec903 took 57 min 14 s wall and 277 core-minutes (checks 712 s, tests 12,418 s of which the top-level build 4,140 s, mutants 3,522 s of CPU) with an empty compiler cache, on a machine that also ran a layout, the campaign, the sweep and a gate-level build; the run of the CRC tree on the CI machine took 35 min 8 s (see Known issues) | `.ci/run` |

### Layout

Each unit is laid out on its own, whole or, past 40,000 cells, at the reduced
size of the specification (Aachen-MLP interface specification, Layout sizes).
The table is the output of `make pnr-report`, and the RTL column gives the
commit each run started from (Aachen-MLP implementation, Runs).

| Unit    | Size used                                                                                                                                                         | Cells  | Area (um2) | Util. | WC setup (ps) | WC TNS (ps) | BC setup (ps) | BC hold (ps) | WC hold (ps) | Unrouted | DRC | RTL     | Result |
| ------- | ----------------------------------------------------------------------------------------------------------------------------------------------------------------- | ------ | ---------- | ----- | ------------- | ----------- | ------------- | ------------ | ------------ | -------- | --- | ------- | ------ |
| aa_rx   | whole                                                                                                                                                             | 22,734 | 3,428      | 39%   | +302.5        | 0.0         | +377.1        | +8.9         | +3.1         | 0        | 0   | 030e862 | pass   |
| aa_cal  | AA_NUM_CELLS=16 AA_NUM_LINKS=4 AA_CODES_W=112 AA_ES_W=288                                                                                                         | 21,110 | 2,424      | 42%   | +216.4        | 0.0         | +374.5        | +36.0        | +56.0        | 0        | 0   | 030e862 | pass   |
| aa_seed | AA_NUM_CELLS=24 AA_NUM_LINKS=6 AA_ES_W=432 AA_NBR_W=576 AA_SEED_BCAST=2                                                                                           | 26,217 | 3,199      | 42%   | +148.3        | 0.0         | +377.4        | +21.4        | +31.6        | 0        | 0   | bf309da | pass   |
| aa_clus | AA_NUM_CELLS=8 AA_NUM_LINKS=2 AA_ES_W=144 AA_NBR_W=64 AA_RINGS_W=16                                                                                               | 17,672 | 2,115      | 42%   | +310.4        | 0.0         | +385.5        | +30.1        | +47.3        | 0        | 0   | 030e862 | pass   |
| aa_feat | AA_NUM_CELLS=24 AA_ES_W=432 AA_RINGS_W=48 AA_FEAT_CLUSTERS=1 AA_FEAT_KEPT=65                                                                                      | 34,785 | 4,357      | 41%   | +109.7        | 0.0         | +388.6        | +22.5        | +33.6        | 0        | 0   | bc7bce5 | pass   |
| aa_l1   | AA_L1_N=4 AA_L1W_W=768 AA_L1_ACTS_W=40                                                                                                                            | 27,885 | 3,282      | 42%   | +206.3        | 0.0         | +384.0        | +27.8        | +39.8        | 0        | 0   | acd8d5d | pass   |
| aa_l23  | AA_L2_N=2 AA_L2W_W=512 AA_L2_ACTS_W=20 AA_HEAD_IN=2 AA_HW_W=64                                                                                                    | 27,447 | 3,285      | 41%   | +228.1        | 0.0         | +367.5        | +22.8        | +29.4        | 0        | 0   | 0d8928d | pass   |
| aa_exp  | whole                                                                                                                                                             | 20,689 | 2,875      | 41%   | +312.1        | 0.0         | +384.9        | +13.5        | +6.7         | 0        | 0   | bc7bce5 | pass   |
| aa_wts  | AA_WTS_CAL_CELLS=1 AA_WTS_NBR_ROWS=1 AA_WTS_FEAT_N=1 AA_WTS_L1_N=1 AA_WTS_L1_IN=2 AA_WTS_L2_N=1 AA_WTS_L2_IN=1 AA_WTS_HEAD_N=1 AA_WTS_HEAD_POS=1 AA_WTS_HEAD_IN=1 | 38,921 | 4,040      | 40%   | +34.0         | 0.0         | +150.2        | +25.1        | +86.0        | 0        | 0   | 9aeb4da | pass   |
| aa_out  | whole                                                                                                                                                             | 6,413  | 929        | 41%   | +76.3         | 0.0         | +246.5        | +23.4        | +32.7        | 0        | 0   | f7ec903 | pass   |
| aa_ctl  | whole                                                                                                                                                             | 34,470 | 3,619      | 40%   | +254.4        | 0.0         | +381.6        | +31.0        | +48.7        | 0        | 0   | 7f7e209 | pass   |

## Known issues

Every item is a weakness, a run not made or a missed target, with its reason.
The CI time target is missed (see Verification), and `dv/known_failing.txt`
lists no failing test.

### Synthesis, layout and gate level

- The whole netlist was never simulated at once, because it needs about 23 GB in Icarus and 60 GB in Verilator, so each gate run holds at most 277,086 of 2,152,954 cells as gates, and aa_wts (1,395,776 cells, estimated at about 15 GB in Icarus) always runs as RTL.
- The layouts of aa_seed, aa_feat and aa_l1 predate the size checks (bf309da, acd8d5d), because two reruns of aa_seed were stopped in detailed routing for memory, the second to make room for the synthesis of the CRC readback, and the others did not fit the time. Four units rerun after the checks matched their earlier figures to the last digit.
- `gate_random` runs without the upset injector, the checkers and the cover, reset and swap tests, because they name RTL internals.
- Only the Icarus bench checks reset from X, because Verilator starts registers at random values, its expected values are typed from the specification, because Icarus has no DPI, and neither gate-level check uses cell timing.
- The clock figures of `make synth` are taken before placement with no wire load and an ideal clock, and the full design was never placed, because the layout runs unit by unit.
- Reset tree 0 carries more load than trees 1 and 2 (532 against 528), because every comparison and OR-tree stage resets from it, nothing is optimized across unit boundaries, because the synthesis keeps every unit as a module (cost not measured), and the failure cases of the copy count were tried on a small design only.
- The layout SDC and `make synth` budget the chip pins differently, and only `make synth` times the paths inside aa_top (sideband delay lines, reset vote), because no unit layout holds aa_top.
- Input hold of every unit layout rests on the clock tree of the receiving unit, because every earliest arrival of the SDC is one clock-to-output.
- The reduced layouts are shallower than the full units, and the reduced aa_feat leaves out the stages that no kept feature reads, because the depths follow the reduced sizes, and the default aa_feat is shown unchanged by those defines only through cell counts and the unit benches, because its equivalence check did not finish.
- Only the layout sizes of aa_seed, aa_clus and aa_feat are simulated, against the C model padded to 48 cells, so a model fault shared by both sizes is missed, and `tb_seed_reduced` and `tb_clus_reduced` repeat most of `tb_seed` and `tb_clus`, because those benches do not follow the size defines.
- The size checks leave `AA_SEED_BCAST` at the top level, aa_ctl alone with another link count and `AA_NO_EXP` with `AA_NO_SHAPE` unchecked, some rule names hold fixed numbers, and slang sees the `AA_FEAT_` defines in aa_top only from the command line, because it reads every file as its own compilation unit.
- The exports of `syn/config.mk` reach every make target, because the top Makefile includes `syn/*.mk`.

### Upsets and glitches

- The campaign flips control flops only, as the fault model says, so data flops that hold a constant for one beat or crossing are not flipped, and the upset scan leaves out 286 cells (272 on the release RTL), loop variables that synthesis removes.
- The campaign's traffic has the same timing in every seed, so upsets meet an I2C write within two cycles of its commit only 27 to 37 times per seed, and `top_cover_upset_write` covers that case directly.
- `top_upset_flops` flips 8 random bits of each bank register, because flipping every bank bit takes `make upset-sweep` about 15 minutes.
- A renamed register shows only as a count mismatch or a swap check failure, because the testbench finds the counters, the active bank and the swap signals by hierarchy name.
- An upset in the first I2C synchronizer stage is outvoted but not counted, because its copies may resolve a pin edge one cycle apart, and one in a link word, a delay line or the data behind counters 16 to 24 counts as a link error or changes one crossing's count, because these flops are data.
- An upset of one phase, lock or late-slot copy with a glitch on another copy's wire into aa_out defeats the vote, because it is two faults in one triplicated register outside the output path.
- The aa_ctl checker catches an unrepaired phase copy one cycle late in a cycle that begins a crossing, because it cannot tell it from a new upset there, and the register checker would fail falsely on an injection in the first picosecond of a cycle, because it samples the copies there (it also assumes two comparison stages and is not used by the aa_tmr_reg proof).
- `top_reset_counters` shows that a reset empties the comparison stages only through its CTL flip and event-path flips in the first two stages, because its WTS and REG events reach the counters inside reset.
- One reset chain upset in the single cycle in which the synchronizers disagree on a change of `rst` moves every tree by one edge (design review case 55, shown by a scratch run only, because no test forces a metastable release and an upset together), and during reset two chain upsets in different synchronizers in one cycle release every tree for that cycle, because a synchronizer releases when either chain does (Aachen-MLP interface specification, Reset).

### Verification

- The ends of the blocked window are placed to the cycle only without a relock and with relocks at phase 9 of crossing n + 4 or phase 5 of crossing n + 9 (other relocks are checked for the bank only, by `top_relock_bank`), and the swap check does not judge a swap still open when a run ends or a reset comes, so a fault in the last fourteen cycles before either is not reported.
- CI misses its time limits. The run of f7ec903 took 57 min 14 s and 277 core-minutes beside other heavy runs and with an empty compiler cache, and the run of the CRC tree on the CI machine 35 min 8 s. The compile options of the top-level bench now apply -O1 to the test processes as intended, which took its build from 5,204 s of CPU in the CI run of the CRC tree to 2,864 s in a build of its own (4,140 s in the run of f7ec903 beside other runs), and the longest tests start first, but the 93 tests still need about 11,400 s of CPU without the build, so the 150 core-minutes are not reached. About a fifth of the simulation time goes to re-evaluating the voters of the copies that the upset injector makes writable (`public_flat_rw`), which would need another way of injecting upsets.
- The top-level build and tests set most of the CI time, because Verilator cannot split five testbench coroutines or one scheduling function, and the campaign-style tests spend over 95% of each run on bank loading, I2C waits and counter reads, because every run starts from its own reset.
- The aa_wts bench builds with its bank registers expanded, which took its run from about 350 s to 86 s, and in a run of the rows that name it beside two layouts (`make mutants MUTANT_IDS="m02 m08 m12 m35 m37 m38 m39 m34 m36" MUTANT_PARALLEL=3` on 8112a2d) m02 and m08 were killed after 184 and 182 s against the 900 s limit of a row. A full `.ci/run` with this change was not run before landing.
- On a shared machine the mutant step finishes later and a proof or a mutant row can time out, because the benches run at a lower priority, the memory guard of `make ci` reads the free memory only at the start and the wall-clock limits count time lost to load; with any local change every mutant baseline runs in its own copy.
- CI runs `top_reset_counters` from seed 7 only (`FULL=1` adds seeds 3 and 11), because a full I2C read of the control space takes about 222,000 cycles, which also makes `top_reset_ports` long.
- Only `top_mask_tp` and `top_bank_map_i2c` drive I2C at drawn timing, because the other tests use the shortest timing of the specification, and the swap window tests and `top_reset_ports` cannot run at another.
- The testbench cannot tell at which cycle of the high SCL before a read byte the design fetched it, because it accepts the model's value at either end, as the specification allows, and `top_bringup_start_first` checks the edge of the first START on the target's state register, because the pins cannot show it within the bus timing.
- A read of `STATUS` whose LOCKED and BC_SYNCED bits change on the same edge is not tested, because the specification gives the old or the new value without saying whether the bits can mix, so the bring-up tests lock without BC0.
- `top_cover_upset_write` upsets 30 neighboring weights from a random start rather than 30 drawn anywhere in the layer-one array, because it writes them in one transfer, and `top_glitch_valid` reads counters 16 to 24 in ten transfers where one would do.
- m30 is waived, because its proof cannot decide a planted fault in the same case statement, and m04 is proved equivalent with write data compared only under its write strobes and a stand-in pin filter proved by a lemma (Mutant testing, Survivors).
- Continuous assignments are not in the line figure, because Verilator counts only procedural statements, toggle coverage is not run, a test that ends in `$fatal` writes no data, and the extra hits of `cov_ctl_swap_executed` and `cov_out_late_slot` are explained as power-up values from the code and the test, not from a log.
- Cluster sums are proved exactly on a reduced 12-cell grid only, because the full grid did not finish, and the unclustered energy is not asserted on its own. The aa_out proof does not prove the lock and late-slot terms of `m_valid`, because it feeds one phase copy to all three copies with the lock set and the late slot clear, and no proof injects upsets into aa_clus, aa_out, aa_wts_swap or aa_ctl_phase or covers the I2C target, because these proofs apply reset only at the start.
- aa_ctl runs with the real aa_wts only at the top level, because the aa_ctl bench uses a stand-in bank store and checks only the bound where the specification gives one. The aa_wts bench does not check the section buses for crossings started before the last relock, because their outputs are flushed, and the clus bench holds `a_balance` on its extra last crossing only by the values drawn.
- FEAT scales and shifts and the requantization multipliers and shifts are not written over I2C at the top level, because a whole bank takes about 18 million cycles, and no test reads `CLEAR` after a write or most unused control addresses (read-as-zero is checked at reset, at two addresses in the aa_ctl bench and at the unused bytes after the CRC registers).
- `top_quality_alternate` does not make FEAT, layer-two, head or output saturation alternate, and `top_exp_clamp_round` puts head rounding ties on the clamp edges with a shift of 1 and a multiplier of 1 only. The tie and k-mask branches of the output rounding of aa_exp are exercised only by `exp_no_exp`, because no exact tie can reach it in the default build.

### CRC readback

- `top_crc_load_random` and `top_crc_load_pm127` write only offsets 0x09A0 to 0x09B2 of bank B over I2C and the rest through the bank backdoor, because a whole bank over I2C takes about 4.3 million cycles, and the CRC is still checked over the whole image.
- A host finds `FRESH_X` set again when it reads a CRC register after a separate write transfer, because the shortest write-then-read sequence at the bus timing (about 7,660 cycles) is longer than the publication bound of 7,452 cycles, so the clear is seen only in the model and through the probes, which read the result registers by hierarchy.
- Commits at the edges of a pass are placed in bank B only, because `top_crc_spoil` and the aa_wts bench write the bank that is inactive after reset, so the bank A side of the spoil logic is reached by random traffic only.
- `top_crc_masks` writes one constant of every kind with its upper bits set, not every constant, so the mask of every byte is compared with zlib only by `make run-crc`, outside the design.
- Double upsets are flipped into bank bits only, in two rounds, because the fault model allows single upsets in the walker, `top_crc_double` holds the store's vote assertions off for the edge after each double flip, because the simulator forms the new vote only after that edge (inferred, not shown), and `top_crc_modes` runs each mode change once, because every round waits for a publication.
- The bench's bank backdoor forces a commit into the store for one cycle, which redirects the walker read of that edge and spoils the pass, and the model follows it with its own call (`aa_model_backdoor_commit`), so a fault shared by that call and the backdoor is not seen.
- The functional CRC tests change a bank for their probes through weight copies that the upset scan finds, so a renamed store register stops every probe with an error.
- `make gate-reset` was not repeated on the RTL with the CRC readback, and the layouts of aa_wts (53a0a14) and aa_ctl (6f25866), the campaign and the sweep (6f25866) ran on commits whose RTL is the one of this tree, before later testbench and document changes.

- `.ci/run` took 37 min 24 s and 227 core-minutes on commit 778294c, over the limits of 30 minutes and 150 core-minutes, on a machine that was building other testbenches and with the empty compiler cache that every clean clone starts with (its top-level build alone took 87 core-minutes), and the final commit was not timed, because the run ended too late in the work to repeat. The CRC tests add about 23 core-minutes and the spoil rounds of the aa_wts bench about 4, so an idle machine is expected to stay inside both limits, but that is not measured.
- The six cover points of the CRC readback that were hit too rarely in that run are raised by the later commits, shown by a coverage run of the aa_wts bench alone and by a plain run of `top_crc_snapshot` (see the verification plan, CRC runs), but the full coverage judgement of the final commit has not been run.

### Cluster-position head

- `make position-residual` takes its figure from the C model. The figure from the words that the RTL sends comes from the 10,000 clusters of `top_pos_accuracy`, and the true position is the generator's shower centre within one step of the seed cell (Aachen-MLP verification, Position head).
- `top_pos_counter` brings `CNT_POS_SAT` near saturation by loading all three copies of the counter through the testbench, because counting 65,535 clips takes too long, and the model is not told, so the reads until the next `CLEAR` are checked against the bench's own count only.
- The floor of the U and V rule cannot be told from a truncation toward zero at the pins, because every negative ubar + du clips to 0 either way, so no test checks the direction of rounding of a negative sum.
- Design review case 61 fails as written only on the plan's windows. On the windows of the specification a head delayed by one cycle would still read `ESHIFT` of cluster 2 inside its window, in its last cycle, so the split by output pair keeps a margin there rather than fixing a failure.

### Specification

- A START sooner than the bus-free time (33 cycles) after a STOP that ended a write makes the target write the next device address to the register at the pointer, because the spike filter hides the short STOP, as the specification states (Aachen-MLP interface specification, I2C target), and the RTL has no guard against it. An SDA held low through the end of reset is taken as a START, because the filters restart high (Aachen-MLP interface specification, Reset).
- The largest error of the exponential stage, 2^-16.95 (`make run-exp`), is a little above the architecture's budget of about 2^-17, inside the stage's own bound of 2^-16 (Exponential stage, Error budget) and far inside the 2^-14 target.
- The ReLU and accumulator-bound assertions of aa_l1 and aa_l23 are held off for two crossings after power-up and every phase jump, because data-path registers carry no reset (Aachen-MLP interface specification, Reset).
