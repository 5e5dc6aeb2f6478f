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
and ABC, GCC and Python 3 with NumPy. The test command is

```
make ci
```

which runs lint, elab and formal side by side and then test. `.ci/run` checks
the tools, installs NumPy if it is missing and calls `make ci`.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, AA_NO_EXP and AA_NO_SHAPE builds | yes |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make formal` | SymbiYosys proofs of the protection cell, cluster ownership, output order, bank history and the crossing slot | yes |
| `make test` | every unit bench and top-level test, ending in a `N passed, N failed` line | yes |
| `make coverage` | line and branch coverage of the RTL over the test list, and the cover points of the test plan | no |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv`, each row on a copy of the tree | no |
| `make campaign` | the upset and glitch campaign, 8 seeds of 25,000 crossings | no |
| `make synth` | ASAP7 synthesis through the OpenROAD flow, slow-corner timing and the copy count of every protected register | no |

Each test writes its log to `build/logs/`. A test that runs and fails but is
listed with its reason in `dv/known_failing.txt` is reported as a known failure
and does not fail the target. The units with a bench of their own, and where
each bench takes its expected values from, are listed in
[doc/verification.rst](doc/verification.rst).

## Measured results

All figures below come from the make targets named, run on this repository with
Verilator 5.052.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | @ACC@ | `make run-top_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 8.73e-6 (2^-16.81) at z = -27407, none above 2^-14 | `make run-exp` |
| Bit-exact with the C model | every output word | @BIT@ | `make run-top_accuracy`, `make run-top_random` |
| Three clusters per crossing at full occupancy | no drops | @FULL@ | `make run-top_full_occupancy` |
| No corrupted word with one upset and one glitch per crossing | 200,000 crossings | not run (CI runs a 3,000-crossing part, `make run-top_campaign`) | `make campaign` |
| Clock | 560 MHz at the ASAP7 slow corner | @SYN@ | `make synth` |
| Formal proofs | every job proves | 7 of 7 jobs pass (bounds in the verification plan) | `make formal` |

## Known issues

Each line names a missed target, a weakness or a part not built, with its
reason. Tests that run and fail are also listed in `dv/known_failing.txt`.

@KNOWN@
