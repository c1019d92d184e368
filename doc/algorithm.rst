Algorithm specification
=======================

This document defines every arithmetic step of the read path and the
encoder. The transaction-level model implements it, and the RTL must match
it bit for bit. Integers are two's complement. ``sat(x, m)`` clamps ``x`` to
``[-m, m]``. ``x >>> s`` is an arithmetic shift right, which rounds toward
minus infinity.

Code
----

The code is a quasi-cyclic LDPC code with circulant size Z = 256 and a
12 x 144 base matrix, so n = 36,864 and m = 3,072. The base matrix, the layer
processing order and the column order inside each layer are defined by the
code tables (``rtl/include/mt_code.vh``, with the same data for the model in
``dv/model/mtmodel/code_tables.py``). Both files are written by
``scripts/gen_code_tables.py``.

Columns 0 to 131 carry information and have weight 3. Columns 132 to 143 form
the dual-diagonal parity part. Column 132 has shift s_p in rows 0 and 11 and
shift 0 in the middle row given by the tables, and column 132 + j
(j = 1 to 11) has shift 0 in rows j - 1 and j. There are 421 circulants.

A second code, code B, serves the recovery format. It has the same circulant
size and a 15 x 144 base matrix, with m = 3,840. Its columns 0 to 128 carry
information and have weight 3, and columns 129 to 143 form a dual-diagonal
parity part of the same form: column 129 has shift s_p in rows 0 and 14 and
shift 0 in a middle row, and column 129 + j (j = 1 to 14) has shift 0 in
rows j - 1 and j. There are 418 circulants, and every row has 27 or 28. The
same generator writes both codes' tables, code B's under names of its own,
and checks that neither base matrix lifts to a 4-cycle. Everything below
holds for both codes with code B's own tables, counts and sizes, and a
sector is decoded with the code of its job.

A circulant with shift s at row r and column c connects check j (0 to 255)
of layer r to bit (j + s) mod 256 of column block c. Codeword bit n, in
channel order, is bit l = n mod 256 of block c = n div 256.

A block is held *in the orientation of layer r* when lane j holds bit
(j + s(r, c)) mod 256. Rotating a block from shift s_from to shift s_to gives
``out[j] = in[(j + d) mod 256]`` with d = (s_to - s_from) mod 256.

Dataword and CRC
----------------

The dataword is 4,224 bytes: 4,096 user bytes, 124 metadata bytes and a
CRC-32 in bytes 4,220 to 4,223. Dataword bit i is bit (i mod 8) of byte
i div 8, least significant bit first, and is codeword bit i. The dataword
therefore fills blocks 0 to 131 exactly. A bit value of 1 is the hard decision
for a negative LLR.

The CRC is CRC-32 with polynomial 0x04C11DB7 in reflected form (0xEDB88320),
initial value 0xFFFFFFFF, reflected input and output and a final XOR with
0xFFFFFFFF, computed over bytes 0 to 4,219. The 32-bit result is stored least
significant byte first in bytes 4,220 to 4,223. The check value of the ASCII
string ``123456789`` is 0xCBF43926. A received dataword passes its CRC when
the CRC of bytes 0 to 4,219 equals the stored value.

The dataword of code B is 4,128 bytes: the same 4,096 user bytes, 28
metadata bytes and the CRC-32 of bytes 0 to 4,123 in bytes 4,124 to 4,127.
It fills blocks 0 to 128, so the user bytes occupy the same codeword bits in
both codes.

Detector
--------

Trellis
~~~~~~~

Bits a_k are mapped to symbols x_k = 1 - 2 a_k. A target has five signed
6-bit taps h_0 to h_4, so the noiseless sample of a reader is
y_k = h_0 x_k + h_1 x_{k-1} + h_2 x_{k-2} + h_3 x_{k-3} + h_4 x_{k-4}.

The state at time k holds a_{k-1} to a_{k-4}, as the number
s = a_{k-1} + 2 a_{k-2} + 4 a_{k-3} + 8 a_{k-4}. A branch at time k is the
5-bit number b = a_k + 2 s, and it leads to state b mod 16. There are 16
states and 32 branches.

Branch metric
~~~~~~~~~~~~~

