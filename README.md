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
[doc/verification.rst](doc/verification.rst), [doc/mutants.rst](doc/mutants.rst),
[doc/design_review.rst](doc/design_review.rst) and
[doc/known_issues.rst](doc/known_issues.rst) cover synthesis and layout, the
verification plan, the mutant table, the design review and the known issues.
Software sees the block through [sw/aa_mlp_regs.h](sw/aa_mlp_regs.h), which
also gives the CRC registers, the length of a bank's readback image and the
mask of every bank byte (`aa_mlp_bank_mask`), so that you can form the
expected CRC of a bank you have loaded.

## Release status

Release 1.0 (af5a293) met every target of the requirements. The tree adds the
first two later features, the CRC readback of the banks (`REVISION` 0x02) and
the cluster-position head (`REVISION` 0x03), and at the reset values of their
constants, with a release 1.0 bank image padded with zeros, neither changes a
release 1.0 output word. A multi-byte bank constant commits only from its own
bytes written in order, so a swap or the blocked window between its bytes
leaves it with its old value (Aachen-MLP interface specification, Bank space).
On this tree every target below is met except the CI time, and the layouts of
aa_seed and aa_l1 were not run again on it (see Known issues).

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
| Two triplicated banks of every constant, swap arming, ten-entry bank history, a constant taken only from its own bytes written in order | aa_wts |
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

Each row gives the figure, the commit it ran on and the make target that
measured it. The figures of the CI targets come from one `.ci/run` of a clean
clone of f7ec903 and the sweep ran on the same commit. The later RTL change,
the write order of bank constants in aa_wts (caecaa4), was laid out,
synthesized and run through the campaign, and its tests pass in CI.
[doc/implementation.rst](doc/implementation.rst) gives every row in full
(Measured results) and the layout of every unit (Layout, Results).

| Target | Requirement | Measured | Commit | Make target |
|---|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100.000% of 100,217 clusters within 2 LSB, worst miss 1 LSB; 100.000% of 10,271 with the fitted position weights | f7ec903 | `make run-top_accuracy`, `make run-top_pos_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 7.88e-6 (2^-16.95) | f7ec903 | `make run-exp` |
| Bit-exact with the C model | every output word | 0 mismatches over 52,435 and 11,218 crossings and in every position test | f7ec903 | `make run-top_accuracy`, `make run-top_random`, `make run-top_pos_*` |
| Position correction (not a target) | none | RMS residual of U and V 0.2442 and 0.2296 cell with the head, 0.2831 and 0.2821 with the plain centroid (9,583 clusters) | f7ec903 | `make run-top_pos_accuracy` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 crossings carried three clusters | f7ec903 | `make run-top_full_occupancy` |
| One upset and one glitch per crossing | no corrupted word in 200,000 crossings | 200,000 crossings, 0 corrupted words | caecaa4 (testbench of 6659dcf) | `make campaign` |
| Every glitch point paired with an upset of another copy | no corrupted word | 2,000 crossings, 0 corrupted words | f7ec903 | `make run-top_campaign_valid` |
| Every control flop flipped once | no corrupted word | 5,805 flips, 0 corrupted words | f7ec903 | `make run-top_upset_flops` |
| Every bank bit flipped once | no corrupted word | 107,615 flips, 0 corrupted words | f7ec903 | `make upset-sweep` |
| Clock | 560 MHz at the ASAP7 slow corner | met before placement, setup +469.6 ps, hold +71.9 ps | caecaa4 | `make synth` (timing step `make synth-report`) |
| Size | none stated | 2,175,214 cells, 156,093 flops, 234,422 um2 | caecaa4 | `make synth` |
| Protected registers | configuration and control state triplicated and voted | 138 registers of 35,425 bits in 106,275 flops | caecaa4 | `make synth` (count step `make synth-count`) |
| Layout at 560 MHz | every unit routed, no DRC, no negative slack at WC and BC | all 11 units pass, worst WC setup +38.9 ps (aa_wts on caecaa4), worst hold +3.1 ps (aa_rx at WC) | one per unit | `make pnr`, `make pnr-report` |
| Gate-level test | the netlist passes one top-level test | aa_feat, aa_l23 and aa_out as gates, 0 mismatches | bc7bce5 | `make gate-top GATE_UNIT=<units> GATE_WEIGHTS="random_s1 pm127"` |
| Reset from X | control outputs and state known after reset | passed with 70,284 cells as gates | bc7bce5 | `make gate-reset` |
| Formal proofs | every job proves | 9 of 9 jobs pass | f7ec903 | `make formal` |
| Coverage | 90% of lines and branches, every cover point | 871 of 871 lines, 342 of 342 branches, every cover point hit at least ten times | f7ec903 | `make coverage` |
| Mutants (deliberate test bugs) | every row killed or proved equivalent, at most two waived | 42 rows: 38 killed, m04, m37 and m38 proved equivalent, m30 waived | f7ec903 | `make mutants`, `make mutants-equiv` |
| CI time | at most 30 minutes on 8 cores and 150 core-minutes | missed: 30 min 1 s and 233 core-minutes on an otherwise idle machine, 97 tests passed | 554248a | `.ci/run` |

The layout row covers every unit laid out on its own by `make pnr` from one
config and SDC: aa_rx, aa_exp, aa_out and aa_ctl whole, and the seven units
past 40,000 cells in `make synth` at the reduced sizes of the specification
(Layout sizes). These are aa_cal with 16 of its 48 cells on 4 links, aa_seed
with 24 cells and 2 per broadcast beat, aa_clus with 8 cells on 2 links,
aa_feat with 24 cells, cluster slot 0 and features 0 and 6, aa_l1 with 4 of
its 32 neurons, aa_l23 with 2 of its 16 layer-two neurons and four head
outputs of 2 inputs, and aa_wts with one word per section, two layer-one
weights, one neighbor row and one head output.

## Known issues

[doc/known_issues.rst](doc/known_issues.rst) lists every known weakness with
its reason, and `dv/known_failing.txt` lists the tests that run and fail today
(none). The most important are these:

- CI missed its time limits on 554248a (30 min 1 s and 233 core-minutes against 30 minutes and 150 core-minutes), on a machine with no other run beside it.
- The whole netlist was never simulated at once, because it needs about 23 GB in Icarus and 60 GB in Verilator, so each gate run holds a few units as gates and aa_wts always runs as RTL.
- The layouts of aa_seed (bf309da) and aa_l1 (acd8d5d) were not run again after the size checks, nor that of aa_l1 after the position head changed its MAC array.
