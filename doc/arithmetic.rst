=============================
Brixham-FHE Arithmetic
=============================

The engine computes every BFV operation in residue number system (RNS)
form. A ciphertext at limb count l is a pair of polynomials in
Z_q[X]/(X^N + 1) with q = q_0 q_1 ... q_(l-1), and each polynomial is held
as l rows of N residues. Multiplication and rotation also use a special
prime P, an auxiliary base B = {b_0, ..., b_(NB-1)}, a further prime m_sk
and a power of two m~. Bsk is B together with m_sk. Every step below is
an exact function of its inputs, so a result that is reduced to the
canonical range is bit-exact with the reference model no matter how the
hardware orders its additions and reductions.

Here [x]_p is the residue of the integer x in [0, p), and {x}_p is the
centred residue, equal to [x]_p when
2 [x]_p < p and to [x]_p - p otherwise. Every modulus in the datapath is
odd, so the centred range is (-p/2, p/2). brv_n(j) reverses the low
log2 N bits of j.

1 Moduli
========

A parameter slot fixes N, the limb count L, the moduli and the plaintext
modulus. The constraints that a slot must meet are listed below. The
slot load checks the ranges and the Barrett constants, but not
primality or the other constants, which the host must get right.

================== ========================================================
Quantity           Constraint
================== ========================================================
N                  4,096, 8,192 or 16,384, at most 2^LOGN_MAX
L                  1 to LMAX
q_i, P, b_j, m_sk  prime, 2^35 < p < 2^36, p = 1 mod 2N, all distinct
NB                 1 to L + 2, sized as in section 5.4
m~                 2^k with 8 <= k <= 35
t                  2 <= t < 2^32
mu of each modulus floor(2^76 / p)
================== ========================================================

The modulus indices of the slot are q_0 to q_7 at 0 to 7, P at 8, b_0 to
b_9 at 9 to 18 and m_sk at 19. Inside the Bsk tables, index k runs over
b_0 to b_(NB-1) at 0 to NB - 1 and m_sk at 10. The slot load ignores the
records and table columns of moduli that the slot does not use, and the
reference model writes them as zero.

Because every modulus lies in (2^35, 2^36), any value below 2^36 is
below twice any modulus. A residue of one modulus is therefore reduced
modulo any other by at most one conditional subtraction.

2 Barrett reduction
===================

The reducer takes any x < 2^76 and the modulus p with
mu = floor(2^76 / p), which has exactly 41 bits. It computes:

* x1 = x >> 35 (41 bits),
* qhat = (x1 mu) >> 41,
* r = x - qhat p,
* r - p if r >= p, then once more.

Write x1 = x / 2^35 - d2 and mu = 2^76 / p - d1 with 0 <= d1, d2 < 1.
Then

  x1 mu / 2^41 = x / p - d2 2^35 / p - d1 x / 2^76 + d1 d2 / 2^41
               > x / p - 2,

because p > 2^35 and x < 2^76. The floor loses less than 1 more, so
qhat > x / p - 3, and since qhat <= x / p as well,
floor(x / p) - 2 <= qhat <= floor(x / p). Hence 0 <= r < 3p, two
conditional subtractions leave [x]_p, and r needs only 38 bits. The
argument holds for every p in (2^35, 2^36), prime or not. The largest lazy
sum in the engine is eleven products of residues (Shenoy-Kumaresan with
NB = 10 plus the gamma term), and 11 (2^36 - 1)^2 < 2^75.5.

The hardware (bxm_barrett) splits x1 and mu into a 21-bit low and a
20-bit high half and forms x1 mu as three rows, which are the outer
products and the two cross products shifted by 21 bits. To keep each pipeline stage
to one carry-propagate add, every row is shifted right on its own
before the rows are summed, so the carries of the dropped low bits are
lost. Each row loses less than 1, and the sum of the three truncated
rows is at most 2 below qhat. The hardware quotient therefore satisfies
floor(x / p) - 4 <= qhat' <= floor(x / p), so 0 <= r < 5p. The
candidates r - p, r - 2p, r - 3p and r - 4p are formed side by side,
each within (-4p, 4p), and the largest one that is not negative is the
result. Only the low 39 bits of qhat' p and of each candidate are needed.
The reduction has four stages, which form the quotient partial products,
the quotient sum, the low bits of qhat' p, and the candidates with the
select. The 36 x 36 product ahead of it (bxm_mul) has four stages as
well, which hold the operand registers, the 18 x 18 partial products,
the low half of the sum with its carry, and the high half. The NTT butterfly feeds the product from its
own registers and leaves out the operand stage, so its modular multiply
takes seven cycles and every other one eight.

