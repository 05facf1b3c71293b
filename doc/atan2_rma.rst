============================================
Reciprocal-Multiply-Arctangent atan2 Channel
============================================

1 Design
========

``tks_rma_atan2`` converts a sine/cosine sample pair into a binary angle by a
method that shares no arithmetic with the CORDIC channel. The pair is folded
into the first octant by its signs and by a swap, so that 0 <= b <= a. Both
values are shifted left until a lies in [0.5, 1). The reciprocal r = 1/a is
evaluated, the quotient z = b * r is formed by one multiply, and the
arctangent atan(z) / pi is evaluated. The octant is then restored and the
angle is rounded to the sample width. A new sample can enter on every clock
cycle and there is no backpressure.

The reciprocal and the arctangent are each evaluated by one instance of
``tks_tblpoly``. It looks up a table with the leading bits of its argument
and evaluates a polynomial of degree 0, 1 or 2 in the remaining bits. The
degree and every width are derived from ``SAMPLE_W`` by functions of
``tks_rma_pkg``, and the table entries are computed at elaboration with
SystemVerilog real functions. The decomposition and the split of the error
budget follow the article "Hardware implementations of fixed-point Atan2"
(de Dinechin and Istoan, ARITH 22, 2015, section on the
reciprocal-multiply-arctangent method). An elaboration-time check stops the
build unless the error budget of section 7 is below one ulp.

The result is delayed so that it leaves exactly ``LATENCY`` cycles after the
sample arrives, which lets both channels present the same sample in the same
cycle.

2 Interface
===========

The parameters are ``SAMPLE_W`` (written W below), which ranges from 10 to
24 with a default of 18, and ``LATENCY``, which the top level sets to the
latency of the CORDIC channel. The build stops at elaboration when
``LATENCY`` is shorter than the raw latency of section 6. The ports are
listed in the following table.

============== ===== ====== ================================================
Port           Dir   Width  Function
============== ===== ====== ================================================
clk_i          in    1      Clock
rst_ni         in    1      Asynchronous reset of the valid pipeline, low
in_valid_i     in    1      Sample present
in_ok_i        in    1      Sample judged valid upstream
in_x_i         in    W      Cosine, signed
in_y_i         in    W      Sine, signed
out_valid_o    out   1      Result present
out_ok_o       out   1      Result carries an angle
out_angle_o    out   W      Binary angle, signed
============== ===== ====== ================================================

out_valid_o is in_valid_i delayed by exactly ``LATENCY`` cycles. out_ok_o is
high when out_valid_o is high, in_ok_i was high and the pair was not (0, 0).
out_ok_o is low whenever out_valid_o is low. out_angle_o is zero whenever
out_ok_o is low.

The angle is a signed W-bit binary angle A with A / 2^(W-1) = atan2(y, x) /
pi. The value +1 wraps to -1, so an angle of pi is given as -2^(W-1). A
result is faithful when its circular distance from atan2(y, x) / pi is below
one ulp (2^-(W-1) in units of pi). Every result with out_ok_o high is
faithful.

3 Dimensioning
==============

The widths are given by the following formulas, in which floor() rounds down.

========== ==================================================================
Symbol     Definition
========== ==================================================================
D          Polynomial degree, 0 for W = 10, 1 for W = 11 to 16, 2 for
           W = 17 to 24
Kr         Index bits of the reciprocal table, W - 1 for D = 0, otherwise
           floor((W + 1) / (D + 1))
Mr         Offset bits of the reciprocal, Mr = W - 1 - Kr
Fr         Fraction bits of the reciprocal, Fr = W + 1
Fz         Fraction bits of the quotient, Fz = W
Ka         Index bits of the arctangent table, W for D = 0, otherwise
           floor((W - 1) / (D + 1))
Ma         Offset bits of the arctangent, Ma = Fz - Ka
G          Guard bits of the angle, G = 3
Fa         Fraction bits of the angle before rounding, Fa = W - 1 + G
g          Guard bits inside an evaluator, 0 for D = 0 and 3 otherwise
========== ==================================================================