The head has two readers over the same track, and the block receives one
sample of each reader per bit. Each reader r (0 or 1) has its own target,
its own eight predictor sets and its own DSHIFT_r. The steps below, up to
D_r, are formed for each reader from that reader's samples, erasure flags,
target and predictors alone.

Let r_k be the reader's received 6-bit sample and E_k its erasure flag. For
each branch, three noise terms are formed from the bits of the branch alone:

- e_0 = r_k - (h_0 x_k + h_1 x_{k-1} + h_2 x_{k-2} + h_3 x_{k-3} + h_4 x_{k-4})
- e_1 = r_{k-1} - (h_0 x_{k-1} + h_1 x_{k-2} + h_2 x_{k-3} + h_3 x_{k-4})
- e_2 = r_{k-2} - (h_0 x_{k-2} + h_1 x_{k-3} + h_2 x_{k-4})

The older terms drop the taps whose bits lie outside the branch, which keeps
the trellis at 16 states. e_1 is 0 when k - 1 < 0 or E_{k-1} is set, and e_2
is 0 when k - 2 < 0 or E_{k-2} is set.

The noise predictor set is j = b mod 8 (bits a_k, a_{k-1}, a_{k-2}). Each set
has two signed 5-bit coefficients p1_j and p2_j in units of 1/16. Then:

- w_r = e_0 - ((p1_j e_1 + p2_j e_2 + 8) >>> 4)
- w_c,r = sat(w_r, 63)
- D_r = (w_c,r * w_c,r) >>> DSHIFT_r, or D_r = 0 when E_k is set

The reader mode of the parameter set selects the readers that enter the
branch metric:

.. list-table::
   :header-rows: 1

   * - mode
     - name
     - D
   * - 0
     - reader 0 alone
     - D_0
   * - 1
     - reader 1 alone
     - D_1
   * - 2
     - joint
     - D_0 + D_1
   * - 3
     - unused
     - D_0, as mode 0

The samples and flags of a reader that the mode does not select have no
effect. Mode 0 is the single-reader detector of release 1.0, bit for bit.

The a-priori LLR La_k (6 bits, positive for bit 0) enters as
A = La_k * 2^ASHIFT on branches with a_k = 1. The branch metric is
gamma_k(b) = D + (a_k ? A : 0), which is negative where La_k is. La_k may be
any 6-bit value from -32 to 31. DSHIFT_0 (the DSHIFT field), DSHIFT_1
(0 to 7 each), ASHIFT (0 to 7), OSHIFT (0 to 15) and the unsigned OSCALE
(0 to 15) are fields of the parameter set. ASHIFT, OSHIFT and OSCALE are
shared by both readers. On pass 1 every La_k is 0.

A bit whose sample is erased in every selected reader has D = 0 on all 32
branches, so it carries only its a-priori term. In joint mode this is the
case of a bit erased in both readers. Its neighbours' samples still inform
it through the target taps.

Recursions
~~~~~~~~~~

State metrics are minima of path sums:

- alpha_{k+1}(s') = min over branches b into s' of alpha_k(b div 2) + gamma_k(b)
- beta_k(s) = min over branches b = (a, s) of beta_{k+1}(b mod 16) + gamma_k(b)

The values are exact integers. An implementation can keep them modulo
2^18 and compare differences, because every difference it takes is below
2^17 in magnitude for all register values and inputs (see Metric range).

For each bit, M_a = min over branches b with a_k = a of
alpha_k(b div 2) + gamma_k(b) + beta_{k+1}(b mod 16), and
Lambda_k = M_1 - M_0. The extrinsic value is Le_k = Lambda_k - A, and the
channel LLR written for the decoder is

- Lc_k = sat((Le_k * OSCALE + 2^(OSHIFT-1)) >>> OSHIFT, 31) for OSHIFT > 0
- Lc_k = sat(Le_k * OSCALE, 31) for OSHIFT = 0

OSCALE = 1 gives Lc_k = sat((Le_k + 2^(OSHIFT-1)) >>> OSHIFT, 31) exactly.

Metric range
~~~~~~~~~~~~

At one bit, the branch metrics of the 32 branches differ by at most the
largest D plus the largest magnitude of A. D is at most 63^2 = 3,969 per
selected reader, so 7,938 in joint mode with both DSHIFT_r at 0. A lies in
-4,096 to 3,968 (La_k = -32 or 31 with ASHIFT = 7). The branch spread is
therefore at most 7,938 + 4,096 = 12,034, and it is reached (taps
(31, 1, 0, 0, 0) in both readers, both samples -32 and La_k = -32).

Four steps of the trellis lead from any state to any state along exactly one
path. Every alpha vector at least four steps after its start therefore lies
between the smallest alpha four steps earlier plus the four smallest branch
metrics and that value plus the four largest, and a vector fewer than four
steps after its all-zero start spreads less. The spread of an alpha vector is
thus at most 4 x 12,034 = 48,136, and the same holds for beta. A soft-output
sum alpha_k(b div 2) + gamma_k(b) + beta_{k+1}(b mod 16) differs from any
other sum at the same bit by at most 48,136 + 12,034 + 48,136 = 108,306,
which also bounds Lambda_k. Both figures are below 2^17 = 131,072, so a
modulo of 2^18 stays. The add-compare-select step compares two candidates
that differ by at most 48,136 + 12,034 = 60,170.

The single-reader modes have a branch spread of 3,969 + 4,096 = 8,065, a
metric spread of 32,260 and an output difference of 72,585, as in release
1.0. The bounds were computed by hand as above. A model test runs the
joint detector with extreme register values and inputs and checks every
vector against them. Over twelve such sectors the widest alpha spread seen
was 41,394 and the widest sum difference 58,228.

Windows
~~~~~~~

The results depend on the window schedule, which is part of the definition.
The sector is split into 16 windows of 2,304 bits. Engine e owns bits
2,304 e to 2,304 e + 2,303. Each window is split into 36 sub-windows of 64
bits.

- Forward: engine 0 starts with all alpha equal to 0 at k = 0. Engine e > 0
  starts with all alpha equal to 0 at k = 2,304 e - 64 and runs over the 64
  bits before its window (forward warm-up) and then its window.
- Backward: sub-window j of engine e covers bits t to t + 63 with
  t = 2,304 e + 64 j. Its beta recursion starts with all beta equal to 0 at
  k = t + 128 and runs back over the 64 bits t + 64 to t + 127 (backward
  warm-up) and then over the sub-window, which produces Lc. The last
  sub-window of engine 15 instead starts with all beta equal to 0 at
  k = 36,864 and has no warm-up.

For j = 35 and e < 15 the warm-up covers the first 64 bits of window e + 1.
Every a-priori value used in a pass, including those of the warm-ups, is the
value that the LLR array held before the pass began. Because engine e + 1
writes its first sub-window early in the pass, engine e must run that
right-edge warm-up first, during its forward warm-up, and hold its 16 beta
values until its last sub-window.

A pass writes Lc for all 36,864 bits of the slot. A pass must finish within
2,560 cycles of its go.

Decoder
-------

Quantities
~~~~~~~~~~

The posterior P is 8 bits and is kept in [-127, 127]. A check message R has
a sign and a 5-bit magnitude. The compressed check state of a layer and lane
is min1, min2 (5 bits each), the index of the min1 column within the layer's
column order, and the parity of the signs. The sign of each message is kept
per circulant. OFFSET (0 to 7) is a field of the parameter set, and a
code-B sector uses the set's OFFSET_B in its place.

An invocation starts with P = Lc for every bit and every message equal to
zero.

Layer update
~~~~~~~~~~~~

A layer visits its columns in the column order of the code tables. For each
column c at position i and each lane:

1. R_old is the layer's message to this lane from its previous visit (zero on
   the first visit of the invocation), rebuilt from the stored compressed
   state exactly as in step 4.
2. Q_i = sat(P - R_old, 127), where P is the posterior as read.
3. m_i = min(abs(Q_i), 31), sign_i = 1 when Q_i < 0. min1 and min2 start at 31
   and the index at 0 for every layer visit. In column order, if m_i < min1
   then min2 = min1, min1 = m_i and index = i, else if m_i < min2 then
   min2 = m_i. parity is the XOR of all sign_i.
