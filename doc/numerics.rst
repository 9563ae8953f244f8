Numerics
========

Every dot unit of the array computes one output element per step. It multiplies the K-slice of
one A row with the same K-slice of one B row, adds the FP32 (or INT32) accumulator word C, and
returns one FP32 (or INT32) word. We call this a fused step. All products and C are aligned
once to the largest exponent of the step, summed in fixed point and rounded once. The result
is defined to the bit for every input, and the Python reference model in ``dv/model/numerics.py``
computes exactly this result.

The algorithm follows the fused multi-term dot product of "NVIDIA Tensor Core" (the dot4 unit
section). We keep its alignment of all terms to the largest
exponent, but the window is 48 fraction bits wide and the sum is rounded once to nearest even.
The reference describes a narrower window with truncation and round toward zero instead.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Format
     - Sign, exponent, fraction bits
     - Bias
     - Smallest magnitude
     - Largest magnitude
     - Specials
     - Products per step
   * - FP16
     - 1, 5, 10
     - 15
     - 2^-24
     - 65504
     - IEEE
     - 16
   * - BF16
     - 1, 8, 7
     - 127
     - 2^-133
     - (2 - 2^-7) * 2^127
     - IEEE
     - 16
   * - TF32 (FP32 in memory)
     - 1, 8, 10 after rounding
     - 127
     - 2^-136
     - (2 - 2^-10) * 2^127
     - IEEE
     - 8
   * - E4M3
     - 1, 4, 3
     - 7
     - 2^-9
     - 448
     - S.1111.111 is NaN, no infinity
     - 32
   * - E5M2
     - 1, 5, 2
     - 15
     - 2^-16
     - 57344
     - IEEE
     - 32
   * - FP4 (E2M1)
     - 1, 2, 1
     - 1
     - 0.5
     - 6
     - none
     - 64
   * - INT8
     - two's complement
     -
     - 1
     - -128 and 127
     - none
     - 32
   * - E8M0 scale
     - 0, 8, 0
     - 127
     - 2^-127
     - 2^127
     - 0xFF is NaN
     - one per 32 FP4 elements
   * - FP32 accumulator
     - 1, 8, 23
     - 127
     - 2^-149
     - (2 - 2^-23) * 2^127
     - IEEE
     -

Subnormals are kept in every format, in C and in the result. E4M3 and E5M2 may be mixed between
A and B. Every other pair must use one format for both operands. Elements are packed with
element 0 in the lowest bits.

Terms and emax
--------------

A fused step has one term per product and one for C. Each operand is decoded into sign,
significand and exponent, and a subnormal operand is normalized first, so its exponent is that
of its leading one. For a non-zero operand x we write ``e(x) = floor(log2 |x|)``.

* The exponent of a product a * b is e(a) + e(b). The carry of the significand product is
  ignored, so the product lies in [1, 4) * 2^(e(a)+e(b)).
* For FP4 the exponents of the two E8M0 block scales that apply to the element pair are added
  as well.
* The exponent of C is e(C).
* A zero product or a zero C takes no part. emax is the largest exponent over the non-zero
  terms.

Window and rounding
-------------------

Bit 0 of the window has weight 2^(emax-48). Every non-zero term is truncated toward zero at
that weight, which means that its magnitude keeps only the bits of weight 2^(emax-48) and above
and then takes its sign. A term entirely below the window contributes zero. The truncated terms
are summed exactly. Since at most 65 terms each have a magnitude below 4 * 2^emax, the sum stays
below 2^(emax+9), so nine integer bits above 2^emax and a sign bit make the sum exact.

The exact window sum is rounded once to FP32 with round to nearest even. The window bits below
the last place of the result act as the guard and sticky bits. Results below 2^-126 are rounded
at 2^-149 and kept as subnormals. A sum that rounds to a magnitude of 2^128 or more becomes
infinity of its sign. A non-zero sum that rounds to zero keeps its sign.

Error bound
-----------

The result differs from the exact sum of the step by at most (terms + 1) * 2^(emax-48) plus half
an ulp of the result. We read "terms" as the number of products of the step plus one for C,
whether or not they are zero. The ulp of a result is 2^(E-150) for a biased exponent field E of
at least 1, and 2^-149 for zero and subnormal results.

.. list-table::
   :header-rows: 1

   * - Format
     - terms
     - Truncation part of the bound
   * - FP16, BF16
     - 17
     - 18 * 2^(emax-48)
   * - TF32
     - 9
     - 10 * 2^(emax-48)
   * - E4M3, E5M2
     - 33
     - 34 * 2^(emax-48)
   * - FP4
     - 65
     - 66 * 2^(emax-48)

