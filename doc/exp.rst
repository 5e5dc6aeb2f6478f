Exponential stage
=================

The exponential stage (``aa_exp``) turns the log correction *z* of each cluster
into a factor *Y*, an approximation of exp(*z*), and multiplies the raw cluster
energy *E* by it. The factor comes from a hyperbolic CORDIC in rotation mode.
Rotation starts from the integer vector x = y = 1, so x and y stay equal and a
single datapath is enough: every iteration scales x by (1 + d·2^-s). The early
iterations need only the fraction bits that their shifts have produced, which
keeps the first stages narrow. The first five iterations are merged into one
pipeline stage, and the CORDIC gain is removed by a constant multiply after the
last iteration. This follows two ideas of the paper "Efficient Pipelined CORDIC
Hardware Design Based on Stepwise Word-Length Increment Optimization" (section
2.2, word-length increment model, and section 3.2, merging of low-width stages
with retiming), with the word-length model worked out again for the hyperbolic
shift sequence.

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
*Y*             22     exp(*Z* / 2^15) with *FY* = 20 fraction bits, unsigned
*Eout*          16     corrected energy, unsigned
==============  =====  ==================================================================

The quality score and the valid bit pass through unchanged, and so do the
flags, except ``AA_FLAG_OUT_SAT``. That flag belongs to this stage: it is set
when *Eout* clips and cleared otherwise, whatever value arrives with the
cluster.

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
The gain constant is ``G = floor(2^21 / K + 1/2) = 2532305`` (2^21 / K is 2532304.89),
a 22-bit unsigned value with 21 fraction bits.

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
toward zero (it is always positive). *X_19* has 24 fraction bits and is below
2^26, and *z_19* is not used.

Result
^^^^^^

``Y = floor((X_19 · G + 2^24) / 2^25)``, that is *X_19* · *G* rounded half up
to *FY* = 20 fraction bits. *Y* is below 2^22.

``Eout = sat(rhe(E · Y, 20 + k), 0, 65535)``, with ``rhe`` and ``sat`` as in the
interface specification (section "Rounding and saturation"). *E* · *Y* is never
negative, so only the upper clip can occur, and it sets ``AA_FLAG_OUT_SAT``.

For an empty slot (valid bit clear) *Eout* is zero and all six flags are zero,
whatever *Z* and *E* are.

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
merged stage matches it and that every value fits its register.

Word lengths
------------

Rotation from x = 1 means that after iteration *i* the exact x has as many
fraction bits as the shifts so far add up to. The stage keeps all of them until
the sum reaches 24 and truncates from then on. x stays between about 0.28 and 2.39, so
two integer bits suffice at every stage. z shrinks instead: after iteration 5
it is below 2^-3 in magnitude, so the single-iteration stages carry it in 22 bits
(sign, 21 bits down to 2^-24).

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

The accuracy target of the stage is a relative error of *Y* / 2^20 against
exp(*Z* / 2^15) of at most 2^-14 over all 65,536 inputs. The residual of the
last iteration, up to about atanh(2^-17), dominates the error budget of about
2^-17. ``make run-exp`` measures a largest relative error of 8.73e-6
(2^-16.81) at *Z* = -27407, with no input above 2^-14.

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
110      iteration 19 (x only)
111      four partial products of *X_19* · *G*
112      sum and rounding, *Y*
113      four partial products of *E* · *Y*, 12 by 11 bits each
114      sum, the 46-bit product
115      shift right by *k*, round bit and sticky bit
116      rounding, saturation, the cluster's output registers
=======  ==============================================================

*Z*, the quality score, the valid bit and the flags of cluster *c* are sampled
in cycle 95 + 4c, and *E* is taken from the sideband in the same cycle. *k* is
read in cycle 115 + 4c, inside the OUT section window. The outputs of cluster
*c* are held in their own registers from the end of cycle 116 + 4c until the
end of cycle 130 + 4c, when the next crossing replaces them.

AA_NO_EXP build
---------------

Without the CORDIC the factor is linear in *z*: ``Y = 32768 + Z`` with
*FY* = 15, a 16-bit unsigned value. The energy multiply, rounding and
saturation are the same, ``Eout = sat(rhe(E · Y, 15 + k), 0, 65535)``, and
the outputs appear in the same cycles.