The degree keeps each table at 256 entries or fewer from W = 11 upward,
while W = 10 is served by plain tables. Kr and Ka are the smallest index
widths, or within one bit of them, for which each evaluator stays inside its
share of the error budget of section 7. The reciprocal table has 2^Kr
entries. The arctangent table has 2^Ka + 1 entries, because z = 1 occurs and
is served by an entry of its own. The
resulting values for every supported W are listed below, together with the
signed widths of the coefficients C0, C1 and C2 and the raw latency L0 of
section 6.

=== === === === ======= === === ======= ========== ========== ===
W   D   Kr  Mr  Entries Ka  Ma  Entries Reciprocal Arctangent L0
                                        C0/C1/C2   C0/C1/C2
=== === === === ======= === === ======= ========== ========== ===
10  0   9   0   512     10  0   1025    14         12         8
11  1   6   4   64      5   6   33      17/11      16/11      10
12  1   6   5   64      5   7   33      18/12      17/12      10
13  1   7   5   128     6   7   65      19/12      18/12      10
14  1   7   6   128     6   8   65      20/13      19/13      11
15  1   8   6   256     7   8   129     21/13      20/13      11
16  1   8   7   256     7   9   129     22/14      21/14      11
17  2   6   10  64      5   12  33      23/17/10   22/17/9    16
18  2   6   11  64      5   13  33      24/18/11   23/18/10   16
19  2   6   12  64      6   13  65      25/19/12   24/18/9    16
20  2   7   12  128     6   14  65      26/19/11   25/19/10   16
21  2   7   13  128     6   15  65      27/20/12   26/20/11   16
22  2   7   14  128     7   15  129     28/21/13   27/20/10   16
23  2   8   14  256     7   16  129     29/21/12   28/21/11   16
24  2   8   15  256     7   17  129     30/22/13   29/22/12   16
=== === === === ======= === === ======= ========== ========== ===

4 Algorithm
===========

The algorithm is given on integers. The notation floor(a / 2^k) is an
arithmetic shift right by k, which rounds toward minus infinity. Every
intermediate value is held exactly, so a model may use unbounded integers
(64-bit integers are sufficient).

4.1 Octant Reduction
--------------------

The signs are sx = (x < 0) and sy = (y < 0). The magnitudes abs(x) and abs(y) are
W-bit unsigned values, so abs(-2^(W-1)) = 2^(W-1) is exact. The swap flag is
sw = (abs(y) > abs(x)), which is false on a tie. The pair is then a = abs(y) and
b = abs(x) when sw is set, and a = abs(x) and b = abs(y) otherwise, so 0 <= b <= a.
The pair (0, 0) gives a = 0 and continues through the pipeline with an
arbitrary angle that is replaced by zero at the output.

4.2 Normalization
-----------------

The shift s is the number of leading zeros of a as a W-bit value, from 0
(a = 2^(W-1)) to W - 1 (a = 1). For a = 0 the value of s does not matter.
The normalized values are an = a * 2^s and bn = b * 2^s, both W-bit unsigned
with bn <= an, and an has its top bit set. They are read as the fractions
an / 2^W in [0.5, 1) and bn / 2^W.

4.3 Table-Plus-Polynomial Evaluation
------------------------------------

Both functions are evaluated by the same procedure on an unsigned argument
v. The table index is i = floor(v / 2^M) and the offset is u = v mod 2^M,
where M is Mr or Ma. The offset is centred as T = u - h, with h = 2^(M-1)
for M >= 1 and h = 0 for M = 0, so T is an M-bit signed value. With the
table entries C0(i), C1(i) and C2(i) of section 5, the result is:

* D = 0: Y = C0(i)
* D = 1: P = C0(i) + floor(C1(i) * T / 2^M), then Y = floor(P / 2^g)
* D = 2: Q = C1(i) + floor(C2(i) * T / 2^(M-1)), then
  P = C0(i) + floor(Q * T / 2^M), then Y = floor(P / 2^g)