4. After the last column, for each position i:
   mag = (i = index) ? min2 : min1, mag' = max(mag - OFFSET, 0),
   sign of R_new = parity XOR sign_i, R_new = sign ? -mag' : mag'.
5. P_new = sat(Q_i + R_new, 127) is written back for column c.

Layers are processed in the layer order of the code tables. An iteration is
one visit of all layers of the code, 12 for code A and 15 for code B. Writes land in column order, and a read of a
column always sees every earlier write to it in processing order. The decoder
may overlap layers only where this holds.

Convergence and counting
~~~~~~~~~~~~~~~~~~~~~~~~

The hard decision of a bit is 1 when its posterior is negative. During
iteration i, each layer computes the parity of every check on the hard
decisions as read in step 2, and the iteration records whether any write in
step 5 changed a hard decision (the sign of P_new against the sign of P as
read). When every check of all layers was satisfied and no write changed
a hard decision, the decisions held at the start of iteration i form a
codeword. The invocation then stops after iteration i, and i - 1 iterations
are counted. A detector output that is already a codeword therefore costs
zero counted iterations.

An invocation has a budget B = min(BUDGET, ITER_CAP - iterations used by
earlier invocations of the sector) and runs iterations 1 to B unless it stops
earlier. An invocation that runs B iterations without stopping counts B
iterations. It is *final* when its pass is the sector's PASS_CAP-th pass or
when BUDGET is at least ITER_CAP minus the iterations used by earlier
invocations.

Read-only sweep
~~~~~~~~~~~~~~~

A final invocation that does not stop runs one more visit of all layers that
only reads. It computes every check's parity on the final hard decisions and
counts the unsatisfied checks (0 to m). A count of zero means the final
decisions form a codeword, and the invocation is treated as converged with
B counted iterations.

Results
~~~~~~~

- Converged (stopped, or a sweep count of zero): the sector is done. The
  hard decisions of the information blocks form the dataword, and its CRC decides
  between GOOD and MISCORRECTED. The unsatisfied count is 0.
- Not converged and final: the sector is done as FAILED with the sweep's
  unsatisfied count, and the final hard decisions are delivered.
- Not converged and not final: the decoder writes the extrinsic value
  Le = sat(P - Lc, 31) of every bit into the LLR array, where the next
  detector pass reads it as La.

Turbo schedule
~~~~~~~~~~~~~~

Pass p of a sector (p = 1 to PASS_CAP) runs the detector with a-priori
values La from the previous invocation's extrinsic output (zero on pass 1),
then one decoder invocation on the new channel LLRs. The sector ends at the
first converged invocation or at the first final one. Reported counts are the
number of passes run and the sum of counted iterations.

Encoder
-------

The encoder takes the 4,220 bytes of user data and metadata, appends the
CRC-32 defined above to form the 4,224-byte dataword u (blocks 0 to 131), and
computes the parity blocks p_0 to p_11 (blocks 132 to 143) so that every
check is satisfied. With lambda_r the XOR over the information circulants of
row r of each block u_c rotated by its shift, p_0 is the XOR of all
lambda_r, because the two s_p terms of column 132 cancel. The remaining
parity blocks follow down the dual diagonal: p_1 = lambda_0 + rot(p_0, s_p),
and p_{j+1} = lambda_j + p_j for j = 1 to 10, where p_0 is added as well when
row j is the middle row. Here rot(v, s) is the block whose bit j is bit (j + s) mod 256 of
v, so a circulant applied to a block is a rotation. The codeword is
u followed by p_0 to p_11 in channel order.

For code B the encoder takes 4,124 bytes and forms the 4,128-byte dataword u
(blocks 0 to 128), and the same steps give p_0 to p_14 (blocks 129 to 143)
from code B's rows and its s_p, with p_{j+1} = lambda_j + p_j for
j = 1 to 13.

Outer erasure code
------------------

The outer code protects the payloads of a group of sectors byte by byte, so
that one or two payloads of the group that cannot be decoded can be rebuilt
from the others. It is an erasure code only. Every member of a group keeps its
own CRC-32 and LDPC parity, computed over its own payload as above.

Field
~~~~~