The accuracy target applies to each float format. Of 100,000 random fused steps whose term
exponents are spread over 40 binades, at least 99.9% must equal the exact sum rounded once to
FP32, and none may lie outside the bound. The exact sum is taken over the operands as the unit
sees them, that is after the FP32-to-TF32 rounding and with the FP4 block scales applied.

Special values
--------------

The special cases are decided before the window, in this order.

1. The result is the canonical NaN 0x7FC00000 if any A or B element of the step or C is a NaN,
   if an E8M0 scale of the step is 0xFF, if a product multiplies an infinity by a zero, or if the
   infinite terms have both signs. A NaN counts even when it is multiplied by zero.
2. Otherwise, if any term is infinite (a product with an infinite operand, or an infinite C),
   the result is infinity with the sign of those terms and the finite terms are ignored.
3. Otherwise the finite terms are summed as above.

Zeros
-----

* A window sum of exactly zero from non-zero terms is +0. This covers exact cancellation.
* A step without non-zero terms returns -0 only if every product and C is -0. The sign of a zero
  product is the exclusive OR of its operand signs.
* When the accumulator input carries the zero flag, C is +0 whatever its data bits hold. Such a
  step therefore never returns -0 from zero terms alone.

INT8
----

INT8 products and the INT32 word C are summed exactly and the sum is wrapped to 32 bits (two's
complement). There is no window, no rounding and no special value. For example 32 products of
-128 * -128 added to 0x7FFFFFFF give 0x8007FFFF. With the accumulator zero flag, C is the
integer 0.

TF32
----

TF32 operands sit in tile memory as FP32 and opc rounds each one to 10 fraction bits with round
to nearest even before the step. On the FP32 bit pattern p this is
``(p + 0xFFF + p[13]) & 0xFFFFE000`` for every finite p, so subnormals are rounded at the same bit
position and the largest values round up to infinity. Infinities and NaNs are passed unchanged,
and a NaN operand then makes the step a NaN.

FP4 and block scales
--------------------

Each run of 32 FP4 elements along K shares one E8M0 scale on the A side and one on the B side.
The scale value is 2^(s-127) for a scale byte s, so scale bytes only move exponents. The term
rules above apply to every FP4 product unchanged. Because the products of one scale block share
both scales and span only a few binades, the hardware drops the bits of each product below
2^(emax-48) with a mask, sums the masked products of the block exactly as a small integer and
aligns the block sum once. This is equal to aligning every product on its own. Summing the
unmasked block exactly and truncating the block sum would differ, as the third example below
shows.

An array step carries the scales in its ``scale_a`` and ``scale_b`` fields. Byte i of the
32-bit word of A row r (bits 8i+7 to 8i) is the scale of block i of the step's K-slice for that
row, and the B column words are laid out the same way. A dense FP4 step covers 64 elements and
uses blocks 0 and 1, and bytes 2 and 3 are ignored. A sparse FP4 step covers 128 K positions and
uses all four. The scale fields are ignored for every other format, and a 0xFF byte in an
ignored position does not make the step a NaN.

Each dot unit has four block paths of 16 products. A dense step gives block 0 to paths 0 and 1
and block 1 to paths 2 and 3, and both paths of a block use the same mask, so the result is the
same as for one path per block. A sparse step gives block i to path i.

2:4 sparsity
------------

A sparse A row stores two values per group of four K positions, and the metadata gives each
stored value its position (0 to 3) in the group. Stored value 2g+j of the step (j = 0, 1)
multiplies B element 4g + pos_j, where the step's B row holds twice as many elements as A. The
step is then the fused step above over these products and C, with the same window and the same
single rounding. A group's two products are ordinary terms, and their order does not matter.
B elements that the metadata does not select are not part of the step, so a NaN among them does
not make the step a NaN.

.. list-table::
   :header-rows: 1

   * - Format
     - Stored values per step
     - Groups per step
     - B elements per step
   * - FP16, BF16
     - 16
     - 8
     - 32
   * - TF32
     - 8
     - 4
     - 16
   * - E4M3, E5M2, INT8
     - 32
     - 16
     - 64
   * - FP4
     - 64
     - 32
     - 128