C0 contains a rounding offset of half an output LSB, so the last shift
rounds P to nearest.

4.4 Reciprocal
--------------

The argument is v = an - 2^(W-1), the W - 1 bits of an below its leading
one. The result R = Y is an unsigned value with Fr fraction bits, so that
R / 2^Fr approximates 2^W / an. R is largest at an = 2^(W-1) and is held in
Fr + 2 bits. It reaches 2^(Fr+1) there for W = 10, 11, 13, 15, 17, 18, 20,
21, 23 and 24. For W = 12, 14, 16, 19 and 22 it peaks at 2^(Fr+1) - 1, so
its top bit is never set and the cover point c_reciprocal_two cannot be hit at
these widths. The corner pairs of the unit tests hit it at W = 10, 18 and
24.

4.5 Multiply
------------

The quotient is z = floor(bn * R / 2^Fr). It is an unsigned value with Fz
fraction bits and one integer bit, in [0, 1]. Because z grows with bn, it is
largest at bn = an. A sweep over every an at every W from 10 to 24 found no
an with an * R above 2^(Fz+Fr) + 2^Fr - 1, so z never exceeds 2^Fz and is
not saturated. The value 2^Fz is reached only by a tie a = b whose R is
not below 2^(Fr+W) / an. The sweep is rerun by
test_quotient_never_above_one in the atan2 unit tests, and the RTL asserts
the bound on every valid product.

4.6 Arctangent
--------------

The argument is v = z, so the index runs from 0 to 2^Ka and the index 2^Ka
occurs only with u = 0 (z = 1). The result is the octant angle
alpha = Y, an unsigned value with Fa fraction bits in units of pi, in
[0, 2^(Fa-2)].

4.7 Octant Reconstruction and Rounding
--------------------------------------

The octant angle is placed in the full circle as theta = base + alpha when
sx, sy and sw have an even number of bits set, and as theta = base - alpha
otherwise. The base is given in units of pi by the following table and
enters theta multiplied by 2^Fa.

===== ===== ===== ===========
sy    sx    sw    base
===== ===== ===== ===========
0     0     0     0
0     0     1     1/2
0     1     0     1
0     1     1     1/2
1     1     0     -1
1     1     1     -1/2
1     0     0     0
1     0     1     -1/2
===== ===== ===== ===========

The angle is A = floor((theta + 2^(G-1)) / 2^G), reduced modulo 2^W into
[-2^(W-1), 2^(W-1) - 1]. This is theta rounded to nearest with ties upward,
and an angle of +1 wraps to -2^(W-1). When out_ok_o is low the angle is
forced to zero.

5 Table Entries
===============

Entry i of a table serves the centre point m(i) = m0 + (i * 2^M + h) / 2^S,
where m0 = 0.5 and S = W for the reciprocal, and m0 = 0 and S = Fz for the
arctangent. The entries are

* C0(i) = rnd(f0(m(i)) * 2^(F + g)) + e, with e = 2^(g-1) for g > 0 and
  e = 0 otherwise
* C1(i) = rnd(f1(m(i)) * 2^(F + g + M - S))
* C2(i) = rnd(f2(m(i)) * 2^(F + g + 2M - 1 - 2S))

where F is Fr for the reciprocal and Fa for the arctangent, and rnd()
rounds to the nearest integer with ties away from zero. The functions are
the value and the first two Taylor coefficients at m, so the polynomial of
section 4.3 is the Taylor polynomial at the centre of each segment. They are
listed in the following table.

============ ================= ======================= ===========================
Function     f0(m)             f1(m)                   f2(m)
============ ================= ======================= ===========================
Reciprocal   1 / m             -1 / (m * m)            1 / ((m * m) * m)
Arctangent   atan(m) / pi      1 / (pi * (1 + m * m))  -m / ((pi * q) * q),
                                                       q = 1 + m * m
============ ================= ======================= ===========================