A symbol is a byte, taken as an element of GF(2^8) with the field polynomial
x^8 + x^4 + x^3 + x^2 + 1 (0x11D). Bit k of the byte is the coefficient of
x^k. The primitive element is alpha = x (0x02). Addition is the XOR of the
bytes, and a product is the polynomial product reduced modulo the field
polynomial. For example alpha^8 = 0x1D and alpha^-1 = 0x8E.

Group
~~~~~

A group has G data payloads at indices 0 to G - 1 and E parity payloads
(E = 1 or 2) at indices G and G + 1, with G >= 1 and G + E <= 64. d_i[j] is
byte j (0 to 4,219) of the payload of member i, which is byte j of its
dataword. Every member of a group has the group's code, and in a code-B group
j runs from 0 to 4,123. On ``s_axis_enc`` and ``m_axis_enc`` byte j is byte j mod 8 of
beat j div 8, and on ``m_axis`` byte j mod 16 of beat j div 16. The CRC bytes
and the LDPC parity are not part of the code.

For every byte position j the members of a group satisfy

- sum over i of d_i[j] = 0, and
- with E = 2, also sum over i of alpha^i d_i[j] = 0.

Sums and solve
~~~~~~~~~~~~~~

Over the set K of members that are known, the two sums are

- A[j] = sum over i in K of d_i[j]
- B[j] = sum over i in K of alpha^i d_i[j]

With one missing index a, d_a[j] = A[j]. With two missing indices a and b,

- d_a[j] = (B[j] + alpha^b A[j]) (alpha^a + alpha^b)^-1
- d_b[j] = A[j] + d_a[j]

The inverse always exists, because alpha^a and alpha^b differ for
distinct indices below 255.

With E = 2 and one missing index a, the two sums over the other members must
satisfy B[j] = alpha^a A[j] at every byte. A rebuild that fails this check at
any byte still delivers d_a = A, with status RECOVERY_MISMATCH. With E = 1,
or with two missing indices, there is nothing left to check.

Parity
~~~~~~

The encoder forms the parity payloads as the solve with the data payloads
known and a = G, b = G + 1. With E = 1 the parity payload is d_G = A. With
E = 2 it is d_G = (B + alpha^(G+1) A) (alpha^G + alpha^(G+1))^-1 and
d_(G+1) = A + d_G. Each parity payload is then encoded like any other
payload, with its own CRC-32 and LDPC parity.

Tables
~~~~~~

Constants are taken from a log and an antilog table. The antilog table holds
alpha^e for e = 0 to 254, and the log table the exponent e of each nonzero
byte. A product of two nonzero bytes x and y is alpha^((log x + log y) mod 255),
a product with zero is zero, and the inverse of a nonzero x is
alpha^((255 - log x) mod 255). The powers of alpha and the inverse that a
group or a rebuild command needs are looked up once for the group or command.
The RTL holds the tables in ``rtl/include/mt_gf_tables.vh``, written by
``scripts/gen_gf_tables.py``.

Noise-predictor adaptation
--------------------------

The adaptation refines each reader's eight predictor sets from the sectors
that train. A sector yields exact sums of products of its noise terms for
each set, and an update moves the reader's adaptation state along the
gradient of the squared prediction error, taken at the state as it stands
when the update is made. The block decides which sectors train, with which
readers and step, and when an update lands (interface specification,
Noise-predictor adaptation). Everything below is done for each trained
reader r on its own, from that reader's samples, erasure flags and state
and the target of reader r in the sector's shadow.

Constants
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - F
     - 8
     - fraction bits of the state below the 1/16 unit of a coefficient
       (``LMS_FRAC``)
   * - MU at reset
     - 2
     - reset value of LMS_CTRL.MU (``LMS_MU_RESET``)

F is at least 1. Both values are localparams of ``rtl/include/mt_params.vh``,
and the model takes the same values.

Contributing bits
~~~~~~~~~~~~~~~~~

The bits a_k (k = 0 to 33,791, or 0 to 33,023 in code B) are the final hard
decisions of the information blocks (0 to 131, or 0 to 128 in code B), in
channel order as in Code, which form the sector's dataword, and
x_k = 1 - 2 a_k. r_k and E_k are reader r's received sample
of bit k and its erasure flag. Bit k contributes when k >= 4 and E_k,
E_{k-1} and E_{k-2} are all clear. The samples of the parity blocks are not
used.

