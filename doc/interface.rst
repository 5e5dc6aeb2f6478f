Aachen-MLP interface specification
===================================

Aachen-MLP is the digital core of a calorimeter trigger concentrator. In every
bunch crossing it takes twelve 32-bit link words carrying 48 compressed cell
energies, calibrates the cells, finds up to three clusters on a hexagonal grid,
computes 24 features per cluster, evaluates a 24-32-16-4 integer network, corrects
the cluster energy through an exponential stage and the cluster centroid
through the network's position outputs, and sends four 32-bit words exactly
ten crossings later. Configuration and control state are held three
times and voted. Slow control is an I2C target, and a fast-command word arrives
with every crossing.

This document is the authority for everything seen at the ports and registers.
The arithmetic of the exponential stage is given in the exponential stage
document (:doc:`exp`), which is part of this specification.

Clock, crossing and latency
---------------------------

The block has one clock domain. The core clock ``clk`` runs at 560 MHz, and a
bunch crossing is fourteen cycles of it. The crossing exists only as the strobe
``s_strobe``, which is high for one cycle per crossing.

Cycles are counted from the strobe of crossing *n*: the strobe cycle is cycle 0.
The phase of a cycle is its cycle number modulo 14. The link words and the
fast-command word are sampled in cycle 0. The four output words of crossing *n*
appear on ``m_data`` in cycle 140 (phase 0 of crossing *n* + 10), ``m_valid`` is
high in cycle 140 only, and the words are held through cycle 153.

Ports of aa_top
^^^^^^^^^^^^^^^

=================  =====  =====  ===========================================================
Port               Dir    Width  Description
=================  =====  =====  ===========================================================
``clk``            in     1      core clock, 560 MHz
``rst``            in     1      hardware reset, active high, may be asynchronous to ``clk``
``s_strobe``       in     1      crossing strobe, one cycle per crossing
``s_link_data``    in     384    twelve link words, link *L* in bits 32L+31 to 32L
``s_fcmd``         in     8      fast-command word, sampled with the strobe
``i2c_scl``        in     1      I2C clock pin level
``i2c_sda``        in     1      I2C data pin level
``i2c_sda_oe``     out    1      pull SDA low when high (open drain)
``m_data``         out    128    output words, word *k* in bits 32k+31 to 32k
``m_valid``        out    1      high for one cycle when new words appear
=================  =====  =====  ===========================================================