3 Number-theoretic transform
============================

psi is a primitive 2N-th root of unity modulo p, taken as g^((p - 1)/(2N))
for the smallest primitive root g of p. Each modulus record in the slot
holds psi^(2^k) and psi^-(2^k) for k = 0 to 13, and N^-1 mod p.

The forward NTT is the in-place negacyclic Cooley-Tukey transform on a
natural-order input. For m = 1, 2, 4, ..., N/2 in turn, with h = N/(2m),
group i of stage m (i = 0 to m - 1) uses the twiddle w = psi^brv_n(m + i)
and replaces each pair (a[2ih + j], a[2ih + j + h]), j = 0 to h - 1, by
(u + w v, u - w v) mod p. The output is in bit-reversed order, and
position j holds A(psi^(2 brv_n(j) + 1)), where A is the input polynomial.

The inverse NTT is the in-place Gentleman-Sande transform on a
bit-reversed input. For m = N/2, N/4, ..., 1 in turn, with h = N/(2m),
group i uses w = psi^-brv_n(m + i) and replaces (u, v) =
(a[2ih + j], a[2ih + j + h]) by (u + v, w (u - v)) mod p. Every output is
then multiplied by N^-1, giving the coefficients in natural order.

Every output of both transforms is canonical. Keys are stored in the
forward transform's output order, so a key row and a transformed digit
row multiply position by position. For a pointwise product of two
transformed rows, the inverse transform returns the negacyclic product
of the two inputs modulo p.

4 Operations
============

4.1 Linear operations
---------------------

Operands are in the coefficient domain with canonical residues. The
results below are per limb i and per coefficient.

================ ===========================================================
Operation        Result
================ ===========================================================
Add              [a_i + b_i]_(q_i) for both polynomials
Subtract         [a_i - b_i]_(q_i) for both polynomials
Plaintext add    c0: [a_i + [floor(q/t)]_(q_i) m]_(q_i), c1 unchanged
Plaintext mult.  [a_i * m']_(q_i), negacyclic, m' the centred lift of m
================ ===========================================================

Here q is the product of the operand's l limbs and m < t is the plaintext
coefficient. The lift used by plaintext multiply is m' = m when 2m <= t
and m' = m - t otherwise, so its residue is m or m + [-t]_(q_i). The
products are formed in the NTT domain.

4.2 Automorphism
----------------

The map X -> X^g, for odd g with 1 <= g <= 2N - 1, moves coefficient i
of a coefficient-domain row to position j = [i g]_(2N). When j >= N the
coefficient is placed at j - N and negated (p - x, and 0 stays 0).

4.3 Ciphertext multiply
-----------------------

The multiply with relinearization of (c0, c1) and (d0, d1), both at limb
count l, runs these steps:

1. Each of c0, c1, d0, d1 is extended from q to Bsk by the fast
   conversion of section 5.1, giving integers c' = c + u q.
2. The tensor E0 = c0' d0', E1 = c0' d1' + c1' d0', E2 = c1' d1' is
   formed modulo every q_i and every Bsk modulus, in the NTT domain, and
   transformed back.
3. Each E_j is scaled by t/q into Bsk (section 5.2) and brought back to
   q by Shenoy-Kumaresan (section 5.3), giving F_j.
4. F2 is key switched with the relinearization key (section 6), giving
   (k0, k1). The result is ([F0 + k0]_(q_i), [F1 + k1]_(q_i)).

4.4 Rotation
------------

Both polynomials are mapped by X -> X^g. The rotated c1 is key switched
with the Galois key of g, and the result is (rotated c0 + k0, k1).

4.5 Modulus drop
----------------

With p = q_(l-1), limb i < l - 1 of each polynomial becomes
[(a_i - {a_(l-1)}_p) [p^-1]_(q_i)]_(q_i). Modulo q_i the centred value
is [a_(l-1)]_(q_i), formed by one conditional subtraction, less
[p]_(q_i) when 2 a_(l-1) > p. The result has l - 1 limbs and its level
is one higher.

5 Base conversion
=================

5.1 Fast conversion with the m~ step
------------------------------------

For a residue vector x_i of an integer x in [0, q), the conversion
computes, per coefficient:

* y_i = [x_i [m~ (q/q_i)^-1]_(q_i)]_(q_i),
* z_k = [sum_i y_i [q/q_i]_(m_k)]_(m_k) for each Bsk modulus and for m~,
* r = [-z_m~ q^-1]_(m~),
* x'_k = [(z_k + [q]_(m_k) r) [m~^-1]_(m_k)]_(m_k).

The integer z = sum_i y_i (q/q_i) is congruent to m~ x modulo q and lies in
[0, l q). Since z + q r is divisible by m~, the output is the residue
vector of X' = (z + q r)/m~, which satisfies X' = x mod q and

  0 <= X' < q (1 + (l - 1)/m~) = rho q.

The conversion is exact for every input, because the Bsk residues are
those of the integer X' and the value u = (X' - x)/q is below rho. The sum for
m~ is taken modulo 2^k by keeping its low k bits.