The ``meta`` word of A row r holds the positions of the step from bit 0, two bits per stored
value, so group g is bits 4g+3 to 4g (the position of value 2g in the low two bits). Bits past
the step's groups are ignored. For FP4, a product belongs to the scale block of its K position,
and because a group never straddles a block, stored values 16i to 16i+15 form block i.

Two values of one group with the same position are a duplicate index. The step then sets
``err`` in its result, with ``err_row`` the lowest row of the block that has a duplicate and
``err_group`` that row's lowest duplicate group within the step. The result words of a step with
``err`` set are not defined, because the step writes nothing.

Worked examples
---------------

Subnormal products
   An FP16 step has the products (+2^-24) * (+2^-24) = +2^-48 and (-2^-24) * (+2^-24) = -2^-48,
   both from the smallest subnormal, and C = 2^-80 (0x17800000). Normalized, each operand has
   exponent -24, so both products have exponent -48 and emax = -48. The window ends at 2^-96 and
   C is kept exactly. The products cancel and the result is 2^-80 (0x17800000), which is exact.
   Taking the exponent of a subnormal from its exponent field (-14) would give emax = -28, a window
   ending at 2^-76, and +0.

Carry of a normal product
   An FP16 step has the products 1.5 * 1.5 = 2.25 and 2^-12 * 2^-11 = 2^-23, and C = 2^-48. The
   exponent sum of 1.5 * 1.5 is 0, so emax = 0 although the product is above 2. The window ends
   at 2^-48 and C is kept. 2.25 + 2^-23 lies exactly halfway between two FP32 values, and C
   breaks the tie upward, so the result is 0x40100001. Counting the carry would give emax = 1,
   drop C and return 0x40100000.

FP4 block sums
   C = 2^20 (0x49800000). Block 0 holds one product 1 * 1 with scales 2^-4 and 2^0, so the product
   is 2^-4. Block 1 holds 32 products 1 * 1 with scales 2^-29 and 2^0, each 2^-29. emax = 20 and
   the window ends at 2^-28, so each product of block 1 is truncated to zero and the window sum is
   2^20 + 2^-4. That is a tie between 0x49800000 and 0x49800001, which rounds to even: 0x49800000.
   Summing block 1 exactly first would add 2^-24, break the tie upward and return 0x49800001.

A term below the window
   A BF16 step with C = 1.0 has the products 2^-12 * 2^-12 = 2^-24 and 2^-30 * 2^-30 = 2^-60.
   emax = 0, so 2^-60 falls below 2^-48 and is dropped. 1 + 2^-24 is a tie and rounds to 1.0
   (0x3F800000), while the exact sum rounds to 0x3F800001. The error, 2^-24 + 2^-60, is inside
   the bound 18 * 2^-48 + 2^-24. Such a step is counted as not correctly rounded.

Truncation of a negative term
   C = -1.0 and one product 2^-60 give -1.0 (0xBF800000), because the small term is truncated
   toward zero and not toward minus infinity.

Epilogue arithmetic
-------------------

The epilogue takes each accumulator word of a STORE_ACC region through the steps below. In
raw mode the word is written unchanged, and the ReLU, scale and bias settings have no effect.

1. An INT32 word is converted to FP32 with round to nearest even. An FP32 word is used as it is.
2. The value becomes fma(acc, scale, bias) with one rounding to FP32 (nearest even). A disabled
   scale is 1.0 and a disabled bias is -0.0, so with both disabled every value passes unchanged,
   -0 included, except that a NaN becomes 0x7FC00000.
3. With ReLU, a value whose sign bit is set becomes +0 (this includes -0 and -infinity). A NaN
   stays NaN.
4. The value is converted to the output format with round to nearest even.

The fma follows IEEE 754 for zero signs, infinities and invalid operations, and every NaN it
returns is 0x7FC00000. The product is exact and is rounded only together with the bias, and
subnormal operands and results are kept. A sum of non-zero terms that cancels exactly is +0. When
the product and the bias are both zero, the result is -0 only if both are -0. A non-zero result
that rounds to zero keeps its sign.

Step 1 rounds before step 2, so an INT32 word can be rounded twice. For example 16,777,217
(2^24 + 1) is a tie and becomes 16,777,216 before it is scaled.

.. list-table::
   :header-rows: 1

   * - Output
     - Overflow and infinity
     - NaN result
   * - FP32
     - unchanged
     - 0x7FC00000
   * - FP16
     - infinity
     - 0x7E00
   * - BF16
     - infinity
     - 0x7FC0
   * - E4M3
     - saturates to 0x7E or 0xFE (448)
     - 0x7F
   * - E5M2
     - saturates to 0x7B or 0xFB (57344)
     - 0x7E

