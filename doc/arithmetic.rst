Arithmetic
==========

This chapter defines every number format of the block and the exact result
of every processing-element (PE) operation. The reference model computes the
same integers, so a top-level test can compare the factors bit for bit. Only
the timing of the operations depends on how the sequencer packs its steps.

Internal float
--------------

The context memories, the scalar file and the PE ports carry a 27-bit float.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 26
     - sign
     - 1 for negative
   * - 25:18
     - exponent
     - biased by 127, 0 means zero
   * - 17:0
     - fraction
     - 18 bits below a hidden one

A nonzero value is (-1)^s x 1.f x 2^(e - 127). Exponent 0 is zero whatever
the other fields hold, and the block always writes zero as all bits clear.
Exponent 255 is an ordinary exponent. There are no subnormals, infinities or
NaNs. A complex word is 54 bits, real part in bits 26:0 and imaginary part in
bits 53:27. The significand of a float is m = 1.f, a 19-bit integer
M = 2^18 + f, and M = 0 for zero.

Input conversion
----------------

Each real and imaginary part is converted on its own. The real part of an
element sits at the lower address.

.. list-table::
   :header-rows: 1

   * - Input format
     - Conversion
   * - binary32
     - The exponent is kept. The 23-bit fraction is rounded to 18 bits to
       nearest, ties to even, and a carry out of the fraction increments the
       exponent. A subnormal or zero input becomes zero. Exponent 255
       (infinity or NaN) rejects the job.
   * - binary16
     - The exponent becomes e16 - 15 + 127 and the fraction is shifted left by
       8. A subnormal input is normalized exactly. Exponent 31 rejects the job.
   * - Fixed I/Q
     - A 16-bit two's-complement part v means v x 2^(-15) x 2^B, where B is
       the descriptor's signed block exponent. The part is converted exactly
       as v x 2^(-15) (so -32768 becomes -1.0), and B is added to the block
       scale S below instead of to each exponent, so no value of B can
       leave the internal exponent range.

Block-exponent normalization
----------------------------

After conversion the load unit finds the largest exponent E among all real
and imaginary parts of the matrix and subtracts S = E - 127 from every
nonzero exponent, so the largest part has magnitude in [1, 2). A part whose
exponent would fall below 1 becomes zero. An all-zero matrix uses
S = 0. For fixed I/Q input, S is then increased by B.
S is kept with the context and the store unit adds it back to the value
matrix. Basis matrices are not scaled.

For EVD the load unit writes the Hermitian part of the input. The upper
triangle and its mirror are taken from the input's upper triangle (element
(r, c) with r > c becomes the conjugate of element (c, r)), and the imaginary
part of the diagonal is cleared.

Output conversion
-----------------

The store unit converts each part of the internal float to the job's output
format, after adding S to the exponent of every nonzero part of the value
matrix.

.. list-table::
   :header-rows: 1

   * - Output format
     - Conversion
   * - binary32
     - Exponent e + S kept if it lies in 1 to 254. The fraction is padded with
       five zero bits. Above 254 the part saturates to the largest finite
       value (0x7F7FFFFF with its sign) and sets the saturation flag. Below 1
       it becomes a zero of its sign and sets the underflow flag.
   * - binary16
     - The fraction is rounded to 10 bits to nearest, ties to even, with the
       carry into the exponent, then the exponent is e + S - 127 + 15. Above
       30 the part saturates to 0x7BFF with its sign and sets the saturation
       flag. Below 1 it becomes a zero of its sign and sets the underflow
       flag. Subnormal outputs are not produced.

Zero is written as +0 in both formats.

PE data path
------------

A PE takes two operands x and y as internal floats and works in 26-bit
two's-complement fixed point with 22 fraction bits (range [-8, 8)). The
angle accumulator z uses the same format.

Alignment
~~~~~~~~~

The reference exponent is R = max(ex, ey), counting a zero operand as
exponent 0. If both operands of ``CVEC``, ``CROT``, ``CROTA`` or ``PRE`` are
zero, x_o and y_o are zero, while the direction word and z_o still follow the
stage rules below (a ``CVEC`` of two zeros therefore emits d_i = 1 in every
stage, the word 0x0FFFFF, and z_o is the sum of the 20 angles). ``HLOG``,
``HGM`` and ``HEXP`` have their own rules in the table of operations. Each operand is
aligned as

  A = (M x 2^4 + 2^(d - 1)) >> d  for d = R - e > 0, and A = M x 2^4 for d = 0,

which places the hidden one of the larger operand at bit 22 and rounds the
shifted-out bits half up on the magnitude. A shift of 24 or more gives 0. The
signed operand is -A if the sign, exclusive-or the quadrant bit q, is set,
and A otherwise. The fixed value X stands for X x 2^(-22) x 2^(R - 127).

