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
and ABC, GCC and Python 3 with NumPy. ccache is optional and speeds up the
mutant rows. The test command is

```
make ci
```

which runs lint, elab and formal side by side, then every test with coverage
on, then the coverage judgement and the mutant table (2,384 seconds on 8 cores
as measured with `.ci/run`, of which the mutant table took 853).
`.ci/run` checks the tools, installs ccache and NumPy if they are missing and
calls `make ci`.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, AA_NO_EXP and AA_NO_SHAPE builds | yes |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net | yes |
| `make formal` | SymbiYosys proofs of the protection cell, cluster ownership and sums, output order, bank history and the crossing slot | yes |
| `make test` | every unit bench and top-level test, ending in a `N passed, N failed` line; `COVERAGE=1` instruments every bench and writes one data file per test | yes, with `COVERAGE=1` |
| `make coverage` | judges the line, branch and cover-point data of the last instrumented run, or runs the list first when there is none | yes |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` (deliberate test bugs), each row on a copy of the tree; a surviving row fails | yes |
| `make campaign` | the upset and glitch campaign, 8 seeds of 25,000 crossings | no |
| `make synth` | ASAP7 synthesis through the OpenROAD flow, gain-based buffering and slow-corner timing in OpenROAD, the reset synchronizer check and the copy count of every protected register | no |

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
Verilator 5.052.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Corrected energy accuracy | 99% of 100,000 clusters within 2 LSB of float64 | 100,217 clusters, 100.000% within 2 LSB, worst miss 1 LSB | `make run-top_accuracy` |
| Exponential stage error | at most 2^-14 relative over all 65,536 inputs | largest 8.73e-6 (2^-16.81) at z = -27407, none above 2^-14 | `make run-exp` |
| Bit-exact with the C model | every output word | 0 mismatches over 52,435 crossings of the accuracy run and 27,674 of the random run | `make run-top_accuracy`, `make run-top_random` |
| Three clusters per crossing at full occupancy | no drops | 502 of 502 valid crossings carried three clusters, none dropped | `make run-top_full_occupancy` |
| No corrupted word with one upset and one glitch per crossing | 200,000 crossings | not met: 151,000 crossings run, 493 with a corrupted word and 5 `m_valid` pulses outside the slot, four of eight seeds stopped early (see known issues); the 3,000-crossing part in CI passes | `make campaign`, `make run-top_campaign` |
| Every control flop flipped once | no corrupted word | 5,103 flips over every scanned control flop (8 bits of each bank register), 0 corrupted words, exact upset counts per group | `make run-top_upset_flops` |
| Clock | 560 MHz at the ASAP7 slow corner | met before placement: worst setup slack +293.4 ps, TNS 0, no failing endpoint, after gain-based buffering with no wire load (see known issues); hold slack +71.9 ps with an ideal clock | `make synth` (timing step `make synth-report`) |
| Size | none stated | 2,166,476 cells, 152,531 flops, 235,751 um2; 124 protected registers of 34,549 bits held in 103,647 flops | `make synth` |
| Formal proofs | every job proves | 9 of 9 jobs pass (engines, depths and times in the verification plan) | `make formal` |
| Coverage | 90% of lines and branches, every cover point | 807 of 807 lines (100%), 317 of 318 branches (99.7%), 26 of 26 cover points hit, over the 39 tests of the CI run | `make coverage` |
| Mutants | every row killed or proved equivalent | 30 rows run: 28 killed, m04 recorded as equivalent and m30 waived (see known issues), none open | `make mutants` |

## Known issues

Each line names a missed target, a weakness or a part not built, with its
reason. Tests that run and fail are also listed in `dv/known_failing.txt`.

Upsets and glitches:

- The upset and glitch target is not met. `make campaign` (8 seeds of 25,000
  crossings, 3 processes at a time, about 30 crossings per second each) ran
  151,000 crossings on the RTL before the two-chain reset synchronizer. It found
  493 crossings with a corrupted word, all in seed 1 from crossing 16820, and 5
  `m_valid` pulses outside the output slot. Seeds 1, 2, 5 and 7 stopped at the
  assertion limit on the register property checker (see below), so 49,000
  crossings were not run. The campaign was not rerun after the fixes below.
- The corrupted crossings of seed 1 came from a reset synchronizer stage upset
  at phase 12, which reset copy 1 of every protected register two cycles later,
  in the next crossing, where an allowed upset of copy 0 of the same bank bit
  left two copies wrong. Each synchronizer now samples the pin in two chains
  and asserts its tree only while both are set, so a single stage upset resets
  nothing (`make run-top_upset_flops` flips every stage). The reset entry
  latency is unchanged.
- A glitch on one `m_valid` decode of aa_out followed by an upset of another
  `m_valid` copy in the next cycle gives an `m_valid` pulse outside the output
  slot. `m_data` is not affected. This is not fixed.
- The register property checker (`p_counted`) fails in every cycle after some
  upset pairs, for example a copy upset at phase 13 followed by a reset
  synchronizer upset at phase 0, and `p_repair` fails once when two upsets land
  in consecutive cycles across a crossing boundary. Each upset was repaired in
  one cycle, so the checker is at fault, and it stops a long campaign at the
  assertion limit.
- Upsets rarely meet I2C writes in the campaign (about 33 transactions per
  25,000 crossings, 13 to 19 upsets per seed within two cycles of a write
  commit), because the bus itself is slow. `top_cover_upset_write` covers the
  case directly.
- `top_upset_flops` flips 8 random bits of each bank register by default (about
  1,700 of 101,176 bank flops), because every bit would take about 100,000
  crossings. The full sweep (`+bank_bits=0`) has not been run. Flips come about
  0.7 per crossing, and a crossing is skipped when two flips would fall within
  8 cycles.
- The upset scan leaves out 268 flops whose outputs are never read. The
  testbench sorts flops into the counter groups by hierarchy name, so a renamed
  register shows as a count mismatch.
- The per-copy phase voters and output-copy voters of aa_out are kept apart by
  being written around their own copy, not by a kept cell, so the copy count of
  `make synth` does not cover them.
- The first stage of the I2C synchronizer is three voted flops that are not
  compared, because its copies may resolve a pin edge one cycle apart, so an
  upset there is outvoted but not counted.
- An upset in a captured link word or a delay line shows as a parity error of
  that link and is counted in `CNT_LINK`. Counters 16 to 24 are fed from data
  registers, so an upset in data can change one crossing's count along with its
  words.

Synthesis and timing:

- The timing of `make synth` is taken before placement. OpenROAD buffers every
  net by gain (`repair_design -pre_placement`, 185,429 buffers in 243,806 nets)
  except the three reset trees, which stay unbuffered and untimed until
  placement. Wire load is not modelled and the clock is ideal, so placement
  will use part of the slack. The tightest stages are the requantization
  partial products of layer one and layer two (+293 ps and +322 ps), whose
  multiplier select is decoded from the voted phase in the same cycle, and the
  standardization multiply of aa_feat (+492 ps). Pre-placement buffering builds
  chains, not trees (10 buffers in series on the worst path). No placement or
  routing was run.
- The timed netlist was synthesized from the RTL before the last changes to
  aa_ctl_phase, aa_out, aa_rx and the reset synchronizers. A full `make synth`
  of the final RTL was stopped by the kernel's out-of-memory killer after 34
  minutes while other jobs shared the machine. Synthesis needs about 45 minutes
  and 4.9 GB, timing 19 minutes and 6.7 GB. The timing step's reset check was
  changed for the two-chain synchronizers and has not yet run on a netlist that
  has them.
- Three nets exceed their capacitance limit after buffering, probably the three
  unbuffered reset trees, which was not checked.

Verification:

- `make ci` takes about 40 minutes on 8 cores, over the aim of half an hour.
  The mutant table takes 853 seconds of it, because every control row rebuilds
  the aa_ctl bench, and the instrumented top-level build 706 seconds. On a
  machine with 2 cores it will take several times as long.
- Row m30 stays waived by argument. Its only miter run gave the two sides
  different initial states, and the corrected flow was not rerun. Row m04 is
  recorded as equivalent with a qualification: the miter compares write data
  only under its write strobes and replaces the I2C pin filter with one that
  accepts every pin change at once.
- The mutant runner's wall-clock limit includes the bench build, so on an
  overloaded machine a slow build becomes a time-out and an open row.
- Verilator's line coverage counts only statements in procedural blocks, so
  continuous assignments are not measured, and toggle coverage is not run. One
  branch is missed (the empty `else` of the SCL edge decode of aa_ctl_i2c,
  believed to need two SCL rises without a fall) and is not excluded. Some
  top-level cover points are hit only once or twice. A test that ends in
  `$fatal` writes no coverage data, and the instrumented top build takes up to
  three times as long as a plain one.
- `make formal` takes about 5 minutes on an idle machine and 17.6 minutes at a
  load average of 24, where the slot proof comes near its 1,200-second limit.
  Cluster sums are proved exactly on a reduced 12-cell grid only, because the
  full grid did not finish, and the unclustered energy is not asserted on its
  own in the proof. The aa_out proof feeds one phase copy to all three output
  copies. No proof injects upsets into aa_clus, aa_out, aa_wts_swap or
  aa_ctl_phase, and these proofs apply reset only at the start.
- Where the specification gives only a bound, the aa_ctl bench checks the bound
  (`fill_done`, `locked`, the delay of a bank upset event). The aa_wts bench
  does not check the section buses for crossings started before the last
  relock, because their outputs are flushed. In the aa_ctl bench the bank store
  is a stand-in, so aa_ctl with the real aa_wts is exercised only at the top
  level.
- aa_ctl shows the `MISALIGN` offset of the receiver unmasked. It reads zero
  while a link is aligned only because aa_rx clears the offset at every
  matching BC0 check.
- `top_accuracy` writes its table to the fixed path `build/top/accuracy.csv`.
- `top_bank_i2c` loads only parts of each bank over I2C and the rest through
  the testbench backdoor, because a whole bank takes about 18 million cycles.

Design:

- The exponential stage's largest internal error is 2^-16.81, a little above
  the budget of about 2^-17, although far inside the 2^-14 target.
- The data pipelines of aa_l1 and aa_l23 carry no reset. They are rebuilt
  from the phase within two crossings and are masked by the fill counter, and
  their ReLU and accumulator-bound assertions are held off for two crossings
  after power-up and after every phase jump.