The parameter ``I2C_ADDR`` (default ``7'h2C``) sets the 7-bit I2C device address.

All inputs are sampled at the rising edge of ``clk``. ``s_link_data``,
``s_fcmd`` and ``s_strobe`` must be valid in the cycle of the strobe; their
values in other cycles are ignored, except that a strobe at an unexpected phase
is examined as described below. ``m_data`` is the vote of three registers and
``m_valid`` the vote of three short decodes of registered state, so both change
only just after a rising edge.

Reset
^^^^^

``rst`` passes through three reset synchronizers. Each samples it in two
chains of two flip-flops, and its output is set only while both chains are
set. Three reset trees are driven from the synchronizers, each tree through
its own majority voter of the three synchronizer outputs.
Tree *k* resets copy *k* of every protected register, and the copy
comparisons and their OR trees are reset by tree 0 (see Redundancy and
upsets). Hardware reset returns every register to its default in the register
tables and the I2C pointer to 0x0000, clears the link delay lines to all-zero
words, unlocks the phase, clears the fill counter and empties the copy
comparisons, so no correction event is in flight after it and every counter
reads 0. Registers of the data
path (the pipeline stages that hold one crossing's data) have no reset,
because every crossing overwrites them and ``m_data`` stays zero until the
first output after lock. Nothing relies on the values that registers hold at
power-up. The block has a single clock domain, so a reset of one clock domain
alone is this hardware reset.

A synchronizer samples ``rst`` high at an edge when both its chains do, and
low when either does. The table counts rising edges of ``clk`` twice. Edge A0
is the first edge at which at least two synchronizers sample ``rst`` high, and
A1, A2 and so on follow it. Edge B0 is the first later edge at which at least
two synchronizers sample ``rst`` low, followed by B1, B2 and so on. The cycle
after an edge is the cycle that this edge starts.

================  ===========================================================
Edge              Effect
================  ===========================================================
A0                The first flip-flop of both chains of at least two
                  synchronizers is set. The block runs normally in the cycle
                  after A0.
A1                The trees are asserted, and the block is in reset from the
                  cycle after A1 through the cycle after B0. In every cycle of
                  reset ``m_valid`` and ``i2c_sda_oe`` are low and ``m_data``
                  is zero.
A2 to B1          Every register with a reset takes its reset value. Inputs
                  sampled at these edges are ignored.
B1                The trees are released. The cycle after B1 is the first
                  cycle after reset.
B2                Inputs are taken normally from this edge on. A strobe
                  sampled at B2 locks the phase, and its link words and
                  fast-command word are taken. The I2C pin synchronizers take
                  their first samples of the pins.
================  ===========================================================

All three trees are the same majority of the same three synchronizers, so
they are asserted together and released together, whenever ``rst`` changes.
When ``rst`` is synchronous to ``clk`` every chain samples it at the same
edges. When it rises or falls close to an edge, any chain can sample the new
level one edge later than the others, as a metastable first stage can. A0 and
B0 are then the edges at which the second synchronizer samples the new level,
which is one of the two edges next to the change, and the table holds from
there for every tree. No copy is ever reset or released on its own, and a strobe in
the first cycle after reset is taken by every copy. You can therefore release
``rst`` at any time.

The shortest legal reset has ``rst`` sampled high by at least two
synchronizers at two consecutive edges, A0 and A1, so that B0 is A2. The
block is then in reset in the cycles after A1 and A2, and its registers take
their reset values at A2 and A3. This holds at power-up as well, from any
state of the registers. A pulse that fewer than two synchronizers sample high
is outvoted and resets nothing. A single high sample taken by two or three
synchronizers is not a legal reset. It asserts all three trees for one cycle,
so every copy is treated alike, but the block need not reach its reset state.
Inputs sampled at A0 act normally. Inputs sampled at A1 are taken as well, but
what they change is cleared at A2 and never reaches the ports.

After reset ``m_valid`` stays low and ``m_data`` zero until the first output
after the phase locks (see Phase lock and Fill). ``i2c_sda_oe`` stays low until
the target answers a transfer.

The I2C pin synchronizers and spike filters leave reset with both filtered
levels high. The target acts on a new pin level at the 33rd edge after the
edge at which that level is first sampled, when every sample in between
agrees. It does so from the end of reset, whether the phase is locked or not
(see Access before the lock). The earliest START after reset has its SDA fall
sampled at B2, with SCL high, and is taken at B35. A START whose SDA fall is
first sampled at a later edge *E* is taken at edge *E* + 33. Because the
filters restart high, an SDA line held low from before B2 while SCL is high
is taken as a START at B35 in the same way.

A single upset in a chain stage makes that chain's output wrong for one
cycle. Outside reset the other chain of its synchronizer holds the
synchronizer low, and during reset the other two synchronizers outvote it, so
it neither asserts a tree outside reset nor releases one during reset, and it
is not counted. Outside reset no two chain upsets can assert a tree, because
two set chains can set at most one synchronizer, which the other two outvote.
During reset two upsets in chains of different synchronizers whose wrong
outputs fall in the same cycle release every tree for that cycle, and the
reset goes on from the next cycle.

One exception follows from a change of ``rst`` close to an edge. In the one
cycle in which one synchronizer has taken the change and the other two have
not, or two have and the third has not, the trees rest on the two
synchronizers that agree. A single chain upset in one of those two in that
cycle moves every tree by one edge, as if ``rst`` had changed one edge
earlier (on release) or later (on assertion). All trees still move together,
so no copy disagrees and nothing is counted, but inputs sampled at B1 can be
taken, and a reset of two high samples can shrink to one cycle. To keep the
reset state safe in this case, hold ``rst`` high for at least three edges.

Phase lock
^^^^^^^^^^

After reset the phase is unlocked and held at 0, so no unit starts a crossing
and the link delay lines stay cleared. The first strobe locks it: that strobe's
cycle becomes cycle 0 of a crossing, and its link words and fast-command word
are taken. From then on the phase counter runs freely, and a crossing starts at
every phase 0 whether or not a strobe arrives. Link words and fast commands are
taken from the locking strobe on. Slow control does not wait for the lock
(see Access before the lock).

Every strobe is examined, whatever its phase:

* A strobe at phase 0 is normal.
* A strobe at another phase whose fast-command word is valid and carries resync
  relocks the phase. Its cycle becomes cycle 0 of a new crossing, and its link
  words and whole fast-command word are taken.
* Any other strobe at another phase is ignored and counted in ``CNT_STROBE``
  only. Its fast-command word is not examined further, so it is never counted
  in ``CNT_FCMD``.
* A phase 0 without a strobe is counted in ``CNT_STROBE``. The crossing still
  runs with the link words of that cycle and no fast command.

The lock and relock are decided in the strobe cycle from ``s_strobe`` and
``s_fcmd`` directly, so the phase register already holds 1 in the cycle after
the strobe and the phase that drives the units is a vote of three registers
with no logic behind it. The commands of a taken word act in that same cycle
after the strobe.

Fill
^^^^

The first lock after reset and every relock that moves the phase restart the
fill counter. The crossing taken at that strobe is the first valid one. The
outputs sent in the nine crossing slots after it, before its own output leaves,
belong to crossings that started on the old phase or before reset and are four
zero words with ``m_valid`` high. Crossings from the relock on are sent
normally. A resync at phase 0 does not move the phase and leaves the fill
counter alone. ``STATUS.FILL_DONE`` is set once the counter has reached ten.

In the relock cycle every unit still follows the old phase, because the phase
register takes the new value at the end of that cycle. A pipeline stage that
loads at the old phase in the relock cycle therefore loads for a crossing that
started before the relock, and its change shows in the first cycle after the
jump. Those crossings are flushed, so nothing they compute reaches a valid
output or a counter.

Link input
----------

Link word
^^^^^^^^^

=========  =====================================================================
Bits       Field
=========  =====================================================================
31:29      BC[2:0], low bits of the bunch count of the crossing whose cells it carries
28         parity, chosen so that the 32-bit word has odd parity
27:0       cells, cell *k* of the word in bits 7k+6 to 7k (*k* = 0 to 3)
=========  =====================================================================

Cell *k* of link *L* is cell 4L + *k*.

Delay, mask and test pattern
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each link has a delay *d* of 0 to 7 crossings (``LINK_DELAY``). For crossing *n*
the link contributes the word that it presented at the strobe of crossing
*n* - *d*. The delay lines hold the words of the last seven crossings and are
cleared to zero words by hardware reset and by link reset. A zero word fails
parity, so a link with delay *d* reports a parity error in the first *d*
crossings after either reset.

A link whose ``LINK_MASK`` bit is set contributes zero cells, is never checked,
raises no error and is never misaligned. Its misalignment state is cleared.

When ``CTRL.TP_EN`` is set, every link whose ``TP_LINKS`` bit is set presents,
after its delay, the word formed from ``TP_CELLS`` with a header carrying the
crossing's BC[2:0] and correct parity. Masking takes precedence over the test
pattern. The header bit ``TEST_PATTERN`` is set for a crossing in which at
least one link was substituted.

Checks
^^^^^^

The bunch count is synchronized by the first BC0 command after hardware reset
(``STATUS.BC_SYNCED``). The checks on each unmasked link's delayed word in
crossing *n* are, in order:

1. Parity. A word with even parity has a parity error.
2. BC0 alignment. In a crossing that carries BC0, a word with good parity whose
   BC field differs from BC[2:0] of the crossing marks the link misaligned and
   records the offset (header BC minus crossing BC, modulo 8). A word with good
   parity whose BC field matches clears the link's misalignment. A word with
   a parity error leaves the misalignment state alone.
3. BC. Once synchronized, in a crossing without BC0, a word with good parity
   whose BC field differs from BC[2:0] has a BC error.

A link is bad in crossing *n* if it has a parity error or a BC error, or it is
misaligned after step 2. The four cells of a bad link are zero for the crossing.
Parity and BC errors are counted per link (``CNT_LINK``), set the link's bit in
``LINK_ERR_STICKY`` and set the header bit ``LINK_ERROR``. A misaligned link
sets the header bit ``MISALIGNED``. Misalignment is not counted in ``CNT_LINK``
and does not set ``LINK_ERR_STICKY``, and the offset in ``MISALIGN`` reads zero
while the link is aligned.
Every cluster whose footprint holds a cell of a bad link carries the link-error
flag.

Bunch counter
^^^^^^^^^^^^^

The bunch counter gives each crossing a 12-bit BC. After hardware reset the first
crossing has BC 0. Each further crossing has the previous BC plus one, or 0 when the previous BC
equals the ``ORBIT_LAST`` of the previous crossing (a counter beyond a lowered
``ORBIT_LAST`` runs on to 4095 and wraps to 0). The BC of crossing *n* is
decided in cycle 1 of crossing *n* - 1, with the ``ORBIT_LAST`` that applies to
crossing *n* - 1 (see Concurrent requests), so a write of ``ORBIT_LAST`` that
applies from crossing *m* first changes the BC of crossing *m* + 1. A crossing
that carries BC0 has BC = ``BC0_PRESET`` instead. The counter therefore wraps
by itself at the programmed orbit length, and a lost BC0 command costs only its
own alignment check. A relock does not change the counter.

Cell calibration
----------------

A cell code *c* has exponent *e* = c[6:3] and mantissa *m* = c[2:0]. Its raw value
is *m* when *e* = 0 and (8 + *m*) << (*e* - 1) otherwise, at most 245,760. Cells of
bad or masked links have code 0.

With the cell's gain *g* (12-bit unsigned, 11 fraction bits) the calibrated
energy is ``E = rhe(raw * g, 11)``. If *E* exceeds 262,143 it is set to 262,143
and the cell's saturation bit is set. If *E* is below the cell's threshold it is
set to zero (the saturation bit is kept). The crossing total is the 24-bit sum
of all 48 calibrated energies. The header bit ``CELL_SAT`` is set when any cell
saturated.

Rounding and saturation
^^^^^^^^^^^^^^^^^^^^^^^

``rhe(p, S)`` divides the signed integer *p* by 2^S and rounds half to even. With
*q* = floor(p / 2^S) and *r* = p - q·2^S, the result is *q* + 1 when
*r* > 2^(S-1), or when *r* = 2^(S-1) and *q* is odd, and *q* otherwise. For
*S* = 0 the result is *p*. ``sat(x, lo, hi)`` clips *x* to the range and
reports whether it clipped. Every requantization in this document is
``sat(rhe(p, S), lo, hi)``.

Cell grid
---------

The 48 cells lie on a hexagonal grid in sheared coordinates *u* and *v* (0 to 7).
Cells are numbered row by row. Row *v* holds the cells with
max(0, v - 4) <= u <= min(7, v + 3), in increasing *u*:

====  ===========  =====================
Row   Cells        *u* range
====  ===========  =====================
0     0 to 3       0 to 3
1     4 to 8       0 to 4
2     9 to 14      0 to 5
3     15 to 21     0 to 6
4     22 to 29     0 to 7
5     30 to 36     1 to 7
6     37 to 42     2 to 7
7     43 to 47     3 to 7
====  ===========  =====================

The default neighbor table links each cell to the cells at (u±1, v), (u, v±1),
(u+1, v+1) and (u-1, v-1) that exist. The table is programmable per bank, and
nothing requires it to be symmetric.

Seeding
-------

Cell *i* is a seed candidate when its energy is non-zero and at least
``SEED_THR``, and for every cell *j* ≠ *i* whose bit is set in row *i* of the
neighbor table, E_i > E_j, or E_i = E_j and *i* < *j*. All comparisons are on the
full 18-bit energies.

Candidates are ranked by energy, higher first, and equal energies by lower cell
index. The first three are the seeds of ranks 0, 1 and 2. Slots without a seed
are empty. When there are more than three candidates the crossing's seed
overflow is set, which sets the header bit ``SEED_OVERFLOW`` and the
seed-overflow flag of every valid cluster.

Clustering
----------

The footprint of the seed *s* of a valid slot has three rings. Ring 0 is the seed
cell. Ring 1 holds the cells of row *s* of the neighbor table other than *s*.
Ring 2 holds the cells set in the rows of the ring 1 cells that are in neither
ring 0 nor ring 1.

A seed cell always belongs to its own cluster. Every other cell that lies in
one or more footprints belongs to the valid cluster of lowest rank among them,
with that footprint's ring label. Cells in no footprint are unclustered.

Per cluster the block forms the sum *E* of its cells' energies, the ring sums
E0, E1 and E2, the counts N, N1 and N2 of its cells with non-zero energy (in all
rings, in ring 1 and in ring 2), and the count Nsat of its saturated cells. All
sums are 24 bits. The unclustered energy is the crossing total minus the three
cluster sums, so cluster sums plus unclustered energy equal the crossing total.

Features
--------

Raw features
^^^^^^^^^^^^

For a valid cluster the 24 raw features are signed integers that fit in 16 bits.
``L(x)`` is a piecewise-linear log2 with four fraction bits: ``L(0) = 0``, and for
*x* ≥ 1 with *p* = floor(log2 x), ``L(x) = 16·(p + 1) + m`` where *m* is the four
bits below the leading one of *x* (zero-filled on the right when *p* < 4). Its
largest value, for a 24-bit *x*, is 399.

The weighted sums run over the cluster's cells with their grid coordinates:
SU = Σ E_i·u_i, SV = Σ E_i·v_i, SUU = Σ E_i·u_i², SVV = Σ E_i·v_i²,
SUV = Σ E_i·u_i·v_i.

Divisions by *E* use one reciprocal per cluster. With *s* = floor(log2 E),
R = floor(2^(s+16) / E), which lies in 2^15 <= R <= 2^16. The ratio with *F*
fraction bits is ``ratio(A, F) = floor(A·R / 2^(s+16-F))``.

====  ================  =====================================================
Idx   Name              Raw value
====  ================  =====================================================
0     log_e             L(E)
1     log_seed          L(E0)
2     log_ring1         L(E1)
3     log_ring2         L(E2)
4     u_mean            ubar = ratio(SU, 6)
5     v_mean            vbar = ratio(SV, 6)
6     var_u             ratio(SUU, 6) - floor(ubar² / 64)
7     var_v             ratio(SVV, 6) - floor(vbar² / 64)
8     cov_uv            ratio(SUV, 6) - floor(ubar·vbar / 64)
9     frac_seed         ratio(E0, 10)
10    frac_ring1        ratio(E1, 10)
11    frac_ring2        ratio(E2, 10)
12    n_cells           N
13    n_ring1           N1
14    n_ring2           N2
15    seed_u            u of the seed cell
16    seed_v            v of the seed cell
17    rank              slot index 0, 1 or 2
18    n_seeds           number of valid slots (0 to 3)
19    overflow          seed overflow of the crossing (0 or 1)
20    link_error        cluster link-error flag (0 or 1)
21    log_total         L(crossing total)
22    log_unclustered   L(unclustered energy)
23    n_saturated       Nsat
====  ================  =====================================================

Features 6 to 11 are the shape features.

Standardization
^^^^^^^^^^^^^^^

Feature *i* enters the network as
``f_i = sat(rhe((x_i - o_i)·g_i, S_i), -512, 511)`` with the offset *o_i*
(signed 16-bit), the scale *g_i* (unsigned 12-bit) and the shift *S_i* (0 to 31)
of the FEAT section. A clip sets the cluster's FEAT saturation flag. An empty
slot has all 24 features zero and raises no flag. In the AA_NO_SHAPE build the
shape features are zero for every cluster and never clip.

The raw means ubar and vbar (features 4 and 5 before standardization) also
travel with the cluster in the sideband, as unsigned 9-bit values with three
integer and six fraction bits. They never exceed 448 (7 cells). The output
unit forms the centroid of the cluster word from them and from the position
outputs of the network (see Cluster word). Release 1.0 sent ``ubar >> 3`` in
the sideband instead. The six fraction bits are kept because a position
correction of a fraction of a centroid step can carry into the centroid. With
ubar = 7 and *du* = 1, for example, the rule gives U = 1, while a centroid
already rounded down to three fraction bits would give 0.

Network
-------

Weights are signed 8-bit (legal range -127 to 127), biases signed 16-bit at the
accumulator LSB, multipliers *M* unsigned 12-bit and shifts *S* 0 to 31.
Accumulations are exact and fit in 24 bits for every legal weight set.

=========  ======================================================  =================
Layer      Output                                                  Saturation flag
=========  ======================================================  =================
Layer 1    a1_j = max(0, sat(rhe(acc·M_j, S_j), -512, 511)),       L1
           acc = b_j + Σ_{i<24} w_ji·f_i, *j* < 32
Layer 2    a2_j = max(0, sat(rhe(acc·M_j, S_j), -512, 511)),       L2
           acc = b_j + Σ_{i<32} w_ji·a1_i, *j* < 16
Head 0     z = sat(rhe(acc·M_0, S_0), -32768, 32767),              exp clamp
           acc = b_0 + Σ_{i<16} w_0i·a2_i
Head 1     q = sat(rhe(acc·M_1, S_1), -512, 511),                  HEAD
           acc = b_1 + Σ_{i<16} w_1i·a2_i
Head 2     du = sat(rhe(acc·M_2, S_2), -512, 511),                 POS
           acc = b_2 + Σ_{i<16} w_2i·a2_i
Head 3     dv = sat(rhe(acc·M_3, S_3), -512, 511),                 POS
           acc = b_3 + Σ_{i<16} w_3i·a2_i
=========  ======================================================  =================

*z* is the log correction in signed Q15 (-1 to 1 - 2^-15), and *q* the quality
score. *du* and *dv* are the position corrections of the centroid, signed
10-bit in units of 2^-6 cell, which is the resolution of ubar and vbar. A clip
of *du* or *dv*, or of both, sets the cluster's POS flag once. Flags of empty
slots are never raised, and *du* and *dv* of an empty slot are zero.

The network of release 1.0 was 24-32-16-2, with head outputs 0 and 1 only.
Outputs 2 and 3 take their weights, biases, multipliers and shifts from
offsets that release 1.0 leaves unused (see Bank space), and these reset to
zero. With zero weights and biases *du* and *dv* are zero whatever *M* and *S*
are, so a bank at its reset values, or a release 1.0 bank image padded with
zeros, gives the output words of release 1.0. The head forms its 64 products
per cluster on the 32 multipliers of release 1.0 in two beats, outputs 0 and
1 first (see Internal schedule), so the block keeps its 352 multipliers.

Energy correction
-----------------

The corrected energy of a valid cluster is ``Eout = sat(rhe(P, FP + k), 0,
65535)``, where *P* is the exponential stage's exact product of the raw energy
*E* with its approximation of exp(z), with *FP* = 45 fraction bits, both
defined in :doc:`exp`, and *k* is ``ESHIFT`` of the OUT section. A clip sets
the cluster's OUT saturation flag. In the AA_NO_EXP build ``P = E·(32768 + z)``
and ``FP = 15``, a linear correction factor 1 + z. Empty slots have Eout = 0.

Output words
------------

Word 0 is the header, and words 1 to 3 carry one cluster each.

Header
^^^^^^

=====  ==================  ============================================================
Bits   Field               Meaning
=====  ==================  ============================================================
31:20  BC                  bunch count of the crossing
19     VALID               fill complete, the words belong to a valid crossing
18     BANK                bank used by the crossing (0 = A, 1 = B)
17:16  NCLUS               number of cluster words that carry a cluster
15     LINK_ERROR          a parity or BC error on any link
14     MISALIGNED          any link misaligned
13     CELL_SAT            any cell saturated
12     SEED_OVERFLOW       more than three seed candidates
11     LAYER_SAT           layer saturation on any valid cluster
10     EXP_CLAMP           exp clamp on any valid cluster
9      QUALITY_CUT         any valid cluster cut by the quality threshold
8      TEST_PATTERN        a link was replaced by the test pattern
7      BC0                 the crossing carried BC0
6:0    reserved            zero
=====  ==================  ============================================================

While the fill is incomplete all four words are zero.

Cluster word
^^^^^^^^^^^^

=====  ==================  ============================================================
Bits   Field               Meaning
=====  ==================  ============================================================
31:16  ENERGY              corrected energy Eout
15:10  U                   corrected centroid u, 3 integer and 3 fraction bits
9:4    V                   corrected centroid v
3      LAYER_SAT           FEAT, L1, L2, HEAD, POS or OUT saturation of this cluster
2      EXP_CLAMP           the log correction saturated
1      SEED_OVERFLOW       seed overflow of the crossing
0      LINK_ERROR          the footprint holds a cell of a bad link
=====  ==================  ============================================================

The centroid is corrected by the position outputs of the network:

* U = sat(floor((ubar + du) / 8), 0, 63)
* V = sat(floor((vbar + dv) / 8), 0, 63)

The floor rounds toward minus infinity, as an arithmetic shift right by three
does, so ubar + du = -1 gives -1 before the clip. With du = dv = 0 the rule
gives ``ubar >> 3`` and ``vbar >> 3``, the centroid of release 1.0. A clip of U
or V at 0 or 63 raises no flag and is not counted. It is a limit of the field
and not an arithmetic fault, because a corrected centroid outside the grid is
normal for a shower at the edge of the module, and flagging it would set
LAYER_SAT on a large share of the clusters along two edges in normal running.
A clip of *du* or *dv* in its requantization sets the POS flag and with it
LAYER_SAT, of the cluster word and of the header, and is counted in
``CNT_POS_SAT``.

A valid cluster is kept when q >= ``QTHR`` and cut otherwise. Kept clusters are
sent in words 1 upward in order of decreasing Eout, equal Eout by lower rank.
The remaining words are zero. A cut cluster sets ``QUALITY_CUT``. The order,
the cut and Eout never depend on *du*, *dv*, U or V.

Temporal triple sampling
^^^^^^^^^^^^^^^^^^^^^^^^

The output words of crossing *n* are formed combinationally by the packing
logic from result registers that hold the crossing from cycle 133 through
cycle 143. Three staging copies sample the packing logic directly at the ends
of cycles 136, 137 and 138, and no register lies between the packing logic and
the staging copies. The three output registers load together at the end of
cycle 139, each from its own staging copy, and ``m_data`` is their bitwise
majority. While the fill is incomplete the packing logic gives four zero
words, and each staging copy samples the fill state at its own edge.

Copy *k* (0, 1 or 2) votes the three copies of the phase register with a voter
of its own and decodes its staging enable and its output enable from that vote.
An upset in one phase copy is therefore outvoted in every decoder and spoils no
output copy, and a glitch in one decoder spoils only its own copy. Copy *k* also
resets its staging copy and output register from its own vote of the three
reset trees, and while that vote is set it holds its ``m_valid`` term low. A
third port vote takes the majority of the three copy reset votes and zeroes
``m_data`` after the data vote, so the port is quiet from the first cycle of
reset, one cycle before the registers clear. The gate follows the data vote
because in phases 13 and 0 the output copies hold different crossings, so a
reset glitch on one copy ahead of the vote would reach the port. Between loads
each output register is rewritten from its own majority of the three output
registers. Every vote of a copy and the three port votes are kept cells
(aa_vote), so synthesis cannot share one voter among the
copies.

======================  =====================  ===========================================
Register                Loads at the end of    From
======================  =====================  ===========================================
result registers        129 to 132             aa_exp results, sideband, order and slots
staging copy *k*        136 + *k*              packing logic
output register *k*     139                    staging copy *k*
output register *k*     all other cycles       majority of the three output registers
======================  =====================  ===========================================

``m_valid`` is held in no register of its own. Copy *k* decodes an ``m_valid``
term from its own votes of the phase copies, the lock copies and the late-slot
copies of aa_ctl, and ``m_valid`` is the majority of the three terms. A term is
high when the phase vote is 0 and the lock vote is set, or when the late-slot
vote is set. The late-slot flag is set only in the cycle after a relock strobe
in phase 13, in which the output registers loaded at the old phase 13 and the
new phase is 1. ``m_valid`` is therefore high exactly in the cycle after an
output load of a locked grid. An upset in one copy of the phase, lock or
late-slot flag is outvoted in every term, and a glitch on one term spoils that
term for one cycle only, so one upset together with one glitch can neither add
nor drop an ``m_valid`` pulse.

=====================  ===================================================================
Signal                 Decoded by copy *k* from
=====================  ===================================================================
staging enable *k*     phase vote equal to 10 + *k*
output enable *k*      phase vote equal to 13
``m_valid`` term *k*   phase vote equal to 0 with the lock vote set, or the late-slot vote,
                       while the reset vote of copy *k* is clear
=====================  ===================================================================

The output path is the packing logic, the staging copies and the output
registers, with the enables, resets and ``m_valid`` term of each copy. A
single-cycle glitch anywhere on it spoils at most one copy. The vote
keeps ``m_data`` right in every cycle, including cycle 140 when ``m_valid`` is
high, and a spoiled output register agrees with the others again one cycle
after the glitch reaches it. A glitch on one ``m_valid`` term is outvoted in
the same way. It is not counted, because a term is a decode and holds no state.
Disagreements of the staging copies and output registers are not counted
either, because they hold data. An upset in a copy of the lock or late-slot
flag is counted in ``CNT_UPSET_CTL`` like every other control copy.

The result registers of aa_out and their load enables, and the phase, lock and
late-slot copies with their wires into aa_out, lie outside the output path.
They are data or control state and are protected as such. An upset in one
phase copy together with a glitch on the wire of another phase copy is two
faults in one triplicated register, which no vote can outvote.

Fast commands
-------------

=====  =============  ==========================================================
Bit    Command        Action for the crossing that carries it
=====  =============  ==========================================================
0      BC0            BC = ``BC0_PRESET``, BC0 alignment check, synchronizes BC
1      RESYNC         relock the phase, clear misalignment and ``LINK_ERR_STICKY``
2      LINK_RESET     clear the delay lines, misalignment state and ``CNT_LINK``
3      BANK_SWAP      execute an armed swap
6:4    reserved       must be zero
7      parity         odd parity over all eight bits
=====  =============  ==========================================================

A word with even parity or a reserved bit set is ignored and counted in
``CNT_FCMD``. Several commands can share a word. Within one crossing link reset
and resync act first, so the crossing's own words are pushed into cleared delay
lines and checked against cleared misalignment state. The BC0 check then runs,
and a bank swap makes the new bank active for this crossing. No command stops or
shifts the pipeline.

Bank swap
^^^^^^^^^

A swap is armed by writing 1 to ``CTRL.ARM``. The bank-swap command of crossing
*n* is examined in cycle 1 of the crossing, the cycle after the strobe that
carried it, and this holds for a relock strobe as well. If a swap is armed in
that cycle, it executes once, at the end of cycle 1:

* crossing *n* and every later crossing are computed with the other bank, and
  the header of each carries that bank in BANK, while crossing *n* - 1 and the
  crossings before it keep the old bank,
* ``STATUS.ACTIVE_BANK`` takes the other bank and ``STATUS.ARMED`` clears at
  that edge,
* the blocked window (see Bank space) starts at that edge, and
* ``CNT_SWAP`` counts one, within eight cycles of the strobe of crossing *n*
  (see Control space).

A ``CTRL.ARM`` write that commits at the end of cycle 0 of crossing *n* or
earlier arms the swap for the command of crossing *n*. A write that commits at
the end of cycle 1 applies after the command, as listed under Concurrent
requests. A bank-swap command while not armed is ignored. It changes no bank and
no arm state, and it is counted in ``CNT_UNARMED`` and ``STATUS.UNARMED_SWAP``.
Every crossing is computed wholly with the bank that is active in its cycle 2,
whatever later swaps do.

I2C target
----------

The target implements the standard I2C protocol with 7-bit addressing, a 16-bit
register pointer that is sent high byte first, and auto-increment. It does not
stretch the clock and does not answer a general call.

* Write: START, address with R/W = 0, pointer high, pointer low, then data bytes.
  Each data byte is written to the pointer, which then increments.
* Read: START, address with R/W = 1, then data bytes from the pointer, which
  increments after each byte. A write of only the two pointer bytes followed by a
  repeated START sets the pointer for a read.
* The target does not acknowledge another device address and then ignores the
  bus until the next START or STOP.

The pointer wraps from 0xFFFF to 0x0000. It keeps its value across a STOP and
a START, and hardware reset sets it to 0x0000. A data byte that is refused
(see Bank space) is not acknowledged, and the pointer still increments.

SCL and SDA pass through a two-flop synchronizer and a spike filter that accepts a
new level once it has been stable for 32 cycles. The target samples SDA and
drives it only through the filtered levels, so the bus controller must make
each interval below at least as long as given, in cycles of ``clk`` at 560 MHz.

=============================================  ======  ======
Interval                                       Cycles  Time
=============================================  ======  ======
SCL low, and SCL high                          96      171 ns
SDA stable before and after each SCL edge      48      86 ns
bus free, SDA high from a STOP to a START      33      59 ns
=============================================  ======  ======

Written bytes are timed from edge *E*, the first rising edge of ``clk`` at
which the ``i2c_scl`` pin is sampled high for the byte's eighth data bit. The
target acts on that rise at edge *E* + 33, through the synchronizer and the
filter, and a control-space byte commits at edge *E* + 40 (``I2C_COMMIT`` =
40). A bank-space byte is judged against the bank rules in the cycle that ends
at edge *E* + 40, with the arm state, the blocked window and the active bank
of that cycle, and a byte that is taken commits one cycle later, at edge
*E* + 41. The acknowledge slot of the byte gives that decision. Register
state read by the links is sampled in cycle 1 of every crossing, so a write
that commits at the end of cycle 0 of crossing *n* or earlier applies from
crossing *n*.
A read byte is fetched from its register while SCL is high for the acknowledge
bit before it (for the first byte of a read, the acknowledge of the device
address), a few cycles after the target acts on that SCL rise. A byte that the
controller does not acknowledge ends the read, so nothing is fetched after it,
no snapshot is loaded and the walker is not delayed. A register that
changes while SCL is high there may be read with its old or its new value, and
a counter that counts there may show any value it passes through.

The bus-free time is set by the filter alone. The target takes a STOP only
when SDA has been sampled high at 32 consecutive edges, and 33 cycles give a
controller that is not synchronous to ``clk`` those 32 samples. The target is
idle from the edge at which it takes the STOP, and it takes a START in any
state. Every access of a byte ends before its acknowledge slot does, so
nothing is pending at a STOP and the target needs no further cycles. The
START is taken 33 edges after its SDA fall is first sampled, like any other
new level.

If SDA is sampled high at fewer than 32 consecutive edges between a STOP and
a START, the filter removes that pulse as a spike and the target sees neither
condition. It continues the transfer before the STOP, in which the SCL pulse
of the STOP is a data bit of value zero, followed by the bits of the next
transfer. The outcome depends on how that transfer ended:

* After a read, which the controller ends without acknowledge, or after a
  transfer to another device, the target ignores the bus, so the next device
  address is not acknowledged.
* After a write, the STOP's bit and the first seven bits of the next device
  address form one data byte (the 7-bit device address with bit 7 clear). It
  is written at the pointer under the rules of any written byte, its eighth
  bit being the last address bit. The target gives the acknowledge of that
  byte during the R/W bit, and the device address is not acknowledged.

In both cases the transfer ends at the next STOP that the target takes. In
the bank space the merged byte can complete a constant whose lower bytes the
write before it left, and a byte of the next transfer at the same offset is
then refused, because it no longer follows its lower byte. After a write whose
next device address is not acknowledged, you should therefore write every
bank constant that the write touched again from its first byte.

Access before the lock
^^^^^^^^^^^^^^^^^^^^^^

The target answers from the end of reset, whether the phase is locked or not,
so you can identify and diagnose a block that receives no strobe and load its
banks and link settings before fast control starts. The earliest START after
reset is given under Reset. Before the first lock no crossing is in flight,
and every access does what it does while locked with no crossing in flight:

* A control-space write commits at its usual edge. The registers read by the
  links are sampled in cycle 1 of the locking crossing, so a write that
  commits at the end of the locking strobe's cycle or earlier applies from
  that crossing.
* A bank byte is judged by the bank rules. No swap has executed since reset,
  so there is no blocked window. A byte addressed to the inactive bank (bank B
  after reset) is taken unless a swap is armed or the byte breaks the order of
  a constant (see Bank space). A byte addressed to the active bank, and every
  bank byte while a swap is armed, is refused, not acknowledged and counted in
  ``CNT_REFUSED``.
* A read returns the present value. ``STATUS`` shows LOCKED, BC_SYNCED,
  FILL_DONE, UNARMED_SWAP and ACTIVE_BANK clear, ARMED and WRITE_BLOCKED set
  while a swap is armed, and WRITE_REFUSED set once a bank byte has been
  refused.
  ``MISALIGN`` and ``LINK_ERR_STICKY`` read zero, and so do the counters that
  count from the first lock (see Control space).
* A write of 1 to ``CTRL.ARM`` arms a swap, which stays armed. The first
  bank-swap command taken executes it, and this can be the command of the
  locking strobe itself. ``CLEAR`` acts as at any other time.

The lock, the first lock after reset and every relock leave a transfer in
progress untouched. The target, its pointer, its holding registers and a
pending byte access carry on as if no strobe had arrived, and every byte is
timed, judged and acknowledged as given above. A register that the lock
changes (``STATUS.LOCKED``, for example) follows the rule for a register that
changes while SCL is high before a read byte.

Register map
------------

Addresses are 16 bits. The control space 0x0000 to 0x00FF holds 8-bit registers
of aa_ctl. The bank space 0x8000 to 0xBFFF holds the two banks. An address
that no table below lists is unused, and so is every address outside the two
spaces (0x0100 to 0x7FFF and 0xC000 to 0xFFFF). Unused addresses read as zero.
Writes to unused addresses are dropped, and are acknowledged unless a bank rule
below refuses them. Bits above a register's width read as zero and are ignored
on write. ``CLEAR`` is the only write-only register, and it reads as 0x00. A
read has no effect beyond the pointer increment, except that a read of a
counter's low byte loads the snapshot register described below, and a read of
byte 0 of ``CRC_A`` or ``CRC_B`` loads that register's own snapshot (see CRC
readback). A read of
``CLEAR``, ``STATUS``, ``LINK_ERR_STICKY`` or an unused address therefore
clears nothing.

A register wider than eight bits occupies consecutive addresses, least
significant byte first. Writes to its bytes collect in a holding register and
the whole value commits when its most significant byte is written. The holding
register has one lane per byte position, and the control space and the bank
space each have their own. A byte written at position *p* below the last of a
multi-byte register or constant fills lane *p*. A one-byte register or
constant, the last byte of a wider one, a byte to an unused address and a
refused byte fill no lane, in both spaces. A commit does not clear the lanes.

In the control space the last byte of a register commits together with lanes
0 to *p* - 1 as they stand, whichever register wrote them, so you should write
every byte of a register, lowest first, as auto-increment does. In the bank
space a byte above the first of a constant is taken only when the bank byte
written just before it was the byte below it, and was taken (see Bank space).
A constant therefore commits only from its own bytes, written in order, and
always holds either its old value or a value written whole.

A read returns the committed value of a register or constant and never a lane
of the holding register. A write to a read-only register, a counter or a CRC
register among them, is dropped and leaves the holding register alone.

A read of a counter's low byte captures its high byte in a snapshot register,
which remembers the counter it came from. A read of that counter's high byte
returns the snapshot until the next low-byte read, and a read of another
counter's high byte returns its live value. After reset the snapshot belongs
to no counter, so every high byte reads live until a low byte is read. A
counter read low byte first is therefore consistent.

Revisions
^^^^^^^^^

``REVISION`` tells you which later features a block has. Each feature raises
it by one and takes only registers and bank offsets that the revisions before
it leave unused, so every register and offset keeps its address and reset
value. At the reset values of its new constants a block of any revision sends
the output words of release 1.0. A block of a lower revision reads zero at the
addresses of a later feature, which looks like a result that is not ready
yet, so read ``REVISION`` before you use a later feature.

========  =======================================================================
Value     Adds
========  =======================================================================
0x01      release 1.0
0x02      CRC readback of the banks (``CRC_A`` and ``CRC_B``)
0x03      cluster-position head: head outputs 2 and 3 (*du* and *dv*), the
          corrected centroid of the cluster word, the POS flag, ``CNT_POS_SAT``
          and bank offsets 0x09C0 to 0x09E9
========  =======================================================================

Control space
^^^^^^^^^^^^^

======  =====================  ====  ======  =======  ==================================================
Addr    Name                   Acc   Width   Reset    Description
======  =====================  ====  ======  =======  ==================================================
0x0000  ID                     RO    8       0xA7     block identifier
0x0001  REVISION               RO    8       0x03     register map revision (see Revisions)
0x0002  CTRL                   RW    2       0        bit 0 ARM (write 1 arms, 0 disarms, reads armed),
                                                      bit 1 TP_EN
0x0003  STATUS                 RO    8       -        see below
0x0004  CLEAR                  WO    2       -        bit 0 clears all counters, bit 1 clears sticky
                                                      status (``LINK_ERR_STICKY``, STATUS bits 6 and 7)
0x0010  LINK_DELAY0 to 11      RW    3       0        delay of link 0 to 11, at 0x0010 to 0x001B
0x001C  LINK_MASK              RW    12      0        bit *L* masks link *L*
0x001E  BC0_PRESET             RW    12      0        BC given to a crossing with BC0
0x0020  ORBIT_LAST             RW    12      3563     last BC of the orbit
0x0022  TP_LINKS               RW    12      0        links replaced by the test pattern
0x0024  TP_CELLS               RW    28      0        four test-pattern cell codes, cell *k* in bits 7k+6:7k
0x0030  MISALIGN0 to 11        RO    8       0        bit 7 misaligned, bits 2:0 offset, 0x0030 to 0x003B
0x003C  LINK_ERR_STICKY        RO    12      0        links with a parity or BC error since resync or clear
0x0040  counters               RO    16      0        see below, two bytes each
0x0080  CRC_A                  RO    40      0        CRC of bank A in bytes 0 to 3, FRESH_A in bit 0 of
                                                      byte 4, at 0x0080 to 0x0084 (see CRC readback)
0x0088  CRC_B                  RO    40      0        the same for bank B, at 0x0088 to 0x008C
======  =====================  ====  ======  =======  ==================================================

STATUS bits: 0 LOCKED, 1 BC_SYNCED, 2 FILL_DONE, 3 ACTIVE_BANK, 4 ARMED,
5 WRITE_BLOCKED (armed, or from a swap through the first cycle after its
blocked window, see below), 6 WRITE_REFUSED (sticky, a bank write was
refused), 7 UNARMED_SWAP (sticky).

LOCKED and BC_SYNCED change at the end of cycle 1 of the crossing whose strobe
causes them, and ACTIVE_BANK and ARMED as given under Bank swap. FILL_DONE
clears at the end of cycle 1 after the strobe that restarts the fill and sets
at the end of cycle 127 after it, with the tenth crossing start, that
strobe's own counted as the first. WRITE_BLOCKED clears one cycle after the
blocked window (see Bank space) ends: after a swap in crossing *n*, at the end
of cycle 0 of crossing *n* + 10 (cycle 140 after the swap strobe without a
relock). A ``STATUS`` byte fetched in that cycle therefore still shows
WRITE_BLOCKED, although a bank byte judged in it is taken. WRITE_REFUSED,
UNARMED_SWAP, ``MISALIGN`` and ``LINK_ERR_STICKY`` change within eight cycles
of their event, whose cycle is given below for the counters.

Counters are 16 bits, saturate at 0xFFFF and are cleared by ``CLEAR`` bit 0,
by hardware reset, and for ``CNT_LINK`` also by link reset. Counter *k* sits
at 0x0040 + 2k, so the last one, ``CNT_POS_SAT``, sits at 0x007C and 0x007D,
and 0x007E and 0x007F are unused. Position clips have a counter of their own
rather than a share of ``CNT_HEAD_SAT``, so that ``CNT_HEAD_SAT`` keeps its
release 1.0 meaning, the quality clips alone.

====  ==================  ============================================================
*k*   Name                Counts
====  ==================  ============================================================
0-11  CNT_LINK0 to 11     parity and BC errors of link 0 to 11, one per crossing
12    CNT_STROBE          ignored strobes at another phase and missing strobes
13    CNT_FCMD            fast-command words with bad parity or a reserved bit
14    CNT_UNARMED         bank-swap commands while not armed
15    CNT_REFUSED         refused bank writes
16    CNT_CELL_SAT        valid crossings with a saturated cell
17    CNT_SEED_OVF        valid crossings with seed overflow
18    CNT_FEAT_SAT        valid clusters with FEAT saturation
19    CNT_L1_SAT          valid clusters with L1 saturation
20    CNT_L2_SAT          valid clusters with L2 saturation
21    CNT_HEAD_SAT        valid clusters with HEAD saturation
22    CNT_OUT_SAT         valid clusters with OUT saturation
23    CNT_EXP_CLAMP       valid clusters with exp clamp
24    CNT_QCUT            valid clusters cut by the quality threshold
25    CNT_UPSET_WTS       cycles with a copy disagreement in the weight banks
26    CNT_UPSET_REG       cycles with a copy disagreement in the register file
27    CNT_UPSET_CTL       cycles with a copy disagreement in control state
28    CNT_RESYNC          resync commands executed
29    CNT_SWAP            swaps executed
30    CNT_POS_SAT         valid clusters with POS saturation
====  ==================  ============================================================

Counters 16 to 24 and 30 count only crossings whose output is sent with VALID
set. They count when the output is sent, and the new value can be read from
cycle 144 of the crossing, so the data of flushed crossings never reaches a
counter. Like the other counters of valid clusters, ``CNT_POS_SAT`` counts cut
clusters as well as kept ones, and up to three in one crossing.
Counters 0 to 14, 28 and 29 count events of the strobe, the fast commands and
the links, which are taken from the first lock on. ``CNT_REFUSED`` counts
refused bank writes from the end of reset. Before the first lock, counters 0
to 14, 16 to 24 and 28 to 30 therefore read zero. Each of counters 0 to 15, 28
and 29 counts within eight cycles of its event. The event is the strobe cycle
for link, strobe and fast-command events (cycle 0 of the crossing, or the
cycle of a strobe ignored at another phase), phase 0 for a missing strobe, and
the cycle in which the byte is judged for ``CNT_REFUSED``. The upset counters
25 to 27 count from the end of reset, with the delay given under Redundancy
and upsets.

Bank space
^^^^^^^^^^

Bank A occupies 0x8000 to 0x9FFF and bank B 0xA000 to 0xBFFF. Offsets below are
from the bank's base. Each constant is little endian over the bytes shown, and
commits on its last byte.

=======  ============  ========  =====  ====================  ==========================
Section  Offset        Stride    Bytes  Constant              Format, reset value
=======  ============  ========  =====  ====================  ==========================
CAL      0x0000+2i     cell i    2      GAIN[i]               unsigned 12, 11 fraction bits, 2048
CAL      0x0060+3i     cell i    3      THR[i]                unsigned 18, 0
CLU      0x00F0                  3      SEED_THR              unsigned 18, 0
CLU      0x0100+6i     cell i    6      NBR[i]                48-bit row, bit j = cell j, hexagonal table
FEAT     0x0220+5k     feat k    2      OFFSET[k]             signed 16, 0
FEAT     +2                      2      SCALE[k]              unsigned 12, 0
FEAT     +4                      1      SHIFT[k]              unsigned 5, 0
L1W      0x0300+24j+i            1      W1[j][i]              signed 8, 0
L1R      0x0600+5j               2      B1[j]                 signed 16, 0
L1R      +2                      2      M1[j]                 unsigned 12, 0
L1R      +4                      1      S1[j]                 unsigned 5, 0
L2W      0x0700+32j+i            1      W2[j][i]              signed 8, 0
L2R      0x0900+5j               5      B2[j], M2[j], S2[j]   as L1R
HW       0x0980+16o+i            1      WH[o][i]              signed 8, 0
HR       0x09A0+5o               5      BH[o], MH[o], SH[o]   as L1R
OUT      0x09B0                  2      QTHR                  signed 10, 0
OUT      0x09B2                  1      ESHIFT                unsigned 4, 0
HW       0x09C0+i                1      WH[2][i]              signed 8, 0
HW       0x09D0+i                1      WH[3][i]              signed 8, 0
HR       0x09E0                  5      BH[2], MH[2], SH[2]   as L1R
HR       0x09E5                  5      BH[3], MH[3], SH[3]   as L1R
=======  ============  ========  =====  ====================  ==========================

Both banks reset to these values, and bank A is active after reset. With the
reset values the correction is exp(0), the position corrections are zero, and
the block reports cluster energies as calibrated and the centroid
``ubar >> 3``.

The HW section holds the rows of head outputs 0 and 1 at 0x0980 + 16o + *i*
and those of outputs 2 and 3 (*du* and *dv*) at 0x09C0 + 16(o - 2) + *i*. The
HR section holds entry *o* at 0x09A0 + 5o for outputs 0 and 1 and at
0x09E0 + 5(o - 2) for outputs 2 and 3. The rows of outputs 2 and 3 sit above
OUT, and not next to those of outputs 0 and 1, so that every constant of
release 1.0 keeps its offset. Offsets 0x09B3 to 0x09BF and from 0x09EA to the
end of the bank are unused, and the last offset of the bank map is 0x09E9.
The new rows and entries are read with those of outputs 0 and 1, on the same
section buses and inside the same windows (see Internal schedule).

A bank image written for ``REVISION`` 0x01 or 0x02 ends at offset 0x09B2.
Before you load it into a block of ``REVISION`` 0x03, pad it with zeros to
offset 0x09E9 and write it whole. If you write only its own bytes, the
position rows keep whatever the bank held before, so U and V are corrected
by weights of another network, and the CRC of the bank covers bytes that the
image does not have. Zero position rows give the output words of release 1.0.

A bank byte is refused when it addresses the active bank, when a swap is
armed, when it is judged inside the blocked window after a swap, or when it
breaks the order of a constant as given below. The cycle in which a byte is
judged is given under I2C target. The blocked window after
a swap in crossing *n* starts at the edge at which the swap executes, the end
of cycle 1, and ends at the start of crossing *n* + 10, because crossings
started before the swap still read the old bank until then. The window counts
crossing starts, relock crossings included, so crossing *n* + 10 is the tenth
crossing to start after crossing *n*, at phase 0 or at a relock strobe, and
its cycle 0 is the first cycle after the window. Without a relock, the window
holds cycles 2 to 139 after the swap strobe. A byte judged in cycle 1 is
refused as well, because the swap is still armed then, and a byte judged in
cycle 140 is taken. For example, a byte whose eighth SCL rise is first sampled
at the end of cycle 100 after the swap strobe is judged in cycle 140. Crossing
*n* - 1, the last one computed with the old bank, reads its last section in
cycle 116 after the swap strobe, and a relock flushes every crossing started
before it, so no taken byte can reach a crossing whose output is sent.

A byte above the first of a multi-byte constant (position *p* of 1 or more)
is taken only when the bank write judged just before it, in either bank, was
the byte at position *p* - 1 of the same constant in the same bank and was
taken, and when the rules above take it as well. Otherwise it is refused,
whatever the bank state. Bank reads and control-space accesses between the
bytes do not matter, and neither does a STOP or a START. The first byte of a
constant, a one-byte constant and an unused offset are judged by the rules
above alone. After reset no byte has been written, so a byte above the first
of a constant is refused until its lower bytes have been written. A constant
whose lower byte was refused, or that another bank write interrupted, keeps
its old value, and every later byte of it is refused until you write it again
from its first byte. Auto-increment over whole constants always meets this
rule.

Unused offsets inside a bank follow the same rules as the one-byte constants.
A refused byte is not acknowledged, is counted in ``CNT_REFUSED``, sets
``STATUS.WRITE_REFUSED`` and leaves the holding register alone. Reads of either
bank are always allowed.

CRC readback
^^^^^^^^^^^^

aa_wts computes a CRC of each bank in the background, so that you can confirm
a loaded bank without reading every byte back, and a monitor can see a bank
that no longer holds what was loaded. ``REVISION`` 0x02 identifies a block
with this feature.

The image of a bank is the sequence of 2,538 bytes that I2C reads from its
offsets 0x0000 to 0x09E9, in increasing order. Unused offsets read as zero and
every constant reads back masked to its width, so the image is formed from
the written values with the byte masks below. A signed 10-bit ``QTHR``
written as 0xFFFB, for example, reads back as 0xFB 0x03. The CRC is the
CRC-32 of IEEE 802.3 over the image, with the reflected polynomial
0xEDB88320, an initial value of all ones and a final complement, which is the
value that zlib's ``crc32`` returns. The register header gives the image
length and the mask of every byte.

=====================  ===============================
Constant               Byte masks, lowest byte first
=====================  ===============================
GAIN, M1, M2, MH       0xFF 0x0F
SCALE                  0xFF 0x0F
THR, SEED_THR          0xFF 0xFF 0x03
NBR                    0xFF in all six bytes
OFFSET, B1, B2, BH     0xFF 0xFF
SHIFT, S1, S2, SH      0x1F
W1, W2, WH             0xFF
QTHR                   0xFF 0x03
ESHIFT                 0x0F
unused offset          0x00
=====================  ===============================

Walker
""""""

A walker in aa_wts reads bank A from offset 0 to offset 0x09E9, then bank B
over the same offsets, then bank A again, without end. It reads through the
request, read and response registers that serve I2C bank bytes, so every byte
it folds is the voted value of the three copies. The store's request register
holds at most one request per cycle. An I2C bank byte takes the cycle given
below, and the walker takes every other cycle, one offset per cycle. I2C
timing is therefore the same as without the walker, and every I2C bank byte,
read or written, to either bank, delays the walker by one cycle. Control-space
accesses, the CRC registers among them, do not use the store and never delay
the walker.

The cycle that a request takes is named by the edge that ends it:

=============================  ===============================================
Request                        Store cycle ends at
=============================  ===============================================
bank byte written              its commit edge *E* + 41, taken or refused
bank byte read                 *E*\ :sub:`a` + 35
walker read                    the next edge not taken by an I2C bank byte
first walker read after reset  B3, offset 0 of bank A
=============================  ===============================================

Here *E* is as defined under I2C target and *E*\ :sub:`a` is the first edge at
which ``i2c_scl`` is sampled high for the acknowledge bit before the read byte
(for the first byte of a read, the acknowledge of the device address). A
walker read samples the bank at the edge that ends its cycle, so it sees every
byte committed at that edge or earlier.

A pass over bank *X* is the 2,538 walker reads of offsets 0x0000 to 0x09E9 of
*X*, from the read that ends at edge *F* to the read that ends at edge *L*.
Without I2C bank traffic *L* = *F* + 2,537, a pass pair takes 5,076 cycles
(9.1 us) and the next pass over the other bank begins at edge *L* + 1.

Publication
"""""""""""

At edge *L* + 3 the result of the pass over *X* loads ``CRC_X`` and sets
``FRESH_X``, unless the pass is spoiled. A byte taken into *X* (a bank write
that is not refused, whether it completes a constant, fills a holding lane or
addresses an unused offset) spoils the pass when its commit edge lies from
*F* - 1 through *L* + 3. A spoiled pass leaves ``CRC_X`` unchanged and does
not set ``FRESH_X``. Every byte taken into *X* clears ``FRESH_X`` at its commit
edge, and at edge *L* + 3 that clear wins over the set. A refused byte changes
nothing here. Bytes taken into the other bank do not affect the pass over *X*. An I2C
byte takes the store cycle that ends at its own commit edge, so no commit edge
is ever *F* or *L*.

``FRESH_X`` set therefore means that ``CRC_X`` is the CRC of the image that
bank *X* has held since before the pass that published it began, and that no
byte has been taken into *X* since. A swap, a resync, a relock, a link reset,
BC0, the lock and the loss of the strobe change neither the walker, nor a
CRC, nor a FRESH bit. Hardware reset clears ``CRC_A``, ``CRC_B``,
``FRESH_A``, ``FRESH_B`` and both snapshots and restarts the walker at
offset 0 of bank A, so a pass cut by reset is never published. Without I2C
bank traffic the first pass over bank A publishes at edge B2543 and the first
over bank B at edge B5081.

The worst case from a taken byte into *X* to its CRC is a byte that commits
at edge *F* - 1 of a pass over *X*. That pass is spoiled, the walker passes
over the other bank and then over *X* again, so ``CRC_X`` includes the byte,
with ``FRESH_X`` set, from edge *C* + 7,617 + *R* at the latest. Here *C* is
the commit edge of the last byte taken into *X*, and *R* is the smallest
number such that exactly *R* I2C bank bytes have store cycles that end after
*C* and no later than edge *C* + 7,617 + *R*. Without I2C bank traffic after
the last byte the bound is 7,617 cycles (13.6 us). Note that at the shortest bus timing a
read of a CRC register that follows a bank write needs about 7,660 cycles to
fetch byte 0, which is longer than the bound, so you normally find
``FRESH_X`` set again. It stays clear while bank bytes keep arriving, because
every byte clears it and spoils the pass in progress.

Reading the CRC registers
"""""""""""""""""""""""""

``CRC_A`` and ``CRC_B`` are read-only and five bytes long. Bytes 0 to 3 hold
the CRC, least significant byte first, and byte 4 holds ``FRESH_X`` in bit 0
and zero in bits 7 to 1. A control-space byte is fetched in the cycle that
ends at edge *E*\ :sub:`a` + 34. A read of byte 0 returns bits 7 to 0 of the
CRC as held in its fetch cycle and loads the register's own snapshot with
bits 31 to 8 and ``FRESH_X`` of that same cycle. A read of byte 1, 2, 3 or 4
returns the snapshot of that register, which the other register never
changes. A register read low byte first in one transfer therefore returns one
published result with its own FRESH bit, whatever the walker publishes
meanwhile. A read of byte 0 whose fetch cycle ends at the publishing edge
returns the old result, and one fetched a cycle later returns the new. A
snapshot resets to zero, so a read of bytes 1 to 4 before any read of byte 0
returns zero. Writes to the CRC registers are acknowledged and dropped.

Redundancy and upsets
---------------------

Every flop of the block is either data or control. Data is a flop whose value
belongs to one crossing and is loaded from that crossing's data: cell codes and
delayed link words, energies, sums, counts, ring labels and ownership, seeds,
features, products, accumulators, activations, per-cluster results and flags,
slot valid bits, packed and staged output words, and the crossing record (BC
and status) and sideband carried with them. A copy of a constant, of the
crossing's bank or of the test pattern that is taken for one crossing, or for
one beat of it, and reloaded for the next is data as well: the staged weight
rows of the MAC arrays, the requantization multipliers and shifts staged for
each group of lanes, the bank bit of the header and a link word replaced by
the test pattern. An upset in data can corrupt only the crossing that holds
it, so data is held once.
Control is every other flop: configuration, counters, FSMs, lock and fill
state, the phase, the command and strobe decisions, holding registers and
pointers, and event flops that feed counters. Counters 16 to 24 and 30 take their events from the result registers of the
sent crossing, which are data, so an upset there can change the count of that
crossing together with its words and nothing beyond it.

Every control flop is held in three copies. Each copy holds its value through
its own majority voter, and a write or a state step loads all three copies from
logic driven by the voted value, so a single upset is outvoted at once
and repaired at the next edge. The copies agree again within one cycle. A write
replaces all three copies. Where a control signal can be decoded from the voted
phase (the load enables of the pipeline stages), it is decoded and not stored.
The operand selects of the MAC arrays in aa_l1 and aa_l23 (the beat of each
layer and of the head, the cluster of layer one, the first requantization
group, and the bias beat and narrow saturation of the head) are the
exception.
They are decoded one cycle ahead and registered, so that no phase decode lies
in front of a multiplier, and are therefore held in three copies like any
other control state.
A flop of data that steers control state is held as control. In aa_rx the BC,
commands and link mask taken with a crossing, and the per-link error flags, are
triplicated because they update the misalignment state and the link counters
beyond the crossing. The test-pattern flag of the crossing is taken with them,
because it comes from configuration and not from the link words. The delay
lines and the captured link words stay data although they feed the link
counters, as listed under the exceptions below.

The comparison of the copies raises at most one correction event per cycle and
group. Each event is counted a fixed number of cycles after the cycle in which
the copies disagree, at most five. The copy comparison takes up to two register
levels and each group's OR tree three, so a disagreement in cycle *t* is
counted at the end of cycle *t* + 5 at the latest, and the new count can be
read from the next cycle. A unit that registers its flags again before they
reach aa_ctl adds those levels.

========  ===============================================================================
Group     Contents
========  ===============================================================================
WTS       both banks, the bank-write holding register and the register that follows
          the constant in progress, swap and bank-history state,
          the request, decision, read and response registers of bank access, and
          the CRC walker (offset, bank, accumulator, tags of reads in flight,
          spoiled flags, results and FRESH bits)
REG       control-space registers, counters, the counter and CRC snapshot registers and the
          I2C pointer, shift and read registers and holding register
CTL       phase copies, strobe and command decisions, BC and fill counters, lock, I2C
          pin synchronizers, filters and FSM, the crossing fields, error flags and
          misalignment state of aa_rx, the late-slot flag, and the control state of
          every pipeline unit
========  ===============================================================================

The three copies of the phase register, the lock flag and the late-slot flag
are also brought out one by one (``phase_copy``, ``locked_copy`` and
``late_slot_copy`` of aa_ctl), so that a unit can vote them once per copy and
decode per-copy enables from its own vote.

Reset is triplicated as well: reset tree *k* resets copy *k* of every protected
register. The copy comparisons and the OR-tree stages are held once and are
reset by tree 0 directly, never by a vote of the trees, so every reset empties
them together with the counters. Every tree is the majority of the same three
synchronizers, through a kept voter of its own, so a single upset in a
chain stage is outvoted in every tree. It resets nothing, releases nothing and
is not counted (see Reset). A vote per tree, and not one synchronizer per tree,
is needed because a pulse that reached only tree *k* would reset copy *k* two
cycles later, possibly in the next crossing, where an allowed upset of another
copy of the same bit would leave two copies wrong. The synchronizer chains are
not compared with each other.

Exceptions
^^^^^^^^^^

Four kinds of flop that affect control state are held once or are not
compared.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Flops
     - Reason
   * - copy comparisons and the OR tree stages that carry events to the upset
       counters
     - An upset there can only add or drop one counted event, and it never
       changes a voted value. They are reset by tree 0, so a reset drops the
       events in flight.
   * - first stage of the I2C pin synchronizers
     - Held in three copies and voted, but not compared, because the copies may
       resolve a pin edge one cycle apart. Each copy is reloaded from the pin at
       every edge, so an upset there is outvoted and gone after one cycle, but it
       is not counted.
   * - link delay lines and captured link words of aa_rx
     - Held once as data, because triplicating twelve delay lines of eight
       32-bit words would triple the largest flop group outside the banks. A
       single upset in a word shows as a parity error of that link in one
       crossing. The link's cells are zero for that crossing, ``CNT_LINK`` of
       the link counts one and its bit in ``LINK_ERR_STICKY`` is set. The
       misalignment state is left alone, because a word with a parity error
       never updates it.
   * - reset synchronizer chains
     - Three synchronizers of two chains each, voted by a kept voter per
       reset tree, as described above. An upset there is outvoted and not
       counted.

Concurrent requests
-------------------

=================================================  ===================================================
Requests                                           Outcome
=================================================  ===================================================
I2C write and upset of the same copy in one cycle  the write wins in all three copies; the correction
                                                   event may or may not be counted
Counter increment and clear in one cycle           the clear wins, the increment is lost,
                                                   and likewise for sticky status bits
Bank swap and resync in one crossing               the swap executes for the relocked crossing
Bank swap and ``CTRL.ARM`` write in one cycle      the command sees the armed state before the write
Bank write inside the blocked window               refused as above
Byte of a constant refused by the bank rules       the refusal ends the constant, every later
after its lower byte was taken (active bank,       byte of it is refused, and the constant keeps
armed, blocked window)                             its old value
Swap, arm or disarm between two bytes of a         no effect on the order, so the next byte
constant, with no bank write between               continues the constant if the bank rules take it
Bytes of two constants interleaved                 each byte above the first that does not follow
                                                   its own lower byte is refused, and a constant
                                                   commits only when written whole in order
Register write and crossing start                  the write applies from the first crossing whose
                                                   cycle 1 follows the commit
Resync and link reset in one crossing              both act, then the crossing's words are taken
Two strobes closer than 14 cycles                  the second is examined as a strobe at another phase
Relock strobe in old phase 13                      the output due at the old phase 0, which falls in
                                                   the cycle after the relock strobe, is still sent
                                                   with ``m_valid``
Write to a read-only register                      acknowledged and dropped
I2C transfer and the locking strobe or a relock    the transfer goes on as if no strobe had arrived
Swap armed before the first lock                   executed by the first bank-swap command taken,
                                                   which can be that of the locking strobe
I2C bank byte and walker read in one cycle         the I2C byte takes the store and the walker
                                                   slips by one cycle
Byte taken into bank *X* at edge *F* - 1 of a      the pass is spoiled and not published
pass over *X*
Byte taken into bank *X* at the publishing edge    the pass is spoiled, ``FRESH_X`` is clear and
*L* + 3                                            ``CRC_X`` keeps its old value
Byte taken into the other bank during a pass       no effect on the pass
Read of ``CRC_X`` byte 0 fetched in the cycle      the old result, bytes 1 to 4 from the snapshot
that ends at the publishing edge of *X*            taken in that cycle
Read of ``CRC_X`` while ``CRC_Y`` publishes        ``CRC_X`` and its snapshot are not affected
Hardware reset in mid-pass                         the pass is dropped, both CRCs and FRESH bits
                                                   clear, the walker restarts at bank A offset 0
Swap, resync, relock or link reset in mid-pass     no effect on the walker, the CRCs or FRESH
Swap between crossings *n* and *n* + 1 that        crossing *n* takes all four head outputs and
changes the position rows and ``ESHIFT``           ``ESHIFT`` from the old bank, crossing *n* + 1
                                                   from the new one, in every cluster
Clip of *du* and of *dv* in one cluster            one POS flag, one count in ``CNT_POS_SAT``
Clip of *du* and clip of U in one cluster          POS flag and count from the *du* clip, nothing
                                                   from the U clip
=================================================  ===================================================

Internal schedule
-----------------

The units form a static pipeline driven by the voted phase. The table gives the
cycle at whose end each unit's result for crossing *n* is registered, and how
long it stays valid. Interfaces per cluster give the cycle for cluster *c*.

=============  ===================  ==============  =============================================
Unit           Registered at end    Valid through   Contents
=============  ===================  ==============  =============================================
aa_rx          3                    17              48 cell codes, bad-link bits, BC, status
aa_cal         7                    21              48 energies, saturation bits, total
aa_seed        27                   41              seeds, valid slots, overflow, record
aa_clus        35                   49              ring labels, sums, counts, unclustered
aa_feat        62                   76              3 x 24 features, flags, sideband
aa_l1          74 + 4c              78 + 4c         32 activations and flags of cluster c
aa_l23         94 + 4c              98 + 4c         z, q and flags of cluster c
aa_l23         95 + 4c              99 + 4c         du, dv and position clip of cluster c
aa_exp         116 + 4c             130 + 4c        Eout, q, du, dv and flags of cluster c
aa_out         132                  143             packing inputs, U and V
staging        136, 137, 138        150, 151, 152   three staging copies
output regs    139                  153             voted to the port
=============  ===================  ==============  =============================================

Layer one reads the operands of beat *b* of cluster *c* in cycle 63 + 4c + b
and multiplies them in the next cycle. Layer two reads its operands in cycle
75 + 4c + b, also one cycle ahead of its multiply. The requantization
multipliers and shifts of a group of lanes are read one cycle ahead of the
group's multiply as well, in cycles 69 + 4c and 70 + 4c for layer one and
81 + 4c and 82 + 4c for layer two. The head has two beats per cluster on its
32 multipliers, one per pair of outputs, and reads its operands in the cycles
below:

======  ==========  ==========  ==========  ===========  ===========  ============
Beat    Outputs     HW rows     Products    Biases       *M* and *S*  Registered
                    read                    read         read         at end
======  ==========  ==========  ==========  ===========  ===========  ============
0       z, q        87 + 4c     88 + 4c     90 + 4c      90 + 4c      94 + 4c
1       du, dv      88 + 4c     89 + 4c     91 + 4c      91 + 4c      95 + 4c
======  ==========  ==========  ==========  ===========  ===========  ============

The biases are read when the products are summed into the accumulator, as in
release 1.0, so the head bias bus must hold the crossing's bank through
cycle 99, which the HW window covers.

Beat 0 is the head of release 1.0 to the cycle, so the log correction, the
quality and the flags reach aa_exp in the same cycles
as before, and the energy path keeps its schedule, its section reads and
their margins inside the windows. The beats are split by output pair and not
by input half for this reason. A split by input half would delay every head
result by one cycle and the exponential stage with it. The sideband read and
the ``ESHIFT`` read of cluster 2 would then move to cycles 104 and 124, the
last cycles of their windows, and any further delay out of them. Only *du*
and *dv* arrive one cycle later, and aa_exp and aa_out have room for them.
Both beats of all three clusters lie inside the windows of the HW section and
of the head multipliers and shifts, so a crossing uses one bank for all four
head outputs. The head uses its multipliers in six of the fourteen cycles of
a crossing.

aa_exp carries *du*, *dv* and the position clip one cycle behind *z* and *q*
and loads them with the cluster at the end of cycle 116 + 4c. aa_out takes
*du* and *dv* with the energies at the end of cycle 129, takes ubar and vbar
from the sideband in cycle 132 and registers U and V at the end of that cycle
in place of the centroid, so the packing logic and everything after it are
those of release 1.0.

The per-cluster sideband (raw energy, ubar and vbar, link-error flag, slot
valid, overflow, BC and status) leaves aa_feat with the features and reaches
aa_exp (valid cycles 91 to 104) and aa_out (valid cycles 119 to 132) through a
delay line in aa_top that shifts at phase 6.

Each bank section is read by one unit inside one window of at most fourteen
cycles. During the window the section bus carries the bank of the crossing
that the window serves. This holds for every crossing started at or after the
last lock or relock. In the relock cycle and the cycle after it the section
buses may still follow the old phase, and in the cycle after a relock the
registered operand selects of the MAC arrays do as well. This affects only
crossings started before the relock, whose outputs are flushed. A reset clears
those selects, which affects only crossings whose outputs the fill counter
holds back.

==============================  ==========
Section bus                     Window
==============================  ==========
CAL                             4 to 17
CLU for aa_seed                 8 to 21
CLU neighbor table for aa_clus  28 to 41
FEAT                            49 to 62
L1W, L1 biases                  63 to 76
L1 multipliers and shifts       67 to 80
L2W, L2 biases                  75 to 88
L2 multipliers and shifts       79 to 92
HW, head biases                 87 to 100
Head multipliers and shifts     89 to 102
OUT ESHIFT                      111 to 124
OUT QTHR and the crossing bank  117 to 130
==============================  ==========

Builds
------

The default build has every feature. The define ``AA_NO_EXP`` replaces the
exponential stage by the linear factor given above, and ``AA_NO_SHAPE`` removes
the moments and ring fractions and drives the six shape features to zero. Both
keep every port, register, address and the 140-cycle latency, and both keep
the position head with its outputs *du* and *dv*, the corrected centroid, the
POS flag and ``CNT_POS_SAT``. The position outputs never pass through the
exponential stage, and ubar and vbar are not shape features, so neither
define has a reason to touch them.

Layout sizes
^^^^^^^^^^^^

A unit of more than 40,000 cells is laid out at a reduced size. The size is
set only through defines, either those of the shared header (cell, link and
neuron counts) or the unit's own, so every stage keeps its logic and only its
width or depth shrinks. The layout config ``syn/pnr/config.mk`` holds the
defines of each reduced unit in its ``PNR_SIZE_`` lines. No reduced size is a
build of the block.

=======  ====================================================
Unit     Reduced size
=======  ====================================================
aa_cal   16 cells, 4 links
aa_seed  24 cells, 2 cells per broadcast beat
aa_clus  8 cells, 2 links
aa_feat  24 cells, cluster slot 0, features 0 and 6
aa_l1    4 neurons
aa_l23   2 layer-two neurons, four head outputs of 2 inputs
aa_wts   one word per section, two layer-one weights, one
         neighbor row of 48 bits, one head output in the
         position rows and entries
=======  ====================================================

The defines of the units themselves are listed below.

======================  ==============================================================
Define                  Effect
======================  ==============================================================
``AA_SEED_BCAST``       cells of aa_seed per broadcast beat
``AA_FEAT_CLUSTERS``    cluster slots that aa_feat computes. The others are captured
                        as empty.
``AA_FEAT_KEPT``        mask of the features that keep their standardization lane,
                        bit *i* for feature *i*
``AA_WTS_`` defines     word counts of the sections of aa_wts (``aa_wts_defines.vh``)
======================  ==============================================================

A feature outside ``AA_FEAT_KEPT`` is zero, and the saturation flag is taken
from the kept features only. A dropped mean feature also drops its mean
(ubar or vbar) from the sideband, and the projections, weighted sums and
ratios that no kept feature reads are not built. The layout keeps features 0
and 6
(``AA_FEAT_KEPT=65``, log_e and var_u). It therefore holds the whole
reciprocal, the widest ratio multiply (SUU), one log and two standardization
lanes at full width and depth, and the column projection and the SU and SUU
weighted sums with all three adder levels in use. It leaves out the SUV
subtraction with the diagonal projection and its weighted sum, the ring-sum
fetch of the ring fractions, the seed coordinate table, the count capture and
the whole v side. Its column adder trees (5 of 8 slots at 24 cells) are three
levels deep but not full.

The other reduced units keep depths that follow their reduced sizes:

* aa_seed ORs 2 losing compares per cell instead of 4 and merges in five tree
  levels instead of six,
* the aa_l23 head sums 2 terms instead of 16,
* aa_cal and aa_clus sum 2 and 1 group totals instead of 6,
* aa_wts shrinks only the word counts of its sections, so its byte-position
  and read folds are at most one level deep instead of ten (768 layer-one
  weights), and its copy comparison has a widest fan-in of 13 (the read bytes)
  instead of 79 (a bank of layer-one weights). Its one head output is placed
  in the position rows and entries above OUT (``AA_WTS_HEAD_N=1``
  ``AA_WTS_HEAD_POS=1``), so every head array keeps the decoder of the upper
  region. The release 1.0 head rows use the same decoder as every other
  array and are left out, so the store holds as many bits as at its release
  1.0 layout size. ``AA_WTS_HEAD_POS`` counts the head outputs placed above
  OUT, and the others sit at the release 1.0 offsets.

Size checks
^^^^^^^^^^^

A build of the block has its own sizes only: 12 links, 48 cells, 24 features
and the 24-32-16-4 network, with the ``AA_WTS_`` and ``AA_FEAT_`` defines at
their defaults. A reduced size is legal only in a build of the one unit it is
meant for, and only where the unit's rules below hold. Every rule is checked
at elaboration.
When a rule is broken, a generate branch instantiates a module that does not
exist, and its name states the rule, for example
``aa_error_AA_NUM_CELLS_not_a_multiple_of_AA_SEED_BCAST``. Verilator, slang
and Yosys all stop on it and print that name (Yosys in its log, as ``make
elab`` writes it). A branch that is not taken adds no logic.

==========================  ==========================================================
Checked in                  Rule
==========================  ==========================================================
aa_rx                       ``AA_NUM_LINKS`` fills ``AA_LINKS_W`` and ``AA_DELAYS_W``
                            (12 links), and ``AA_CODES_W`` is 28 bits per link
aa_cal                      ``AA_NUM_CELLS`` is a multiple of 8 (the group sums),
                            ``AA_CODES_W`` is 7 and ``AA_ES_W`` 18 bits per cell
aa_seed                     ``AA_NUM_CELLS`` is a multiple of ``AA_SEED_BCAST``, in
                            at most 13 beats and at most 64 cells (six merge levels),
                            ``AA_ES_W`` is 18 bits per cell and ``AA_NBR_W`` the
                            square of the cell count
aa_clus                     ``AA_NUM_CELLS`` is a multiple of 8 below 64 (the group sums
                            and the 6-bit cell counts) and 4 per link, ``AA_ES_W``,
                            ``AA_NBR_W`` and ``AA_RINGS_W`` (2 bits per cell) follow it
aa_feat                     ``AA_FEAT_KEPT`` keeps at least one of features 4 to 8 and
                            no bit above feature 23, ``AA_FEAT_CLUSTERS`` is 1 to 3,
                            ``AA_NUM_CELLS`` is at most 64, ``AA_NUM_FEAT`` fills
                            ``AA_FEATS_W`` (24 features), ``AA_ES_W`` and
                            ``AA_RINGS_W`` follow the cell count
aa_l1                       ``AA_L1_IN`` fills ``AA_FEATS_W``, ``AA_L1W_W`` and
                            ``AA_L1_ACTS_W`` follow ``AA_L1_N``
aa_l23                      ``AA_L2_IN`` fills ``AA_L1_ACTS_W``, ``AA_HEAD_IN`` equals
                            ``AA_L2_N``, ``AA_L2W_W``, ``AA_L2_ACTS_W`` and ``AA_HW_W``
                            follow the counts
aa_mac_array (aa_l1,        the inputs are a multiple of the beats, a beat of more than
aa_l23)                     8 lanes has a multiple of 8, a head split into output beats
                            has one input beat and one requantization group, and the
                            neurons are a multiple of the requantization groups (2 in
                            layer one and layer two)
aa_wts                      every ``AA_WTS_`` count is at least 1 and at most its
                            shared size, so no section runs into the next one, and
                            ``AA_WTS_HEAD_POS`` is 1 or 2 and at most
                            ``AA_WTS_HEAD_N``, which leaves at most two head outputs
                            at the offsets of release 1.0
aa_top                      every ``AA_WTS_`` count equals its shared size
                            (``AA_WTS_HEAD_POS`` equals 2), the layer
                            sizes fill the weight sections of the bank map (768 and
                            512 weights, and 32 for each pair of head outputs), and
                            ``AA_FEAT_CLUSTERS`` and ``AA_FEAT_KEPT`` keep their
                            defaults
==========================  ==========================================================

The rules of one unit are checked in the order of the table row, and the
first one broken stops the build. aa_top does not check ``AA_SEED_BCAST``. The
block is tested only with the default of 4 cells per beat.
