Aachen-MLP verification
=======================

The top-level testbench drives the whole block through its ports and compares
every output slot with the C reference model, crossing by crossing. The
testbench is SystemVerilog under Verilator, and the model is called over DPI.
Expected words come only from the model. Where the block and the model
disagree, the interface specification decides which one is fixed. The units
with the hardest arithmetic or state also have benches of their own, and
``make coverage`` measures what the whole suite reaches in the RTL.

Testbench
---------

One Verilator build in ``build/top`` holds the design, every bound checker in
``dv/bind``, the testbench in ``dv/top`` and the model in ``dv/model``. Each
test is a run of that build with ``+test=NAME`` and the options of its make
target. ``top_campaign_vote``, ``top_campaign_valid``,
``top_phase_copy_boundary`` and ``top_phase_copy_pairs`` run the campaign with
options of their own, and ``top_phase_copy_pairs`` and ``top_reset_counters``
(with ``FULL=1``) make several runs. Runs start from random initial state with
assertions on, and a cycle watchdog fails a hung run.

==================  ===========================================================
Part                Job
==================  ===========================================================
link driver         twelve link words per crossing, headers from the
                    testbench's own bunch count, odd parity, per-link delay
                    0 to 7, parity, BC and header faults, random values in the
                    thirteen cycles without a strobe
fast commands       BC0, resync, link reset and bank swap with odd parity,
                    bad parity and reserved bits on request
strobe control      normal strobes, missing strobes, strobes at another phase,
                    and relocks at another phase with a resync
I2C controller      bit-level open-drain bus at the shortest timing that the
                    specification allows (SCL low and high for 96 cycles, SDA
                    changed 48 cycles after each SCL fall, the bus free for
                    33 cycles after each STOP), pointer writes,
                    auto-increment for every run of neighboring registers,
                    and repeated start
bank loader         weight sets from ``dv/tests/cases`` over I2C, or through
                    the store's backdoor with the model told of every byte
scoreboard          ``m_valid`` timing, the zero fill slots, every word of
                    every crossing exactly 140 cycles after its strobe
swap check          every armed swap of the model against the design's active
                    bank, swap event, ``CNT_SWAP`` and header bank bit
injectors           register-copy upsets, reset synchronizer upsets and
                    output-path glitches, all by hierarchical force
probe models        copies of the model taken in mid-run, each with one bank
                    constant set back through the backdoor, counting the
                    crossings whose words differ from the model's
==================  ===========================================================

The I2C controller tells the model of each written byte at its commit cycle,
which is 40 cycles after the first clock edge at which SCL is high for the
byte's eighth bit. A write that commits at or before cycle 0 of a crossing is
handed to the model before that crossing. The model decides every
acknowledge, and the controller compares it with the one it sees. Every byte
read is compared with the model at the moment its transfer starts.

The swap check runs in every top-level test. For every crossing that the
model takes, it notes whether the model executed an armed swap. The design's
active bank (``active_bank`` of aa_wts_swap) must then change to the model's
bank at the end of cycle 1 of that crossing and at no other edge, the swap
event into aa_ctl (``wts_swapped``) must be high in exactly one of the
fourteen cycles after the strobe, and ``CNT_SWAP``, read as the vote of its
three copies through the upset scan, must count exactly once within eight
cycles of that edge. A bank change, an event or a count outside these cycles
fails, and so does a ``CNT_SWAP`` step other than one up or a clear. Between two consecutive sent crossings the header bank bit
must change exactly when the model swapped an odd number of times between
them. The tallies are printed at the end of each run as ``swap check`` lines.

A link with delay *d* presents the payload of crossing *n* + *d* at the strobe
of crossing *n*, with the header of that crossing, so that every link carries
matching data once the delays apply.

Time points in a cycle
^^^^^^^^^^^^^^^^^^^^^^

Every time at which a testbench process wakes makes Verilator evaluate the
whole design again, so the testbench acts at a few fixed times in each
1,786 ps cycle. The times below are counted from the rising edge. The clock
falls 1 ps after it rises, so its falling edge shares the time point of the
stimulus, and a plain test costs two evaluations per cycle. The design uses
rising edges only, so the duty cycle does not change what it does.

==========  =====================================================================
Time        Action
==========  =====================================================================
1 ps        falling clock edge, inputs driven, then swap check, scoreboard and
            bank reader check in that order, register copies taken by the
            register checker, output-path glitches applied
2 ps        I2C controller steps, in the cycles in which the bus changes
3 ps        campaign port and ``m_valid`` watches take the port after the edge,
            and the campaign loop checks its phase
4 ps        test sequences resume after whole crossings
5 ps        port watch of the reset tests, while a reset case runs
893 ps      middle of the cycle; loops that wait for a phase look at it here,
            and the bank backdoor applies and releases its forces
900 ps      upsets and flips, in the cycles that have one
1,784 ps    port compared before the edge (``+edge_check``, campaign watches)
==========  =====================================================================

The stimulus process runs the checks itself, right after it drives the
cycle, because they read only registered state, which the new inputs cannot
reach before the next edge. The swap check must run before the scoreboard,
because the scoreboard retires the model's words of the slot. A loop that is
switched off waits on its enable rather than on the clock, so its time point
costs nothing while it is off. A loop that waits for a given phase looks at
the phase in the middle of the cycle and goes on to 900 ps only in the cycle
it acts in. The netlist bench (``AA_TB_GATE``) keeps an even duty cycle and
runs the scoreboard at 3 ps.

Running the tests
-----------------

========================  ======================================================
Command                   Effect
========================  ======================================================
``make top``              builds once and runs every top-level test
``make run-top_NAME``     builds if needed and runs one test
``FULL=1``                makes ``make run-top_reset_counters`` run from the
                          initial states of seeds 3, 7 and 11, outside CI,
                          where CI runs seed 7
``make campaign``         runs all 200,000 crossings of the upset and glitch
                          campaign, outside CI
``make upset-sweep``      flips every bank bit once, in ``SWEEP_PARTS``
                          processes (2 by default), outside CI
========================  ======================================================

A run prints its progress and ends with ``PASS NAME`` or ``FAIL NAME``. A
failure stops with ``$fatal``. The first ten mismatches are printed with the
crossing number and all four words, expected and seen. The options
``+seed=N``, ``+crossings=N`` (campaign) and ``+clusters=N`` (accuracy) change
the fixed defaults. ``+accuracy_csv=PATH`` names the accuracy table, which
is otherwise written per run under ``build/top``. ``+bank_bits=0`` makes
``top_upset_flops`` flip every bank bit, and ``+flip_parts=N +flip_part=K``
makes it take every Nth flip starting at K. ``+edge_check`` compares
``m_valid`` and ``m_data`` with the model 2 ps before every clock edge, which
``top_glitch_valid`` and ``top_glitch_valid_upset`` do by default.

Continuous integration
^^^^^^^^^^^^^^^^^^^^^^

``.ci/run`` checks the tools, installs ccache and NumPy if they are missing,
calls ``make ci`` and prints the wall time and the CPU time (user plus system
of every child) at the end. ``make ci`` runs the tests with ``COVERAGE=1``
beside lint, elab, formal and the mutant table, and judges the coverage data
as soon as the tests end.

Every step is sized from the number of cores and held to about 2 GB of free
memory per core. The free memory is read once, at the start.

===================  ===========================================
Step                 Share
===================  ===========================================
top-level build      one compile job per core
tests                one test per core
unit bench build     two compile jobs, one below four cores
mutant runs          half as many as cores
proofs               a quarter as many as cores
===================  ===========================================

The unit benches fill the cores while the top-level bench builds. They run at
nice 5 so that they do not slow that build down, and the checks run at
nice -5. Every top-level test starts as soon as the top-level build ends,
ahead of any unit bench still queued, and none starts when that build fails.
The unit benches, the mutant baselines and the mutant rows compile through one
ccache in ``build/ccache``, which starts empty in every run, so a mutant copy
recompiles only the files that its fault changes (see Mutant testing,
Running). A bench's mutant rows start once the test run has built that bench,
and run it only until its first error.

Each test writes its log to ``build/logs/``. A test that runs and fails but is
listed with its reason in ``dv/known_failing.txt`` is reported as a known
failure and does not fail the target. Note that the wall-clock limits of the
proofs (900 s in ``aa_clus.sby``, ``FORMAL_LIMIT`` of 1,200 s) and of the
mutant runs (900 s, bench build included) count time lost to machine load.

Tests
-----

Every test checks the exact 140-cycle latency and all four words of every
crossing it sends.

==================  ==========================================================  ====================================
Test                Stimulus                                                    Cover points
==================  ==========================================================  ====================================
top_empty           300 empty crossings                                         empty slots, fill slots, no flags
top_showers         single showers, up to three random showers, then pairs      1 to 3 clusters, shared cells,
                    of touching showers                                         seed overflow
top_shower_empty    a shower crossing and an empty one, alternating             record carried through every unit
top_link_errors     one parity or BC fault per crossing on a different link     per-link flags in consecutive
                    each time, then 5 percent random faults with BC0            crossings, sticky status
top_full_occupancy  every cell non-zero with three showers, 500 crossings       three clusters in every crossing
top_max_exponent    all 48 cells at code 0x7F with ESHIFT 0 and then 8          OUT saturation forced and avoided,
                                                                                cell saturation
top_equal_seeds     two adjacent cells with equal codes, 60 positions           tie-break by lower cell index
top_link_delay      delays 0 to 7, showers, BC0 every 25 crossings, faults      every delay, BC errors once synced
top_bc0_header      a header bit flipped at BC0 on each link in turn            no misalignment from a bad word
top_misalign        wrong BC at BC0, recovery by BC0 and by resync              misalignment offset and clearing
top_mask_tp         masked links with faults, test pattern on four links, the   mask over test pattern, I2C at
                    I2C bus at random timing, each SCL phase, START hold and    irregular and slower timing
                    SDA hold drawn up to 160 cycles, the bus-free time from 33
                    to 160 cycles and exactly 33 with a probability of 1 in 4
top_bank_i2c        parts of both banks written over I2C and read back, swaps   bank writes and reads over I2C
top_swaps           unarmed, armed and back-to-back swaps, refused writes,      swap with resync, refused write to
                    swap with a resync at phase 0 and at phase 5                the active bank
top_resets          hardware reset, resync and link reset in traffic, strobe    access in the first cycle after
                    and I2C start in the first cycle after the reset            each reset
top_reset_counters  the shortest legal reset at power-up from random initial    every register and counter at its
                    state (seed 7, each seed of ``RESET_SEEDS``, or seeds 3,    reset value after each reset, upset
                    7 and 11 with ``FULL=1``), shower traffic, registers, bank  counters zero, no correction in
                    B and the active bank changed, copy upsets in the three     flight across a reset
                    cycles before a shortest reset in traffic and an
                    event-path upset in the cycle after it, and the control
                    space read after each reset
top_reset_ports     six resets in shower traffic, five of the shortest length   quiet ports from the first cycle of
                    and one of nine edges, with the target driving SDA, a       reset, a strobe sampled at B1
                    relock strobe sampled at A1, a BC0 strobe at B1 and a       ignored and one at B2 taken, a START
                    START falling at B1 or B2, the lock 0, 31, 32 or 20,000     taken at B35 with the lock before
                    cycles after the first cycle after reset, with              it, after it or after the whole read
                    ``m_valid``, ``m_data`` and ``i2c_sda_oe`` compared with
                    the Reset section in every cycle from the rise of ``rst``
                    to the output of the locking crossing
top_reset\_         ten resets in shower traffic. Five shortest resets are      every tree asserted and released on
release_late        released with the first stage of one chain, both chains     one edge, A0 or B0 one edge late
                    of one synchronizer, one chain of each of two or of three   exactly when two synchronizers
                    synchronizers, or both chains of two synchronizers forced   sample ``rst`` late, a strobe at
                    set for the cycle after the edge next to the fall of        the nominal B2 ignored when B0 is
                    ``rst``. Five resets of three edges are asserted with the   late, a strobe in the first cycle
                    same kinds of chain sets forced clear for the cycle after   after reset taken, no correction
                    the edge next to the rise. Each is followed by a read of    counted
                    the three upset counters starting in the first cycle
                    after reset and by the next strobe of the old grid
                    locking (in the first cycle after reset in five cases),
                    with the port watch of ``top_reset_ports`` and the reset
                    trees and chain outputs checked
top_reset\_         twelve resets of four edges in shower traffic, one per      a single chain upset neither
release_upset       chain stage, each stage flipped through the upset           asserting nor releasing a tree and
                    injector in the middle of reset, between B0 and B1, and     not counted
                    in the first and third cycles after reset, with the
                    read, the watches and the checks of
                    ``top_reset_release_late``
top_reset\_         eight pairs of chain upsets outside reset whose wrong       no tree asserted outside reset, a
release_pair        outputs meet in one cycle, four in the two chains of one    synchronizer set only when both its
                    synchronizer and four in chains of different                chains are, every tree released for
                    synchronizers, then three resets of eight edges in          the one cycle in reset and the
                    traffic with one chain of each of two synchronizers         reset going on, the reset state
                    wrong in the same cycle, a BC0 strobe sampled at the        after it, nothing counted
                    edge that ends that cycle, and ``LINK_DELAY``,
                    ``BC0_PRESET`` and ``CNT_FCMD`` moved off their reset
                    values before the reset. The crossings are empty from
                    the reset on, and ``STATUS``, the counters (every one
                    after the first reset, ``CNT_FCMD`` after the others)
                    and those registers are read after it, with the watches
                    of ``top_reset_release_late``, before shower traffic
                    resumes
top_strobe          a strobe at each wrong phase, missing strobes, relock at    ``CNT_STROBE``, fill after relock
                    phase 5
top_lost_bc0        BC0 with bad parity and with a reserved bit                 ``CNT_FCMD``, free-running BC
top_counters        link faults, saturation, unarmed swap, bad fast command,    all 30 counters and clear
                    stray and missing strobes, then every counter read
top_random          random, shower and full payloads with random_s1 weights,    random traffic, 3,000 crossings
                    random faults and commands
top_accuracy        100,000 clusters from the model's shower generator with     accuracy target
                    random_s1 weights, then ``dv/scripts/accuracy.py``
top_campaign        one register-copy or synchronizer upset and one output      no corrupted word, upset counters
                    glitch per crossing, 3,000 crossings in CI
top_upset_flops     one flip of every scanned control flop in a busy crossing,    which flops corrupt an output word
                    a sample of the bank bits
top_relock_bank     relocks that move the phase next to armed swaps, with a     bank of every crossing across a
                    different weight set in each bank                           relock
top_cover_upset\_   one bit of one copy of a bank-B layer-one weight flipped    upset in a weight copy during the
write               in the cycle before, of, or after the cycle whose edge      I2C write of the same word
                    commits that weight's I2C write, for 30 consecutive
                    weights from a random start written in one transfer and
                    read back in another, then a swap to bank B and 200
                    shower crossings
top_cover_control   ten unarmed swaps, ten bad fast-command words, ten          each thin control cover point at
                    missing strobes, a relock at every other phase and ten      least ten times, the late slot
                    in all at phase 13, ten bank writes refused because the     after a relock at phase 13
                    bank is active and ten because a swap is armed, ten
                    armed swaps with a resync at phase 0 or at another phase
top_exp_clamp       the ``exp_edges`` set, whose log correction follows the     both clamp edges, and -32768,
                    seed position, with up to three seeds per crossing on the   -32767, 32766 and 32767 each
                    cells that give -32769 to -32766 and 32765 to 32770, six    reached exactly, at least ten times
                    templates of three seeds in three consecutive crossings     each, in shared and consecutive
                    each and 150 random crossings, then ``CNT_EXP_CLAMP`` read  crossings, clamp flags on the port
                                                                                and the counter equal to the model
top_exp_clamp\_     the ``exp_round`` set, whose head shift of 1 puts every      exact ties -32769.5, -32768.5,
round               seed with an even *u* on a rounding tie next to a clamp     -32767.5, -32766.5, 32765.5,
                    edge, eight templates of three seeds in three               32766.5, 32767.5 and 32768.5, each
                    consecutive crossings each and 200 random crossings of      reached at least ten times and
                    tie seeds, then ``CNT_EXP_CLAMP`` read                      rounded half to even before the
                                                                                clamp, clamp flags on the port and
                                                                                the counter equal to the model
top_quality\_       the ``quality_alternate`` set and 200 crossings of three    quality and flags that stay with
alternate           seeds, in which every slot flips between kept and cut and   their crossing, quality at
                    between saturated and clean from one crossing to the        ``QTHR`` and one below, every kind
                    next, then 100 crossings of three kept saturated clusters   of crossing counted
                    and of three cut clean ones in turn, which also flip the
                    header flags, then the saturation and cut counters read
top_bank_map_i2c    one constant of every bank section (gain, threshold,        every section of the bank map over
                    ``SEED_THR``, a neighbor row, FEAT, L1W, L1R, L2W, L2R,     I2C, each write seen in the output
                    HW, HR, ``QTHR`` and ``ESHIFT``) written to bank B at       after the swap
                    drawn I2C timing in shower traffic and read back, then an
                    armed swap and 40 crossings, with one probe model per
                    write that lacks it
top_glitch_pack     three showers per crossing, then in four rounds one random  a packing glitch at every staging
                    bit of the packing logic and then one of the packed words   and output load edge
                    held wrong across the edge that ends each cycle from 132
                    to 139, one glitch per crossing
top_glitch_enable   three showers per crossing, then in two rounds the staging  an enable glitch of every copy at
                    enable and then the output enable of each copy inverted     every edge of the output path
                    across the edge that ends each cycle from 132 to 139, one
                    glitch per crossing
top_glitch_valid    the ``m_valid`` term of each copy inverted across the       no ``m_valid`` fault, term glitches
                    edges that end phases 11, 12, 13, 0 and 1, then every bit   not counted, ``CNT_UPSET_CTL`` equal
                    of the phase, lock and late-slot copies behind each term    to the upsets
                    flipped at every phase, one flip per crossing, the port
                    compared 2 ps before every edge and ``CNT_UPSET_CTL`` read
                    at the end
top_glitch_valid\_  for every phase and every ordered pair of copies, a glitch  one glitch and one upset on the
upset               on the ``m_valid`` term of one copy across the edge that    ``m_valid`` path
                    ends the phase, with each bit of the other copy's phase,
                    lock and late-slot copies flipped in that cycle or the
                    next, the port compared 2 ps before every edge
top_campaign_valid  in every crossing one glitch on one point of the output     no ``m_valid`` outside the output
                    path of one copy (packing logic, packed words, staging      slot, no corrupted word, every
                    and output copies at any edge and at their load edge,       glitch point paired with an upset
                    staging and output enables, ``m_valid`` term, copy reset)   of another copy
                    and, in the same or the next cycle, one upset of a
                    control flop of another copy under aa_out, the phase
                    unit or the reset synchronizers, every point, phase and
                    offset taken in turn, 2,000 crossings
top_campaign_vote   bit 0 of phase copy 0 flipped and the output enable of      an upset and a glitch of two copies
                    copy 1 inverted, both at phase 13, in every crossing of a   at the same edge
                    40-crossing campaign run
