LDPC decoder: arithmetic and algorithm
======================================

The decoder runs layered normalized min-sum on the twelve LDPC codes of IEEE Std 802.11-2020
(19.3.11.7, with the matrix prototypes of Annex F). A layer is one block row of the base matrix,
the layers run in order from block row 0, and an iteration is every layer once. This document
gives the arithmetic exactly, so the bit-true model and the RTL agree on every bit, status flag
and iteration count. The schedule of the core, which never changes a result, is in the
microarchitecture document.

Codes
-----

A code is chosen by its length and rate. Its index is ``4 * length + rate``, with the lengths
648, 1,296 and 1,944 numbered 0 to 2 and the rates 1/2, 2/3, 3/4 and 5/6 numbered 0 to 3. Each
base matrix has 24 block columns of Z by Z circulants.

======  ===  ==================  ===========  ==================
n       Z    k (rates in order)  block rows   information columns
======  ===  ==================  ===========  ==================
648     27   324, 432, 486, 540  12, 8, 6, 4  12, 16, 18, 20
1,296   54   648, 864, 972, 1080 12, 8, 6, 4  12, 16, 18, 20
1,944   81   972, 1296, 1458,    12, 8, 6, 4  12, 16, 18, 20
             1620
======  ===  ==================  ===========  ==================

A circulant with shift s connects row r of its block row to bit ``Z * c + (r + s) mod Z`` of block
column c. Codeword bit 0 is the first information bit, and bits k to n - 1 are the parity bits.

Number formats
--------------

All values are two's complement integers. A positive LLR favours bit 0, and a hard decision is 1
exactly when the value is negative, so zero decides 0.

=============================  =====  ==============  ======================================
value                          bits   range           saturation
=============================  =====  ==============  ======================================
channel LLR (input)            8      -127 to 127     an input of -128 is read as -127
APP                            10     -511 to 511     symmetric, ``sat(x) = min(max(x, -511), 511)``
Q = APP - R_old                10     -511 to 511     the same
magnitude of Q in a minimum    8      0 to 255        ``min(abs(Q), 255)``
message magnitude              8      0 to 191        from the 3/4 scale below
=============================  =====  ==============  ======================================

The 3/4 scale rounds to nearest with halves up, ``scale(m) = (3 * m + 2) >> 2``, so a minimum of
255 gives 191 and a minimum of 1 gives 1.

One layer
---------

For a layer with circulants j = 0 to w - 1 in the order of the code tables, and for every row r
from 0 to Z - 1, let v_j be the bit that circulant j connects to row r. The decoder computes:

1. ``Q_j = sat(APP[v_j] - R_old_j)`` for every j. R_old is zero in the first iteration of a
   codeword, and otherwise the R_new that the same circulant and row produced in the previous
   iteration.
2. ``m_j = min(abs(Q_j), 255)`` and the sign ``s_j = (Q_j < 0)``.
3. ``min1`` is the smallest m_j and ``index`` the first j, in circulant order, where it occurs.
   ``min2`` is the smallest m_j over every j other than ``index``. The sign product ``p`` is the
   exclusive or of all s_j.
4. The parity of the row is the exclusive or over j of the hard decisions of ``APP[v_j]`` as read
   in step 1.
5. ``R_new_j = (p xor s_j) ? -mag_j : mag_j``, with ``mag_j = scale(min2)`` for ``j = index`` and
   ``scale(min1)`` for every other j.
6. ``APP[v_j] = sat(Q_j + R_new_j)``. The hard decision of v_j changes when the new value and the
   value read in step 1 differ in sign as defined above.

Ties between magnitudes never matter: when two circulants share the smallest magnitude, min2
equals min1, so both get the same R_new whichever is taken as ``index``. The order of the
circulants within a layer therefore never changes a result.

The decoder stores the message of a layer and row as ``scale(min1)``, ``scale(min2)``, ``index``
and ``p``, and the sign s_j of every circulant and row, which gives back R_old exactly.

Iterations and early termination
--------------------------------

