Exponential stage
=================

The exponential stage (``aa_exp``) turns the log correction *z* of each cluster
into an approximation of exp(*z*) and multiplies the raw cluster energy *E* by
it. The approximation comes from a hyperbolic CORDIC in rotation mode.
Rotation starts from the integer vector x = y = 1, so x and y stay equal and a
single datapath is enough: every iteration scales x by (1 + d·2^-s). The early
iterations need only the fraction bits that their shifts have produced, which
keeps the first stages narrow, and the first five iterations are merged into
one pipeline stage. The CORDIC gain is never removed from x. Its reciprocal is
multiplied into the raw energy while the iterations run, and the CORDIC result
goes straight into the energy multiply. This follows two ideas of the paper
"Efficient Pipelined CORDIC Hardware Design Based on Stepwise Word-Length
Increment Optimization" (section 2.1, integer initialization with the gain
compensation merged into a later multiply, section 2.2, word-length increment
model, and section 3.2, merging of low-width stages with retiming), with the
word-length model worked out again for the hyperbolic shift sequence.

Everything below is integer arithmetic. If your reference model follows it
exactly, it is bit-exact with the RTL.

Inputs and outputs
------------------

==============  =====  ==================================================================
Value           Bits   Meaning
==============  =====  ==================================================================
*Z*             16     log correction from the head, signed Q15, -32768 to 32767
*E*             24     raw cluster energy from the sideband, unsigned
*k*             4      ``ESHIFT`` of the OUT section, 0 to 15
*X_19*          26     CORDIC result, K·exp(*Z* / 2^15) with 24 fraction bits, unsigned
*P*             71     product of *E*, *X_19* and the gain constant, *FP* = 45 fraction bits
*Eout*          16     corrected energy, unsigned
==============  =====  ==================================================================

The quality score, the position corrections *du* and *dv* and the valid bit
pass through unchanged, and so do the flags, except ``AA_FLAG_OUT_SAT`` and
``AA_FLAG_POS_SAT``. ``AA_FLAG_OUT_SAT`` belongs to this stage: it is set
when *Eout* clips and cleared otherwise, whatever value arrives with the
cluster. ``AA_FLAG_POS_SAT`` is the position clip of the head's second beat,
which arrives one cycle after the other flags (see Pipeline).

Iterations
----------

The stage runs 19 iterations with the shifts below. Shifts 4 and 13 are
repeated, as the hyperbolic sequence requires for convergence. The sum of
atanh(2^-s) over the sequence is about 1.118, which covers the whole input range.

=====  =====  ============  =============  ==========================
*i*    *s_i*  *w_i*         *A(s_i)*       Stage
=====  =====  ============  =============  ==========================
1      1      1             9215828        merged
2      2      3             4285116        merged
3      3      6             2108178        merged
4      4      10            1049945        merged
5      4      14            1049945        merged
6      5      19            524459         single
7      6      24            262165         single
8      7      24            131075         single
9      8      24            65536          single
10     9      24            32768          single
11     10     24            16384          single
12     11     24            8192           single
13     12     24            4096           single
14     13     24            2048           single
15     13     24            2048           single
16     14     24            1024           single
17     15     24            512            single
18     16     24            256            single
19     17     24            128            single, x only
=====  =====  ============  =============  ==========================

*w_i* is the number of fraction bits of x after iteration *i*, and *A(s)* is the
z constant of shift *s*.

Arithmetic
----------

Constants
^^^^^^^^^

``A(s) = floor(atanh(2^-s) · 2^24 + 1/2)``, the z constant with 24 fraction bits,
rounded to nearest. None of the 17 values lies near a tie, so a double-precision
evaluation gives the table above.

``K`` is the product of sqrt(1 - 2^(-2·s_i)) over all 19 iterations (0.8281594).
The gain constant is ``G = floor(2^21 / K + 1/2) = 2532305`` (2^21 / K is
2532304.89), a 22-bit unsigned value with 21 fraction bits. *G* is odd.

Iteration
^^^^^^^^^

The state is an integer *X_i* with *w_i* fraction bits and an integer *z_i* with
24 fraction bits. It starts at

* *X_0* = 1, *w_0* = 0,
* *z_0* = *Z* · 2^9.

For *i* = 1 to 19:

* *d_i* = +1 when *z_(i-1)* >= 0, and -1 otherwise (zero counts as positive),
* *w_i* = min(24, *w_(i-1)* + *s_i*),
* *a* = *X_(i-1)* · 2^(*w_i* - *w_(i-1)*),
* *X_i* = *a* + *d_i* · floor(*a* / 2^*s_i*),
* *z_i* = *z_(i-1)* - *d_i* · *A(s_i)*.

Up to iteration 6 the shifted term is exact, because *w_i* grows by the shift.
From iteration 7 on x keeps 24 fraction bits and the shifted term is truncated
toward zero (it is always positive). *X_19* has 24 fraction bits and lies
between 5111423 and 37766970 over all inputs, and *z_19* is not used.

Result
^^^^^^

The two products are exact:

* ``EG = E · G``, below 2^46, with 21 fraction bits,
* ``P = X_19 · EG``, below 2^71, with *FP* = 24 + 21 = 45 fraction bits.

``Eout = sat(rhe(P, 45 + k), 0, 65535)``, with ``rhe`` and ``sat`` as in the
interface specification (section "Rounding and saturation"). This is the only
rounding between the CORDIC and the output. *P* is never negative, so only the
upper clip can occur, and it sets ``AA_FLAG_OUT_SAT``.

Note that no exact tie reaches the rounding in this build. *X_19* has at most
18 trailing zero bits for any input, *G* is odd and *E* has at most 23, so *P*
has at most 41 trailing zero bits, while a tie at 45 + *k* needs exactly 44 + *k*.
The half-to-even rule therefore decides a result only in the AA_NO_EXP build.

For an empty slot (valid bit clear) *Eout*, *du*, *dv* and all seven flags
are zero, whatever *Z*, *E* and the position inputs are.

Merged stage
------------

Iterations 1 to 5 take their directions from parallel compares of *Z* against
constant thresholds, and their x and z results from two 32-entry tables. The
outcome is identical to running the five iterations one by one as above, so
you can ignore this section when you write a model.

Before iteration *j* (1 to 5) the directions *d_1* to *d_(j-1)* are known, and
*z_(j-1)* = *Z* · 2^9 - *S* with ``S = Σ_{i<j} d_i · A(s_i)``. The direction
*d_j* is therefore +1 exactly when ``Z >= T``, with the threshold
``T = ceil(S / 2^9)``. There is one threshold for each of the 31 prefixes, and
all 31 compares run in parallel on the 16-bit input. A tree of multiplexers
picks *d_2* to *d_5* by the directions above them.

The five directions form the pattern *p* (bit 4 is *d_1*, bit 0 is *d_5*, a one
bit stands for +1). Two tables indexed by *p* give

* ``XT[p] = Π_{i<=5} (2^s_i + d_i)``, which is *X_5* with 14 fraction bits
  (16 bits unsigned),
* ``ZT[p] = Σ_{i<=5} d_i · A(s_i)`` (26 bits signed),

and the stage produces *X_5* = ``XT[p]`` and *z_5* = *Z* · 2^9 - ``ZT[p]``.

The thresholds and tables are generated by ``rtl/exp/gen_exp_tables.py`` into
``rtl/exp/aa_exp_tables.vh``. The script evaluates the formulas above and also
runs all 65,536 inputs through the sequential iteration, checking that the
merged stage matches it, that every value fits its register and that no
*X_19* has more than 18 trailing zero bits.

Word lengths
------------

Rotation from x = 1 means that after iteration *i* the exact x has as many
fraction bits as the shifts so far add up to. The stage keeps all of them until
the sum reaches 24 and truncates from then on. x stays between about 0.30 and
2.25, so two integer bits suffice at every stage. z shrinks instead: after
iteration 5 it is below 2^-3 in magnitude, so the single-iteration stages carry
it in 22 bits (sign, 21 bits down to 2^-24).

======================  ==============  ================  ==================
Register after          x fraction      x width           z width
======================  ==============  ================  ==================
merged stage (it. 5)    14              16                22
iteration 6             19              21                22
iterations 7 to 18      24              26                22
iteration 19            24              26                none
======================  ==============  ================  ==================

The z register after iteration *i* never leaves the signed 22-bit range for
any input, which the generator checks exhaustively, so the 26-bit merged-stage
difference can be cut to 22 bits.