top_swap_window\_   an armed swap and a one-byte write to the bank that it      bank write refused in cycle 1
first, _inside\_    makes inactive, timed so that the byte is judged in cycle   while armed and in the first, a
first, _middle,     1, 2, 70, 139, 140 or 141 after the swap strobe, then       middle and the last cycle of the
_inside_last,       ``STATUS``, ``CNT_REFUSED`` and the byte read back          window, taken in the first two
_last, _after                                                                   cycles of crossing *n* + 10
top_swap_window\_   four armed swaps, each with a relock strobe in its window,  window that counts a relock
relock              at phase 9 of crossing *n* + 4 or at phase 5 of crossing    crossing, ended by a phase-0
                    *n* + 9, which then starts crossing *n* + 10, and a byte    start and by a relock strobe
                    judged in the last cycle before crossing *n* + 10 or in
                    its first cycle, each checked as above
top_swap_check\_    a doubled, a spurious and a lost swap event forced on the   the swap check reports each
faults              event wire into aa_ctl                                      planted fault
top_torn_swap       bank B ``GAIN[0]`` low byte 0x4E taken into lane 0, a swap  a swap between the bytes of a
                    armed, and bank A ``B1[4]`` (offset 0x0614) written 0x14,   constant, the upper byte refused
                    0x3C in one transfer, the low byte judged 300 cycles        after the lower byte was refused,
                    before the swap strobe of crossing *n* (refused, armed),    the constant kept
                    the high byte in cycle 1428 after it, then
                    ``CNT_REFUSED``, ``STATUS`` and the constant read back,
                    then the constant written whole and read back
top_torn_window     the same with 0xA5 in lane 0 and bank A ``GAIN[33]``        the end of the blocked window
                    (offset 0x0042), inactive after the swap, written 0x3C,     between the bytes of a constant
                    0x05, the low byte judged in cycle 139 after the swap
                    strobe (refused, window) and the high byte in cycle 1867
top_torn_prelock    before any strobe, bank B ``GAIN[0]`` high byte (0xA001)    an upper byte with no lower byte
                    written alone, then ``CNT_REFUSED`` and ``STATUS``, then    since reset, an arm and a disarm
                    ``GAIN[0]`` written 0xA7, 0x05 and ``GAIN[1]`` low byte     between the bytes of a constant
                    0xE1 in one transfer, ``CTRL.ARM`` written 1 and then 0,
                    the high byte 0x03 of ``GAIN[1]``, both constants read
                    back, then the lock and 14 crossings
top_torn_spike      bank B ``B1[2]`` (offset 0x060A) low byte 0x96 in one       a STOP and a START removed by the
                    transfer whose STOP is followed by a START after 31 cycles  spike filter after a write, the
                    of SDA high, so that the device address is written as its   device address bits completing a
                    high byte 0x2C, then the same transfer with 0x71, the       constant
                    constant read back, ``CNT_REFUSED`` and ``STATUS``, then
                    the constant written whole and read back
top_phase_copy\_    bit 0 of phase copy 0 flipped at phase 13 and again at      two upsets of one copy in
boundary            phase 0 of the next crossing, twenty pairs in 40            consecutive cycles across a
                    crossings of the campaign with I2C traffic and no glitch    crossing boundary
top_phase_copy\_    bit 0 of one phase copy flipped and bit 0 of another copy   upsets of two copies in consecutive
pairs               one cycle later, for every ordered pair of copies, first    cycles, across and inside a crossing
                    at phases 13 and 0 and then at phases 6 and 7, once in
                    every crossing of a 40-crossing campaign run per pair and
                    position, with no glitch
top_bringup\_       ID, REVISION, CTRL, STATUS and counters 12 to 15 read       reads before the lock, STATUS with
no_strobe           after the power-up reset with no strobe, then the lock and  LOCKED clear, counters at zero
                    STATUS again
top_bringup\_       both banks loaded with random_s1, then before the first     bank and register writes before the
preload             strobe the HR section of bank B written from random_s2,     lock, a swap armed before it, each
                    the delays of links 8 to 11 and the mask written, a         write seen in the output
                    refused write to bank A, a swap armed, and CTRL, STATUS
                    and CNT_REFUSED read, then the lock with BC0, the swap six
                    crossings later and 30 crossings, with a probe model
                    without the section write and one without the link writes
top_bringup\_       after a reset with no strobe, the locking strobe at the     the lock leaves a write untouched, a
lock_write          START, when the target acts on a delay byte, one cycle      commit in the locking strobe's cycle
                    before and in the commit cycle of the mask, in the cycle    applies to its crossing
                    that judges a bank byte, and in cycle 1 after it with a
                    swap armed before the lock and carried by the locking
                    strobe
top_bringup\_       after a reset with no strobe, the locking strobe at the     the lock leaves a read untouched,
lock_read           START and 32, 34, 36, 38 and 40 cycles after the            STATUS read across the lock
                    acknowledge rise before a STATUS byte, and 35 cycles after
                    the rise before a bank byte
top_bringup\_       the write cases of top_bringup_lock_write without the       a relock leaves a write untouched
relock_write        swap, with a resync relock in traffic instead of the lock
                    and new values in every case, then a swap to the bank
                    written
top_bringup\_       a resync relock in traffic at the START, 32, 35 and 38      a relock leaves a read untouched,
relock_read         cycles after the acknowledge rise before a STATUS byte,     FILL_DONE and CNT_RESYNC read across
                    and 35 cycles after the rise before the low byte of         it
                    CNT_RESYNC
top_bringup\_       a START whose SDA fall is sampled at B2 after the power-up  the first START after reset, taken
start_first         reset and after a reset while unlocked, and one with SDA    at B35 with no strobe
                    held low from B1 after a reset in traffic, each with no
                    strobe and the target's state register checked to leave
                    its reset value at B35, then the lock
==================  ==========================================================  ====================================

Corner tests of the data path and the bank map
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``top_exp_clamp``, ``top_exp_clamp_round`` and ``top_quality_alternate`` take
their log correction, quality and saturation from the seed position alone,
through the weight sets ``exp_edges``, ``exp_round`` and ``quality_alternate``
of ``dv/scripts/gen_weights.py``, so that placing the seeds chooses the head
output of every slot. Each test reads the model's log correction, quality and
flags of every slot and fails when a case it needs was not reached.
``top_exp_clamp_round`` also reads the model's head product before rounding,
finds the ties in it, and holds the model's log correction and clamp flag of
each tie to the rounding rule of the specification. ``top_bank_map_i2c`` runs one copy of the model
per written constant, taken after the arm write, with that constant set back
to its old value. A write whose copy sends the same words as the model in
every crossing after the swap fails the test, because the output could then
not show a lost write.

The figures below come from one run of each make target on the default seed.

====================================  =====  ==========================================================
Target                                Run    Result
====================================  =====  ==========================================================
``make run-top_exp_clamp``            9 s    pass, -32768 reached exactly 30 times and clipped 35
                                             times, -32767 34 times, 32766 31 times, 32767 exactly 35
                                             times and clipped 139 times, 102 crossings with two or
                                             more edge clusters, 174 clamped clusters and
                                             ``CNT_EXP_CLAMP`` 174
``make run-top_exp_clamp_round``      6 s    pass, ties -32769.5, -32768.5, -32767.5 and -32766.5
                                             reached 81, 68, 64 and 14 times, 32765.5, 32766.5,
                                             32767.5 and 32768.5 reached 24, 62, 79 and 72 times,
                                             232 clamped clusters and ``CNT_EXP_CLAMP`` 232
``make run-top_quality_alternate``    15 s   pass, plans 0 to 3 in 100, 100, 50 and 50 crossings, 298
                                             crossings with every slot flipped from the one before,
                                             ``CNT_L1_SAT``, ``CNT_EXP_CLAMP`` and ``CNT_QCUT`` 450
                                             each
``make run-top_bank_map_i2c``         148 s  pass, 13 constants written and read back, each write
                                             changed the words of 8 (``QTHR``) to 31 (FEAT offset) of
                                             the 41 crossings after the swap, 927 slots sent with
                                             bank B
====================================  =====  ==========================================================

``top_bank_map_i2c`` runs well over a minute because its 13 writes and 13
reads at drawn bus timing (28 data bytes each way) take about 355,000
cycles. In ``top_exp_clamp`` the head requantization
has a shift of 0, so no rounding tie lands on a clamp edge. ``top_exp_clamp_round``
covers those ties with a shift of 1 (an accumulator of 65,535 must round to
32,768 and then clip, and one of -65,537 must round to -32,768 without the
clamp).

Slow control before the lock
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``top_bringup_`` tests drive I2C from the end of reset with the lock held
off, so the stimulus sends no strobe until the test lets it lock. A test that
places the locking or relock strobe inside a transfer takes its reference
cycle from the bus controller itself: the cycle in which SDA falls for the
START, the cycle in which a written byte is judged (40 edges after the first
SCL rise of its eighth bit), or the SCL rise of the acknowledge before a read
byte, at which the controller takes its early model value. The strobe is then
sent a fixed number of cycles from that reference, and the test fails when it
arrives in any other cycle. Every byte is acknowledged, judged and read as the
model gives it, and every crossing from the lock on is compared with the model
as in the other tests. The lock tests reset the block with no strobe before
each case. The read tests lock without BC0, so that the lock changes STATUS
in one bit only.

``top_bringup_start_first`` reads the state register of the I2C target
through the name that the control checker binds to, because the edge at
which a START is taken does not show at the pins within the bus timing of the
specification. It checks only that the register holds its reset value from
B1 to B34 and differs from it at B35, not any encoding.

The figures below come from one run of each make target on the default seed,
four at a time with ``JOBS=2`` on a machine at a load average of about 8, as
CPU time of the run alone.

======================================  =====  ==========================================================
Target                                  CPU    Result
======================================  =====  ==========================================================
``make run-top_bringup_no_strobe``      19 s   pass, 35,682 cycles after reset without a strobe
``make run-top_bringup_preload``        46 s   pass, loaded in 74,790 cycles before the lock, 30 and 40
                                               crossings differ without the section and the link
                                               writes, 6 valid slots sent with bank A and 35 with B
``make run-top_bringup_lock_write``     48 s   pass, 6 cases, 3 bank bytes refused
``make run-top_bringup_lock_read``      34 s   pass, 7 cases, 4 reads gave the value from before the
                                               lock
``make run-top_bringup_relock_write``   36 s   pass, 5 cases
``make run-top_bringup_relock_read``    25 s   pass, 5 cases, 3 reads gave the value from before the
                                               relock
``make run-top_bringup_start_first``    13 s   pass, the START taken at B35 after all three resets
======================================  =====  ==========================================================

Upsets and glitches
^^^^^^^^^^^^^^^^^^^

An upset flips one bit of one control register of the design. The list of
control registers comes from the upset scan (``dv/scripts/upset_scan.py``), which
runs Yosys over ``rtl/aa_top.f``, takes every flip-flop, and leaves out the data
registers named in ``dv/top/aa_tb_data_regs.txt``. The scan writes the list and
a Verilator configuration that makes those registers writable into
``build/top/scan``, and ``dv/top/aa_tb_upset.cpp`` flips the chosen bit in the
simulator's storage, so the register holds the wrong bit until its next edge.
The twelve stages of the six reset synchronizer chains, two in each of the
three synchronizers, are in the list as well, as six registers of two bits,
and ``top_reset_release_upset`` and ``top_reset_release_pair`` fail unless the
scan holds exactly these.
``top_upset_flops`` flips every scanned flop that is not a protected copy once
in a busy crossing, one bit of each protected register and a sample of the
bank bits, and names every flop whose upset corrupts an output word.

A glitch disturbs one random bit of one campaign point of the output path in
aa_out for one clock period:

* the packed words after the fill gate, and the packing logic before it, held
  wrong across one clock edge,
* a staging copy or an output register copy, spoiled at any edge or at its own
  load edge,
* the staging or output enable of one copy, inverted across one edge,
* the ``m_valid`` term of one copy and the reset of one copy's staging and
  output registers, each held wrong across one edge.

Every crossing of the campaign draws its point from all ten. Its I2C traffic
writes bank constants in bursts of 8 bytes and the registers from
``LINK_MASK`` through ``TP_CELLS`` in one burst, arms two swaps in every
rotation of seven turns, and reads ``STATUS`` and four counters.

Every output word is compared with the model and must not change between
``m_valid`` pulses. The upset counters are read at the end. ``CNT_UPSET_WTS``
must lie between the number of copy upsets into the banks, less those next to
a write commit, and the number of all upsets into the banks. The comparison
stages of the slot decode copies in the phase unit belong to the disagreement
path, as the other comparison stages do. A synchronizer chain upset changes no
tree and owes no event. Outside reset no two chain upsets can assert a tree,
because two set chains set at most one of the three synchronizers, which the
other two outvote (Aachen-MLP interface specification, Reset). A glitch on an
``m_valid`` term is not counted, because the term holds no state.
``CNT_UPSET_REG`` and ``CNT_UPSET_CTL`` are checked together in the
same way, because the testbench does not tell their copies apart.

The CI test runs 3,000 crossings. ``make campaign`` runs all 200,000, which
takes too long for CI.

CRC readback
^^^^^^^^^^^^

The CRC tests check ``CRC_A``, ``CRC_B`` and their FRESH bits against the
model to the edge. The model keeps the walker of aa_wts cycle by cycle, so
the bench gives it the edge of every event that moves the walker or changes a
bank (see Model timing below). Every byte read from a CRC register must equal
the model's value at the byte's fetch edge. The bench accepts the other end of
the high SCL for every other register, but not here. The model's CRC of each
bank image is also compared with the bench's own bitwise CRC-32 of the same
bytes, and after a clean pass the register must hold that CRC, so the model's
fold is not the only reference.

