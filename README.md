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

You need Verilator 5.052, slang, Yosys with read_slang, GCC and Python 3 with
NumPy. The test command is

```
make ci
```

which runs the three targets below (about 13 minutes on 8 cores). `.ci/run` checks the tools, installs NumPy
if it is missing and calls `make ci`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, AA_NO_EXP and AA_NO_SHAPE builds |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit bench and top-level test, ending in a `N passed, N failed` line |

Each test writes its log to `build/logs/`. A test that runs and fails but is
listed with its reason in `dv/known_failing.txt` is reported as a known failure
and does not fail the target.

## Measured results

All figures below come from the make targets named, run on this repository with
Verilator 5.052.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB | `make run-top_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 8.73e-6 (2^-16.81) at z = -27407, none above 2^-14 | `make run-exp` |
| Bit-exact with the C model | every output word | 0 mismatches over 52,435 crossings of the accuracy run and 27,674 of the random run | `make run-top_accuracy`, `make run-top_random` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 valid crossings carried three clusters, none dropped | `make run-top_full_occupancy` |
| No corrupted word with one upset and one glitch per crossing | 200,000 crossings | not run (CI runs a 3,000-crossing part) | `make campaign` |

## Known issues

Each line names a missed target, a weakness or a part not built, with its
reason. Tests that run and fail are also listed in `dv/known_failing.txt`.

- `top_campaign` fails: once in its 3,000 crossings of injected upsets and
  glitches, m_data changed outside its output slot, although no sent word
  mismatched. The cause is not yet found.
- The full upset and glitch campaign of 200,000 crossings (`make campaign`) has
  not been run. CI runs a fixed-seed part of 3,000 crossings in
  `top_campaign`, so the requirement's figure is not yet measured.
- No synthesis, timing or layout has been run (`make synth` and `make pnr` do
  not exist yet). Timing at 560 MHz is therefore unmeasured. The longest
  expected paths are the phase correction at a relock, which feeds every
  unit, the seed broadcast compare, the wide copy compares of the banks and the
  multi-operand accumulate stages of the MAC arrays.
- The synthesis check that every protected group keeps three times its width in
  flops is not built, so a merge of the copies by synthesis would go unnoticed.
- Coverage, formal and mutant runs are not part of CI. The 30 mutants of
  `dv/mutants/mutants.tsv` were run by `make mutants` (28 killed, 2 waived by
  argument without an equivalence proof), see `doc/mutants.rst`.
- The unit benches of aa_seed, aa_clus, aa_feat, aa_wts and aa_ctl compare
  against reference code written from the specification by the same engineers
  who wrote the RTL, so a shared misreading would not be caught there. The
  top-level tests compare against the independent C model.
- aa_rx has no bench of its own and is covered by the top-level tests only.
- The data pipelines of aa_l1 and aa_l23 carry no reset. They are rebuilt
  from the phase within two crossings and are masked by the fill counter.
- After a relock that moves the phase, each bank reader of aa_wts can use the
  wrong bank for one cycle. Only crossings that the relock flushes are
  affected.
- The exponential stage's largest internal error is 2^-16.81, a little above
  the plan's budget of about 2^-17, although far inside the 2^-14 target.
- The top-level upset campaign checks the upset counters only against bounds,
  because the testbench cannot attribute every flipped copy to its group.
- `top_bank_i2c` loads only parts of each bank over I2C and the rest through
  the testbench backdoor, because a whole bank takes about 18 million cycles.
- aa_l1 and aa_l23 repeat about 120 lines of MAC-array structure (weight row
  select, products and beat accumulation) that belong in one parameterized
  module shared by both layers.