The widths of the energy multiply follow from where the gain is applied. The
gain has to reach *P* with about 20 significant bits for every energy, so that
its share of the error stays well below the CORDIC residual. At *E* = 1 the
product *E* · *G* has only 22 significant bits, so a fixed rounding point in
*EG* could drop at most two bits, and that would not remove one of its three
16-bit slices. *EG* is therefore kept whole. *X_19* is kept whole for the same
reason: its truncation error is already up to 13 · 2^-24, and at x = 0.30 a
cut to 16 bits (14 fraction bits) alone would cost 2^-13 relative. The product
*P* is exact and is rounded once, at the output.

==============  =====  ========  ==========================================
Value           Bits   Fraction  Split for the multiply
==============  =====  ========  ==========================================
*E*             24     0         16 + 8
*G*             22     21        16 + 6, constant
*EG*            46     21        16 + 16 + 14
*X_19*          26     24        16 + 10
*P*             71     45        summed from 6 partial products
==============  =====  ========  ==========================================

Error budget
------------

Because *EG* and *P* are exact, ``P / (E · 2^45)`` equals ``X_19 · G / 2^45``
for every *E* from 1 to 2^24 - 1, and its relative error against
exp(*Z* / 2^15) does not depend on the energy. Three terms make up that error:

* the residual angle after iteration 19, at most about atanh(2^-17) = 2^-17,
* the truncation of x in iterations 7 to 19, at most 13 · 2^-24 absolute or
  about 2^-18.5 relative at the smallest x,
* the rounding of *G*, at most 2^-22.3 relative.

The sum stays below 2^-16, which leaves the 2^-14 accuracy limit of the stage
a margin of four. At the largest unclipped output (65535) the relative error
is below one output LSB, and the final rounding adds at most half an LSB.

The accuracy target of the stage is a relative error of ``P / (E · 2^45)``
against exp(*Z* / 2^15) of at most 2^-14 over all 65,536 inputs, for a set of
raw energies that includes *E* = 1 and *E* = 2^24 - 1. ``make run-exp``
sweeps every input for six raw energies from 1 to 2^24 - 1 and measures a
largest relative error of 7.88e-6 (2^-16.95) at *Z* = -27373 for each of them,
with no input above 2^-14.

Pipeline
--------

The stage is a pipeline that takes one cluster every four cycles. The table
gives the cycle at whose end each step is registered for cluster 0 of a
crossing. Cluster *c* follows 4·*c* cycles later.

=======  ==============================================================
Cycle    Step
=======  ==============================================================
95       31 threshold compares and the direction tree, *Z*, *E*, flags
96       merged-stage tables, *X_5* and *z_5*
97-109   iterations 6 to 18, one per cycle
108      four partial products of *E* · *G*
109      sum of the two middle partial products
110      iteration 19 (x only), *EG*
111      six partial products of *X_19* · *EG*, none wider than 16 by 16
112      two row sums
113      *P*
114      bits 70 to 44 of *P* and the OR of bits 43 to 0
115      shift right by *k*, round decision, overflow
116      rounding, saturation, the cluster's output registers
=======  ==============================================================

*Z*, the quality score, the valid bit and the flags of cluster *c* are sampled
in cycle 95 + 4c, and *E* is taken from the sideband in the same cycle. *E*
waits in a delay line until cycle 108 + 4c, while the iterations run. *k* is
read in cycle 115 + 4c, inside the OUT section window. The outputs of cluster
*c* are held in their own registers from the end of cycle 116 + 4c until the
end of cycle 130 + 4c, when the next crossing replaces them. *du*, *dv* and
the position clip of cluster *c* are sampled one cycle later, in cycle
96 + 4c, because the head forms them in its second beat. They wait in a delay
line one stage shorter than that of the other inputs and are loaded with the
cluster's outputs at the end of cycle 116 + 4c.

The stage holds no control state. The choice of the entering cluster's energy
and the load of each cluster's output registers are decoded from the voted
phase, and every other register belongs to one cluster of one crossing. An
upset in the stage can therefore corrupt only the cluster that holds it, and
the stage's ``upset`` output is tied low.

AA_NO_EXP build
---------------

Without the CORDIC the factor is linear in *z* and carries no gain:
``Y = 32768 + Z`` with 15 fraction bits, a 16-bit unsigned value. The energy
is not multiplied by *G*, so ``P = E · Y`` with *FP* = 15, and
``Eout = sat(rhe(P, 15 + k), 0, 65535)``. *Y* and *E* wait in delay lines
until cycle 111 + 4c and then take the same multiply, rounding and output
cycles as the default build (111 to 116). Exact ties do occur in this build.