Overflow is decided after rounding. An FP16 value of 65,520 or more in magnitude, which rounds
past 65,504, becomes infinity, and BF16 behaves the same way at its own largest value. An FP8
conversion saturates every value whose rounded magnitude would exceed the largest finite value,
and also an infinity. For example 464 is a tie between 448 and 480 and becomes 448 in E4M3.
Subnormal results are kept in every output format. A value that rounds to zero in the output
format becomes a zero of its own sign, so -2^-26 gives 0x8000 in FP16.

The absolute maximum of a tile is taken over the in-bounds values after ReLU and before the
conversion. It is the largest magnitude as FP32 with the sign cleared, +0 when no value is in
bounds, and 0x7FC00000 if any in-bounds value is a NaN. In raw mode it is taken over the values
of steps 1 and 2 with scale and bias disabled, that is the FP32 word as it is, or the INT32 word
converted to FP32.

Verification
------------

The model is checked by ``make test-model`` (``dv/model/tests``) against independent
references:

* the format decoders, which read ml-dtypes tables, against a bit-field decoder for every code;
* rounding to FP32 against the NumPy float64-to-float32 cast;
* the epilogue fma, the FP16, BF16 and INT32 conversions and the whole epilogue chain against
  softfloatpy, and the fma's single rounding against Python fractions;
* the FP8 conversions against softfloatpy, which has no FP8 formats, so each value is rounded
  at the FP8 quantum of its binade by an FP32 addition, and against ml-dtypes;
* chains of steps over K against a NumPy float64 matmul on small integer values, where every
  partial sum is exact in FP32;
* the FP4 masked block sums against a separate implementation of the block method.

.. list-table::
   :header-rows: 1

   * - Check
     - Fused steps per format
     - Not correctly rounded
     - Beyond the bound
     - Make target
   * - Model, FP16, BF16, TF32, E4M3, E5M2 and FP4
     - 100,000
     - 0
     - 0
     - ``make test-model``
   * - Dot array, FP16, BF16, TF32, E4M3, E5M2, E4M3 with E5M2 and FP4
     - 100,032
     - 0
     - 0
     - ``make test-unit``

The dot unit testbench (``dv/unit/dot``) drives the operand unpack and the 8 by 8 array and
compares every result word, its valid bit and its tag with the model. It runs:

* random steps of every format and format pair with bubbles, and with noise in the fields a
  dense step does not use (for FP4 this includes scale bytes 2 and 3, with 0xFF among them);
* the directed FP16 and BF16 corners and the worked examples above, and the C zero flag;
* TF32 rounding ties, overflow to infinity and NaN payloads below the TF32 fraction;
* E4M3 specials against E5M2 specials with each format in each operand position;
* subnormal products cancelling to zero in every float format;
* INT8 wraparound in both directions and 32 products of -128 * -128;
* FP4 blocks whose scales differ by more than the window, NaN scales on either side, the
  smallest and largest scales, zero signs and the FP4 block sum example;
* the accuracy target for every float format, with E4M3 A against E5M2 B as the mixed pair;
* sparse steps of every format and format pair against the model's fused step over the selected
  products, mixed with dense steps and bubbles;
* each of the 12 legal position pairs in every group of every row, and each of the 4 duplicate
  pairs, in every format;
* a duplicate in each row at the first and the last group of the step, and several duplicates
  in one step, checking ``err``, ``err_row`` and ``err_group`` with the tag of the step;
* metadata bits past the step's groups, zero or random, which raise no error;
* the FP4 block sum example with the two blocks placed over all four blocks of a sparse step.

A 2 by 2 array built without sparsity runs the random and directed dense steps.

For the accuracy target each of the 64 units of an array step counts as one fused step. Every
array step has fresh random A rows, B rows and C words, and each unit draws its C from its own
exponent range, so 1,563 array steps give 100,032 fused steps per format from 12,504 A rows,
12,504 B rows and 100,032 C words. The directed outcomes written in the testbench are checked
beside the model's.

The epilogue unit testbench (``dv/unit/epi``) drives the epilogue alone with an accumulator and
a tile memory model. It compares every output byte and every absolute maximum with ``epilogue``
and ``abs_max`` of the model, for every output format with and without ReLU, scale and bias, for
FP32 and INT32 words, for N from 8 to 256 at every column offset within a 32-word segment, and
for the special values, ties and saturation cases above.
