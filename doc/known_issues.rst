Aachen-MLP known issues
=======================

Every entry below is a weakness of the block, of its checks or of their runs
that is known today, with its reason. It may be a missed target, a run that
was not made or a case that no test reaches. No entry is a data corruption, a
hang or a missing feature. A weakness found by a probe, a check or by
reasoning is added here as well.

A test that runs and fails today is listed in ``dv/known_failing.txt``, one
line each with its name and its reason, and also here under its heading.
``make test`` then reports it as a known failure, and CI does not fail on it.
The test stays in the test list, and it leaves both lists once it passes. A
test that has passed must keep passing. The list is empty.

Synthesis, layout and gate level
--------------------------------

* The whole netlist was never simulated at once, because it needs about 23 GB
  in Icarus and 60 GB in Verilator. Each gate run holds only some units as
  gates (at most aa_feat, aa_l23 and aa_out, 315,367 cells from their own
  synthesis on bc7bce5), and aa_wts (1,395,776 cells, estimated at about 15 GB
  in Icarus) always runs as RTL.
* The layouts of aa_seed (bf309da) and aa_l1 (acd8d5d) predate the generate
  branches of the size checks, because two reruns of aa_seed were stopped in
  detailed routing for memory and aa_l1 did not fit the time. The four units
  laid out again after the checks (aa_rx, aa_cal, aa_clus and aa_l23) gave
  their earlier figures to the last digit.
* aa_l1 was not laid out again after the position head changed the MAC array
  and requantization files that it shares with aa_l23 (7f4f2af, 8d96c16), so
  its current array is timed only by ``make synth``, before placement.
* ``gate_random`` runs without the upset injector, the checkers and the
  cover, reset and swap tests, because they name RTL internals.
* Only the Icarus bench checks reset from X, because Verilator starts
  registers at random values, and its expected values are typed from the
  specification, because Icarus has no DPI.
* Neither gate-level check uses cell timing.
* The clock figures of ``make synth`` are taken before placement with no wire
  load and an ideal clock, and the full design was never placed, because the
  layout runs unit by unit.
* Reset tree 0 carries more load than trees 1 and 2 (532 against 528),
  because every comparison and OR-tree stage resets from it.
* Nothing is optimized across unit boundaries, because the synthesis keeps
  every unit as a module, and what this costs was not measured.
* The failure cases of the copy count of ``make synth-count`` were tried on a
  small design only.
* The layout SDC and ``make synth`` budget the chip pins differently, and only
  ``make synth`` times the paths inside aa_top (sideband delay lines, reset
  vote), because no unit layout holds aa_top.
* Input hold of every unit layout rests on the clock tree of the receiving
  unit, because every earliest arrival of the layout SDC is one
  clock-to-output.
* The reduced layouts are shallower than the full units, because their folds,
  merges and sums follow the reduced sizes, and the reduced aa_feat leaves out
  the stages that no kept feature reads.
* The default aa_feat is shown unchanged by its layout-size defines only
  through cell counts and the unit benches, because its equivalence check did
  not finish.
* Only the layout sizes of aa_seed, aa_clus and aa_feat are simulated, against
  the C model padded to 48 cells, so a model fault shared by both sizes is
  missed, and ``feat_reduced`` runs the layout mask only. No layout size is
  linted, because ``make lint`` covers the shipped builds only.
* ``tb_seed_reduced`` and ``tb_clus_reduced`` repeat most of ``tb_seed`` and
  ``tb_clus``, because those benches do not follow the size defines.
* The size checks leave ``AA_SEED_BCAST`` at the top level, aa_ctl alone with
  another link count and ``AA_NO_EXP`` with ``AA_NO_SHAPE`` unchecked, and
  some rule names hold fixed numbers.
* slang sees the ``AA_FEAT_`` defines in aa_top only from the command line,
  because it reads every file as its own compilation unit.