The RTL evaluates these in double precision at elaboration, with pi =
3.141592653589793 and atan(m) as the sum of the first 64 terms of the series
atan(m) = sum over n of t(n), where t(0) = m / (1 + m * m) and t(n+1) = t(n)
* (m * m / (1 + m * m)) * (2n + 2) / (2n + 3). Over all supported W no exact
entry value lies within 6.4e-5 of an LSB from a rounding tie, while the
double evaluation is within 1e-7 of an LSB from the exact value. Any evaluation with a relative
error below 1e-14, such as NumPy arctan, therefore gives the same entries.

The following entries can be used to check a model.

===== =========== ============================== ==============================
W     Table       Entry 0 (C0, C1, C2)           Last entry (C0, C1, C2)
===== =========== ============================== ==============================
10    Reciprocal  4096                           2050
10    Arctangent  0                              1024
16    Reciprocal  2093068, -8160                 1049605, -2052
16    Arctangent  2612, 5215                     525593, 2597
18    Reciprocal  8323584, -129048, 1000         4210756, -33026, 130
18    Arctangent  41722, 83423, -20              2117855, 41075, -321
===== =========== ============================== ==============================

6 Pipeline
==========

Each stage holds one table lookup, one multiply of at most 16 by 17 bits
together with one add, or one add of at most 40 bits. Wider multiplies are
split into partial products, which are summed in the following stages. The
tables are built at elaboration as one constant mask per result bit and are
read through a one-hot decode of the index, so synthesis maps them to logic
and never to a ROM. The stages are listed in the following table.

=============== ===========================================================
Stage           Work
=============== ===========================================================
1               Magnitudes, signs, zero test
2               Compare and swap
3               Leading-zero count of a
4               Normalization shift
Lr stages       Reciprocal lookup and polynomial
Lm stages       Multiply bn * R and truncation
La stages       Arctangent lookup and polynomial
1               Octant reconstruction, rounding and zero forcing
LATENCY - L0    Delay line
=============== ===========================================================

An evaluator takes one stage for the lookup and, for each polynomial step,
one stage when the operand multiplied by T has at most 16 bits and two
stages otherwise. The multiply takes one stage for W <= 13, two stages for W = 14
to 16 and three stages above. The raw latency L0 = 5 + Lr + Lm + La is
listed in section 3. It is 8 cycles at W = 10, 11 cycles at W = 16 and 16
cycles at W = 18 and 24. A sample presented with in_valid_i high in cycle t
appears with out_valid_o high in cycle t + LATENCY. Samples in consecutive
cycles leave in consecutive cycles.

7 Error Budget
==============

The error of a result is bounded by the sum of four terms, split as in the
article (section on the datapath dimensioning of the
reciprocal-multiply-arctangent method). The reciprocal error er = R / 2^Fr -
2^W / an reaches z scaled by bn / 2^W, which is at most an / 2^W. The
truncation of the multiply lowers z by less than 2^-Fz. A change of z moves
atan(z) / pi by at most 1 / pi of that change. The arctangent error ea is
the difference between alpha / 2^Fa and atan(z) / pi for the z actually
computed, and the final rounding adds half an ulp. The terms are listed in
the following table in output ulps, where E(i) is the error bound of table
segment i in result LSBs and d is defined below.

============== ==============================================================
Term           Bound
============== ==============================================================
Reciprocal     Largest E(i) (m(i) + d) over the reciprocal segments,
               times 2^-Fr / pi
Multiply       2^-Fz / pi
Arctangent     Largest E(i) over the arctangent segments, times 2^-Fa
Final rounding 1/2
============== ==============================================================

For D = 0 every argument is the centre of its own entry, so E(i) = 1/2.
Otherwise the arguments of segment i lie within d = 2^(M-1-S) of its centre
m(i) of section 5, and

E(i) = 1/2 + (c + 2^(F+g) d^(D+1) P(i)) / 2^g

