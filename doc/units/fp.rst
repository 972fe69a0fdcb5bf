Binary32 operators
==================

The operators in ``rtl/fp`` are fixed-latency pipelines without a handshake. A
new operand set is accepted on every clock and its result appears exactly the
package latency later. Datapath registers have no reset, and ``rst_ni`` only
gates the assertions. Compare and binary16 widening are combinational. The
numeric rules (rounding, flush to zero, NaN and overflow) are those of the
binary32 operator section of the specification, and this note adds how the
units meet them.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
     - Latency (clocks)
     - Bound
   * - ``dgs_fp32_add``
     - a + b
     - ``FpAddLat`` = 2
     - exact
   * - ``dgs_fp32_add``, ``AlignStage`` = 1
     - a + b
     - ``FpAddAlignLat`` = 3
     - exact
   * - ``dgs_fp32_mul``
     - a x b
     - ``FpMulLat`` = 2
     - exact
   * - ``dgs_fp32_mul``, ``SplitStage`` = 1
     - a x b
     - ``FpMulSplitLat`` = 3
     - exact
   * - ``dgs_fp32_madd``
     - (a x b) + c, two roundings
     - ``FpMaddLat`` = 4
     - exact
   * - ``dgs_fp32_madd``, ``SplitStage`` = 1, ``AlignStage`` = 1
     - (a x b) + c, two roundings
     - ``FpMaddSplitAlignLat`` = 6
     - exact
   * - ``dgs_fp32_cmp``
     - ``lt_o``, ``eq_o``, ``unordered_o``
     - 0
     - exact
   * - ``dgs_fp16_to_fp32``
     - binary16 to binary32
     - 0
     - exact
   * - ``dgs_fp32_to_fp16``
     - binary32 to binary16
     - ``FpCvtLat`` = 1
     - exact
   * - ``dgs_fp32_to_fix``
     - binary32 to signed fixed point
     - ``FpCvtLat`` = 1
     - exact
   * - ``dgs_fix_to_fp32``
     - signed fixed point to binary32
     - ``FpCvtLat`` = 1
     - exact
   * - ``dgs_fp32_rcp``
     - 1 / a
     - ``FpRcpLat`` = 5
     - 1 ulp
   * - ``dgs_fp32_rsqrt``
     - 1 / sqrt(a)
     - ``FpRsqrtLat`` = 5
     - 1 ulp
   * - ``dgs_fp32_sqrt``
     - sqrt(a)
     - ``FpSqrtLat`` = 6
     - 1 ulp

The adder and the multiplier can also keep equal copies of their result
register (``OutCopies``), and the multiplier can take equal copies of each
operand (``Copies``). The copies are packed arrays on the ports, and one copy
of each is the default.

Shared parts are ``dgs_fp_round`` (rounding, flush and packing),
``dgs_fp_rsqrt_core`` (the reciprocal root significand pipeline) and the two
seed tables ``dgs_fp_rcp_table`` and ``dgs_fp_rsqrt_table``.

Rounding and flush
------------------

Every rounding unit ends in ``dgs_fp_round``. It takes a normalized 24-bit
significand, a guard bit, a sticky bit and a signed exponent that is wide enough
never to wrap. It rounds to nearest even, adds the carry to the exponent and
only then tests the range. A rounded exponent of zero or below gives a signed
zero, and 255 or above gives infinity. This is tininess detected after rounding
with an unbounded exponent, so a product such as (1 - 2^-24) x 2^-126 becomes
zero even though IEEE rounding to a subnormal would reach 2^-126.
(1 - 2^-23) x (1 + 2^-23) x 2^-126 rounds up to 2^-126 and is kept.

Other rules that the units share:

- An operand with a zero exponent field is read as zero of its own sign.
- Every NaN result is 0x7FC00000 (0x7E00 from ``dgs_fp32_to_fp16``), whatever
  NaN came in. The units raise no flags.
- An exact zero sum is +0 unless both addends are -0.
- No unit produces a subnormal, and ``dgs_fp32_madd`` asserts that the product
  it passes on is never one.

Add and multiply
----------------

The adder's first stage forms both exponent differences, shifts each
significand right by the difference against the other, with guard, round and
sticky bits, and only then lets the exponent compare pick the smaller operand.
The compare and its wide fanout therefore run beside the shifters instead of
in front of them. The sticky bit is formed from a mask of the shift amount,
beside the shift. The same stage adds or subtracts the aligned significands.
When the exponents are equal and the operation is a subtraction the smaller
operand is not known, so both differences are formed in parallel and the
positive one is kept. The second stage counts leading zeros, normalizes and
rounds.

With ``AlignStage`` set, a register is placed after the unpack, the exponent
compare and the alignment, and the add moves to the clock after it. The
exact-zero test is made on the operands ahead of that register. The near path
is taken only for a subtraction with equal exponents, where both aligned
operands are the unshifted significands, so it reads its operands from the
align register and no second copy of them is kept. The assertion
``NearUnshifted`` checks that the small operand's low three bits are clear on
that path.