Most tests place a read or a written byte at a given edge. The bench drives
these transfers at the shortest bus timing, so the fetch edge of a read and
the commit edge of a byte follow from the start of the transfer, and it fails
when the pins show another edge. A publication probe changes bank *X* by
flipping one bit of a layer-one weight in two of its three copies, 100 edges
before the first pass over *X* that a read can still reach, and reads a CRC
register with byte 0 fetched at the publishing edge of that pass plus a chosen
offset. A byte 0 fetched at or before that edge must return the old result
and one fetched later the new one, so the probe shows on the pins whether the
design publishes at the edge that the model predicts. A call that reaches the
model after a later edge fails the test.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Test
     - Stimulus
     - Compared
   * - top_crc_reset
     - the power-up reset, then a shortest reset in shower traffic, each
       followed by reads of bytes 1 to 4 of both registers before any byte
       0, ID and ``REVISION``, both registers, and probes of a later pass
       over bank A (in empty crossings, because A is active) and over B
     - the model's first publications at the edges of the specification,
       the snapshots at zero, ``REVISION`` 0x02, both registers, the pass
       grid from the first walker read on the pins
   * - top_crc_load_random, top_crc_load_pm127
     - ``random_s1`` or ``pm127`` loaded into bank B, offsets below 0x09A0
       through the backdoor before the lock and the rest (the head biases,
       multipliers and shifts and the OUT section) over I2C in shower
       traffic, because the whole bank over I2C takes about 4.3 million
       cycles, ``CRC_B`` read at once, eight bank bytes read, then ``CRC_B``
       polled, a swap to bank B and 60 crossings
     - the model's CRC of the loaded bank against the bench's CRC of the
       file, masked by its own table, ``FRESH_B`` seen set and never clear
       in a poll fetched after the bound from the last byte (with *R*
       counted from the bench's bank bytes), the model's first publication
       after the last byte inside the bound and no earlier than ``FRESH_B``
       is seen set, both registers after the swap
   * - top_crc_snapshot
     - byte 0 of ``CRC_B`` fetched one edge before, at and one edge after
       its publication, a 13-byte burst from ``CRC_A`` into ``CRC_B`` with
       ``CRC_A`` fetched around the publication of ``CRC_B``, then a swap
       and the same burst around the publication of ``CRC_A``
     - the old result up to the publishing edge and the new one after it,
       every register of a burst with the result its own byte 0 saw
   * - top_crc_spoil
     - seven single bytes written into bank B, committed at *F* - 3,
       *F* - 2, *F* - 1 and *F* + 1 of a pass over B and at *L* + 2,
       *L* + 3 and *L* + 4 of another, each followed by a read of both
       registers and a probe of the next pass
     - the model's outcome of each pass with the spoil rule, the model's pass
       grid after the write, both registers, the next publication on the pins
   * - top_crc_masks
     - one constant of every kind in bank B written with every bit above its
       width set (``QTHR`` as 0xFFFB among them), and one byte of 0xFF at
       five unused offsets inside the image and two after it
     - the bench's CRC of the image it formed with its own mask table
       against the model's, the constants read back masked, both registers,
       the next publication on the pins
   * - top_crc_slip
     - 104 bank bytes before a predicted pass over bank A (reads of both
       banks, writes to bank B and refused writes to the active bank A),
       then three bank reads before each of two probed passes over bank B
     - the model's pass moved by exactly one edge for each bank byte, the
       publications on the pins at the moved edges
   * - top_crc_upset
     - ``random_s1`` and ``random_s2`` preloaded, 32 upsets in random bank
       copies while both registers are read without pause, every scanned
       walker copy flipped once in a pass, every walker and snapshot copy
       flipped again from seven edges before to seven after publications, and
       every snapshot copy flipped while its register is read
     - every CRC byte read, both registers against the model's CRC of each
       image after the upsets, the upset counters exactly, the scan's reach
       into the walker, the walker tags and the snapshots
   * - top_crc_double
     - two rounds, each with two copies of one random bit of the inactive
       bank flipped ten edges after its pass published, then a swap
     - the byte read back changed, the next publication of that bank with
       the CRC of the changed image and ``FRESH`` set, the upset counters
   * - top_crc_midpass_reset
     - the power-up reset, then four shortest resets in shower traffic,
       started 1,000 to 1,400 edges into a pass over A, 1,200 to 1,600 into
       one over B, between the third-last read of a pass over A and two edges
       after its last read, and in the first four reads of a pass over B, each
       with a ``CRC_A`` read, a bank A read or a bank B write started in the
       first cycle after reset
     - both results that aa_wts hands to aa_ctl zero in the first cycle
       after reset, the first publications at the edges of the
       specification with the model's CRC, the model's restart of the walker
   * - top_crc_modes
     - five changes in mid-pass, a swap, a resync at phase 0, a relock, a
       link reset and a swap carried by a relock, each followed by a byte
       written into the inactive bank
     - no result or FRESH bit changed by the command, ``FRESH`` cleared at
       the byte's commit edge, exactly one publication of that bank, at the
       model's edge, both registers

The upset scan names the walker, the request, decision and response registers
of the store, which carry the walker tags, and both snapshots as instances
that the campaign must reach (class ``reaches`` in
``dv/top/aa_tb_data_regs.txt``). ``top_upset_flops`` fails when one of them
holds fewer control registers than the scan found there, or, when it runs
every flip, when one of their registers took no upset. ``top_crc_upset`` makes
the first of these checks.

Model timing
""""""""""""

The bench numbers edges by its cycle count, so edge *k* starts cycle *k*, and
passes the model the edges that the specification gives (CRC readback,
Walker). A written bank byte goes to the model at its commit edge, taken or
refused, in the call made in its judging cycle. A read byte goes at its fetch
edge, which in bank space is one edge later than in the control space. A
backdoor load of a constant goes at the edge at which the store takes the
forced write. Edge B1 comes from the bench's own view of the reset trees once
the trees have stayed released for one more edge, so that a single released
cycle in the middle of a reset starts no walker. Before the model acts at an
edge it applies every walker read and publication of the edges before it. The
calls are listed with their edges in the reference model's document
(Reference model, Bank CRC).

Independent CRC
"""""""""""""""

``make run-crc`` runs ``dv/scripts/crc_check.py``. The script forms the
readback image of ``random_s1``, ``random_s2``, ``pm127``, ``zero`` and
``wide_bits`` from its own bank map and byte masks, typed from the
specification, takes zlib's ``crc32`` of it and compares that with the CRC
that the model prints for the same file. It also checks that ``wide_bits``,
which is ``random_s1`` with every bit above every constant's width set, reads
back as ``random_s1``. It fails on a mismatch, on a file it cannot read, on an
unparsed line of a file or of the model's output, and on a file that does not
list every constant once. The top-level bench and the aa_wts bench each hold a
further bitwise CRC-32 of their own, with their own mask table where they form
an image from written values.

CRC cases of the unit benches
"""""""""""""""""""""""""""""

The aa_wts bench compares ``CRC_A``, ``CRC_B`` and both FRESH bits with its
reference in every cycle from the first reset on. The reference keeps its own
walker, which reads one offset in every cycle that no request takes, and forms
the CRC of each bank image itself. The CRC cases of the bench are:

* the reset values and the first pass over each bank,
* one byte committed into the inactive bank at *F* - 2, *F* - 1, *F* + 1 and
  *L* + 1 to *L* + 4 of a pass,
* 600 back-to-back requests, each costing the walker one read, and both CRCs
  published and fresh after three passes of quiet,
* a swap and a reset in mid-pass,
* one copy of each walker register and of the response register flipped,
* 600 random accesses with quiet stretches, which must publish and spoil at
  least four passes each.

Its checker asserts that a walker read takes every cycle that the I2C target
leaves free and no other, that walker reads follow each other from bank A
offset 0 after reset and go on to the other bank after the last offset, which
alone carries the last-offset tag, and that a walker read never answers the
I2C side. A result may change, and a FRESH bit rise, only at the publishing edge
of a pass and with no byte taken into that bank in the same cycle, and a FRESH
bit may fall only with a taken byte.

In the aa_ctl bench the stand-in store drives the CRC results. They change at
random, and once around the fetch of an armed read the store publishes one
cycle before the fetch cycle, in it or in the cycle after it. The bench reads
both registers low byte first around such publications, reads one register
while the other publishes, interleaves byte 0 of one register with the whole
other one before bytes 1 to 4 of the first, reads both registers and the
unused bytes after each in one transfer, writes both registers and checks that
the bytes are acknowledged and dropped, and resets the block after two bytes
of a CRC read, with a START in the first cycle after reset that reads bytes 1
to 4 from the cleared snapshots. Its checker asserts that a snapshot loads
only on a read of its own byte 0 and that byte 0 reads the live result and
bytes 1 to 4 the snapshot. The bench expects ``REVISION`` 0x02.

The model self-test covers the walker with the reset values, the first
publications, commits at *F* - 2, *F* - 1, *L* + 3 and *L* + 4, the slip by a
bank byte read, written or refused, backdoor changes in mid-pass and the
snapshot rule.

CRC cover points
""""""""""""""""

The walker has cover points for a publication of each bank, a byte taken at
*F* - 1 and at the publishing edge of each bank, and a walker slip
(``cov_crc_*``). The register file has one for a snapshot read of each
register (``cov_ctl_crc_snapshot_read_a`` and ``_b``), and the top-level
testbench one for a byte 0 fetched in the cycle that publishes its register
(``cov_tb_crc_read_at_publish_a`` and ``_b``). All of them are listed under
Cover points.

CRC runs
""""""""

Every CRC test passed in one ``.ci/run`` of a clean clone of commit 778294c,
with coverage on, on a machine shared with other work. The times are wall
and CPU seconds of that run.

========================  ========  ========
Test                      Wall (s)  CPU (s)
========================  ========  ========
top_crc_reset             107       92
top_crc_load_random       71        61
top_crc_load_pm127        77        63
top_crc_snapshot          147       123
top_crc_spoil             279       212
top_crc_masks             391       293
top_crc_slip              184       142
top_crc_upset             126       99
top_crc_double            155       109
top_crc_midpass_reset     54        41
top_crc_modes             187       137
crc (zlib check)          14        2
wts (bench)               389       295
ctl (bench)               483       324
========================  ========  ========

That run's coverage judgement failed on the six cover points of the spoil
rule and of a byte 0 fetched in the publishing cycle, which were hit 0 to 4
times. Two changes followed. The aa_wts bench gained spoil rounds, ten
commits at the publishing edge of a clean pass and ten at edge *F* - 1 for
each bank, and one run of ``make run-wts COVERAGE=1`` alone (454,012 cycles,
pass) hit ``cov_crc_spoiled_first_a`` 10 times, ``_first_b`` 11,
``cov_crc_spoiled_publish_a`` 10 and ``_publish_b`` 11.
``top_crc_snapshot`` gained nine more probes of each register with byte 0
fetched in the publishing cycle, each of which hits its register's
``cov_tb_crc_read_at_publish`` point once, so the two points rise from 4 and
2 to 13 and 11. One plain run of it alone on commit 2893910 passed with 27
probes in 271 s of CPU time. No run with coverage counted those hits.

Position head
^^^^^^^^^^^^^

The position tests check the head outputs *du* and *dv*, the corrected
centroid U and V, the POS flag and ``CNT_POS_SAT`` against the model, crossing
by crossing, through the scoreboard that every top-level test uses. They are
written in ``dv/top/aa_tb_tests_pos.svh``, and ``dv/top/pos.mk`` gives their
make targets. Each test is aimed at its case. It reads the model's *du*,
*dv*, ubar, vbar and POS flag of every slot, counts how often its case was
reached (for example *du* at -512 and at 511, U clipped at 0 and at 63, a
carry into U and into V), prints the counts with the number of crossings and
clusters compared, and fails when a case it needs was never reached.

The weight sets with position rows come from ``dv/scripts/gen_weights.py``,
which writes them to ``dv/tests/cases`` on fixed seeds. The bank files of
release 1.0 are left as they are. They have no position rows, so every test
written before the position head still expects the words of release 1.0 with
them.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - Test
     - Stimulus
     - Compared
   * - top_pos_zero
     - ``random_s1``, which has no position rows, so they stay at zero, in
       shower traffic
     - every word equal to the expectation of release 1.0 (U = ubar >> 3),
       no POS flag, ``CNT_POS_SAT`` zero
   * - top_pos_random
     - the ``random_s1`` network with random position rows, in traffic with
       three clusters per crossing
     - every word, the POS flag in the cluster words and the header
   * - top_pos_pm127
     - every weight at plus or minus 127, the position rows included
     - every word
   * - top_pos_edges
     - clusters seeded on every edge of the grid, position rows that push
       outward and inward, biases that take *du* and *dv* to both
       requantization limits (design review case 60)
     - U and V clipped at 0 and at 63 with no flag, the POS flag and
       ``LAYER_SAT`` only for a clip of *du* or *dv*, ``CNT_POS_SAT``
   * - top_pos_swap
     - an armed swap between adjacent crossings that changes the position
       rows and ``ESHIFT`` together, with all three clusters valid in both
       crossings (design review case 61)
     - every word of both crossings, each computed wholly with its own bank
   * - top_pos_carry
     - ubar and *du* chosen so that the low three bits carry into U, and
       vbar and *dv* into V (design review case 62)
     - U and V of every cluster, carries into U and into V counted
   * - top_pos_padded
     - a bank with position weights active, then a release 1.0 image padded
       with zeros to 0x09E9 written whole into the other bank and a swap to
       it (design review case 63)
     - the words of release 1.0 after the swap, and the CRC of the padded
       image in the CRC register of that bank against the model
   * - top_pos_counter
     - position clips in kept, cut and empty slots, ``CNT_POS_SAT`` brought
       to saturation, then ``CLEAR``
     - ``CNT_POS_SAT`` counting one per valid cluster with a clip, kept or
       cut, saturating and cleared, empty slots never counted, and the
       other counters of valid clusters unchanged by the position
   * - top_pos_accuracy
     - the accuracy run with the fitted position weights (``pos_fit.bank``)
     - U and V exact against the model and against the NumPy reference on
       every cluster, the energy target of ``top_accuracy`` unchanged, and
       the RMS position residual of U and V printed with the head and with
       the plain centroid

Fitted weight set
"""""""""""""""""

``dv/tests/cases/pos_fit.bank`` is a generated weight set, committed with its
generator, which the file names. The generator takes the network of the
accuracy run and fits the position rows (head outputs 2 and 3) by least
squares on layer-two activations of the C model for generated showers, with
a fixed seed, against the true shower position minus ubar and vbar in units
of 2^-6 cell. It then quantizes the rows to signed 8-bit weights, a 16-bit
bias, a 12-bit multiplier and a shift.

``make position-residual`` measures the RMS residual of U and of V against
the true shower position, once with the head and once with the plain
centroid (ubar >> 3), on showers generated with a seed that the fit did not
use. The figure shows that the head corrects the position. It is not a target
of the requirements, so no threshold is set on it, and wherever it is quoted
it names this make target.

The true position of a cluster is the centre cell of the generated shower
that lies within one step of the cluster's seed cell (the larger shower on a
tie), and clusters without such a shower are left out. U and V are read at
the centre of their 1/8-cell step, (U + 0.5) / 8. The fit uses generator seeds
101 and 102 (100,000 clusters, half of each generator mode as in the accuracy
run), and the residual seeds 1 and 2. ``make position-residual`` takes the
figure from the C model. ``top_pos_accuracy`` prints the same figure from the
words that the RTL sends, on its 10,000-cluster run.

Position runs
"

The position tests ran on the RTL and testbench of f7ec903, from one plain
build (``make top-build``, no coverage) on a machine that was also running a
CI run, a layout and the campaign, so the CPU times are those of a loaded
machine. Every test passed with every aimed case reached.

=====================  ========  ===========================================================
Test                   CPU (s)   Result
=====================  ========  ===========================================================
top_pos_zero           15.4      pass, U = ubar >> 3 on every cluster, no POS flag,
                                 ``CNT_POS_SAT`` zero
top_pos_random         13.0      pass
top_pos_pm127          10.4      pass
top_pos_edges          24.0      pass
top_pos_swap           27.4      pass
top_pos_carry          10.7      pass
top_pos_padded         78.2      pass
top_pos_counter        51.4      pass
top_pos_accuracy       46.9      pass, 10,271 clusters, 100.000% within 2 LSB, U and V
                                 exact on all 10,271 against the model and the NumPy
                                 reference, 0 mismatches in the words
=====================  ========  ===========================================================

On the words of ``top_pos_accuracy`` (9,583 clusters with a shower centre
within one step) the RMS residual is 0.2831 cell for U and 0.2821 for V with
the plain centroid, and 0.2442 and 0.2296 with the head. ``make
position-residual`` on 91,981 clusters of the C model gives 0.2726 and 0.2709
with the plain centroid and 0.2305 and 0.2179 with the head, with no *du* or
*dv* clipped. The fit itself, on its own seeds, leaves 0.228 cell for U and
0.214 for V.

``make campaign`` on the RTL and testbench of f7ec903 ran 200,000 crossings
(8 seeds of 25,000) with 0 corrupted words, 0 ``m_valid`` faults and 0 failed
assertions, counted 197,634 corrections and upset each of the 700 control
registers of the upset scan in every seed. The scan classes the delay line of
*du*, *dv* and their clip in aa_exp, the *du* and *dv* registers of aa_out and
the slot valid bit of the second head beat in aa_l23 as data, and the
registered bias and saturation selects of the head as control. ``make
upset-sweep`` on the same build flipped every bank bit once, position rows
included (107,615 flips over 138,542 crossings), with 0 corrupted words.

Position cases of the unit benches and the model
""""""""""""""""""""""""""""""""""""""""""""""""

The MAC bench (``mac``) drives the head with both beats in every cluster and
compares *z*, *q*, *du*, *dv* and the position clip with its own C reference
(``dv/unit/mac/mac_ref.c``), which is written from the specification and not
from the RTL. Its head cases are random weights, all weights at plus or minus
127, *du* and *dv* clipped at -512 and at 511, and rounding ties of the head
requantization. As in its other cases, every section bus carries random
values outside its window, so a row, bias, multiplier or shift of either beat
read outside the windows of the HW section and of the head multipliers and
shifts gives a wrong result. Beat 0 must give *z* and *q* in the cycles of
release 1.0, and beat 1 must give *du*, *dv* and the clip one cycle later
(Aachen-MLP interface specification, Internal schedule).

The control bench (``ctl``) drives aa_out with du, dv, ubar and vbar of its
own choice. Its reference computes U and V as sat(floor((ubar + du) / 8), 0, 63)
from the 9-bit means, raises LAYER_SAT for the POS flag and counts the POS
event pair. Besides hand-picked carries and clips, its position packing test
runs 16 crossings in which U and V of every slot come from a class of their
own: a sum below 0, a sum of 512 or more, a carry of the low three bits into
an unclipped field, or any sum. Every other crossing has one empty slot, and
every slot of those crossings carries the POS flag, so the empty slot sits
beside a flagged cluster.

The model self-test (``model``) adds hand-worked cases of the position head:
*du* and *dv* at both limits, rounding ties of their requantization, U and V
at 0 and 63, the carry of the low three bits (ubar = 7 with *du* = 1 gives
U = 1), zero position rows giving ``ubar >> 3``, the POS flag of valid slots
only and ``CNT_POS_SAT``. The NumPy reference ``dv/scripts/accuracy.py``
evaluates all four head outputs and checks U and V exactly against the words,
with the energy check unchanged.

Unit benches
------------

Ten units are checked by eight benches of their own, run by ``make unit``,
and three of them also run at the unit's layout size (see Layout sizes).
Each bench drives the unit's ports on the crossing schedule of the interface
specification and checks every result cycle. The seeding, clustering and
feature benches take their expected values from the C model's own functions
(``aa_seed``, ``aa_cluster`` and ``aa_features``) through the DPI entry points
of ``dv/model/aa_unit_fe.c``. These three benches also hold the unit's reset
trees for the first cycles and fail when its ``upset`` output rises, because
nothing is injected there.

========  =============  =================================================  ===================================
Unit      Test           Stimulus strengths                                 Expected values from
========  =============  =================================================  ===================================
aa_cal    mut_cal        rounding ties, maximum exponents, thresholds on,   the C model (``aa_calibrate``)
                         just above and just below the energy, bad links
aa_seed   seed           equal adjacent seeds, all 48 cells saturated,      the C model (``aa_seed``)
                         dense, empty, random and one-way tables,
                         threshold edges, five equal seeds
aa_clus   clus           equal adjacent seeds, three overlapping            the C model (``aa_cluster``)
                         footprints, all cells at maximum on a dense
                         table, bad links inside footprints, one-way
                         tables
aa_feat   feat,          single cells, power-of-two sums, the whole grid    the C model (``aa_features``), with
          feat_no_shape  at full scale, clips at both ends, shifts 0 and    ``AA_NO_SHAPE`` in the second build
                         31, garbage in empty slots
aa_l1,    mac            dense and all plus-or-minus-127 weights,           its own C reference,
aa_l23                   saturating requantization, z, q, du and dv at      ``dv/unit/mac/mac_ref.c``
                         both limits clipped and exact, rounding ties of
                         du and dv kept even and rounded up, position
                         clips of empty slots
aa_exp    exp,           exhaustive sweep of the 16-bit input for six raw   its own C reference and C library
          exp_no_exp     energies from 1 to 2^24 - 1, the exact product,    exp, ``dv/unit/exp/exp_ref.c``
                         sticky roundings, clips and empty slots, the
                         2^-14 bound in the default build only, rounding
                         ties in the ``AA_NO_EXP`` build and none in the
                         default build, whose arithmetic rules them out
aa_wts    wts            writes, reads, swaps, refusals and copy upsets,    a reference written from the
                         commits around a CRC pass, walker slips, bytes     specification,
                         of multi-byte constants out of order               ``dv/unit/wts/aa_wts_ref.sv``
aa_ctl,   ctl            I2C before and after the lock, a lock or relock    a reference written from the
aa_out                   in mid-transfer, fast commands, counters,          specification,
                         glitches, resets, phase copy upsets in             ``dv/unit/ctl/aa_ctl_ref.sv``
                         consecutive cycles across a crossing boundary,
                         CRC reads around a publication
========  =============  =================================================  ===================================

The aa_exp bench measures the accuracy target on the product *P* / (*E*·2^45),
as the exponential stage specification defines it, because for a small raw
energy the corrected energy alone cannot show a relative error of 2^-14. It
reads *P* from the stage's multiply register (``u_scale.product_reg``) through
hierarchical access and compares it bit for bit with its reference for every
valid entry. *P* of an empty slot is not checked, because the specification
does not define it. The bench first sweeps all 65,536 corrections for each of
the raw energies 1, 65535, 65536, 2^23, 11767389 and 2^24 - 1, with every slot
valid and *k* drawn per crossing. It then runs 65,536 random entries with mixed
energies and empty slots, and every 128th of them gets the smallest energy
whose result rounds up only through the product bits below bit 44 (bit 14 in
the ``AA_NO_EXP`` build). It prints the largest relative error for each energy
and every input above 2^-14. ``make run-exp`` measures a largest relative
error of 7.88e-6 (2^-16.95) at *Z* = -27373 for each of the six energies, with
no input above 2^-14.

Every entry also carries du, dv and the position clip one cycle behind its
correction, with a quarter of the offsets at -512 or 511 and a quarter of the
entries clipped, and noise in the cycles outside the windows. The bench expects
the offsets of a valid cluster unchanged, zero offsets and no flag for an empty
slot, and ``POS_SAT`` from the clip alone, whatever the incoming flags hold.
It fails unless the stimulus reaches clips, offsets at a limit and empty slots
with position inputs to drop.

The aa_wts bench checks the order rule of the bank space (Aachen-MLP interface
specification, Bank space) on fifteen multi-byte constants, one of every kind:
GAIN, THR, SEED_THR, NBR, OFFSET and SCALE of FEAT, the bias and multiplier of
L1R, L2R and both HR regions, and QTHR. In each bank in turn, each constant is
written whole in order, then its last byte alone, its byte 1 after a taken
byte below it, and the bytes after a skipped one. Byte 0 of another constant,
an unused offset, a one-byte weight and the same offsets in the active bank
are each put between two of its bytes. A lower byte is refused while a swap
is armed, after a taken byte has filled the lanes below it, and the last byte
follows the disarm. Bank reads of both banks between the bytes change nothing,
and a byte 0 written again starts the constant over. The five records are
written as five bytes in order, and a shift written after a refused
multiplier byte is taken. With swaps, each constant then has a lower byte
refused in the active bank and another inside the blocked window, and its
later bytes are written once the swap or the end of the window has removed
the cause. A full reset falls between two bytes, with the later byte requested
in the first cycle after the reset or up to two cycles later. After every
refused case the constant is written whole again. The bench compares the
acknowledge of every byte, every byte read back and, after each swap, each of
the fifteen constants on its section bus with the value that the case
expects, besides the comparison with the reference in every cycle.

One case refuses bytes at edge *F* - 1 of a pass over the inactive bank,
inside the pass and at its publishing edge, after a taken byte has cleared
FRESH. The pass must publish the CRC of the image with FRESH set, and two more
refused bytes must leave FRESH set. The upset cases flip the register of
aa_wts that follows the constant in progress (``u_chain_reg``): every bit of
copy 0 in the middle of a neighbor row, each bit in one of the three copies
between the bytes of a gain, copy 2 after a refused byte, and copy 1 in the
cycle that judges the next byte. A reset of tree 2 alone also falls between
two bytes. The constant must commit as it would without the upset, the bytes
after a refused byte must stay refused, and the upset event must rise once,
twice for the reset of one tree and at most once for the flip in the judge
cycle, which the byte overwrites.