The leading half LSB is the rounding of Y. The constant c collects the
roundings inside the evaluator in LSBs of P. It is 1.75 for D = 1, made up
of C0 (1/2), C1 weighted by abs(T) / 2^M (1/4) and the floor of P (1). For
D = 2 it is 2.5, adding C2 weighted by T^2 / 2^(2M-1) (1/4) and the floor
of Q weighted by abs(T) / 2^M (1/2). Each coefficient is within half its LSB
of the exact value, because no entry lies near a rounding tie (section 5).
The second term is the remainder of the Taylor polynomial, in which P(i) is
the largest magnitude of the Taylor coefficient of order D + 1 over
[m(i) - d, m(i) + d]. For D = 1 this is f2 of section 5. For D = 2 it is f3,
given in the following table.

============ ==============================================
Function     f3(m)
============ ==============================================
Reciprocal   -1 / ((m * m) * (m * m))
Arctangent   (3 * m * m - 1) / (3 * ((pi * q) * q) * q),
             q = 1 + m * m
============ ==============================================

The magnitude of each of these coefficients is monotonic on every segment,
so P(i) is the larger of its values at the two ends. The exception is f2 of
the arctangent, whose magnitude peaks at m = 1/sqrt(3), and its value there
is included for the segment that contains that point.

The bound is computed at elaboration by functions of ``tks_rma_pkg`` with
plain arithmetic on reals, so Verilator and slang give the same values, and
the build stops unless the total is below one ulp. The values below were
read from both tools by the command

``python3 -m pytest -q -rP -p no:cacheprovider dv/unit/atan2/test_rma_dimensioning.py -k error_budget``

which elaborates the channel at every W, checks that Verilator and slang
agree on every term and compares the terms with an independent evaluation in
Python. It also checks that a copy of the channel with the limit lowered to
0.85 ulp is stopped by both tools at W = 18.

The computed terms are listed in the following table.

==== =========== ========= =========== ======== ======
W    Reciprocal  Multiply  Arctangent  Rounding Total
==== =========== ========= =========== ======== ======
10   0.0397      0.1592    0.0625      0.5      0.7614
11   0.0623      0.1592    0.1157      0.5      0.8371
12   0.0695      0.1592    0.1415      0.5      0.8701
13   0.0622      0.1592    0.1157      0.5      0.8371
14   0.0689      0.1592    0.1415      0.5      0.8696
15   0.0622      0.1592    0.1157      0.5      0.8370
16   0.0687      0.1592    0.1415      0.5      0.8693
17   0.0659      0.1592    0.1281      0.5      0.8532
18   0.0672      0.1592    0.1546      0.5      0.8810
19   0.0732      0.1592    0.1148      0.5      0.8472
20   0.0659      0.1592    0.1281      0.5      0.8532
21   0.0672      0.1592    0.1546      0.5      0.8810
22   0.0727      0.1592    0.1148      0.5      0.8467
23   0.0659      0.1592    0.1281      0.5      0.8532
24   0.0672      0.1592    0.1546      0.5      0.8809
==== =========== ========= =========== ======== ======

The largest total is 0.8810, at W = 18 and 21. Each of the three
computed terms stays below 1/6 ulp, which leaves half an ulp for the final
rounding as in the article. The largest error measured against NumPy arctan2
is listed in section 10.

8 Special Cases
===============

The input (0, 0) has no angle. Its result has out_ok_o low and an angle of
zero. A sample with in_ok_i low is carried through the pipeline in the same
way and also leaves with out_ok_o low and a zero angle.

The value -2^(W-1) is legal on either input, and its magnitude 2^(W-1) needs
no shift. The pair (-2^(W-1), -2^(W-1)) is a tie, so sw is clear and an =
bn = 2^(W-1). At the widths where R reaches 2^(Fr+1) (section 4.4), z = 2^Fz
exactly and alpha = 2^(Fa-2). At the other widths z = 2^Fz - 1, and alpha
is 2^(Fa-2) or one LSB below it. Both give the angle -3/4 exactly.