The multiplier splits the 24 x 24 significand product on b into two 24 x 12
products, which are registered at the end of the first stage together with the
exponent sum. The second stage adds the two halves (a 36-bit add, since the low
12 bits pass through), normalizes by at most one place and rounds.

With ``SplitStage`` set, the first stage forms three 24 x 8 products on b
instead, the second adds them into the 48-bit product, and both results are
registered. The product's top bit, which selects the normalize shift, is
registered in three copies, one for each half of the significand and one for
the guard, sticky and exponent, so that no register drives the whole
significand. The third stage normalizes and rounds. The split form is meant
for a multiplier whose operands arrive late, from a copy tree or a long wire.
An elaboration check stops a build whose pipeline depth differs from the
package latency of its form.

The default split of both operators follows the planning figures for a 32-bit
add and a 16 x 16 multiply. Each form can be synthesized alone with
``synth-fp32_add``, ``synth-fp32_add_align``, ``synth-fp32_mul`` and
``synth-fp32_mul_split``.

With ``Copies`` above one, each part of the multiplier's first stage reads an
operand register of its own:

- copy 0 feeds the low partial product;
- copy 1 feeds the high partial product (in the split form the a side of the
  top 24 x 8 product, and in both forms the upper 12 bits of b);
- copy 2 feeds the exponent sum, the sign and the special cases.

With two copies the third role falls back to copy 0. ``OutCopies`` sets the
number of result registers of the adder and the multiplier. Each is loaded
with the same rounded result, so every reader can take a register of its own.
Assertions check that the operand copies are equal and that the result
copies are equal.

The multiply-add instantiates the multiplier and the adder and delays c by
the multiplier's latency. It passes ``SplitStage`` and ``AlignStage`` through
and uses one copy of each operand and of the result. The product is rounded
and flushed before the add, exactly as two separate operations would be.

Compare and conversions
-----------------------

``dgs_fp32_cmp`` raises ``unordered_o`` if either operand is a NaN, and then
``lt_o`` and ``eq_o`` are low. Zeros of both signs and subnormals compare equal
to each other.

``dgs_fp16_to_fp32`` normalizes binary16 subnormals with a leading-zero count
and is exact. ``dgs_fp32_to_fp16`` rounds the fraction to 10 bits and decides
zero and overflow on the rounded exponent, so it needs no shifter.

``dgs_fp32_to_fix`` shifts the significand into a field of ``Width`` integer
bits plus guard and sticky, rounds to nearest even and saturates to the signed
range. Infinities saturate, a NaN gives zero and the most negative value
(-2^(Width-1)) is reachable. ``dgs_fix_to_fp32`` takes the magnitude, counts
its leading zeros, normalizes and rounds.

Reciprocal and roots
--------------------

Each of the three units forms a seed y0 from a table and one linear term, then
refines it with one Newton step and rounds the result with ``dgs_fp_round``.
The operand's significand x lies in [1, 2). For the roots an odd unbiased
exponent is moved into the significand, so x lies in [1, 4) and the exponent
halves exactly.

The tables have 128 entries of an 18-bit offset c0 and a 13-bit slope c1, so
y0 = c0 - c1 x d, where d holds the significand bits below the index. The
reciprocal table is indexed by the top 7 fraction bits. The root table is
indexed by the exponent parity and the top 6 fraction bits. Each line is the
secant of its interval lowered by half its largest gap to the curve. The
tables are written by ``rtl/fp/dgs_fp_tables.py``, and the first line of each
table file names that script. Evaluated over every significand, the seed's
relative error is below 2^-15.7.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``dgs_fp32_rcp``
     - ``dgs_fp32_rsqrt`` and ``dgs_fp32_sqrt``
   * - 1
     - table lookup
     - table lookup and y0
   * - 2
     - y0
     - p = x y0
   * - 3
     - e = x y0 - 1
     - e = p y0 - 1
   * - 4
     - y1 = y0 - y0 e
     - y1 = y0 - y0 e / 2
   * - 5
     - round and pack
     - rsqrt: round and pack. sqrt: s = x y1
   * - 6
     -
     - sqrt: round and pack

The residual e is below 2^-14 in magnitude, so only its low bits are carried
and an assertion checks that the dropped high bits are all sign copies. The
Newton step squares the seed error to about 2^-31, and the truncated products
add a little more. The sweep below finds at most 0.034 ulp on top of the half
ulp that rounding adds, so every result is one of the two binary32 neighbours
of the exact value (faithful rounding). Most results are also correctly
rounded. Because the bound holds on the significand before the exponent is
applied, a reciprocal next to 2^-126 can be flushed to zero where the correctly
rounded result is 2^-126, or the reverse, as the specification allows.

Special operands:

.. list-table::
   :header-rows: 1

   * - Operand
     - ``rcp``
     - ``rsqrt``
     - ``sqrt``
   * - +0, -0 (or subnormal)
     - +inf, -inf
     - +inf, -inf
     - +0, -0
   * - +inf
     - +0
     - +0
     - +inf
   * - -inf
     - -0
     - NaN
     - NaN
   * - negative, nonzero
     - negative result
     - NaN
     - NaN
   * - NaN
     - NaN
     - NaN
     - NaN