5.2 Scale and round
-------------------

Each tensor component E, given by its residues e_i in q and e_k in Bsk,
is scaled with h = (q - 1)/2:

* s_i = [e_i [t (q/q_i)^-1]_(q_i) + [h (q/q_i)^-1]_(q_i)]_(q_i),
* v_k = [sum_i s_i [q/q_i]_(m_k)]_(m_k),
* f_k = [e_k [t q^-1]_(m_k) + [h q^-1]_(m_k) + (m_k - v_k) [q^-1]_(m_k)]_(m_k).

The f_k are the Bsk residues of the integer

  F = floor((t E + h)/q) - alpha = round(t E / q) - alpha,

with alpha the integer in [0, l - 1] for which sum_i s_i (q/q_i) =
[t E + h]_q + alpha q. Each f_k is exact for any E, because every step is
a congruence modulo m_k.

5.3 Shenoy-Kumaresan conversion
-------------------------------

With M = b_0 b_1 ... b_(NB-1), the conversion from Bsk to q computes:

* w_j = [f_j [(M/b_j)^-1]_(b_j)]_(b_j),
* gamma = [sum_j w_j [b_j^-1]_(m_sk) + f_sk [-M^-1]_(m_sk)]_(m_sk),
* gamma_c = gamma when 2 gamma < m_sk, else gamma - m_sk (the centred
  gamma),
* out_i = [sum_j w_j [M/b_j]_(q_i) - gamma_c [M]_(q_i)]_(q_i).

The last term is added as gamma [-M]_(q_i) when gamma_c >= 0 and as
(m_sk - gamma) [M]_(q_i) otherwise, so that every product is of two
non-negative residues.

5.4 Exactness and the size of B
-------------------------------

sum_j w_j M/b_j equals [F]_M + gamma0 M with 0 <= gamma0 < NB. For
-M/2 <= F < M/2 this is F + gamma' M with 0 <= gamma' <= NB, and gamma
computed modulo m_sk equals gamma'. The centring leaves it unchanged
because m_sk > 2 (NB + 1). The output is then [F]_(q_i) exactly. The
condition for exact results is therefore

  2 abs(F) < M.

The lifted operands are below rho q, so each coefficient of E1 (the
largest component) has magnitude below 2 N rho^2 q^2 and

  abs(F) < 2 t N rho^2 q + l.

B is sized so that M > 4 t N rho^2 q_L + 2 L, where q_L is the product of
all L limbs of the slot. Smaller limb counts then satisfy the condition
too. With t < 2^32, N <= 2^14, k >= 8 and every prime above 2^35, the
condition needs 35 NB > 36 L + 49. NB = L + 2 meets it for every L up
to 8 (at L = 8, M > 2^350 against 4 t N rho^2 q < 2^337), and NB = L + 1
fails it for every L at the largest t and N. A slot may use fewer limbs
of B when its own t and N allow it. The constraint on m~ is k >= 8,
which keeps rho below 1.03. The upper limit k <= 35 keeps r, and so
every multiplier input, below 2^36.