Circular micro-rotations
~~~~~~~~~~~~~~~~~~~~~~~~

There are 20 micro-rotations, i = 0 to 19, one per pipeline stage. With a
direction bit d_i,

.. list-table::
   :header-rows: 1

   * - d_i
     - Update
   * - 1 (clockwise)
     - X' = X + t(Y, i), Y' = Y - t(X, i), z' = z + ATAN[i]
   * - 0 (counter-clockwise)
     - X' = X - t(Y, i), Y' = Y + t(X, i), z' = z - ATAN[i]

where t(A, 0) = A and t(A, i) = (A + 2^(i - 1)) >>> i for i >= 1 (arithmetic
shift, rounding half up). ATAN[i] = round(atan(2^-i) x 2^22):

  3294199, 1944679, 1027515, 521583, 261803, 131029, 65531, 32767, 16384,
  8192, 4096, 2048, 1024, 512, 256, 128, 64, 32, 16, 8

The 20 angles add up to 99.88 degrees, which is why vectoring needs the
quadrant step.

Hyperbolic micro-rotations
~~~~~~~~~~~~~~~~~~~~~~~~~~

The hyperbolic schedule has 20 stages with shift amounts

  1, 2, 3, 4, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 13, 14, 15, 16, 17, 18

(iterations 4 and 13 repeated). For stage j with shift i,

.. list-table::
   :header-rows: 1

   * - d_j
     - Update
   * - 1
     - X' = X - t(Y, i), Y' = Y - t(X, i), z' = z + ATANH[j]
   * - 0
     - X' = X + t(Y, i), Y' = Y + t(X, i), z' = z - ATANH[j]

with ATANH[j] = round(atanh(2^-i) x 2^22):

  2303957, 1071279, 527045, 262486, 262486, 131115, 65541, 32769, 16384,
  8192, 4096, 2048, 1024, 512, 512, 256, 128, 64, 32, 16

The angles add up to 1.1182, the convergence limit that the exponent
handling of the hyperbolic operations respects.

Directions
~~~~~~~~~~

In vectoring, d_i = 1 when Y >= 0 before the stage. In rotation by angle,
d_i = 1 when z < 0 before the stage. In replay, d_i comes from a direction
source. A direction word has 21 bits: bits 19:0 are d_0 to d_19 and bit 20 is
the quadrant bit q. A mirrored replay inverts d_0 to d_19 and keeps q, which
rotates by the opposite angle.

Gain and normalization
~~~~~~~~~~~~~~~~~~~~~~

Circular results are multiplied by KINV = round(2^24 / K) = 10188014, where
K = 1.6467602581 is the circular gain of 20 stages:

  G(A) = (A x KINV + 2^23) >>> 24.

Normalization turns a fixed result V with reference exponent R into an
internal float. With P the bit position of the leading one of the magnitude of V, the
exponent is R + P - 22 and the fraction is the 18 bits below the leading one,
rounded to nearest, ties to even, on the bits below them. A carry out of the
fraction increments the exponent. V = 0 gives zero. An exponent below 1 gives
zero and one above 255 saturates to exponent 255 with all fraction bits set.
The sign is the sign of V.

Operations
----------

A value PE runs one operation per cycle. Every operation has the same
latency. Results that an operation does not define are zero.