* The exports of ``syn/config.mk`` reach every make target, because the top
  Makefile includes ``syn/*.mk``.

Upsets and glitches
-------------------

* The campaign flips control flops only, as the fault model says, so data
  flops that hold a constant for one beat or crossing are never flipped, and
  the upset scan leaves out 286 cells (272 on the release RTL), loop variables
  that synthesis removes.
* CI runs 3,000 crossings of ``top_campaign``, and only ``make campaign``
  runs all 200,000, because they take too long for CI.
* The campaign's traffic has the same timing in every seed, so an upset meets
  an I2C write within two cycles of its commit only 27 to 37 times per seed,
  and ``top_cover_upset_write`` places that case directly.
* The campaign checks the upset counters only within bounds, and
  ``CNT_UPSET_REG`` and ``CNT_UPSET_CTL`` only together, because the
  testbench cannot tell register-file copies from control-state copies by
  path.
* ``top_upset_flops`` flips 8 random bits of each bank register (about 1,700
  of the 101,176 bank flops), because flipping every bank bit takes ``make
  upset-sweep`` about 15 minutes.
* A renamed register shows only as a count mismatch or a swap check failure,
  because the testbench finds the counters, the active bank and the swap
  signals by hierarchy name.
* An upset in the first stage of an I2C pin synchronizer is outvoted but not
  counted, because its copies may resolve a pin edge one cycle apart.
* An upset in a link word, a delay line or the data behind counters 16 to 24
  counts as a link error or changes one crossing's count, because these flops
  hold data.
* An upset of one phase, lock or late-slot copy together with a glitch on
  another copy's wire into aa_out defeats the vote, because these are two
  faults in one triplicated register outside the output path.
* The aa_ctl checker catches an unrepaired phase copy one cycle late in a
  cycle that begins a crossing, because it cannot tell it from a new upset
  there.
* The register checker would fail falsely on an injection in the first
  picosecond of a cycle, because it samples the copies there. It also assumes
  two comparison stages, and the aa_tmr_reg proof does not use it.
* ``top_reset_counters`` shows that a reset empties the comparison stages only
  through its CTL flip and its event-path flips in the first two stages,
  because its WTS and REG events reach the counters inside reset.
* One reset chain upset in the single cycle in which the synchronizers
  disagree on a change of ``rst`` moves every tree by one edge (design review
  case 55). This is shown by a scratch run only, because no test forces a
  metastable release and an upset together.
* During reset, two chain upsets in different synchronizers in one cycle
  release every tree for that cycle, because a synchronizer releases when
  either chain does (Aachen-MLP interface specification, Reset).

Verification
------------

* CI missed its limits of 30 minutes on 8 cores and 150 core-minutes on
  1169192 (36 min 41 s and 280 core-minutes on an idle machine), and the tree
  has not been timed on an idle machine since, because its only ``.ci/run``
  (a clean clone of 6393c01) shared the machine with other builds at a load
  average of about 20. That run took 72 min 25 s and 200 core-minutes (checks
  914 s, tests 9,799 s with a top-level build of 1,519 s against 4,336 s for
  1169192 beside the same load, mutants 1,305 s of CPU). Every test passed and
  the coverage judgement passed, and it failed only on the two mutant rows
  below.
* In that loaded run mutant rows m02 and m08 reached the 900 s limit of a
  row, because their faults change the schedule of aa_wts and their copies
  recompile most of its bench (394 s and 453 s at a load average of about 22
  when run alone). On an idle machine they were killed after 184 and 182 s on
  8112a2d.
* The top-level build and tests set most of the CI time, because Verilator
  cannot split the five testbench coroutines or the one scheduling function.
* The campaign-style tests spend over 95% of each run on bank loading, I2C
  waits and counter reads, because every run starts from its own reset.
* On a shared machine the mutant step finishes later and a proof or a mutant
  row can time out, because the benches run at a lower priority, the memory
  guard of ``make ci`` reads the free memory only at the start and the
  wall-clock limits count time lost to load.
* With any local change in the tree every mutant baseline runs in its own
  copy, because a baseline takes the test run's verdict only on a clean tree.
* The ends of the blocked window after a swap are placed to the cycle only
  without a relock and with relocks at phase 9 of crossing *n* + 4 or phase 5
  of crossing *n* + 9. Relocks at other phases and a swap carried by a relock
  strobe are not placed at the window ends, and other relocks are checked for
  the bank only, by ``top_relock_bank``.
* The swap check does not judge a swap still open when a run ends or a reset
  comes, so a fault in the last fourteen cycles before either is not
  reported.
* The hardware resets of ``top_resets`` start only at phase 4 of the crossing
  grid, and those of ``top_reset_counters`` and ``top_reset_ports`` at phases
  12 and 13 and at phases drawn from the fixed seed, so every run resets at
  the same few phases.
* CI runs ``top_reset_counters`` from seed 7 only (``FULL=1`` adds seeds 3
  and 11), because a full I2C read of the control space takes about 222,000
  cycles, which also makes ``top_reset_ports`` long.
* Only ``top_mask_tp`` and ``top_bank_map_i2c`` drive I2C at drawn timing,
  because the other tests use the shortest timing of the specification, and
  the swap window tests and ``top_reset_ports`` cannot run at another.
* The testbench cannot tell at which cycle of the high SCL before a read byte
  the design fetched it, because it accepts the model's value at either end,
  as the specification allows.
* ``top_bringup_start_first`` checks the edge of the first START on the
  target's state register, because the pins cannot show it within the bus
  timing.
* A read of ``STATUS`` whose LOCKED and BC_SYNCED bits change on the same
  edge is not tested, because the specification gives the old or the new
  value without saying whether the bits can mix, so the bring-up tests lock
  without BC0.
* ``top_cover_upset_write`` upsets 30 neighboring weights from a random start
  rather than 30 drawn anywhere in the layer-one array, because it writes
  them in one transfer.
* ``top_glitch_valid`` reads counters 16 to 24 in ten transfers where one
  would do.
* ``top_bank_i2c`` writes only parts of each bank over I2C, and the FEAT
  scales and shifts and the requantization multipliers and shifts are never
  written over I2C at the top level, because a whole bank takes about 18
  million cycles.
* No test reads ``CLEAR`` after a write or most unused control addresses.
  Read-as-zero is checked at reset (0x0000 to 0x007F), at 0x0005 and 0xFFFF
  in the aa_ctl bench and at the unused bytes after the CRC registers.
* ``top_quality_alternate`` does not make FEAT, layer-two, head or output
  saturation alternate, and ``top_exp_clamp_round`` puts head rounding ties
  on the clamp edges with a shift of 1 and a multiplier of 1 only.
* The tie and *k*-mask branches of the output rounding of aa_exp are
  exercised only by ``exp_no_exp``, because no exact tie can reach them in
  the default build.
* The clustering bench holds ``a_balance`` on its extra last crossing only by
  the values drawn, because it keeps the crossing total of its last crossing
  while it drives random energies after it.
* aa_ctl runs with the real aa_wts only at the top level, because the aa_ctl
  bench uses a stand-in bank store and checks only the bound where the
  specification gives one.
* The aa_wts bench does not check the section buses for crossings started
  before the last relock, because their outputs are flushed.
* m30 is waived, because its proof engine did not decide a planted fault in
  the same case statement within its limit, so the proof set-up was not shown
  to fail on a fault of that line (Mutant testing, Survivors).
* m04 is proved equivalent with the write data compared only under its write
  strobes and with a stand-in pin filter proved by a lemma, because comparing
  the write data in every cycle would need aa_ctl_regs and aa_wts (over
  100,000 flops) inside the miter, which was not tried (Mutant testing,
  Survivors).
* Continuous assignments are not in the line figure of the coverage, because
  Verilator counts only procedural statements, and toggle coverage is not
  run.
* A test that ends in ``$fatal`` writes no coverage data.
* The extra hits of ``cov_ctl_swap_executed`` and ``cov_out_late_slot`` are
  explained as power-up values from the code and the test, not from a log.
* Cluster sums are proved exactly on a reduced 12-cell grid only, because the
  full grid did not finish, and the unclustered energy is not asserted on its
  own.
* The aa_out proof does not prove the lock and late-slot terms of
  ``m_valid``, because it feeds one phase copy to all three copies with the
  lock set and the late slot clear.
* No proof injects upsets into aa_clus, aa_out, aa_wts_swap or aa_ctl_phase or
  covers the I2C target, because these proofs apply reset only at the start.

CRC readback
------------

* ``top_crc_load_random`` and ``top_crc_load_pm127`` write only offsets
  0x09A0 to 0x09B2 of bank B over I2C and the rest through the bank backdoor,
  because a whole bank over I2C takes about 4.3 million cycles. The CRC is
  still checked over the whole image.
* Those two tests check the publication bound through at most eight polls of
  ``CRC_B``, which show that ``FRESH_B`` is set once the bound has passed but
  not the edge at which it rose, and only the probes place that edge, which
  they take from the model.
* A host finds ``FRESH_X`` set again when it reads a CRC register after a
  separate write transfer, because the shortest write-then-read sequence at
  the bus timing (about 7,660 cycles) is longer than the publication bound of
  7,452 cycles. The clear is therefore seen only in the model and through the
  probes, which read the result registers by hierarchy.
* Commits at the edges of a pass are placed in bank B only, because
  ``top_crc_spoil`` and the aa_wts bench write the bank that is inactive after
  reset, so the bank A side of the spoil logic is reached by the random
  traffic of the aa_wts bench only.
* ``top_crc_masks`` writes one constant of every kind with its upper bits
  set, not every constant, so the mask of every byte is compared with zlib
  only by ``make run-crc``, outside the design.
* Double upsets are flipped into bank bits only, in two rounds, because the
  fault model allows single upsets in the walker.
* ``top_crc_double`` holds the store's vote assertions off for the edge after
  each double flip, because the simulator forms the new vote only after that
  edge (inferred, not shown).
* ``top_crc_modes`` runs each kind of mode change once, because every round
  waits for a publication, and the mid-pass reset test runs four resets, each
  at a drawn point of a pass.
* The bench's bank backdoor forces a commit into the store for one cycle,
  which redirects the walker read of that edge and spoils the pass. The model
  follows it with its own call (``aa_model_backdoor_commit``), so a fault
  shared by that call and the backdoor is not seen.
* The functional CRC tests change a bank for their probes through weight
  copies that the upset scan finds, so a renamed store register stops every
  probe with an error.

Cluster-position head
---------------------

* ``make position-residual`` takes its figure from the C model. The figure
  from the words that the RTL sends comes from the 10,000 clusters of
  ``top_pos_accuracy``, and the true position is the generator's shower
  centre within one step of the seed cell (Aachen-MLP verification, Position
  head).
* ``top_pos_counter`` brings ``CNT_POS_SAT`` near saturation by loading all
  three copies of the counter through the testbench, because counting 65,535
  clips takes too long. The model is not told, so the reads until the next
  ``CLEAR`` are checked against the bench's own count only.
* No test checks the direction of rounding of a negative ubar + *du*, because
  the floor of the U and V rule cannot be told from a truncation toward zero
  at the pins when every negative sum clips to 0.
* Design review case 61 fails as written only on the plan's windows. On the
  windows of the specification a head delayed by one cycle would still read
  ``ESHIFT`` of cluster 2 inside its window, in its last cycle, so the split
  by output pair keeps a margin there rather than fixing a failure.

Specification
-------------

* A START sooner than the bus-free time (33 cycles) after a STOP that ended a
  write makes the target write the next device address to the register at
  the pointer, because the spike filter hides the short STOP. The
  specification states this, and the RTL has no guard against it (Aachen-MLP interface specification, I2C target).
  In the bank space that byte can complete a constant whose lower byte the
  write before it left, with the bits of the address, and a repeat of the
  next transfer is then refused at that offset, so the host must write the
  constant again from its first byte.
* In the control space a register wider than a byte commits its last byte
  with the holding lanes as they stand, so a write of its upper byte alone, a
  reset between its bytes or the short STOP above can commit a value that
  was never written whole (``ORBIT_LAST``, for example). The bank-space order
  rule is not applied there, because no control-space byte is ever refused
  and a host that writes each register lowest byte first never meets it
  (Aachen-MLP interface specification, Register map).
* An SDA held low through the end of reset is taken as a START, because the
  filters restart high (Aachen-MLP interface specification, Reset).
* The largest error of the exponential stage, 2^-16.95 (``make run-exp``), is
  a little above the architecture's budget of about 2^-17, inside the stage's
  own bound of 2^-16 (Exponential stage, Error budget) and far inside the
  2^-14 target.
* The ReLU and accumulator-bound assertions of aa_l1 and aa_l23 are held off
  for two crossings after power-up and every phase jump, because data-path
  registers carry no reset (Aachen-MLP interface specification, Reset).