The same argument shows that the fast conversion of section 5.1 and the
scale step are exact when every residue is at q_i - 1, the case with the
largest z. The reference model checks both at that point.

6 Key switching
===============

6.1 Keys
--------

A relinearization or Galois key at limb count l switches a polynomial D
in q from the secret s' (s^2, or s(X^g)) to s. Its body holds, for
target limb j = 0 (P) and j = 1 to l (q_0 to q_(l-1)), digit d = 0 to
l - 1 and component c = 0 to 1, one row of N words in NTT order. The
word of target j, digit d, component c and position n is at index
((j l + d) 2 + c) N + n. With g_d = (q/q_d) [(q/q_d)^-1]_(q_d), the
rows hold the residues modulo the target prime of

  k0_d = -a_d s + e_d + P g_d s',   k1_d = a_d,

where a_d is uniform modulo P q and e_d is a small error polynomial. Note
that g_d is 1 modulo q_d and 0 modulo the other q_i, so the term P g_d s'
appears only in the rows of target q_d.

6.2 Procedure
-------------

The digits of D are its limbs d_d, taken as integers in [0, q_d). For
each target prime p_j, every digit is reduced modulo p_j with one
conditional subtraction and transformed. Both accumulators

  acc_c = sum_d NTT(d_d) k_c,d

are summed without reduction (at most 8 products) and reduced once, then
inverse transformed. The mod-down gives, for each q_i and component c,

  out_c,i = [(acc_c,i - {acc_c,P}_P) [P^-1]_(q_i)]_(q_i),

where the centred value is formed as in section 4.5 with [P]_(q_i). The
term that the operation joins (F0 and F1 after a multiply, the rotated
c0 after a rotation) is added modulo q_i in the same pass.

Because acc_0 + acc_1 s = P s' D + sum_d d_d e_d modulo P q, the result
satisfies out_0 + out_1 s = s' D + e_ks modulo q, with

  abs(e_ks) <= l N (q_max / P) B_key + (N + 1)/2,

where q_max is the largest q_i and B_key bounds the key error.

7 Noise accounting
==================

7.1 Estimate
------------

The noise of a ciphertext (c0, c1) that encrypts m, with coefficients in
[0, t), is the polynomial e with centred coefficients for which
c0 + c1 s = floor(q/t) m + e modulo q. Decryption, round(t [c0 + c1 s]_q / q)
modulo t, returns m whenever abs(e) < q/(2t) - t in every coefficient. The
estimate is a 16-bit UQ10.6 value est such that every coefficient
satisfies abs(e) <= 2^(est/64). A fresh ciphertext carries
ceil(64 log2 max(1, abs(e))), computed by the host from the error it drew.

7.2 Update and budget test
--------------------------

bxm_check computes the result estimate as

  est_out = max(max(est_a, est_b) + K1, K2),

clamped to [0, 0xFFFF], with est_b omitted for plaintext operands and
single-operand operations. K1 (signed) and K2 (unsigned) come from the
per-level record of the operand limb count l. The job passes when
est_out < NOISE_LIMIT of the result's limb count (l, or l - 1 for a
modulus drop), and reports status NOISE otherwise. The limit is

  NOISE_LIMIT(l) = floor(64 log2(q/(2t) - t)),

or 0 when q/(2t) - t <= 1, with q the product of the first l limbs.

7.3 Constants
-------------

For each operation the worst-case noise of the result is an increasing
function f(B) = a B + b of the larger operand bound B. For a chosen
c > 0, B >= c b / a gives f(B) <= a (1 + 1/c) B and B < c b / a gives
f(B) < (c + 1) b, so the host sets

  K1 = ceil(64 log2(a (1 + 1/c))),   K2 = ceil(64 log2((c + 1) b)).

The host takes c as the largest of 64, 32, 16, 8, 4, 2 and 1 for which
K2 + 64 <= NOISE_LIMIT of the result's limb count, or 1 if none is. A
large c keeps K1 close to log2 a, so long chains of additions and
rotations lose little budget, and a small c keeps K2 within the budget at
low limb counts.

The values of a and b are listed below. Here q is the product of the
operand's l limbs, p = q_(l-1), rho = 1 + (l - 1)/m~, and e_ks is the
bound of section 6.2.