The criterion of an iteration holds when every row of every layer had even parity in step 4 and
no write of the iteration changed a hard decision (step 6). When it holds, the hard decisions
satisfy every parity check, because each layer's checks were taken on values that no later write
of the iteration changed in sign.

Every codeword has an iteration limit from 1 to 15 and an early-termination enable. With early
termination enabled, decoding stops after the first iteration whose criterion holds, or at the
limit. With it disabled, decoding always runs the limit. The status of a codeword gives the
number of iterations run and whether the criterion held in the last of them. A codeword whose
criterion does not hold at the limit is output like any other, with its status.

The decoded bits are the hard decisions of codeword bits 0 to k - s - 1, where s is the
codeword's shortening count below.

Shortening, puncturing and repetition
-------------------------------------

The transmitter of IEEE Std 802.11-2020 (19.3.11.7.5, LDPC PPDU encoding process) shortens,
punctures and repeats each codeword. For codeword q of a job (from 0), with counts from the job
table, the decoder takes:

* shortening ``s_q = shorten_base + (q < shorten_extra)``,
* puncturing ``p_q = puncture_base + (q < puncture_extra)``,
* repetition ``r_q = repeat_base + (q < repeat_extra)``.

So the first ``shorten_extra`` codewords take one more shortened bit, as the standard gives the
first ``rem(N_shrt, N_CW)`` codewords one more, and likewise for puncturing and repetition.
Software computes the counts, so the decoder has no divider.

The transmitted word of codeword q holds ``T = n - s_q - p_q`` bits: the first k - s_q
information bits and then the first n - k - p_q parity bits. The shortened bits are the last s_q
information bits, which the transmitter set to zero, and the punctured bits are the last p_q
parity bits. The repeated bits follow the transmitted word: repeated bit u is a copy of
transmitted bit ``u mod T``, so the repetition wraps to the start of the transmitted word as
often as r_q needs.

The input of one codeword is therefore ``T + r_q`` LLRs. The decoder builds the channel LLR of
every codeword bit from them:

* an information bit below k - s_q takes received LLR of the same index, and parity bit
  ``k + i`` takes received LLR ``k - s_q + i``,
* every shortened bit takes 127, the most confident zero,
* every punctured bit takes 0,
* repeated LLR u is added to the LLR of transmitted bit ``u mod T`` with saturation to -127 and
  127, in the order the LLRs arrive, so the first repetition is added first.

For example, codeword 0 of a 1,944-bit rate-1/2 job with 100 shortened bits and 200 repeated bits
receives 1,844 + 200 LLRs. Bits 872 to 971 take 127, and LLRs 1,844 to 2,043 are added to the
LLRs of codeword bits 0 to 199.

Code tables
-----------

The base matrices are the prototypes of IEEE Std 802.11-2020, Annex F. They are typed into the
generator ``dv/ldpc/scripts/gen_code_tables.py`` from one public copy, the ``FmR12_template`` to
``FmR56_template`` tables of the open-source project 802.11ad-phy-sim, and every one of the 2,160
values was compared once with a second, independent public copy, the ``load_wifi_ldpc`` tables
(``H_648_1_2`` to ``H_1944_5_6``) of the MATLAB class ``LDPCCode`` in the open-source project LDPC.
The two differed in one value, block row 3 and block column 10 of the 1,296-bit rate-2/3 code (23
against 22). A third copy, the ``PrototypeM1296_2_3`` table of the open-source project
flexLinkPhyTX, gives 22, and so does every other copy we found, so the generator holds 22. Every
other value matched.

At every run the generator checks the dual-diagonal parity part of each code and encodes 16
random words of each code, whose syndrome must be zero, and the test ``ldpc_tables`` fails when a
committed table differs from what the generator would write. Note that the syndrome check cannot
find a wrong shift, because any shift still gives a valid code, so only the comparison above
protects the values.

Within a layer we order the circulants so that the core stalls least, mainly for two slots of the
same code taking turns and then for a slot alone. The generator starts with the columns shared
with the next layer early and those shared with the previous layer late, then improves the order
with a seeded search scored by the schedule rules of the microarchitecture document, so every run
gives the same tables. The order never changes a result.