The order cases take about 20,000 cycles of the bench's 478,856. One run of
``make run-wts`` with ``JOBS=4`` on f86657a, on a machine shared with a layout
run and two testbench builds, passed every case in 273 s (a run of 123 s of
CPU time after the build).

aa_rx has no bench of its own and is covered by the top-level tests only. The
aa_wts and aa_ctl references were written from the specification and the port
lists alone. Where the specification gives only a bound, the aa_ctl bench
checks the bound (``fill_done`` low from cycle 10 to 124 after the strobe that
restarts the fill and high from cycle 136, ``locked`` rising up to one cycle
after the locking strobe, a bank upset event reaching ``CNT_UPSET_WTS`` up to
five cycles late). The aa_wts bench does not check the section buses for
crossings started before the last relock, because their outputs are flushed.
The mac bench drives every section bus with random values outside its window,
so a constant read outside its window gives a wrong result. It holds the three
reset trees for the first three cycles, then pulses each tree alone and all
three together in mid-traffic, and jumps the phase once. It fails when an
``upset`` output rises outside a single-tree pulse and the four cycles after
it, and when a pulse of tree 1 or tree 2 leaves the ``upset`` output of aa_l1
or of aa_l23 low throughout. A pulse of tree 0 need not raise one, because
tree 0 also resets the copy comparisons. The crossings in flight at the phase
jump and at the reset of all three trees are not compared, because the reset
clears the registered operand selects.
In the aa_ctl bench the bank store is a stand-in that returns the address
XOR 0x5A and refuses on command. The bench drives the three reset trees from
``rst`` directly, so every cycle with ``rst`` high is a cycle of reset, and it
checks in each of them that ``m_valid`` and ``i2c_sda_oe`` are low and
``m_data`` is zero. Its first case lets SDA fall in the first cycle after
reset, with no strobe, and checks that the target takes the START exactly at
the 33rd edge after the first sample of the fall (``state_reg`` of
aa_ctl_i2c), as the reset section gives. Before any strobe it then reads the
whole register map at its reset values, writes link delays, test-pattern
links and ``CTRL.ARM``, writes one bank byte that the store takes and one
that it refuses, reads a bank, and checks that link errors are not counted
and that ``CNT_REFUSED`` and ``CNT_UPSET_WTS`` count. The locking strobe
carries a bank swap. A later case sends the locking strobe, after a reset of
two cycles, and then a resync relock at another phase into the middle of I2C
writes (before the target takes the device address, at the commit edge of a
data byte and the edge after it, and in the next byte) and of a read, and
checks every acknowledge, read byte and configuration output against the
reference. The bench also runs a reset of two cycles while the target drives
the acknowledge slot, a strobe in the first cycle after it, and reads of the
three upset counters, which must read zero. Its last case sends a START after
a STOP with SDA sampled high at 32 edges, the shortest that the I2C target
section allows, and then at 31 edges after a write and after a read, and
expects the outcome that the section gives for a START that comes too soon.
``make run-ctl`` runs 2.39 million cycles, nearly all of them in I2C bytes at
the shortest bus timing, and its watchdog stops a run at 3.4 million.

The I2C, register and packing helpers of the aa_ctl bench, the section bus
checks of the aa_wts bench and the bank map lookups of its reference are
static tasks and functions of classes. Verilator compiles a class task once
but inlines a module or package task at every call, which gave the aa_ctl bench
21.8 MB of C++. Both benches stop with ``$fatal`` at their first error when
they get ``+stop_at_first_error``, which only the mutant runner passes (see
Mutant testing, Running). Both print the same log as before these changes and
reach the same coverage points. With ``COVERAGE=1`` and ``JOBS=2``,
``make run-ctl`` took 116 s of CPU time (94 s build, 22 s run) where the
reference run of the unchanged tree took 396 s, and ``make run-wts`` took
387 s where it took 400 s, both at a load average of about 20 on 8 cores. The
store bench spends most of its run in the store's own logic, and 17 % of its
samples (``perf`` of the instrumented bench) in Verilator's bookkeeping of the
commit nets that the bound ``aa_wts_backdoor`` forces.

Three unit tests are not in the table. ``crc`` is the zlib check of the bank
CRC (see CRC readback). ``tmr_prop`` drives the protection cell
(aa_tmr_reg) with its property checker bound and is described under Register
property checker. ``model`` is the self-test of the C reference model. It
builds the model once for each build (default, ``AA_NO_EXP`` and
``AA_NO_SHAPE``) and checks the cell decode, rounding and saturation, the grid,
the features of two-cell clusters, equal seeds, the clustering invariants on
generated showers, the exponential stage, the register, counter and link
rules, the DPI packing and the four weight sets of ``dv/tests/cases``, against
hand-worked values and fixed bounds. For the exponential stage it checks the
z constants, the gain constant and its odd value, and the smallest and largest
*X_19* and its trailing zero bits over all 65,536 inputs, as the specification
gives them. In the default build it then checks, for the six raw energies of
the aa_exp bench, that *P* / (*E*·2^45) stays inside the 2^-16 error budget and
the 2^-14 target against C library exp, that no product is an exact tie at any
*k*, and that the corrected energy lies within half an LSB plus the budget of
the exact value, with the OUT saturation flag on every clip. In the
``AA_NO_EXP`` build it checks the linear factor against hand-worked values and
ties.
For each build it then writes 10,000 clusters of the ``random_s1`` and
``random_s2`` sets and compares them with the float64 reference of
``dv/scripts/accuracy.py``, whose own self-test runs last.

Layout sizes
^^^^^^^^^^^^

aa_seed, aa_feat and aa_clus are laid out at a reduced size (see Aachen-MLP
interface specification, Layout sizes), and their benches also run at that size. Each of these
targets reads the unit's ``PNR_SIZE_`` defines from ``syn/pnr/config.mk`` when
it builds, so the simulated size always follows the layout config. A target
fails when the config has no such line.

==============  ==================================  =====================================================
Test            Size (layout defines)               Bench
==============  ==================================  =====================================================
seed_reduced    24 cells, 6 links, 2 cells per      ``dv/unit/seed/tb_seed_reduced.sv``: the directed
                broadcast beat                      cases of the seed bench placed on the 24-cell grid,
                                                    two seeds in the last broadcast beat, 800 random
                                                    crossings
feat_reduced    24 cells, cluster slot 0 only,      ``dv/unit/feat/tb_feat.sv``, with the directed cells
                features 0 and 6                    folded into the 24-cell grid
clus_reduced    8 cells, 2 links                    ``dv/unit/clus/tb_clus_reduced.sv``: the directed
                                                    cases of the clustering bench placed on the 8-cell
                                                    grid, a bad link in one footprint only, 800 random
                                                    crossings
==============  ==================================  =====================================================

The C model is fixed at 48 cells and 12 links, and no separate reference was
written. Its seeding, clustering and feature routines do not depend on the
grid size, so the benches call them (``aa_seed``, ``aa_cluster`` and
``aa_features``) on the reduced crossing padded to 48 cells. The padding cells
have zero energy, empty neighbor rows and columns and good links, so they can
never be a candidate, a neighbor or part of a footprint, and the model's result
is that of the reduced grid. For aa_feat the bench expects zero in every
feature outside ``AA_FEAT_KEPT``, an empty result in every cluster slot past
``AA_FEAT_CLUSTERS``, a zero ubar or vbar where its mean feature is dropped, and a
saturation flag from the kept features only, as the interface specification
describes these defines.

All three are in the unit test list, so ``make unit`` and CI run them. The
times below are the CPU times of ``make run-NAME JOBS=2`` (for example
``make run-seed_reduced JOBS=2``) as the test runner of ``make unit`` records
them, build included, one target at a time on a loaded machine, plain and with
``COVERAGE=1`` as CI builds them. The build takes almost all of it, so the
seeding and clustering targets keep the bench loops rolled (``--unroll-count
1``) as the feature benches do.

==============  =============================================  =======  ==============  ======
Test            Checked                                        Plain    ``COVERAGE=1``  Result
==============  =============================================  =======  ==============  ======
seed_reduced    816 crossings, 11,424 result cycles            53 s     67 s            pass
feat_reduced    1,600 crossings, 3 slots each, in the first    50 s     66 s            pass
                and the last held cycle
clus_reduced    811 crossings, 11,354 result cycles            33 s     43 s            pass
==============  =============================================  =======  ==============  ======

The simulation itself takes under 0.3 s of CPU time in each.

Two deliberate test bugs, each in a copy of the RTL outside the repository,
showed that the targets reach the logic that only the layout size uses. Both
were caught.

=============  =====================================================  ============
File           Deliberate test bug                                    Caught by
=============  =====================================================  ============
aa_seed.v      the candidate count that the sixth merge level passes  seed_reduced
               on unmerged is zero
aa_clus.v      the ring sums add no group total (``GROUPS - 1``       clus_reduced
               groups, which is none at 8 cells)
=============  =====================================================  ============

Their coverage data join that of the other tests. In a ``COVERAGE=1`` run of
the seed, clus, feat and feat_no_shape benches, judged by
``dv/coverage/coverage_report.py`` with and without the data of these three
targets, they added one line point in aa_seed (at the sixth level of the
merge tree, which at 24 cells only registers the final list), which they
reached, and no point in aa_clus or aa_feat. All
three units stayed at 100 percent of lines and branches in that run. The
coverage results below come from an earlier CI run without these targets.

Size checks
^^^^^^^^^^^

``make size-checks`` runs the elaboration checks of the size defines (see
Aachen-MLP interface specification, Size checks) outside CI. It first
elaborates every unit that holds a check at the block size, and each unit of
a ``PNR_SIZE_`` line of ``syn/pnr/config.mk`` at that size, with Verilator
``--lint-only -Wall``, slang ``--std 1364-2005`` and Yosys ``read_slang``.
Each of these runs must pass and name no check. It then builds one broken
combination for each of the 31 checks with the same three tools and a
Verilator ``--binary`` build. A combination passes only if every tool exits
with an error and the only check named in its output (for Yosys, its log) is
the expected one. The combinations and the expected names are listed in
``dv/scripts/size_checks.sh``, and the logs are kept in
``build/size_checks``. The builds of the block (default, ``AA_NO_EXP`` and
``AA_NO_SHAPE``) are checked by ``make lint`` and ``make elab``. The run below
shared the machine with a synthesis run and other builds.

====================  ===============================================  ==========  ======
Run                   Checked                                          Wall time   Result
====================  ===============================================  ==========  ======
``make size-checks``  15 supported sizes with 3 tools each, 31 broken  2 min 56 s  pass
                      combinations with 4 tools each (169 tool runs)
====================  ===============================================  ==========  ======

Gate level
----------

The gate-level checks run a synthesized netlist with the ASAP7 cell models of
the flow, outside CI. ``make gate-top`` builds the top-level testbench on it in
Verilator and runs ``gate_random`` against the C model, and ``make gate-reset``
starts it from X in Icarus through the shortest reset and checks the control
outputs and registers. Neither simulator here can hold the whole design as
gates, so the variables below choose the units that run as gates, and every
other unit runs as RTL.

======================  ==============================================================
Variable                Effect
======================  ==============================================================
``GATE_FROM``           ``synth`` (default) takes the netlist of ``make synth``,
                        ``unit`` takes each unit of ``GATE_UNIT`` from its own
                        synthesis and splices it into the RTL top level
``GATE_UNIT``           units to run as gates, such as ``exp``, with every other
                        unit as RTL
``GATE_TOP_RTL``,       units of the ``make synth`` netlist that run as RTL when
``GATE_RESET_RTL``      ``GATE_UNIT`` is empty. By default aa_ctl, aa_out, the reset
                        synchronizers and the top-level logic run as gates, and
                        ``make gate-reset`` also runs aa_rx as gates.
``GATE_WEIGHTS``        weight sets of ``dv/tests/cases`` for ``gate_random``, one
                        run each, loaded into both banks. Empty runs once with the
                        reset banks.
``GATE_CROSSINGS``      crossings of traffic in each run, 300 by default
======================  ==============================================================

``make gate-syn GATE_UNIT=exp`` runs the flow's synthesis step on aa_exp
alone, with the layout config but at full size (``VERILOG_DEFINES`` empty),
into ``build/gate_syn``. Each choice of units gets its own build folder, for
example ``build/gate_unit_exp``. ``make gate-top`` is ``make gate-top-build``
followed by ``make gate-top-run``, so you can rerun a build with other weight
sets. Every build and run appends its peak memory and wall time to
``memory.txt`` in the build folder.

A weight set needs aa_wts as RTL, because the testbench loads it through the
backdoor bound into the RTL store and tells the model of every byte. The
store is ``dut.u_wts`` in the RTL top level and ``dut.u_wts.u_rtl`` inside
the wrapper that replaces it in the ``make synth`` netlist. The build stops
when ``GATE_WEIGHTS`` is set and aa_wts runs as gates. A wrapper gives its
unit the parameters that aa_top sets on it at the defaults of aa_top, which
are the values the netlist was synthesized with (``I2C_ADDR`` of aa_ctl).

``gate_random`` loads the weight set before the first lock, then sends 300
crossings in three blocks of random, shower and full-occupancy payloads, with
1 percent link errors, BC0 every 97 crossings and a resync between blocks,
and reads ``STATUS`` and all 30 counters over I2C while empty crossings go
on. The model checks every output slot and every byte read.

To run each data-path unit as gates in turn, with both weight sets::

   for unit in exp rx cal clus seed; do
     make gate-syn gate-top GATE_FROM=unit GATE_UNIT=$unit GATE_WEIGHTS="random_s1 pm127" || break
   done

To take the netlist of a ``make synth`` run in another folder, give its results
folder, for example with five data-path units as gates::

   make gate-top GATE_RESULTS=$SYNTH/build/synth/results/asap7/aa_top/base \
     GATE_UNIT="rx cal seed clus exp" GATE_WEIGHTS="random_s1 pm127"

The sequential UDP of the flow's flop models runs as blocking logic in
Verilator, so a flop can take the new value of the flop ahead of it at the
same edge. The Verilator build therefore takes its flops from
``dv/gate/aa_gate_flops.v``, which load with a nonblocking assignment, and a
netlist with any other sequential cell stops that build. Icarus keeps the
flow's models. The race was found on aa_exp, whose side delay line lost two
stages to it, so ``gate_random`` failed with 250 mismatched slots
(``random_s1``) and 247 (``pm127``). A bench outside the repository that
drives the aa_exp netlist and its RTL with the same random inputs found them
different in all 2,799 compared cycles in Verilator with the flow's models,
in none of them with the own models, and in none of 19,799 cycles in Icarus
with the flow's models. The earlier Verilator runs of aa_ctl and aa_out as
gates used the flow's models.

The netlist bench keeps an even duty cycle, so its falling edge lies at 893 ps,
in the middle of the cycle. The inputs are driven at 1 ps as in the RTL bench,
and the scoreboard runs at 3 ps in a process of its own. The cell models have
no delays and the flops load with a nonblocking assignment, so every net has
settled at both times. The bank backdoor applies and releases its forces at
893 ps, and each write is taken by the rising edge between them.

The Verilator build gives every file the time unit of the testbench
(``--timescale-override 1ps/1ps``). The cell models set 1ns/10ps, and every
file after them on the command line (the netlist, the RTL units and the bank
backdoor) would otherwise run in nanoseconds. The backdoor finds the middle of
the cycle from the times of the rising edges, and in nanoseconds its waits
shrank to nothing, so all 1,681 constants of a bank were forced and released
within one cycle and both banks kept their reset values. This is why the
netlist bench failed ``gate_random`` with 297 of 8,927 slots mismatched once
the backdoor stopped waiting for the falling edge. The combinational cell
models have no delays, so the override changes nothing else in the netlist.

After ``gate_random`` loads a weight set, it reads every constant of both
banks back from the RTL store and fails on any that differs from the weight
set, so a lost backdoor write is reported as such rather than as mismatched
slots.

Gate-level results
^^^^^^^^^^^^^^^^^^

The runs of the final testbench are given first. Each ran ``gate_random``
over 300 crossings with both weight sets from one build. The cells are those
run as gates.

=======================================  =======  =========  =========  ========================  ==============  =============  ======
Units as gates                           Cells    Netlist    Weights    Checked                   Peak memory     Wall time      Result
                                                                                                  (build, run)    (build, run)
=======================================  =======  =========  =========  ========================  ==============  =============  ======
aa_rx                                    25,319   own        random_s1  8,927 slots, 480          1.86 GB, 12 MB  349 s, 28 s    pass
                                                  synthesis             clusters, 61 bytes read,
                                                                        0 mismatches
aa_rx                                    25,319   own        pm127      8,927 slots, 839          (same build),   41 s           pass
                                                  synthesis             clusters, 61 bytes read,  12 MB
                                                                        0 mismatches
aa_rx, aa_cal, aa_seed, aa_clus, aa_exp  241,687  ``make     random_s1  8,927 slots, 480          5.16 GB, 20 MB  1,436 s, 37 s  pass
                                                  synth``               clusters, 61 bytes read,
                                                                        0 mismatches
aa_rx, aa_cal, aa_seed, aa_clus, aa_exp  241,687  ``make     pm127      8,927 slots, 839          (same build),   38 s           pass
                                                  synth``               clusters, 61 bytes read,  20 MB
                                                                        0 mismatches
=======================================  =======  =========  =========  ========================  ==============  =============  ======

The ``make synth`` netlist came from commit 50d63d5, whose RTL is that of the
release, and was passed to the build with ``GATE_RESULTS``. aa_ctl, aa_out and
aa_wts ran as RTL of the testbench's tree. Every run read back all 1,681
constants of each bank with none wrong, sent 8,928 crossings on the grid (300
of them with traffic) and checked 8,927 slots. The cells of the five-unit
build include the 1,726 cells of the logic of aa_top (reset synchronizers,
tree voters and glue), which ran as gates with them. That build spent 994 s
converting the design and 388 s compiling it, and its peak was that of
Verilator itself.

The other data-path units and the default set ran later from the same netlist,
each with both weight sets, 300 crossings and 8,927 slots per run:

======================================  =======  =========================  ==============  =========================  ======
Units as gates                          Cells    Checked                    Build peak      Wall time (build, runs)    Result
======================================  =======  =========================  ==============  =========================  ======
aa_feat, aa_l23                         277,086  0 mismatches in each run   5.81 GB         1,483 s, 49 s and 47 s     pass
aa_l1                                   198,947  0 mismatches in each run   4.36 GB         678 s, 39 s and 37 s       pass
aa_ctl, aa_out, logic of aa_top         41,184   0 mismatches in each run   1.86 GB         539 s, 33 s and 29 s       pass
======================================  =======  =========================  ==============  =========================  ======

``make gate-reset`` on the same netlist, with aa_rx, aa_ctl, aa_out and the
logic of aa_top as gates, passed in Icarus: from X through the shortest reset,
ID, REVISION, CTRL and ``STATUS`` read before and after the lock, all 30
counters read back zero, and 9,629 ``m_valid`` pulses checked, in 150,364
cycles, 1,854 s and 0.37 GB. The builds ran with three or four compile jobs
beside the layouts, the CI run and the campaign.