Both endpoints of the reduced range occur. An input with a = 2^k gives
an = 2^(W-1), the left end of reciprocal segment 0, where r is at most 2.
A tie a = b gives z = 1, which reaches the extra arctangent entry, when R
is not below 2^(Fr+W) / an, and z = 1 - 2^-Fz otherwise.

An input on the negative x axis (x < 0, y = 0) has alpha = 0 and base 1, so
it is returned as -2^(W-1). The axis y = 0 with x > 0 gives 0, x = 0 with
y > 0 gives 2^(W-2), and x = 0 with y < 0 gives -2^(W-2).

The following results at W = 18 can be used to check a model, with the
intermediate values of section 4.

=========== =========== === ====== ====== ======= ====== ====== =======
x           y           s   an     bn     R       z      alpha  A
=========== =========== === ====== ====== ======= ====== ====== =======
100000      37000       1   200000 74000  687195  96993  118282 14785
3           -1          16  196608 65536  699051  87381  107391 -13424
77777       131071      1   262142 155554 524292  155555 178751 43192
-131072     -131072     0   131072 131072 1048576 262144 262144 -98304
-131072     1           0   131072 1      1048576 2      2      -131072
0           -131072     0   131072 0      1048576 0      0      -65536
=========== =========== === ====== ====== ======= ====== ====== =======

9 Reset
=======

rst_ni clears the valid flag of every stage and of the delay line, so
out_valid_o and out_ok_o are low during reset and a sample in flight is
dropped. The data registers are not reset. out_angle_o is gated by out_ok_o
and is therefore zero during and after reset until a valid result arrives. A
sample can be presented in the first cycle after rst_ni is released.

10 Design Checks
================

The RTL was compared bit for bit with a model of sections 4 and 5 and with
NumPy arctan2 during design, at every W from 10 to 24. Each run presented the
samples with random idle cycles, in_ok_i low on 5% of the samples and one
reset burst in mid-traffic, except the exhaustive run, which had neither idle
cycles nor reset. LATENCY was set to the CORDIC latency and, at W = 10, 16
and 18, also to L0, which leaves the delay line empty. The results are listed
below.

==== ============================================ ====== ==========
W    Samples                                      Misses Max error
==== ============================================ ====== ==========
10   All 1,048,576 pairs                          0      0.7066 ulp
16   20,000 random, 5,000 small, corners          0      0.7078 ulp
18   20,000 random, 5,000 small, corners          0      0.7298 ulp
24   20,000 random, 5,000 small, corners          0      0.7601 ulp
==== ============================================ ====== ==========

The small vectors are random pairs shifted right by a random count from 0 to
W - 1. The corners contain every pair of -2^(W-1), -2^(W-1) + 1, -2, -1, 0,
1, 2, 2^(W-2), -2^(W-2) and 2^(W-1) - 1, and the pairs (+-2^j, +-2^j) for
j = 0 to W - 2. The RTL matched the model on every sample and the other
widths gave no misses either. The model alone was run on every pair for
W = 10 to 12 and on 2,000,000 pairs, half of them small, for each W from 13
to 24. It gave no misses and a largest error of 0.7576 ulp.

Verilator lint (-Wall) and slang are clean at W = 10, 16, 18 and 24. Yosys
(read_slang) elaborates these widths with no memory, latch or combinational
loop. Its netlist was simulated against the model on every pair at W = 10
and on the random pairs at W = 16, 18 and 24 with no mismatch. Every table
entry at every W from 10 to 24 was also compared directly, and Verilator,
slang and the model of section 5 give the same values.

The channel alone was synthesized with the ASAP7 reference flow (slang
front end) and timed at the slow corner before placement, with ideal clocks
and no wire load. The results are listed below against the period of
3.0 ns.

==== ================= ======================
W    Area              Slowest stage
==== ================= ======================
10   522 um^2          0.86 ns
18   1365 um^2         1.29 ns
24   2257 um^2         1.62 ns
==== ================= ======================