For a contributing bit, e_0, e_1, e_2 and the set j are formed as in Branch
metric for the branch of the decoded bits a_k to a_{k-4}, with the taps h_0
to h_4 of reader r's target. None of the three samples is erased, so no term
is set to zero, and e_0 lies in [-192, 191], e_1 in [-160, 159] and e_2 in
[-128, 127].

Statistics
~~~~~~~~~~

For each set j, the sums below run over the contributing bits whose set is
j. They are exact integers.

- r1_j = sum of e_0 e_1
- r2_j = sum of e_0 e_2
- S11_j = sum of e_1 e_1
- S12_j = sum of e_1 e_2
- S22_j = sum of e_2 e_2

There are at most 33,788 contributing bits, all of which may fall into one
set. The widths follow from the largest magnitude of a product.

.. list-table::
   :header-rows: 1

   * - sum
     - largest product magnitude
     - largest sum magnitude
     - width
   * - r1_j
     - 192 x 160 = 30,720
     - 1,037,967,360
     - 31 bits, signed
   * - r2_j
     - 192 x 128 = 24,576
     - 830,373,888
     - 31 bits, signed
   * - S11_j
     - 160 x 160 = 25,600
     - 864,972,800
     - 30 bits, unsigned
   * - S12_j
     - 160 x 128 = 20,480
     - 691,978,240
     - 31 bits, signed
   * - S22_j
     - 128 x 128 = 16,384
     - 553,582,592
     - 30 bits, unsigned

T_j = S11_j + S22_j is at most 1,418,555,392, an unsigned 31-bit value.

State
~~~~~

The state of a reader holds q1_j and q2_j for each set j. q is a signed
integer in units of 2^-(4 + F), so q / 2^F is a coefficient in the 1/16
units of p1 and p2. Every q lies in [-16 * 2^F, 15 * 2^F], the range of a
5-bit coefficient with F more fraction bits, and is 5 + F bits wide.

Enabling reader r loads q1_j = p1_j * 2^F and q2_j = p2_j * 2^F for every
set j, from reader r's predictors of the active normal set. Reset clears the
state.

Update
~~~~~~

The update of a reader changes each set j separately, from the sector's
statistics and the state as it stands when the update is made, which is
the state after the update of the sector trained before it has landed or
been dropped, and after any seed since. MU is the value sampled when the sector entered training.
When T_j is zero, q1_j and q2_j are unchanged. Otherwise:

- L = floor(log2 T_j), the position of the leading one of T_j (0 to 30)
- s = L + MU
- t_1 = r1_j * 2^(4 + F) - (S11_j q1_j + S12_j q2_j)
- t_2 = r2_j * 2^(4 + F) - (S12_j q1_j + S22_j q2_j)
- d_i = (t_i + 2^(s-1)) >>> s for s >= 1, and d_i = t_i for s = 0
- q_i' = q_i + d_i, clamped to [-16 * 2^F, 15 * 2^F]

Both t_1 and t_2 use the old q1_j and q2_j. t_i / 2^(4 + F) is half the
negative gradient of the sector's sum of squared prediction errors of set j
with respect to the coefficient, and the step divides it by the power of two
2^s, which lies within a factor of two of T_j * 2^MU, so no divider is
needed and the loop gain hardly depends on the noise power. t_i is exact,
and abs(t_i) < 2^(36 + F) because abs(r) < 2^30 and S11 + abs(S12) and
abs(S12) + S22 are below 2^31, so t_i is a signed value of 37 + F bits.

The new state q' is kept only when the update lands. When it is dropped,
the state stays as it was.

Published coefficients
~~~~~~~~~~~~~~~~~~~~~~

The update publishes, for every set j of the reader,

- P1_j = (q1_j' + 2^(F-1)) >>> F
- P2_j = (q2_j' + 2^(F-1)) >>> F

each in [-16, 15] because q' is, so no saturation is needed. They are
written as p1 and p2 of set j of reader r's predictor fields of the active
normal set, all eight sets at once, including sets that the update left
unchanged.