With the time-unit override taken out of the aa_rx build
(``GATE_VL_TIME=``), both banks were loaded in cycle 12, 3,207 of the 3,362
constants read back wrong and ``gate_random`` mismatched 297 of 8,927 slots,
as before the fix.

The runs below were made on commit d19bfe5 with netlists of the flow's
synthesis step of each unit alone (``make gate-syn``).

========  ======  ============  ==========  =================================  ================  ==============  ======
Unit      Cells   Check         Weights     Checked                            Peak memory       Wall time       Result
                                                                               (build, run)      (build, run)
========  ======  ============  ==========  =================================  ================  ==============  ======
aa_exp    14,770  gate_random   random_s1   8,929 slots, 480 clusters, 61      1.86 GB, 11 MB    213 s, 26 s     pass
                                            bytes read, 0 mismatches
aa_exp    14,770  gate_random   pm127       8,929 slots, 839 clusters, 61      (same build),     20 s            pass
                                            bytes read, 0 mismatches           12 MB
aa_rx     25,319  gate_random   random_s1   8,929 slots, 480 clusters, 61      1.86 GB, 11 MB    205 s, 24 s     pass
                                            bytes read, 0 mismatches
aa_rx     25,319  gate_random   pm127       8,929 slots, 839 clusters, 61      (same build),     26 s            pass
                                            bytes read, 0 mismatches           12 MB
aa_cal    61,604  gate_random   random_s1   8,929 slots, 480 clusters, 61      1.87 GB, 14 MB    315 s, 32 s     pass
                                            bytes read, 0 mismatches
aa_cal    61,604  gate_random   pm127       8,929 slots, 839 clusters, 61      (same build),     29 s            pass
                                            bytes read, 0 mismatches           14 MB
aa_clus   63,888  gate_random   random_s1   8,929 slots, 480 clusters, 61      1.87 GB, 14 MB    289 s, 40 s     pass
                                            bytes read, 0 mismatches
aa_clus   63,888  gate_random   pm127       8,929 slots, 839 clusters, 61      (same build),     35 s            pass
                                            bytes read, 0 mismatches           14 MB
aa_seed   63,933  gate_random   random_s1   8,929 slots, 480 clusters, 61      1.86 GB, 13 MB    261 s, 23 s     pass
                                            bytes read, 0 mismatches
aa_seed   63,933  gate_random   pm127       8,929 slots, 839 clusters, 61      (same build),     22 s            pass
                                            bytes read, 0 mismatches           13 MB
aa_rx     25,319  gate-reset    reset       137,114 cycles from X, 9,629       0.45 GB, 0.20 GB  7 s, 672 s      pass
                                            ``m_valid`` pulses, ID, REVISION,
                                            CTRL, ``STATUS`` and 30 counters
========  ======  ============  ==========  =================================  ================  ==============  ======

These runs were made on commit d19bfe5, whose aa_exp predates the move of the
CORDIC gain into the energy multiply, and whose testbench predates its move to
two time points per cycle. The aa_exp of the final RTL (20,177 cells in its own
synthesis) passed ``gate_random`` with both weight sets and 0 mismatches in the
testbench of d19bfe5.

The cell counts are those of the synthesis step (``synth_stat.txt``, whole
hierarchy). The build peak is that of the largest process of the build, and
with the generated code split it is set by the RTL part of the design, not by
the netlist. Each build ran two compile jobs (``GATE_JOBS=2``) on a loaded
machine, and each run is one process. The Icarus reset bench with every unit
as RTL took 0.17 GB to compile and 0.11 GB in its first 60 s of run, so aa_rx
added about 10.9 kB per cell to the compile and 3.7 kB per cell to the run.

The same netlists with the flow's flop models in Verilator gave: aa_exp
failed both runs (250 and 247 mismatched slots, 2.2 GB build without the
split), and aa_rx passed both (2.3 GB build without the split).

The flow's synthesis step of each unit, run by ``make gate-syn`` or the same
flow command, took the following peak memory: aa_exp 0.33 GB (25 s), aa_rx
0.37 GB (24 s), aa_cal 0.75 GB (36 s), aa_clus 0.82 GB (57 s), aa_seed
0.86 GB (88 s) and aa_l23 2.28 GB (118 s).

Units not run as gates:

* aa_l1 has no netlist. The flow's synthesis step of the whole unit passed
  2 GB (3.5 GB in ABC) and was stopped, because the machine had no more
  memory to spare beside the layout runs.
* aa_l23 was synthesized (145,543 cells), but its synthesis already took
  2.28 GB, so its gate build was not started.
* aa_feat was not synthesized at full size. The flow gives about 155,000
  cells for it, more than aa_l23.
* aa_wts cannot run as gates in either simulator here. From the Icarus
  figures above (10.9 kB per cell to compile, 3.7 kB per cell to run), its
  1.4 million cells in ``make synth`` would need about 15 GB to compile and
  5 GB to run. This is an estimate, not a measurement. The weight sets need
  it as RTL anyway.

Coverage
--------

Coverage is collected by the CI test run itself. With ``COVERAGE=1`` every
unit bench and the top-level testbench are built with Verilator line coverage
(which includes branch points) and the user cover points, and every test run
writes its own data file, ``build/coverage/data/NAME.dat``. ``make ci`` runs
``make test COVERAGE=1`` and then ``make coverage``, which only judges the data
that the test run left.

=========================  =====================================================
Command                    Effect
=========================  =====================================================
``make coverage``          judges the data in ``build/coverage/data``, and first
                           runs the test list with ``COVERAGE=1`` when there is
                           none
``make coverage-report``   judges the data without running anything
``make coverage-clean``    drops the data, so that the next ``make coverage``
                           runs the list again
``make test COVERAGE=1``   runs the test list instrumented, as CI does
=========================  =====================================================

The top-level binary is rebuilt whenever ``COVERAGE`` changes, so an
instrumented and a plain build never mix. Only the RTL under ``rtl/`` is
counted. The testbenches, the bound checkers, the cover modules and the model
are left uninstrumented by ``dv/coverage/coverage.vlt``. Points are summed over
every test, build and instance, so a line counts as covered when any bench or
top-level test reached it, and a line is covered when every point that names it
was hit.

Verilator puts line points only on statements inside procedural blocks, and
each ``case`` item is a line point of its own. Continuous assignments and
instance connections are not part of the line figure. Branch points are the
two sides of every ``if`` and of every conditional operator, in continuous
assignments as well.

``make coverage`` fails when

* lines or branches are below 90 percent,
* a cover point below was hit fewer than ten times, or a point marked ``top``
  was hit fewer than ten times by the top-level tests,
* a test left no data file and is not listed in ``dv/known_failing.txt``,
* an exclusion matches no point, or an excluded point was reached,
* a data line cannot be parsed, or a data file is older than the RTL or the
  cover modules.

The model self-test is left out, because it compiles no RTL, and so is the
property bench of the protection cell (``tmr_prop``), which is built without
coverage because the unit benches already measure that cell. A test that fails
stops with ``$fatal`` before Verilator writes its data, so a failing test adds
nothing to the figures. You find every missed point in
``build/coverage/summary.txt`` and the annotated sources in
``build/coverage/annotate``.

Exclusions
^^^^^^^^^^

``dv/coverage/exclusions.txt`` lists each excluded RTL line, source text or
function with its reason. Most exclusions are constant functions that size a
parameter or build a constant mask. Verilator evaluates such a function while
it elaborates, so its body never runs and its points stay at zero. The other
two are the shift loops of aa_mac_array that move a third requantization group
along. No MAC array of the design has more than two groups, so the loop bound
is zero. An excluded point that is reached fails the target, because its
reason no longer holds.

Cover points
^^^^^^^^^^^^

The cover points are ``cover property`` statements. Those on unit ports sit in
``dv/coverage/aa_cover.sv``, which is bound into every instrumented build, so
unit benches and top-level tests both count. ``cov_tb_upset_on_write`` is in the
top-level testbench. A point marked ``top`` in the level column must be hit by
a top-level test, because it stands for a corner case of the requirements or
because only the whole block reaches it. A point marked ``any`` may be hit by a
unit bench alone.

========================================  =========  =====  ===================================================
Cover point                               Bound to   Level  Condition
========================================  =========  =====  ===================================================
``cov_cal_all_cells_max_exponent``        aa_cal     top    all 48 cell codes are 0x7F
``cov_cal_bad_link``                      aa_cal     any    a bad link in the crossing
``cov_cal_cell_saturated``                aa_cal     any    a calibrated cell saturated
``cov_seed_equal_adjacent``               aa_seed    top    a seed candidate has a neighbour of equal energy
``cov_seed_overflow``                     aa_seed    any    more than three seed candidates
``cov_seed_none``                         aa_seed    any    no seed in the crossing
``cov_clus_shared_cell``                  aa_clus    any    a non-seed cell lies in two footprints
``cov_clus_link_error``                   aa_clus    any    a cluster carries the link-error flag
``cov_feat_saturated``                    aa_feat    any    a valid cluster has FEAT saturation
``cov_exp_input_low_edge``                aa_exp     top    a valid log correction of -32768
``cov_exp_input_high_edge``               aa_exp     top    a valid log correction of 32767
``cov_exp_out_saturated``                 aa_exp     any    a valid cluster has OUT saturation
``cov_ctl_swap_with_resync``              aa_ctl     top    an armed bank swap and a resync in one command
``cov_ctl_swap_executed``                 aa_ctl     any    a swap executed
``cov_ctl_unarmed_swap``                  aa_ctl     any    a swap command while not armed
``cov_ctl_bank_write_refused``            aa_ctl     any    a refused bank write
``cov_ctl_bank_read``                     aa_ctl     any    a bank read over I2C
``cov_ctl_relock``                        aa_ctl     any    a strobe with resync at another phase
``cov_ctl_stray_strobe``                  aa_ctl     any    a strobe at another phase without resync
``cov_ctl_missing_strobe``                aa_ctl     any    a phase 0 without a strobe
``cov_ctl_bad_fast_command``              aa_ctl     any    a fast-command word with bad parity or a reserved
                                                            bit
``cov_out_fill_slot``                     aa_out     any    four zero words with ``m_valid``
``cov_out_three_clusters``                aa_out     any    a valid header with three clusters
``cov_out_no_cluster``                    aa_out     any    a valid header with no cluster
``cov_out_quality_cut``                   aa_out     any    a valid header with a quality cut
``cov_out_late_slot``                     aa_out     any    ``m_valid`` at a phase other than 0, the slot sent
                                                            after a relock strobe at phase 13
``cov_crc_publish_a``                     aa_wts     any    a pass over bank A publishes
``cov_crc_publish_b``                     aa_wts     any    a pass over bank B publishes
``cov_crc_spoiled_first_a``               aa_wts     any    a byte taken into bank A commits at edge *F* - 1
                                                            of a pass over A
``cov_crc_spoiled_first_b``               aa_wts     any    a byte taken into bank B commits at edge *F* - 1
                                                            of a pass over B
``cov_crc_spoiled_publish_a``             aa_wts     any    a byte taken into bank A commits at the
                                                            publishing edge of an otherwise clean pass
``cov_crc_spoiled_publish_b``             aa_wts     any    a byte taken into bank B commits at the
                                                            publishing edge of an otherwise clean pass
``cov_crc_walker_slip``                   aa_wts     any    an I2C bank byte takes the store cycle of a
                                                            walker read
``cov_wts_order_refused``                 aa_wts     any    a byte above the first of a constant refused for
                                                            its order while the bank rules would take it
``cov_wts_torn_refused``                  aa_wts     any    as above, and the bank write just before it was
                                                            the byte below, refused by a bank rule
``cov_wts_multi_byte_commit``             aa_wts     any    the last byte of a multi-byte constant taken
                                                            after its lower bytes in order
``cov_ctl_crc_snapshot_read_a``           aa_ctl     any    a read of byte 1, 2, 3 or 4 of ``CRC_A``
``cov_ctl_crc_snapshot_read_b``           aa_ctl     any    a read of byte 1, 2, 3 or 4 of ``CRC_B``
``cov_l23_pos_clip_low``                  aa_l23     any    a valid cluster with du or dv clipped to -512
``cov_l23_pos_clip_high``                 aa_l23     any    a valid cluster with du or dv clipped to 511
``cov_out_u_clip_low``                    aa_out     any    a valid cluster with ubar + du below 0
``cov_out_u_clip_high``                   aa_out     any    a valid cluster with ubar + du of 512 or more
``cov_out_v_clip_low``                    aa_out     any    a valid cluster with vbar + dv below 0
``cov_out_v_clip_high``                   aa_out     any    a valid cluster with vbar + dv of 512 or more
``cov_out_u_carry``                       aa_out     any    a valid cluster whose low three bits of ubar and
                                                            du carry into an unclipped U
``cov_out_v_carry``                       aa_out     any    a valid cluster whose low three bits of vbar and
                                                            dv carry into an unclipped V
``cov_out_empty_beside_pos_sat``          aa_out     any    an empty slot beside a valid cluster with POS
                                                            saturation
``cov_tb_upset_on_write``                 testbench  top    a weight copy flipped in its write's commit cycle
``cov_tb_crc_read_at_publish_a``          testbench  top    ``CRC_A`` byte 0 fetched in the cycle that ends at
                                                            its publishing edge
``cov_tb_crc_read_at_publish_b``          testbench  top    ``CRC_B`` byte 0 fetched in the cycle that ends at
                                                            its publishing edge
========================================  =========  =====  ===================================================

The points of the position head sit where the clip or the rule is formed. The
two points of aa_l23 count a clip of du or dv in its requantization once per
cluster, in the first cycle its corrections are valid. The clip bit of that
output tells a clip from a result that lands exactly on the limit. The points
of aa_out evaluate ubar + du and vbar + dv of every valid cluster once per
crossing, in the cycle that registers U and V. The MAC bench reaches the
aa_l23 points in its clipping cases, and the control bench reaches the aa_out
points in its position packing test, which holds each crossing's inputs for
about four crossings. ``top_pos_edges`` aims at both requantization limits
and both field clips, and ``top_pos_carry`` at the carries, so the top-level
tests reach the same points. Each bench below was run alone with
``COVERAGE=1`` (``make run-mac COVERAGE=1``, ``make run-ctl COVERAGE=1``), and
the counts were read with the script of ``make coverage-report``. The hits of
the top-level tests have not been measured yet.

====================================  ==========  =================================
Cover point                           Hits        Test
====================================  ==========  =================================
cov_l23_pos_clip_low                         677  mac
cov_l23_pos_clip_high                        703  mac
cov_out_u_clip_low                            44  ctl
cov_out_u_clip_high                           40  ctl
cov_out_v_clip_low                            68  ctl
cov_out_v_clip_high                           44  ctl
cov_out_u_carry                               68  ctl
cov_out_v_carry                               44  ctl
cov_out_empty_beside_pos_sat                  36  ctl
====================================  ==========  =================================

The three points of the bank write order are bound to aa_wts, where a bank
write is judged. ``cov_wts_torn_refused`` is the case that committed a value
mixed from old lanes and new bytes before the order rule existed: a lower byte
refused while a swap is armed, in the active bank or inside the blocked
window, and the next byte written once the cause has gone. The aa_wts bench
reaches all three in its order cases. One run of ``make run-wts COVERAGE=1``
alone (``JOBS=2``) passed after 478,856 cycles, and its data file, read with
the script of ``make coverage-report``, gives the counts below. The hits of
the top-level tests have not been measured.

====================================  ==========  =================================
Cover point                           Hits        Test
====================================  ==========  =================================
cov_wts_order_refused                        434  wts
cov_wts_torn_refused                          61  wts
cov_wts_multi_byte_commit                    486  wts
====================================  ==========  =================================

The same run reached 59 of 59 lines and 62 of 62 branches of ``rtl/wts``,
with the exclusions that the list already holds. The order rule added no
procedural code and no conditional operator to the store. Its logic is
continuous assignments and port connections, which carry no line or branch
point, and ``u_chain_reg``, an instance of the common protection cell whose
points are summed with those of every other instance. The one point that
names a new line is the request select of aa_wts, which now spans the match
bit, and both of its sides were hit. The three points above are therefore
what shows the rule exercised.

Coverage results
^^^^^^^^^^^^^^^^

The figures below come from the instrumented test run of one ``.ci/run`` of
``make ci`` on 8 cores (``TEST_PARALLEL=6``, ``JOBS=4``), judged by ``make
coverage``. All 43 tests passed and none was listed as failing, so every test
left its data. Every check of the target passed: all lines, all branches but
one, all 27 cover points at least ten times, and every ``top`` point from a
top-level test.

========  ==============  ======  ===============  ======
Unit      Lines           %       Branches         %
========  ==============  ======  ===============  ======
aa_cal    31 of 31        100.0   14 of 14         100.0
aa_clus   93 of 93        100.0   24 of 24         100.0
common    86 of 86        100.0   20 of 20         100.0
aa_ctl    143 of 143      100.0   83 of 84         98.8
aa_exp    51 of 51        100.0   10 of 10         100.0
aa_feat   211 of 211      100.0   36 of 36         100.0
aa_l1     12 of 12        100.0   4 of 4           100.0
aa_l23    17 of 17        100.0   10 of 10         100.0
aa_out    35 of 35        100.0   12 of 12         100.0
aa_rx     23 of 23        100.0   20 of 20         100.0
aa_seed   66 of 66        100.0   22 of 22         100.0
aa_wts    39 of 39        100.0   56 of 56         100.0
all       807 of 807      100.0   311 of 312       99.7
========  ==============  ======  ===============  ======

The one missed branch of this run was the empty ``else`` of the SCL-rise decode
in ``rtl/ctl/aa_ctl_i2c.v``, taken when SCL rises while the bit counter is past
the acknowledge slot. It cannot be reached, because the counter leaves that
value at the next fall of the filtered SCL and the spike filter accepts rises
and falls strictly in turn. The decode now has no such arm. Its last arm is a
plain ``else`` that handles the acknowledge slot, and every acknowledge takes
it. The table shows the figures before this change and before the reset of the
comparison stages. A later ``.ci/run``, on the tree before the last change of
aa_out, failed its judgement only because ``top_campaign`` failed and left no
data file, and the CI run of f7ec903 passed it (Aachen-MLP implementation,
Measured results). The aa_ctl bench and the
top-level tests ``top_resets``, ``top_counters``, ``top_bank_i2c``,
``top_cover_control``, ``top_upset_flops``, ``top_glitch_valid``,
``top_glitch_valid_upset`` and ``top_campaign_valid``, run on the changed RTL
with ``make run-ctl COVERAGE=1`` and ``make run-top_<name> COVERAGE=1`` and
judged by the script of ``make coverage-report`` over those nine data files
only, reached 143 of 143 lines and 84 of 84 branches of aa_ctl (19 of 19 lines
and 42 of 42 branches in ``aa_ctl_i2c.v``) and 89 of 89 lines and 22 of 22
branches of the common cells, whose comparison stages gained the reset branch.
aa_top has no procedural code and so no point of its own. The aa_exp figures
were measured before the gain compensation moved into the energy multiply,
and the changed stage has not been through a coverage run since.

The cover point counts below are older still. They come from the first
instrumented run of the whole list (``JOBS=2``, ``TEST_PARALLEL=2``), on the
design before the phase vote of the output copies, in which ``top_campaign``,
``top_upset_flops``, ``top_relock_bank`` and ``top_glitch_valid`` failed and
left no data, and before ``cov_out_late_slot`` existed. The counts of the later
runs are not given here.