=============== ========================================= ============================================
Operation       a                                         b
=============== ========================================= ============================================
Add, subtract   2                                         t
Plaintext add   1                                         t
Plaintext mult. N t / 2                                   t (N t / 2 + 1)
Ciphertext mult A = N (2 t + 1/2 + t^2/q)                 A t + t + (l - 1/2)(N^2 + N + 1) + e_ks
                + 2 N t (rho (N + 1) + 2)
Rotation        1                                         t + e_ks
Modulus drop    1 / p                                     t + (N + 1)/2
=============== ========================================= ============================================

The entries follow from the relations below, with Delta = floor(q/t) and
epsilon = [q]_t < t.

* In add, subtract and plaintext add, a carry or borrow of the messages
  modulo t adds at most epsilon.
* In plaintext multiply, e m' has norm at most N B t/2, and the carries of
  m m' modulo t add epsilon (N t/2 + 1).
* In ciphertext multiply, with c0' + c1' s = Delta m_a + e_a + q K_a, the
  norm of K_a is below rho (N + 1) + 2. The terms of t E / q that are not
  multiples of q are bounded by N t (B + t) per message-noise and
  noise-K product and by N (B + t)(1/2 + t^2/q) for the noise-noise
  product (using B < q/(2t), which every passing input meets because
  K1 >= 0). Rounding and alpha add at most l - 1/2 per coefficient of
  F0, F1 and F2, multiplied by 1, N and N^2 through s and s^2.
* In rotation, negated message coefficients add epsilon.
* In modulus drop, (c - {c}_p)/p divides the noise by p and adds at most
  t - 1 from floor(q/t) - p floor(q'/t) and (N + 1)/2 from the centred
  residues.

7.4 Why the estimate is safe
----------------------------

Every fresh ciphertext's estimate bounds its noise. Each f is
increasing, so an input bound B <= 2^(est/64) gives a result noise of at
most max(2^((est + K1)/64), 2^(K2/64)), and rounding K1 and K2 up keeps
this true of est_out. The lower clamp is never reached since K2 >= 0.
The upper clamp, 1023.98 bits, lies above every limit, so a clamped
estimate always fails the budget test. By induction the estimate of
every stored result is at least the noise measured with the secret key,
and a result that passes the budget test decrypts to the plaintext
operation modulo t.

8 Slot layout
=============

The slot words up to offset 159 of each per-level record are given in
the Brixham-FHE Interface Specification, section 5.3. Word 3 of every
modulus record is zero. In the record for limb count l, q is the product
of q_0 to q_(l-1), and entries for i >= l are zero. The words from
offset 160 are listed below.

========================== ====== ===== ===================================
Define                     Offset Words Contents
========================== ====== ===== ===================================
BXM_LREC_SKSC_TW           160    8     [t (q/q_i)^-1]_(q_i)
BXM_LREC_SKSC_HW           168    8     [h (q/q_i)^-1]_(q_i), h = (q-1)/2
BXM_LREC_SKSC_QINV         176    11    [q^-1]_(m_k)
BXM_LREC_SKSC_TQINV        187    11    [t q^-1]_(m_k)
BXM_LREC_SKSC_HQINV        198    11    [h q^-1]_(m_k)
BXM_LREC_SKSC_MBINV        209    10    [(M/b_j)^-1]_(b_j)
BXM_LREC_SKSC_BINV_MSK     219    10    [b_j^-1]_(m_sk)
BXM_LREC_SKSC_NMINV_MSK    229    1     [-M^-1]_(m_sk)
BXM_LREC_SKSC_MB_Q         230    80    [M/b_j]_(q_i) at 230 + 10 i + j
BXM_LREC_SKSC_M_Q          310    8     [M]_(q_i)
BXM_LREC_SKSC_NM_Q         318    8     [-M]_(q_i)
BXM_LREC_P_MOD_Q           326    8     [P]_(q_i)
BXM_LREC_DROP_MOD_Q        334    8     [q_(l-1)]_(q_i), i < l - 1
reserved                   342    42    zero
========================== ====== ===== ===================================

The M-based entries are the same in every record because B does not
change with the level. The bconv matrix BXM_LREC_BCONV_MAT has 12 words
per row i. Columns 0 to 10 follow the Bsk index, and column 11 holds
[q/q_i]_(m~). Every word is a non-negative value in the low bits and
zero above it.