.. list-table::
   :header-rows: 1

   * - Operation
     - Results
   * - ``CVEC`` circular vectoring
     - q = 1 when x < 0 (sign set, nonzero), which negates both aligned
       operands. 20 stages with d_i from Y. x_o = norm(G(X)), y_o =
       norm(G(Y)) (the residual, normally discarded), z_o = norm(z + q x PI)
       with R = 127, PI = 13176795. The direction word is emitted.
   * - ``CROT`` circular rotation
     - q and d_i from the direction source (lockstep PE or stored word),
       inverted when mirrored. x_o = norm(G(X)), y_o = norm(G(Y)).
   * - ``CROTA`` rotation by angle
     - z0 is the third operand converted like the ``HEXP`` argument and taken
       to 26 bits (the operand must lie within [-3 PI/2, 3 PI/2]). If
       z0 > PI/2 then z0 is
       reduced by PI and q = 1, if z0 < -PI/2 it is raised by PI and q = 1
       (PI/2 is 6588397). d_i from z. Rotates (x, y) counter-clockwise by the
       angle. x_o, y_o as for CROT. The PE is a direction source for lockstep
       rotations of the same step.
   * - ``HLOG`` natural log
     - For x > 0 with significand M and exponent e: X = M x 2^4 + 2^22,
       Y = M x 2^4 - 2^22 (that is m + 1 and m - 1), hyperbolic vectoring with
       d_j = 1 when Y >= 0. z_o = norm32(2 x z + (e - 127) x LN2) with
       LN2 = 2907270, where norm32 normalizes a 32-bit value with 22 fraction
       bits and R = 127. y is ignored. For x <= 0 the result is zero.
   * - ``HGM`` geometric mean
     - For x > 0 and y > 0 with exponents ex, ey: s = ex + ey - 254. If s is
       odd, X0 = 2 x Mx x 2^4 and s is reduced by 1, else X0 = Mx x 2^4.
       X = X0 + My x 2^4, Y = X0 - My x 2^4, hyperbolic vectoring with
       d_j = 1 when Y >= 0. x_o = norm(H(X)) with R = 127 + s / 2 and
       H(A) = (A x HGAIN + 2^23) >>> 24, HGAIN = round(2^23 / Kh) = 10129220,
       Kh = 0.8281593610. This is sqrt(x y). If x or y is not positive the
       result is zero.
   * - ``HEXP`` exponential
     - x is converted to a 32-bit two's-complement value Z = x x 2^22,
       rounded half up on the magnitude and saturated to the 32-bit range. k = (Z x INVLN2 + 2^45) >>> 46 with
       INVLN2 = 24204406, r = Z - k x LN2. Hyperbolic rotation from
       X = HINV = 5064610, Y = 0, z = r, with d_j = 1 when z < 0.
       x_o = norm(X + Y) with R = 127 + k. y is ignored. The zero rule of
       the alignment does not apply, so x = 0 gives exactly what the formula
       gives (0x1FBFFFF, which is 1 - 2^-19).
   * - ``PRE`` pre-add
     - S = X + Y and D = X - Y after alignment. With the halving option,
       S = (S + 1) >>> 1 and D = (D + 1) >>> 1. x_o = norm(S), y_o = norm(D).
   * - ``SCALE`` pre-add and scale
     - S = X + Y after alignment, V = (S x C + 2^23) >>> 24 in the gain
       multiplier, x_o = norm(V) with the reference exponent of the
       alignment. The constant C = round(2^(L - 1) / N x 2^24), with
       L = ceil(log2 N), is chosen by the operation code: 11184811 (2/3,
       N = 3 and 6), 13421773 (4/5, N = 5) or 9586981 (4/7, N = 7). If both
       operands are zero the result is zero.
   * - ``COPY``
     - x_o = x and y_o = y, bit for bit, even for a zero word with other
       bits set.
   * - ``CROTZ`` rotation with zero pass
     - As ``CROT``, except when the source's direction word is 0x0FFFFF,
       the word of a ``CVEC`` of two zeros. The PE then skips the 20
       micro-rotations and the gain: x_o = norm(X) and y_o = norm(Y) of the
       aligned operands, so an operand with the reference exponent passes
       unchanged. The word is compared before the mirror is applied. A
       lockstep follower learns it from a zero bit that its ``CVEC`` source
       publishes with q. Basis PEs run ``CROTZ`` too. EVD uses it in its
       tridiagonal reduction.

sqrt(x^2 - y^2) is issued as ``PRE`` followed by ``HGM`` of its two results.
That costs one more dependent step than a fused operation, and it keeps the
hyperbolic core inside its convergence range for every ratio of x to y.

A basis PE runs ``CROT``, or ``CROTZ`` when its ``zpass`` bit is set, from a
lockstep value PE or a stored direction word, optionally mirrored.

Pipeline
--------

Every PE has a latency of exactly ``L_PE`` = 30 cycles from operands to
results, whatever the operation and whether it leads or follows in lockstep.
A lockstep rotation, value or basis, runs ``PE_LOCK_LAG`` = 1 cycle behind its
direction source and takes each direction bit from the register in which the
source stored it, so every stage holds at most one select and one 26-bit add.
Every micro-rotation, in value and basis PEs alike, forms the sum and the
difference of each lane side by side, and its direction only picks one of them.
To keep ``L_PE`` fixed, the value PE has a rotation chain of 21 stages. The
operations that do not lag run micro-rotation i in chain stage i and hold in
the last stage. The lagging ones (lockstep ``CROT`` and ``CROTZ``, ``HLOG``,
``HGM`` and ``HEXP``) hold in chain stage 0 and run micro-rotation i in chain
stage i + 1.
The hyperbolic operations lag because the exponential's range reduction
ends in stage 4. A basis PE always runs at the lag.

For an operation issued in cycle c, stage s below runs in cycle c + s.