====================================  ==========  ==========
Cover point                           All tests   Top level
====================================  ==========  ==========
cov_cal_all_cells_max_exponent                85          45
cov_cal_bad_link                           6,663       4,469
cov_cal_cell_saturated                     2,761          79
cov_seed_equal_adjacent                    3,878       3,560
cov_seed_overflow                         61,385      60,831
cov_seed_none                             80,034      79,965
cov_clus_shared_cell                     123,243     122,635
cov_clus_link_error                        4,596       4,361
cov_feat_saturated                         5,771       2,609
cov_exp_input_low_edge                    35,444      35,388
cov_exp_input_high_edge                   51,776      51,720
cov_exp_out_saturated                    767,139     511,965
cov_ctl_swap_with_resync                       2           2
cov_ctl_swap_executed                         33          32
cov_ctl_unarmed_swap                           4           3
cov_ctl_bank_write_refused                     2           1
cov_ctl_bank_read                            170         167
cov_ctl_relock                                 7           2
cov_ctl_stray_strobe                          19          16
cov_ctl_missing_strobe                         5           4
cov_ctl_bad_fast_command                       5           3
cov_out_fill_slot                            277         234
cov_out_three_clusters                    81,042      81,038
cov_out_no_cluster                       131,072      86,531
cov_out_quality_cut                       51,730      38,577
cov_tb_upset_on_write                          8           8
====================================  ==========  ==========

The points hit fewer than ten times in that run were raised afterwards by
``top_cover_control`` and by 30 instead of 24 writes in
``top_cover_upset_write``. ``cov_out_late_slot`` was added for the late output
slot after a relock at phase 13. Each test was run alone in an instrumented
build of the design with the ``m_valid`` terms and kept vote cells (``make
run-top_cover_control COVERAGE=1``, ``make run-top_cover_upset_write
COVERAGE=1``), and both passed. Added to the counts above, every ``top`` point
now has at least ten top-level hits and every other point at least ten hits.
The later instrumented ``.ci/run`` of the whole list described above included
both tests.

====================================  ==========  =================================
Cover point                           Hits        Test
====================================  ==========  =================================
cov_ctl_swap_with_resync                      10  top_cover_control
cov_ctl_swap_executed                         12  top_cover_control
cov_ctl_unarmed_swap                          10  top_cover_control
cov_ctl_bank_write_refused                    20  top_cover_control
cov_ctl_relock                                27  top_cover_control
cov_ctl_missing_strobe                        10  top_cover_control
cov_ctl_bad_fast_command                      10  top_cover_control
cov_out_late_slot                             11  top_cover_control
cov_tb_upset_on_write                         10  top_cover_upset_write
====================================  ==========  =================================

``top_cover_control`` executes eleven swaps, and the twelfth hit of
``cov_ctl_swap_executed`` came from the first clock edge of the run. The tests
start from random register values, and in that edge the swap event register
of aa_wts_swap still held a power-up value that voted to one, before any reset
tree had reached it. No swap executed there, the active bank did not change,
and ``CNT_SWAP`` does not count before the first lock. The cover points bound
to aa_ctl and aa_out now count only after the first full reset and outside
reset, with the reset taken from the bench's view of ``rst``, as the checkers
do. The counts in the tables above were taken before
this change and have not been measured again.

``cov_out_late_slot`` had no reset term when it counted 11. ``top_cover_control``
relocks exactly ten times at phase 13, and a relock at another phase does not
set the late-slot flag, so the eleventh hit was a cycle before the first reset,
in which the phase, lock and late-slot copies hold power-up values and their
vote can raise ``m_valid`` at any phase. The test now counts the ``m_valid``
pulses away from phase 0 itself, those before the first full reset apart, and
fails unless the others equal its relocks at phase 13.

Cost
^^^^

Instrumentation costs little at run time but much in the top-level build.
Verilator registers every coverage point of every instance in one generated
setup function, and gcc took about 21
minutes to optimize the object that holds it, against about 2.5 minutes for
the same object of a plain build. Instrumented builds therefore build their
one-time setup code without optimization, while the simulation code keeps
``-O2``. The instrumented figures below were measured before that change. A
later instrumented build with the setup code unoptimized compiled its two
setup objects in 23 s and 54 s and took 37 minutes in all, while the machine
carried a load average of about 25 against about 12 during the first build.

The top-level bench compiles all its simulation code at ``-O2`` (see CI
time), while the unit benches compile at ``-O1`` (``UNIT_BUILD_FLAGS``),
because their time goes into the build. One 2.5 MB file of the instrumented top-level bench took 50 s of CPU
time at ``-O1`` against 85 s at ``-O2``, and a whole instrumented top-level
build at ``-O1`` (``make top-build COVERAGE=1 JOBS=2``, scan reused) took
1,290 s of CPU time and 22 minutes at a load average of 15 to 20. The aa_exp
bench ran its sweep in the same time at both levels (2.2 s of CPU time on
average over two runs each), but with that ``-O1`` build ``top_bc0_header`` and
``top_link_errors`` took 39 s and 41 s of CPU time at a load average of 18,
against 21.5 s and 25.8 s measured earlier at ``-O2`` on an older revision. The
two levels were not compared on the same revision, so the saving in the build
was not taken.

The top-level build now splits the generated code (``TOP_SPLIT`` in
``dv/top/top.mk``) into files of about 10,000 statements and functions of about
2,000, and compiles every file on its own (``--output-groups 0``). Before,
Verilator concatenated the files into one compile unit per build job, so with
``JOBS=2`` the simulation code went into two units of about 41 MB each (28
and 25 files), each compiled by one job at ``-O2``. With the split, the
instrumented build of ``make top-build COVERAGE=1 JOBS=2`` generates 103
simulation files of 82 MB in all and 40 setup files of 15 MB, the coverage
setup function is cut into pieces of about 4,000 lines, and the file count no
longer depends on the job count, so ccache can reuse every file that an RTL
change leaves alone. Plain builds now also compile the setup code at ``-O0``
(``OPT_SLOW``) and keep ``-O2`` for the simulation code and the Verilator
runtime, as instrumented builds did already. With the ccache settings of
``make ci``, a split simulation file and a setup file of the instrumented build,
compiled a second time after their objects were deleted, were both direct
ccache hits, so ccache still applies with the precompiled headers.

Verilator cannot split a coroutine, the function of a testbench process, nor
its largest scheduling function (29,414 lines, 2.5 MB). Since the shared tasks
are called instead of inlined (see CI time), the largest coroutine is the
0.9 MB tally process of the position tests and the largest test process
0.5 MB, against 9.2 MB and 130,808 lines for ``top_reset_release_pair``
before. The largest compile job, a 1.6 MB file of the design's combinational
logic, took about 60 s of CPU time and 1.7 GB.

Only the RTL is instrumented. The setup function of the instrumented top-level
build registers 5,758 points: 2,533 line and 3,198 branch points, all of them in
``rtl/``, and the 27 cover points. The testbench, the bound checkers and the
cover modules carry no line or branch point, because ``dv/coverage/coverage.vlt``
turns line coverage off for ``dv/``, and the model is C code that Verilator
does not instrument. The extra build time is therefore spent on the RTL's own
points, and narrowing the options further would drop RTL points. Two
instrumented top-level builds (``make top-build COVERAGE=1 JOBS=2``, scan not
included) in a shared slot took 1,305 s at a load average of 7 to 12 and
1,860 s at about 11, each with a peak of 2.5 GB.

==========================================  ==========  ============
Measurement (``JOBS=2``, loaded machine)    Plain       Instrumented
==========================================  ==========  ============
top-level build, scan included              17 min      49 min
``top_link_errors``, CPU time               20.2 s      25.8 s
``top_bc0_header``, CPU time                17.8 s      21.5 s
``top_link_delay``, CPU time                38.8 s      42.2 s
==========================================  ==========  ============

The plain build had the same flags and started in the same minute as the
instrumented one. The plain run times come from a plain build whose RTL
differs only by a synthesis attribute. The whole instrumented run took 3,963 s, of which the
top-level build took 2,914 s and the ten unit benches 1,176 s together.
``top_accuracy`` took 596 s when run alone. Inside ``make ci``, which builds
with ``JOBS=4`` on an otherwise idle machine, the instrumented top-level build
took 706 s.

CI time
^^^^^^^

The budget of ``make ci`` is 30 minutes on 8 cores and 150 core-minutes of
CPU time (user plus system of every process), and the tree aims at 25 minutes
and 125 core-minutes, to leave room for later features. The instrumented top-level
build and the top-level tests take most of it. Three choices keep
them small, and none of them leaves a test, a cover point or a target
measurement out of CI:

* Each test runs as a process of its own that waits for ``test_ready``, and
  the tasks that several tests call (the I2C transfers down to each bit, the
  error report, bank loading, crossing queues and waits, counter reads and the
  helpers that the tests of one file share) carry
  ``/*verilator no_inline_task*/``. Each is one function or coroutine that the
  test processes call, so a new test adds only its own body to the build.
  Verilator used to inline every call into the test's process: the 72 test
  processes held 124 MB of the 201 MB of generated simulation code, and
  ``dv/top/objects.mak`` compiled them at ``-O1``. Now they hold 5.7 MB of
  61 MB, everything compiles at ``-O2`` and ``objects.mak`` is gone. Verilator
  5.052 refuses a ``no_inline`` rule for a task in a control file
  ("Unsupported: no_inline for tasks"), so the marks sit in the tasks, and
  ``aa_tb.sv`` waives ``IMPURE``, which Verilator reports for a called task
  that uses the bench's variables. A task that forces or releases a design
  signal stays inlined, because in a function of its own Verilator stops on
  the forced register (``BLKANDNBLK``); the bank backdoor's forces run in one
  process of their own (``aa_tb_banks.svh``). Measured from an empty
  ``build/top`` with ``CCACHE_DISABLE=1 /usr/bin/time make top-build
  COVERAGE=1 JOBS=2 TOP_JOBS=2``, scan included, on a machine loaded by a full
  test run (load average 21): 1,250 s of CPU time and 18.5 minutes, of which
  the Verilator step took 70 s. The tree before took 4,336 s
  (``TOP_JOBS=8``, load average 12 to 20) and its Verilator step 266 s. The
  plain build (``make top-build JOBS=2 TOP_JOBS=2``, scan reused) took
  1,030 s. Twelve tests run on the instrumented build (``top_showers``,
  ``top_random``, ``top_bank_i2c``, ``top_swaps``, ``top_crc_reset``,
  ``top_pos_random``, ``top_reset_ports``, ``top_bringup_no_strobe``,
  ``top_campaign``, ``top_upset_flops``, ``top_exp_clamp``, ``top_link_delay``)
  passed with the logs of the tree before apart from timing lines, and each
  reached the same coverage points (``dv/scripts/cover_compare.py``). In six of
  them nine or ten points of the control block's combinational logic count
  6,724 more evaluations, two for each constant of the two banks that the
  backdoor process writes. A run executes about 1.7 % more instructions
  (cachegrind: ``top_empty`` 7.12 against 7.00 billion, ``top_showers`` 10.70
  against 10.53 billion). Verilator's force bookkeeping of the store's write
  port, whose readers Verilator now groups differently, takes more than the
  whole difference.
  The CPU times of the same runs on the loaded machine scattered by up to 40 %
  either way and cannot show a difference that small.
* The clock falls 1 ps after it rises, and the stimulus process runs the
  swap check, the scoreboard and the bank reader check itself (see Time
  points in a cycle), so most tests have two time points per cycle instead
  of four.
* The campaign loop looks at its phase with the port watches at 3 ps, which
  leaves it one time point fewer per cycle.

No test is shortened for CI, and ``top_accuracy`` keeps its 100,000
clusters. The table gives the CPU time of each step alone, measured one step
at a time on a shared machine with ``JOBS=2``, before and after these
changes. The build figures come from a private compiler wrapper without
ccache, so that no object came from another build.

=========================================  ========  ========  ==========================================
Step (CPU time, user plus system)          Before    After     Make target
=========================================  ========  ========  ==========================================
upset scan                                 27 s      27 s      first step of ``make top-build``
top-level build, scan excluded             1,330 s   704 s     ``make top-build COVERAGE=1 JOBS=2``
``top_phase_copy_pairs``                   284 s     160 s     ``make run-top_phase_copy_pairs COVERAGE=1``
``top_reset_ports``                        95.4 s    51.9 s    ``make run-top_reset_ports COVERAGE=1``
``top_showers``                            2.07 s    1.62 s    ``make run-top_showers COVERAGE=1``
``top_accuracy``                           317 s     184 s     ``make run-top_accuracy COVERAGE=1``
``top_reset_counters``                     190 s     141 s     ``make run-top_reset_counters COVERAGE=1``
``top_bank_i2c``                           168 s     134 s     ``make run-top_bank_i2c COVERAGE=1``
``top_random``                             73.2 s    45.2 s    ``make run-top_random COVERAGE=1``
``top_campaign``                           37.7 s    27.3 s    ``make run-top_campaign COVERAGE=1``
=========================================  ========  ========  ==========================================

The eight tests in the table took 1,167 s before and 745 s after, and all
42 top-level tests took 2,356 s before and 1,458 s after, each run alone
with ``JOBS=2``. All 42 passed on the final build. Their logs equal those of
the run before, except the name of the accuracy table, one more slot or bank
reader cycle checked in ``top_reset_counters``, ``top_reset_ports`` and
``top_relock_bank``, where a test raises ``rst`` itself, and
``top_swap_check_faults``, which reports two of its planted faults one cycle
later. Each of the 41 tests run through its make target's options reached
the same set of coverage points as before, compared data file by data file
(``top_showers`` was timed by hand without that comparison). ``make
coverage`` itself was not run, and neither was the
whole ``.ci/run``. Scaled from the last run on an idle machine (57
core-minutes for the build and about 94 for the top-level tests), the changes
predict about 31 core-minutes for the build and 58 for the top-level tests,
or about 149 core-minutes for the whole run, within the budget but without
the margin that it should have.

The whole ``.ci/run`` was then measured on a clean clone of the final tree on
an otherwise idle 8-core machine: 11 min 21 s wall and 78 core-minutes (checks
408 s, tests 3,545 s with a top-level build of 928 s, mutants 736 s of CPU
time), far below the scaled figure. The scaling took the last idle run's
figures, which were 2.1 to 2.9 times the per-step figures above, and the
cause of that difference was not found.

Design review cases
-------------------

The design review document lists every case found against the architecture,
in the RTL and by the upset campaign, each with the test or run that covers
it. That table is the one list of these cases.

Targets
-------

==================================================  ==================  ==========================
Target                                              Test                Make target
==================================================  ==================  ==========================
2 LSB on 99 % of 100,000 clusters                   top_accuracy        ``make run-top_accuracy``
aa_exp error at most 2^-14 over all 16-bit inputs   exp                 ``make run-exp``
three clusters every crossing, no drops             top_full_occupancy  ``make run-top_full_occupancy``
no corrupted word over 200,000 crossings            top_campaign        ``make campaign``
fixed latency of ten crossings                      every test          ``make top``
==================================================  ==================  ==========================

The README gives the measured results, each with the make target that
measured it, and the implementation document gives them in full (Aachen-MLP
implementation, Measured results).

Status
------

Every test runs with ``+verilator+seed+7`` (``VSIM_RUN`` in the Makefile).
The full list and its pass or fail state is the output of ``make test``, and
tests that run and fail are listed with their reason in
``dv/known_failing.txt``. The README gives the measured results of the last
recorded runs, each with its make target and the tree it ran on.

The known weaknesses of the tests are listed in Aachen-MLP known issues.

``make campaign`` and ``make upset-sweep`` passed on the release RTL
(af5a293) and on the RTL with the CRC readback, with the testbench of commit
6f25866 (before the merge of the CRC upset tests), run from one top-level
build as ``dv/scripts/campaign.sh`` and the two sweep parts of ``make
upset-sweep``. On that tree the campaign ran 200,000 crossings with 0
corrupted words and counted 197,496 corrections, and the sweep made 105,593
flips over 136,206 crossings with 0 corrupted words. Their runs on f7ec903 are
given under Position head.

The swap check was run on the RTL before the final merge, with the bank
change allowed anywhere in the fourteen cycles after the strobe, in
``top_cover_control``, ``top_swaps``, ``top_bank_i2c``, ``top_relock_bank``,
``top_campaign`` and ``top_swap_check_faults``. Every armed swap executed
exactly once (11 of 11, 5 of 5, 2 of 2, 13 of 13 with relocks at every
phase, and 1 of 1), with one bank change, one swap event and one
count, its count visible three cycles after the strobe, and no unarmed
command changed anything. The self-test reported each of its three planted
faults. ``top_cover_control`` saw no swap event from the first edge to the
end of reset. A write judged in cycles 0, 1, 70 and 139 after the strobe was
refused there, and in cycles 140, 141 and 142 taken. The model of that run
refused the byte of cycle 140, which the specification now places after the
window.

On the final RTL, with the bank change required at the end of cycle 1,
``top_swap_window_first``, ``top_swap_window_middle`` and
``top_swap_window_after`` passed (40.6 s, 43.5 s and 34.3 s of CPU time),
``top_swap_window_last`` failed and was then listed as a known failure (it
has passed since and is off the list), and ``top_swap_check_faults``
passed (8.3 s) with each planted fault reported. In these runs the swap
check counted one swap event at power-up, before the first edge, and none
after it.

``top_torn_swap`` and ``top_torn_window`` were run on the default build
(``make run-top_torn_swap``, ``make run-top_torn_window``) with the model of
the bank order rule, once with the RTL of caecaa4 and once with that of
ae63a8c, the bench and the model being the same. On caecaa4 both passed
(33 s and 32 s of CPU time, about 74,000 cycles each): both bytes of the torn
constant were refused, ``CNT_REFUSED`` read 2, ``STATUS`` 0x4D, ``B1[4]``
read 0x0000 and ``GAIN[33]`` 0x800, and the whole writes were taken and read
back as 0x3C14 and 0x53C. On ae63a8c both failed with seven errors each: the
high byte was acknowledged (the model refused it), ``B1[4]`` read 0x3C4E and
``GAIN[33]`` 0x5A5, and ``CNT_REFUSED`` read 1 against the model's 2. The
whole writes and every output word matched on both trees.
``top_swaps``, ``top_crc_spoil``, ``top_crc_masks``, ``top_crc_slip``,
``top_bringup_lock_write`` and ``top_bringup_relock_write`` passed on
caecaa4 with that model. ``top_bank_i2c``, ``top_bank_map_i2c``,
``top_cover_control`` and ``top_swap_window_after`` failed there on output
words and on reads of constants that the bank backdoor had loaded (bank B
``GAIN[0]`` to ``GAIN[15]`` read 0x800 after a backdoor load of random_s2),
with every I2C acknowledge and every read of an I2C-written constant equal to
the model. The four passed on ae63a8c with the same bench and model, so they
do not rely on the old holding rule. The backdoor of ``aa_wts_backdoor.sv``
commits a constant by forcing the store's write port, and on caecaa4 the
multi-byte constants that it loads keep their old values. The builds
``AA_NO_EXP`` and ``AA_NO_SHAPE`` were not run.