Verification
------------

The testbench ``tb_fp`` in ``dv/unit/fp`` instantiates every operator, the
fixed-point converters in five shapes (Width, FracBits of 32/16, 16/4, 24/0,
32/30 and 12/0), and streams one vector per clock into each, starting in the
first cycle after reset. It compares every result with the vector file at the
package latency. Reset is pulsed once in mid-traffic, and no result may
change, because the datapath has no reset.

The adder is instantiated with and without the align stage and the
multiplier with and without the split stage. Both multipliers take three
operand copies, and all four instances have two result copies, each of which
is compared with the vectors. The multiply-add is instantiated plain, with
the align stage (``FpMulLat`` + ``FpAddAlignLat`` = 5 clocks) and with both
stages.

``gen_vectors.py`` writes the vector files at test time with softfloatpy, the
Python binding of Berkeley SoftFloat. It flushes subnormal operands itself and
applies the flush rule with SoftFloat's after-rounding tininess. A result that
raised underflow, or came out subnormal, becomes zero of its sign. NaN results
are replaced by the canonical pattern. The fixed-point references go through
float64, where the scaling by 2^FracBits is exact, and then saturate.

Operands mix plain random bits, narrow exponent ranges and these groups:

- a cross product of specials (zeros, subnormals, min and max normal,
  infinities, quiet and signalling NaNs, 1 and its neighbours);
- cancellation with close exponents and opposite signs;
- addends at the guard position of the other operand (ties and near ties);
- short significands whose products land on ties, and products that have only
  their lowest bit below a set guard bit;
- products and sums near 2^-126 and near the overflow threshold, including the
  two products given under `Rounding and flush`_;
- multiply-add addends that cancel the rounded product;
- for conversions, every binary16 pattern (widening), binary16 ties, values
  next to 2^-14 and 65504, and values half a fixed-point LSB apart;
- for the reciprocal and roots, all powers of two, significands next to every
  table interval edge, and exponents 1 to 3 and 251 to 254.

For the reciprocal and roots each vector carries the correctly rounded result
and the two results 1 ulp away, each flushed, and the testbench accepts
anything between them that is not subnormal.

``tb_fp_sweep`` drives all 2^24 significands of both exponent parities
(operands in [1, 4)) through the three table-and-Newton units and compares each
result with float64 (``1.0 / x``, ``$sqrt``). It records the largest error in
ulps of the exact result and fails at 1 ulp or more.

Results with ``SEED=1``:

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-fp``
     - 393,448 vectors and 562,201 results checked, 0 failed. The second
       forms and the second result copies count as results of their own. The
       generator reports 1,536 flushed products (in 9 of them IEEE rounding to
       a subnormal would reach 2^-126) and 351 flushed sums.
   * - ``make test-fp``, reciprocal
     - 41,143 vectors within 1 ulp, 41,128 correctly rounded
   * - ``make test-fp``, reciprocal square root
     - 41,143 vectors within 1 ulp, 40,815 correctly rounded
   * - ``make test-fp``, square root
     - 41,143 vectors within 1 ulp, 39,564 correctly rounded
   * - ``make test-fp-sweep``
     - largest error 0.5018 ulp (reciprocal), 0.5228 ulp (reciprocal square
       root) and 0.5333 ulp (square root) over 3 x 2^24 operands

Both testbenches also built and passed in Verilator 5 with ``--binary
--assert --timing -Wall``, less the warning on package parameters that these
tops leave unused. That run predates the align and split forms, and no
Verilator run of the present ``tb_fp`` is recorded.

To check that the testbench sees faults, we applied thirteen deliberate
one-line faults, one at a time, to a copy of ``rtl/fp`` (never to the design).
Ten of them fail ``tb_fp`` or ``tb_fp_sweep``. One of the ten, a multiplier
sticky bit that missed the product's lowest bit, passed at first, and the
products with only their lowest bit below the guard bit were added for it. The
other three change no output: a negative saturation test of ``>=`` instead of
``>`` gives the same most negative value, a swap on equal exponents is undone
by the equal-exponent path, and an infinity flag on -inf is overridden by the
NaN flag. These faults were run before the align and split stages and the
copies were added, and none of them lies in those parts.

Limits
------

- The reciprocal and root bounds rest on the significand sweep at two exponent
  parities plus random and edge vectors for the exponent logic. Exponents are
  not swept.
- The combinational units (``dgs_fp32_cmp``, ``dgs_fp16_to_fp32`` and
  ``dgs_fp_round``) carry no assertions, because the assertion macros are
  clocked.
- ``tb_fp`` drives every operand copy with the same value, so a copy that
  feeds the wrong part of the multiplier gives the same results and is not
  seen. In a parent's simulations the assertion ``OperandCopiesEqual``
  checks that the copies it passes are equal.