.. list-table::
   :header-rows: 1

   * - Stage
     - Value PE
     - Basis PE
   * - 0
     - Exponent compare, hyperbolic start values, angle and exponential
       reduction
     - Exponent compare
   * - 1
     - Alignment shift, log rows, ``HGM`` pre-add
     - Alignment shift
   * - 2 (``PE_QUAD_STAGE``)
     - Rounding and sign with the PE's own quadrant bit, log offset
     - Rounding and sign with a stored quadrant bit
   * - 3
     - Lockstep quadrant and zero bits, ``PRE`` and ``SCALE`` add, start
       values
     - Lockstep quadrant and zero bits
   * - 4 (``PE_ROT_STAGE``)
     - Chain stage 0: micro-rotation 0 of a source, lagging operations hold
     - Delay
   * - 5 to 23
     - Chain stage k = s - 4: micro-rotation k, or k - 1 when lagging
     - Micro-rotation s - 5
   * - 24
     - Chain stage 20: micro-rotation 19 when lagging, the others hold
     - Micro-rotation 19
   * - 25 to 29
     - Gain (two stages) and normalization (three stages)
     - The same
   * - 30 (``L_PE``)
     - Results
     - Results

A lockstep rotation negates both aligned operands in stage 3 when its
source's quadrant bit is set. Both values come from the alignment, so no add
follows the select. ``PRE`` forms S + h and D + h in one add each, with the
halving option h as the carry-in and D taken as x plus the negated y, and
shifts right by h. ``SCALE`` forms S in the same add with h = 0, holds it
through the chain and multiplies it by its constant C in the gain stages.

A ``CROTZ`` that passes holds its operands through the chain and multiplies
them by one in the gain stages. With a stored word the PE compares the word
in stage 0. A lockstep ``CROTZ`` takes its source's zero bit in stage 3,
with the quadrant bit. It holds in chain stage 0 anyway, so the bit only has
to reach the control of the later stages. A basis PE that passes clears the
add/subtract terms and the shift selects of its micro-rotations, so each of
them adds zero. The zero word has no quadrant bit, so a passing operand is
never negated.

The value PE (``um_pe_value``) is built from one module for each part of
its pipeline, each in a file of the same name. The control it carries from
stage to stage, the gain kinds and the chain length are in
``um_pe_value_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Contents
   * - ``um_pe_start``
     - 0 to 3
     - Alignment (``um_pe_align``), angle (``um_pe_angle``), stored word,
       quadrant and zero bits, log rows, pre-add and start values
   * - ``um_pe_hexp``
     - 0 to 4
     - Range reduction of the exponential argument
   * - ``um_pe_chain``
     - 3 to 24
     - Rotation control, lane controls and the 21 chain stages
       (``um_pe_rot_stage``)
   * - ``um_pe_value``
     - 0 to 30
     - Valid bits of every stage, control from stage 4 on, the gain coefficients,
       the gain and normalization lanes (``um_pe_post``) and the emitted
       direction word

The constants ``L_PE``, ``PE_QUAD_STAGE``, ``PE_ROT_STAGE`` and
``PE_LOCK_LAG`` are in ``um_pkg``. The time from issue to dependent issue
(T) is 32 cycles with the context memory's write forwarding, within the
limit of 35.

Lockstep sources
~~~~~~~~~~~~~~~~

The direction bus of ``um_pev`` (``dir_o``) holds registered bits. For a
value PE that runs a direction source issued in cycle c, bit i (d_i) is valid
in cycle c + ``PE_ROT_STAGE`` + ``PE_LOCK_LAG`` + i, and bit 20 (q) in cycle
c + ``PE_QUAD_STAGE`` + ``PE_LOCK_LAG``. The zero bus (``zero_o``, one bit
for each value PE) is valid in the same cycle as q. Its bit is set when the
word that the source publishes is 0x0FFFFF (``DIR_ZERO_WORD``). A ``CVEC``
publishes that word only for two zero operands, a ``CROTA`` never does, and
a stored word publishes it when it equals 0x0FFFFF after the source's own
mirror. A lockstep ``CROTZ`` therefore compares the word that it replays,
before its own mirror. The bits of any other operation are not defined.

A direction source is a ``CVEC``, a ``CROTA`` or a ``CROT`` or ``CROTZ``
with a stored word, on a value PE in the same step. The lockstep source of a
value or basis PE must be one of these, because a lockstep rotation publishes
its bits one stage late. The sequencer names the group's vectoring PE. An assertion in
``um_pev`` flags a value rotation that follows anything else, and
``um_pe_lock_check``, which sees the operations of both arrays, flags such a
basis rotation.