``top_torn_prelock`` and ``top_torn_spike`` were run on the default build with
the RTL of 8e60e3e (``make run-top_torn_prelock``, ``make run-top_torn_spike``)
and passed, in 39 s and 36 s of CPU time (74,089 and 67,434 cycles). Before
the lock the high byte of bank B ``GAIN[0]`` was refused, ``CNT_REFUSED`` read
1 and ``STATUS`` 0x40, and after the arm and the disarm ``GAIN[0]`` and
``GAIN[1]`` read back 0x5A7 and 0x3E1. Four crossings were compared after the
lock. In ``top_torn_spike`` the target pulled SDA in the R/W bit of the next
device address, did not acknowledge the address, and ``B1[2]`` read 0x2C96.
The repeated high byte was refused, ``CNT_REFUSED`` read 1 and ``STATUS``
0x45, and the whole write read back 0x7196. Every acknowledge, read byte and
output word matched the model. With the bus-free setting of the bus
controller in place, ``top_torn_swap`` and ``top_torn_window`` passed again
(40 s and 35 s). No other test was run with it, and the builds ``AA_NO_EXP``
and ``AA_NO_SHAPE`` were not run.

``top_campaign_valid`` drew 2,000 pairs in nine rounds of its 232 bins on
the RTL before the final merge: 240, 240, 241, 50, 17, 243, 243, 240, 244
and 242 pairs for glitch points 0 to 9, 8 or 9 in every bin. It sent no
corrupted word and no ``m_valid`` outside its slot, but the phase-copy
repair assertion of the aa_ctl checker fired once, on upsets of phase copies
1 and 2 in phase 13 and phase 0 of the next crossing. The pairing then kept
the upsets of consecutive crossings at least two cycles apart. On the final
RTL (``make run-top_campaign_valid``, 84.6 s of CPU time) it drew 2,000
pairs in nine rounds: 241, 239, 238, 52, 17, 240, 244, 244, 242 and 243 for
glitch points 0 to 9, at least 8 in every bin, with no corrupted word, no
``m_valid`` outside its slot and no failed assertion. The spacing has since
been removed, because the checker now judges each phase copy on its own.
Every swap test and ``top_campaign_valid`` without the spacing are in the test
list of the CI run of f7ec903, which passed all 93 tests.

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs of ``dv/formal`` in ``build/formal``,
three at a time unless ``FORMAL_PARALLEL`` says otherwise, and prints one line
per job with its engine, its depth or ``unbounded``, its result and its
wall-clock time. Each job has a time-out of 1,200 seconds (``FORMAL_LIMIT``),
and the target fails unless every job passes: a failed, unknown, timed-out or
broken proof fails it. A proof harness instantiates the unit, drives its inputs
freely, models its neighbours only as far as this specification promises, and
states each property as an immediate assertion against a reference written in
the harness. Upsets are modelled by the proof script, which rewires the copies
of aa_tmr_reg so that the harness sees each copy as its register output
exclusive-ORed with a free flip input. The RTL has no port or hook for this.

A bounded proof states its depth. Where a harness runs one crossing from reset,
the depth covers the whole crossing, every input is free outside the window in
which the specification promises it, and the unit carries nothing from one
crossing to the next that the harness leaves out.

=========================================================================  ============  ============  =================  ======  ============
Property                                                                   Unit          Engine        Depth              Result  Time
=========================================================================  ============  ============  =================  ======  ============
single upset outvoted at once, copy repaired in one cycle, counted once    aa_tmr_reg    abc pdr       unbounded          pass    1 s, 1 s
no cell in two clusters, seed owns its cell, empty slots own nothing       aa_clus       smtbmc yices  bounded, depth 11  pass    21 s
cluster sums plus unclustered energy equal the total, seed ring sums       aa_clus       smtbmc yices  bounded, depth 11  pass    47 s
ring 1 and ring 2 sums equal the energy of their labelled cells            aa_clus       smtbmc yices  bounded, depth 11  pass    210 s, 129 s
header, order, kept clusters first, none lost or doubled, U, V, events     aa_out        smtbmc yices  bounded, depth 40  pass    11 s (**)
every reader uses its crossing's bank, swap at its crossing, blocking      aa_wts_swap   abc pdr       unbounded          pass    10 s
slot 140 cycles after the strobe, flush of nine slots, words against fill  aa_ctl_phase  abc pdr       unbounded          pass    464 s (*)
=========================================================================  ============  ============  =================  ======  ============

The times are wall-clock times of one ``make formal`` run with two jobs at a
time (``FORMAL_PARALLEL=2``), on a machine shared with a synthesis run, the
upset campaign and the mutant table, which took 7 minutes 44 seconds in all. An
earlier run with three jobs at a time at a load average of about 24 took
17 minutes 37 seconds, and its crossing slot proof took 1,056 seconds of its
time-out. The aa_tmr_reg times are for one
write enable and for one enable per bit, and the ring times are for ring 1 and
ring 2.

(*) The crossing slot proof now runs ABC's signal correspondence (``scorr``)
before PDR (engine ``abc scorr; pdr``). Because the harness injects no upsets,
the three copies of every register of aa_ctl_phase and aa_out are equal from
reset, and ``scorr`` merges them after proving so by induction. This is sound
for the safety properties proved here, and the property set is unchanged: all
17 assertions were proved. Run alone at a load average of about 33, the job took
509 s wall-clock and 170 s CPU time, against 846 s and 542 s with plain PDR in
the same hour at a load average of about 20. After the later changes to
aa_ctl_phase and aa_out it passed in 475 s wall-clock and 157 s CPU time at a
load average of about 20. With the position ports and the corrected centroid
in aa_out it passed in 580 s wall-clock and 165 s CPU time, run on its own at a
load average of about 17. With ``scorr`` the job still found
a planted fault in a copy of aa_ctl_phase (``fill_done`` asserted one crossing
early).

(**) The aa_out row is the job run on its own after U and V, ``POS_SAT`` and the
position count were added to the harness, with the command line of
``make formal``. In copies of aa_out with a planted fault it failed on each of
four: a negative sum not held at 0, pair 7 of the counts taken from
``EXP_CLAMP``, ``POS_SAT`` left out of ``LAYER_SAT``, and the low three bits of
dv dropped before the carry into V.

What each job drives and checks:

* aa_tmr_reg is proved at three bits, with one write enable for the whole
  register and with one per bit. At most one copy is upset per cycle, by a flip
  of any of its bits or a pulse on its own reset tree, and no flip falls into
  the cycle after a reset pulse, because that copy is still wrong then. The
  voted output must equal a reference register in every cycle, at most one
  copy may differ from it and only in the cycle after its upset, and
  ``mismatch`` must be high exactly two cycles after every cycle in which the
  copies disagree (the two register levels of the copy comparison), so each
  disagreeing cycle is counted once. A pulse on reset tree 0 empties the
  comparison stages, so the reference drops the disagreements of its own
  cycle and the one before. The harness starts from any register state and
  asserts all three trees for two cycles only, as the shortest legal reset
  does. A copy of the comparison tree without its reset fails the proof.
* aa_clus gets the seeds as aa_seed sends them: valid slots first, distinct
  cells. Seeds, energies, saturation bits, link-error bits and the neighbor
  table hold their value through the neighbor table window (cycles 28 to 41)
  and are free before it. The ownership job uses the full grid of 48 cells
  and a free table. It proves that no cell belongs to two clusters, that a
  valid slot owns its seed in ring 0 and that an empty slot owns nothing.
* The sum jobs of aa_clus run on a reduced grid of twelve cells (0, 7, 8, 15,
  16, 23, 24, 31, 32, 39, 40 and 47, the first and last cell of every run of
  eight that the unit adds in one group). Only these cells carry energy, seeds
  and neighbor table entries. Their energies are full 18-bit values, and the
  crossing total is the sum of the cell energies as aa_cal sends it. The
  ``balance`` job proves that the cluster sums plus the unclustered energy equal
  the crossing total, that every cluster sum is the sum of its three ring sums
  and that the ring 0 sum is the energy of the seed cell. The ``ring1`` and
  ``ring2`` jobs prove that every ring 1 and ring 2 sum is exactly the energy of
  the cells with that ring label. That the unclustered energy is exactly the
  energy of the cells in no cluster is not an assertion of its own, because the
  solver did not finish it within four minutes even on four cells. It follows from
  the proved sums, the disjoint ownership of the ``owner`` job and the total. On
  the full grid of 48 cells the ring sums did not finish within three minutes, so
  the exact sums are proved on the reduced grid only, and the aa_clus checker
  checks them on every crossing of the top-level tests.
* aa_out runs crossing *n* from reset at cycle 115 to cycle 153. The cluster
  results, sideband, quality threshold, bank and fill state hold the crossing's
  values only inside their windows of the internal schedule and are free
  everywhere else. The harness holds the aa_exp results of cluster *c* from
  cycle 117 + 4c through 129 + 4c, one cycle less than the schedule gives,
  because aa_out takes all three at the end of cycle 129. A shorter window
  leaves one more cycle free, so the proof also holds for the full window.
  The proof compares the whole header with one formed from the field tables,
  and words 1 to 3 with a reference order in which a kept cluster
  goes behind every kept cluster of higher energy and behind those of equal
  energy and lower rank. It also checks on their own that the kept clusters come
  first, that no kept cluster is lost or duplicated, that energies never rise
  along the words, that an incomplete fill sends four zero words, and that the
  words are held with ``m_valid`` low through cycle 153. du and dv share the
  windows of the other aa_exp results. The expected U and V count the cell
  edges 8k (k = 1 to 63) at or below ubar + du, which is the specification's
  rule written without a shift or a clamp, and ``POS_SAT`` of a valid cluster
  raises ``LAYER_SAT``. The proof also compares ``out_evt_valid``, the crossing
  events and all eight cluster counts of ``out_evt_clusters`` with counts
  formed from the flags, valid bits and quality cut. All three phase copies
  carry the same phase, the lock copies are held set and the late-slot copies
  clear, so the relock at old phase 13 is left to the crossing slot proof.
* The bank history is proved on aa_wts_swap with the phase as aa_ctl drives it:
  the lock and relocks may move the phase to 1 in any cycle, a swap command
  comes in the cycle after a taken strobe, and arm and disarm writes come at any
  cycle but never together. Every reader must carry the bank of the crossing
  that its window serves, for every crossing started at or after the last lock
  or relock. Readers that serve a crossing started before a relock are not
  checked, because that crossing is flushed. The armed state and active bank
  must follow a reference in which the command sees the armed state before a
  write in the same cycle, and bank writes must be blocked while a swap is
  armed and while a crossing in flight still reads the inactive bank.
* The crossing slot is proved on aa_ctl_phase together with aa_out, which
  decodes its output enables and each copy of ``m_valid`` from the phase, lock
  and late-slot copies of aa_ctl_phase. Strobes, fast-command words,
  ``BC0_PRESET``, ``ORBIT_LAST``, the cluster results, the sideband, the quality
  threshold and the bank are free in every cycle, and hardware reset acts only at
  the start. No other register reaches the phase, the fill counter or the
  output slot decode. The proof checks that the phase follows a reference that
  examines each strobe as the specification does, that ``m_valid`` is high
  exactly in the cycle after phase 13, that a crossing taken at a strobe leaves
  exactly 140 cycles later with its header valid unless a relock came in
  between, that the nine slots after a lock or relock carry four zero words
  with ``m_valid`` high and the tenth is sent, that every slot is valid exactly
  when the fill was complete, so the slot of a relock at old phase 13 is sent
  as before, that a resync at phase 0 flushes nothing, and that ``m_data``
  changes only with ``m_valid`` and is zero until the lock.

Upsets are injected in the aa_tmr_reg proof only. The other harnesses run
without upsets and with hardware reset at the start only.

Every property is also a concurrent assertion in a checker bound into the
top-level build, so every top-level test runs it:

=========================================================================  ===============================
Property                                                                   Checker
=========================================================================  ===============================
vote, every copy load, one event two cycles after each disagreement        ``dv/bind/aa_tmr_reg_prop.sv``
ownership, balance, sums against the ring labels                           ``dv/bind/aa_clus_prop.sv``
header, reference order, kept clusters first, none lost or doubled, U, V   ``dv/bind/aa_out_prop.sv``
bank of every reader since the last relock, swap, write blocking            ``dv/bind/aa_wts_swap_prop.sv``
phase, slot 140 cycles after the strobe, flush, fill, held words           ``dv/bind/aa_top_prop.sv``
=========================================================================  ===============================

The aa_ctl checker follows the fault model for the phase copies and judges
each copy against the vote on its own. A copy that differs from the vote at a
clock edge must agree with it at the next edge, unless the cycle between the
two edges begins a crossing, because that crossing may hold an upset of its
own. Another copy may differ in that next cycle, because its upset is a fault
of its own, and the vote check still allows only one wrong copy at a time. A
cycle begins a crossing at phase 0 of a locked grid and at a strobe that locks
or relocks the phase, which the checker decides from ``s_strobe`` and
``s_fcmd`` itself. A copy that is not repaired therefore still fails the
checker, one cycle later where the next cycle begins a crossing. The aa_ctl
bench flips each phase copy at phase 13 and again at phase 0 of the next
crossing, and then every ordered pair of two different copies in consecutive
cycles, at phases 13 and 0 and at phases 6 and 7. ``top_phase_copy_boundary``
and ``top_phase_copy_pairs`` do the same with the campaign's injector at the
top level, once in every crossing of a run of 40 crossings, the second test
once for each pair and position. With the former rule, which required every
copy to agree one cycle after any disagreement, the aa_ctl bench passed the six
pairs at phases 13 and 0 and failed at the first pair inside a crossing
(copies 0 and 1 at phases 6 and 7).

The aa_ctl checker also asserts that the bit counter of the I2C target is
exactly at the acknowledge slot at every SCL rise that the filter passes while
the counter is past the eighth data bit (``a_i2c_ack_slot``). The SCL-rise
decode takes every such rise as the acknowledge, through a plain ``else``, so
a counter that reached the slot after it would go unnoticed there. The aa_ctl
bench (``make run-ctl``) and the top-level tests ``top_bank_i2c``,
``top_relock_bank``, ``top_counters`` and ``top_mask_tp`` were run with it,
on the testbench with the bus-free time of the I2C target section, and all
passed without it firing.

The aa_ctl and aa_out checkers and the control and output cover points take the
reset from the bench and not from the reset trees, whose synchronizers start at
random values. The top-level bench models the six two-flop chains of the reset
synchronizers from its own ``rst``, sets a synchronizer while both its chains
are set and takes the majority of the three, so its reset follows ``rst`` two
edges late, as the trees do. A test that makes a chain resolve an edge late,
or that flips chain stages so that the trees change, tells that model as well.
The aa_ctl bench passes ``rst`` on as it is,
because it drives the trees directly. The checkers start after the first two cycles of that reset,
the shortest legal reset, and are never turned off by a reset after that. Each
fails the run at its end if it saw no such reset. From then on the aa_ctl
checker also asserts that the vote of the three trees equals the bench's reset
(``a_reset_trees``). A bench turns the assertions of one checker off and on
through that checker's own enable in ``aa_chk_pkg`` (``ctl_chk_on`` and
``out_chk_on``), because Verilator 5.052 ignores the scope of ``$assertoff``.
The aa_ctl bench turns off only the aa_out checker, during its control-upset
and staging-glitch cases, so the aa_ctl checker stays on in every case.

The aa_clus and aa_out checkers disable themselves after a phase jump for as
long as crossings that started before it are in flight, because the
specification flushes those crossings. The bank checker instead checks every
reader whose crossing started after the last phase jump, as the proof does.
The crossing slot checker works from the ports of aa_top and the bench's reset,
so a synchronizer upset does not reach it either. The aa_clus checker takes the crossing total as the sum of the cell energies, as aa_cal
sends it, so a bench that drives another total fails it.

The checkers as listed were run in one top-level build with the tests
``top_strobe``, ``top_swaps``, ``top_resets``, ``top_showers``,
``top_glitch_pack``, ``top_glitch_enable``, ``top_bank_i2c``,
``top_counters``, ``top_glitch_valid``, ``top_upset_flops``,
``top_relock_bank`` and ``top_campaign``. None of them fired. The first eight
tests passed. The last four failed for their listed reasons, on other checkers,
the scoreboard or the upset counts. ``top_upset_flops`` flipped each of the 644
control registers of the upset scan once, and ``top_campaign`` ran 3,000
crossings with one upset and one glitch each. ``top_relock_bank`` relocks from
every old phase, so the bank and slot checkers saw every relock case there.
After the merge of the per-copy phase vote in aa_out, ``top_relock_bank`` was
run again on a new build and passed with no checker firing.

Register property checker
^^^^^^^^^^^^^^^^^^^^^^^^^

The aa_tmr_reg checker must hold for every upset pattern that the fault model
allows, which includes two upsets in consecutive cycles across a crossing
boundary. It therefore keeps no running balance of owed events. Instead it
takes each copy, the first comparison stage and ``mismatch`` one picosecond
after every edge. The difference to the value seen at the next edge is the
upset that the testbench put there, because every injection of the testbench
lands later in the cycle. Note that an injection in the first picosecond of a
cycle would be taken for the loaded value and fail ``p_repair``.

============  ===============================================================================
Property      Rule, checked in every cycle from the first full reset on
============  ===============================================================================
p_vote        where two copies agree, the voted output equals them
p_repair      every copy loads its own vote, the written bits or, while its reset tree is
              asserted, the reset value
p_agree       the loaded copies agree, unless one reset tree acted alone in the cycle before
p_counted     ``mismatch`` equals the disagreement of the copies two cycles earlier
p_cleared     both comparison stages are empty in the cycle after reset tree 0 was asserted
============  ===============================================================================

``p_counted`` has three exceptions, all from the specification. A
disagreement in a cycle with a write may go uncounted. A disagreement followed
within two cycles by a reset of tree 0, which clears the comparison stages,
must go uncounted. An upset of the first comparison stage in the cycle before,
or of the ``mismatch`` stage in the same cycle, may add or drop the one event
it carries, and ``p_cleared`` excuses an upset of a stage in the cycle after
the reset in the same way. The checker excuses the comparison path only when it has seen that
stage change inside a cycle. An extra event without such an upset therefore
always fails, and so does a missed one outside a write or a reset. Because
every rule compares one cycle with the one before, a miss fires once and the
checker goes on checking.

``make run-tmr_prop`` (the unit test ``tmr_prop``) drives aa_tmr_reg with
three bits, once with one write enable and once with one per bit, and the
checker bound. It upsets the cell in pairs one, two and three cycles apart: a
copy followed by another copy, by the same copy and bit, by a pulse on reset
tree 1, by a pulse on reset tree 0 (which also clears the comparison stages)
and by either comparison stage, a reset tree pulse followed by a
comparison stage, another tree or the same copy, a comparison stage followed by
a copy, and a copy upset in a cycle with a write. No other copy is upset in the
cycle after a tree pulse, because two copies would then be wrong. The bench
also checks the voted value after every pair, that the checker is armed and
that events were raised.

The checker was run in one top-level build, on the RTL before the per-copy
``m_valid`` decode of aa_out, with ``top_campaign`` (3,000 crossings with
1,732 copy upsets and 1,238 upsets of the disagreement path), ``top_upset_flops``
(5,109 flips), ``top_resets``, ``top_campaign_vote``, ``top_cover_upset_write``,
``top_relock_bank``, ``top_swaps``, ``top_counters`` and ``top_strobe``. All
nine passed and the checker never fired. The reset exception of ``p_counted``
was added after these runs. It can only pass more cycles, so the runs were not
repeated for it.

``make tmr_prop-faults`` runs the same bench on copies of the cell with three
deliberate test bugs and fails unless each is caught by its property:

=============  ==========================================================  ===========
File           Deliberate test bug                                         Caught by
=============  ==========================================================  ===========
aa_tmr_copy.v  a copy refreshes from itself instead of its vote            p_repair
aa_tmr_reg.v   the comparison leaves out copy 2                            p_counted
aa_tmr_reg.v   the output is copy 0 instead of the vote                    p_vote
=============  ==========================================================  ===========

Sign-off runs
-------------

Synthesis, layout and the gate-level checks run outside CI. The figures below
come from their runs on the release tree, unless a paragraph says otherwise.

Synthesis
^^^^^^^^^

``make synth`` synthesizes the full-size design for ASAP7 through the OpenROAD
flow with every unit kept as a module, so nothing is optimized across unit
boundaries. It reports the cells, flops and area of each unit, counts the
copies of every protected register (the phase, lock and late-slot copies
included) and checks that every kept voter stays a cell of its own. Its timing
step (``make synth-report``) then buffers every net by gain, times the design
at the slow corner and checks the reset synchronizers. ``make synth-count``
gives the unit table and the copy count of an existing result without timing.
The copy count's failure cases were tried on a small design only.

The timing is taken before placement. Wire load is not modelled and the clock
is ideal, so placement will use part of the slack. Every pin delay is set to
30 percent of the cycle at the latest and 5 percent at the earliest. The main
figures are taken with the three reset trees unbuffered and leave the reset
paths out. The tree drivers are then the three nets over the capacitance limit
(about 318.8 fF against 184.32 fF), and 1,544 nets are over their slew limit.
A second pass buffers the reset trees and repairs the design again, after
which no net is over a limit and the reset paths are timed, among them the
combinational path that the port gating in reset adds from the reset trees
through a kept vote to ``m_data``, ``m_valid`` and ``i2c_sda_oe``. Every
comparison and OR-tree stage resets from tree 0, so tree 0 carries more load
than trees 1 and 2.

===================================  =====================================================
Figure (timing step)                 Value
===================================  =====================================================
gain-based buffering                 160,732 buffers in 192,126 nets
reset tree buffering, second pass    27,599 more buffers in 89,522 nets
tightest stages                      requantization of layer one and layer two (+287 ps
                                     and +328 ps), whose multiplier select is decoded
                                     from a phase copy in the same cycle, and the
                                     standardization multiply of aa_feat (+477 ps)
===================================  =====================================================

The timing step was not rerun on the release RTL. Its run was stopped after
20 minutes in the first buffering pass, at 6.3 GB, to free memory for the
layouts beside it, so the clock figures are those of the RTL before the last
change of aa_out (the reset gate of ``m_data`` after the data vote and one more
kept voter). The synthesis step and the copy count were rerun on the release
RTL. The release figures come from ``make synth-count`` and
``make synth-report`` on the results of the synthesis step, because that run
stopped at its copy check on a report-script fault (the liberty decompression
notes in the cell statistics), which is fixed.

The cells, flops and area of each unit, with its submodules, are given below
(``make synth``). The sideband delay lines are dissolved into aa_top and count
in its own row. The paths from the aa_feat sideband into these delay lines,
and those from the reset vote and the sideband shift decode of aa_top, lie in
aa_top, which no unit layout holds, so only ``make synth`` times them.

==========================================================  =========  =======  ==========
Unit                                                        Cells      Flops    Area (um2)
==========================================================  =========  =======  ==========
aa_rx                                                       25,418     4,180    3,504.3
aa_cal                                                      61,599     3,446    7,003.6
aa_seed                                                     63,785     4,606    7,566.8
aa_clus                                                     69,447     3,650    8,280.4
aa_feat                                                     133,380    12,043   16,942.7
aa_l1                                                       182,952    9,476    22,128.0
aa_l23                                                      136,205    7,038    16,596.2
aa_exp                                                      13,972     1,717    1,920.0
aa_wts                                                      1,393,534  102,094  140,165.9
aa_out                                                      6,129      889      808.7
aa_ctl                                                      33,364     2,505    3,412.0
aa_top itself (sideband delay lines, reset synchronizers)   1,714      392      300.6
total                                                       2,121,499  152,036  228,629.2
==========================================================  =========  =======  ==========

Layout
^^^^^^

``make pnr`` lays out every unit on its own through the stock OpenROAD flow on
ASAP7, from one config (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraint.sdc``). It runs as many units at once as the free memory
(8 GB each) and the cores (2 each) allow, and ``PNR_UNIT`` picks one. A unit of
at most 40,000 cells in ``make synth`` is laid out whole, and a larger one at
the reduced size of the interface specification (Layout sizes). The detailed
routing of a 25,000 to 35,000-cell unit takes about 7.5 GB and an hour on two
cores. Six merge levels of aa_seed need more than 32 cells, and 36 cells with
3 per beat synthesize to 43,059 cells in the flow's synthesis step, over the
40,000-cell limit. The stages that the reduced aa_feat leaves out would take
its layout past 35,000 cells.

The SDC gives every kind of net between units one latest and one earliest
arrival time, each with its reason. The receiving unit takes it as its input
delay and the driving unit must meet it, so the two sides of a boundary always
add up to one cycle. The earliest arrivals are counted from the clock at a
register of the unit, so that the insertion delay of the clock tree does not
turn them into hold violations at every input. Each is a single
clock-to-output of 20 or 40 ps, so input hold rests on the clock tree of the
receiving unit. The chip pins get a latest arrival of 400 ps at the inputs and
1,000 ps at the outputs. ``wts_blocked`` gets 800 ps, where the other bank
status outputs get 650 ps, because aa_wts closes the flag in the cycle of the
crossing start that it decodes from the voted phase, and that path failed by
73 ps at clock tree synthesis of aa_wts. No false path or
multicycle exception is used.

``make pnr-report`` prints one table from the flow's reports and fails a unit
on a missing report or corner, a stale or unnumbered result, an unparsed line,
an unrouted net, a router DRC violation, or a negative setup or hold slack at
either corner. It also fails a unit laid out from a tree with local changes
(a commit ending in ``-modified``), because such a pass would not show that a
committed tree was laid out.

The layouts of the final RTL ran through ``make pnr``, two at a time with
three cores each, beside one CI run and the unit synthesis of the gate-level
checks, one of which reached 3.5 GB.
aa_feat, aa_wts, aa_seed, aa_rx, aa_cal and aa_clus started from commit
bf309da, and aa_l23, aa_exp, aa_l1, aa_ctl and aa_out from commit acd8d5d,
after the changes of aa_exp and of the MAC arrays. The two commits hold the
same RTL, config and SDC for the first six units (the one file of
``rtl/common`` that differs, ``aa_mac_array.v``, is not used by them). Every
unit passes. The times run from the start of synthesis to the final report.

=======  ==========  ========================================  ========  ==================
Unit     Full cells  Size used (cells in the flow's report)    Minutes   Routing peak (GB)
=======  ==========  ========================================  ========  ==================
aa_rx    25,418      whole (22,734)                            48        8.1
aa_cal   61,599      16 cells, 4 links (21,110)                27        5.9
aa_seed  63,785      24 cells, 2 per broadcast beat (26,217)   45        8.1
aa_clus  69,447      8 cells, 2 links (17,672)                 30        5.5
aa_feat  133,380     24 cells, 1 cluster slot, features 0      36        9.4
                     and 6 (34,772)
aa_l1    182,952     4 neurons (27,885)                        30        7.5
aa_l23   136,205     2 layer-two neurons, head of 2 inputs     24        7.6
                     (27,258)
aa_exp   13,972      whole (20,232)                            17        6.0
aa_wts   1,393,534   one word per section, two layer-one       34        8.0
                     weights, one neighbor row (33,753)
aa_out   6,129       whole (5,675)                             6         2.6
aa_ctl   33,364      whole (32,185)                            34        7.8
=======  ==========  ========================================  ========  ==================

The full cell counts come from ``make synth`` on the RTL before the changes of
aa_exp and of the MAC arrays, so those of aa_exp, aa_l1 and aa_l23 are older
than their layouts. Before the MAC-array selects were registered, aa_l23
missed WC setup by 2.1 ps after clock tree synthesis on the input from aa_l1
and on the phase into the head requantization, and aa_l1 met it by 0.07 ps.
Both now pass with more than 200 ps.

The reduced-size defines of aa_feat were checked against its default build.
At their defaults they give the same cell statistics after
``proc; flatten; opt`` in Yosys as before they were added. The flow's
synthesis step of the default aa_feat gave 155,134 cells before and 154,783
after, with the same 12,531 flops and the same submodule counts, so the 351
cells lie in the mapping of the unit's own logic. A formal equivalence check
of the two was started and did not finish, so the default build is shown
unchanged by these counts and the unit benches only.

Gate-level checks
^^^^^^^^^^^^^^^^^

Neither simulator here can hold the whole netlist of ``make synth``. From the
memory per cell measured on unit netlists it needs about 23 GB in Icarus and
60 GB in Verilator. Both checks therefore swap units of the netlist for their
RTL with ``GATE_RTL``. The release runs kept aa_ctl, aa_out, the reset
synchronizers and the logic of aa_top as gates (41,207 of 2,121,499 cells)
and ran the other nine units as RTL.

``make gate-top`` runs ``gate_random`` on that netlist with the ASAP7 cell
models in Verilator, against the C model. It runs with the reset banks,
because a netlist has no bank backdoor and loading a bank over I2C takes
millions of cycles, so every weight and scale is zero. The gate build leaves
out the upset injector, the bound checkers and the cover, reset and swap
tests, because they name RTL internals. Verilator starts registers at random
values, not X, so only ``make gate-reset`` checks reset from X. It starts the
netlist from X in Icarus, runs it through the shortest reset and checks the
control outputs and registers. It reads ID, REVISION, CTRL and ``STATUS``
(0x00) over I2C before the first strobe, because the target answers from the
end of reset, and reads them again after the lock. Its expected values
(register defaults, ``STATUS`` before the lock and after lock and fill, the header of an empty crossing) are typed
from the interface specification, because Icarus has no DPI to the C model.
Neither check uses cell timing.

=====================  ===============================================================  ===================
Check                  Result                                                           Make target
=====================  ===============================================================  ===================
``gate_random``        passed on the ``make synth`` netlist of 50d63d5 with every       ``make gate-top``
against the C model    data-path unit as gates in three groups and with aa_ctl, aa_out
in Verilator           and the logic of aa_top as gates: 300 crossings of random,
                       shower and full-occupancy traffic with link errors, BC0,
                       resync and link reset, then ``STATUS`` and all 30 counters
                       read over I2C, 8,927 output slots per run with 0 mismatches
                       (see Gate-level results)
Reset from X in        passed on the same netlist: from X through the shortest reset    ``make gate-reset``
Icarus                 (two high samples), ``m_valid``, ``i2c_sda_oe`` and
                       ``m_data`` known and zero from the first cycle of reset, ID,
                       REVISION, CTRL and ``STATUS`` read before the lock (0x00)
                       and after it (0x05), all 30 counters read back zero, 9,629
                       ``m_valid`` pulses checked after the lock; 150,364 cycles in
                       31 minutes on a loaded machine
=====================  ===============================================================  ===================

Limits of the tests and checkers
--------------------------------

The tests and checkers above leave the gaps below. Each is listed once more,
in one line with its cause, in Aachen-MLP known issues.

Upsets and their counts
^^^^^^^^^^^^^^^^^^^^^^^

The campaign flips control flops only, as the fault model of the interface
specification says (Redundancy and upsets). Data flops that hold a constant
for one beat or one crossing, such as the staged weight rows, the
requantization shifts, the header bank bit and the test-pattern words, are
never flipped. The upset scan also leaves out 286 cells (272 on the release
RTL), all of them loop variables of clocked ``for`` loops, which synthesis
removes.

The campaign's traffic has the same timing in every seed, and only the data
and the kind of bank burst vary. An upset therefore meets an I2C write within
two cycles of its commit on the slow bus only 27 to 37 times per seed.
``top_cover_upset_write`` places that case directly. It upsets 30 neighboring
weights from a random start, because it writes them in one transfer, rather
than 30 weights drawn anywhere in the layer-one array.

``top_upset_flops`` flips 8 random bits of each bank register, about 1,700 of
the 101,176 bank flops, because flipping every bank bit takes
``make upset-sweep`` about 15 minutes. The testbench finds the counter groups,
the active bank, the swap event and the ``CNT_SWAP`` copies by hierarchy name,
so a renamed register shows only as a count mismatch or a swap check failure.

Some upsets are outvoted without a count, and some are counted as data:

* an upset in the first stage of an I2C pin synchronizer is outvoted but not
  counted, because the three copies may resolve a pin edge one cycle apart,
* an upset in a link word, a delay line or the data behind counters 16 to 24
  counts as a link error or changes the count of one crossing, because these
  flops hold data.

An upset of one phase, lock or late-slot copy together with a glitch on the
wire of another copy into aa_out defeats the vote, because these are two
faults in one triplicated register outside the output path.

The register checker (see Register property checker) takes each copy one
picosecond after every edge, and the testbench injects at 900 ps. An injection
in the first picosecond of a cycle would be taken for the loaded value and
fail the checker falsely. The checker also assumes two comparison stages, and
the aa_tmr_reg proof does not use it.

``top_reset_counters`` shows that a reset empties the comparison stages only
through its CTL flip and its event-path flips in the first two stages. Its WTS
and REG events reach the counters while reset is still asserted.

Swap checks
^^^^^^^^^^^

The swap check judges a swap only when the fourteen cycles after its strobe
have passed. A swap still open when a run ends or a reset comes is not judged,
so a missing bank change, event or count in the last fourteen cycles before
either is not reported. The ends of the blocked window are placed to the cycle
only without a relock and with the relocks of ``top_swap_window_relock``, at
phase 9 of crossing *n* + 4 or phase 5 of crossing *n* + 9. Relocks at other
phases and a swap carried by a relock strobe are not placed at the ends of a
window, and other relocks are checked by ``top_relock_bank``, for the bank of
every crossing only.

I2C timing and run length
^^^^^^^^^^^^^^^^^^^^^^^^^

Most tests drive I2C at the shortest timing of the interface specification.
Only ``top_mask_tp`` and ``top_bank_map_i2c`` draw the timing (see Tests), and
the swap window tests and ``top_reset_ports`` cannot run at another timing.
The testbench accepts a read byte with the model's value at either end of the
high SCL before it, as the interface specification allows (I2C target), so it
cannot tell at which cycle of that stretch the design fetched the byte.

Only ``top_torn_spike`` sends a STOP with less than the bus-free time, and it
holds SDA high for 31 cycles after a write only. A STOP that the filter
removes after a read or after a transfer to another device, and a bus-free
time of exactly 32 cycles, are not tested.

A full I2C read of the control space takes about 222,000 cycles. CI therefore
runs ``top_reset_counters`` from seed 7 only, ``FULL=1`` adds seeds 3 and 11,
and the same read makes ``top_reset_ports`` long. ``top_glitch_valid`` spends
most of its length reading counters 16 to 24 and ``CNT_UPSET_CTL`` in ten
transfers, where one transfer could read counters 16 to 24. The campaign-style
tests spend over 95 percent of each run on bank loading, the wait for the I2C
transfer in flight and the counter reads, because every run starts from its
own reset.

A whole bank takes about 18 million cycles over I2C. ``top_bank_i2c`` therefore
writes parts of each bank and fills the rest through the backdoor, and
``top_bank_map_i2c`` writes one constant of every bank section in traffic,
which takes about 2.5 minutes for its 355,000 cycles. The FEAT scales and
shifts and the requantization multipliers and shifts are never written over
I2C at the top level.

No test reads ``CLEAR`` after a write, or the unused control addresses 0x0090
to 0x00FF, 0x0100 to 0x7FFF (0x4000 is only written) and 0xC000 to 0xFFFE.
Read-as-zero is checked only at reset for 0x0000 to 0x007F, at 0x0005 and
0xFFFF in the aa_ctl bench, and at 0x0085 to 0x0087 and 0x008D to 0x008F,
after the CRC registers, in the aa_ctl bench and, up to 0x0087, in the bursts
of ``top_crc_snapshot``.

Data-path corners
^^^^^^^^^^^^^^^^^

``top_quality_alternate`` flips only layer-one saturation, the exp clamp and
the quality cut from crossing to crossing, so FEAT, layer-two, head and output
saturation are not made to alternate. ``top_exp_clamp_round`` puts the head
rounding ties on the clamp edges with a shift of 1 and a multiplier of 1 only.
In the default build no exact tie can reach the output rounding of aa_exp, as
the table generator checks exhaustively, so the tie and *k*-mask branches of
that rounding are exercised only by ``exp_no_exp``.

The clustering bench keeps the crossing total of its last crossing while it
drives random energies after it, so ``a_balance`` holds on that extra crossing
only by the values drawn. ``tb_seed_reduced`` and ``tb_clus_reduced`` repeat
most of ``tb_seed`` and ``tb_clus``, because those benches do not follow the
size defines as ``tb_feat`` does. The reduced benches call the C model on the
crossing padded to 48 cells (see Layout sizes), so a model fault shared by
both sizes is not found, and ``feat_reduced`` runs the layout mask only.

CRC tests
^^^^^^^^^

Commits at the edges around a pass are placed in bank B only, because
``top_crc_spoil`` and the commit cases of the aa_wts bench both write the bank
that is inactive after reset. The bank A side of the spoil logic is reached
only by the random traffic of the aa_wts bench.

The bound from the last byte taken into a bank to its published CRC is
checked by ``top_crc_load_random`` and ``top_crc_load_pm127`` through at most
eight polls of ``CRC_B``, which show that ``FRESH_B`` is set once the bound has
passed but not the edge at which it rose. The publishing edge itself is placed
only by the probes, which take it from the model.

``top_crc_masks`` writes one constant of every kind with the bits above its
width set, not every constant. The mask of every byte is compared with zlib
only by ``make run-crc``, on whole weight sets and outside the design.

``top_crc_double`` flips two copies of one bank bit in two rounds only, and
the walker registers take single upsets only, as the fault model states.
``top_crc_modes`` runs each kind of mode change once, and the mid-pass reset
test four resets, each at a drawn point of a pass.

The functional CRC tests change a bank for their probes through the copies of
the layer-one weight array that the upset scan finds, so a renamed store
register stops every probe with an error.

Coverage evidence
^^^^^^^^^^^^^^^^^

Toggle coverage is not run. The extra hits of ``cov_ctl_swap_executed`` and
``cov_out_late_slot`` (see Coverage results) are explained as power-up values
from the code and the test, not from a log of the hit.

CI time and memory
^^^^^^^^^^^^^^^^^^

The top-level build and the top-level tests set most of the CI time. Verilator
cannot split a coroutine or its scheduling function of 29,414 lines (see Cost),
and every split file loads the 120 MB precompiled header again, about 0.6 s of
CPU time for each of the 163 files. Most cycles have two time points (see CI
time).

The mutant rows wait for the builds of the unit benches in the test run,
because they reuse their objects. Those benches run at nice 5 against nice -5
for the checks, so on a shared machine the mutant step finishes later. The
rows that a bench cannot kill (m04, m37 and m38) run the whole bench, and the
store bench rows whose fault changes the schedule of the design (m02 and m08)
recompile most of it. The memory guard of ``make ci`` reads the free memory
only at the start. With any local change in the tree every mutant baseline
runs in its own copy, because a baseline takes the test run's verdict only on
a clean tree (see Mutant testing, Running). A proof or a mutant row can time
out on a loaded machine, because its wall-clock limit counts the time lost to
load. Before the control bench was compiled once per task, m11 and m34 ran
into the 900-second limit while compiling, at a load average of about 20.
