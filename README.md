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

| Feature | State |
|---|---|
| Link capture, parity and BC checks, per-link delay 0 to 7, BC0 alignment, mask, test pattern | see known issues |
| Calibration with 12-bit gains, thresholds and 18-bit saturation | see known issues |
| Seeding on a programmable neighbor table, three seeds, overflow | see known issues |
| Clustering with three rings, ownership by seed rank, invariant checkers | see known issues |
| 24 features through one pipelined reciprocal divider, standardization | see known issues |
| Layer one (192 MACs), layer two (128 MACs), head (32 MACs), requantization | see known issues |
| Hyperbolic CORDIC exponential with merged early stages | see known issues |
| Output ordering, quality cut, temporal triple sampling | see known issues |
| I2C target, register file, counters, fast commands, phase lock | see known issues |
| Two triplicated banks, swap arming, bank history | see known issues |
| Builds AA_NO_EXP and AA_NO_SHAPE | see known issues |

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, GCC and Python 3 with
NumPy. The test command is

```
make ci
```

which runs the three targets below. `.ci/run` checks the tools, installs NumPy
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

| Target | Requirement | Measured | Make target |
|---|---|---|---|

## Known issues

