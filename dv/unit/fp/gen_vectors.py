#!/usr/bin/env python3
import argparse
import collections
import os
import random
import struct

import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7E00
MIN_NORMAL = 0x00800000
MAX_NORMAL = 0x7F7FFFFF
INF32 = 0x7F800000

# Error bounds in ulps from the correctly rounded result
ROOT_BOUNDS = {"rcp": 1, "rsqrt": 1, "sqrt": 1}

# Fixed-point shapes (Width, FracBits) built into the testbench
FIX_SHAPES = [(32, 16), (16, 4), (24, 0), (32, 30), (12, 0)]

SPECIALS32 = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x807FFFFF, 0x00400000,  # subnormals
    MIN_NORMAL, 0x80800000, 0x00800001, 0x00FFFFFF,
    MAX_NORMAL, 0xFF7FFFFF, 0x7F7FFFFE,
    INF32, 0xFF800000,
    QNAN32, 0xFFC00000, 0x7F800001, 0x7FBFFFFF,  # quiet and signalling NaNs
    0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF,
    0x40000000, 0x3F000000, 0x4B000000, 0x33800000, 0x34000000,
    0x1F800000, 0x5F800000, 0x20000000, 0x5F000000,
]


# Results of the flush rule and of overflow, counted per vector file
EVENTS = collections.Counter()

# FLUSH RULE
def flush32(bits):
    if (bits & 0x7F800000) == 0:
        return bits & 0x80000000
    return bits


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def f32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits))


def bits32(value):
    return struct.unpack(">I", value.to_bytes())[0]


def f16(bits):
    return sf.Float16.from_bytes(struct.pack(">H", bits))


def bits16(value):
    return struct.unpack(">H", value.to_bytes())[0]


def f64(x):
    return sf.Float64.from_bytes(struct.pack(">d", x))


def finish32(op, *args):
    """Runs one SoftFloat operation on flushed operands and applies the flush rule to its result.

    Tininess is detected after rounding, so the underflow flag is raised exactly when the
    result rounded to 24 bits with an unbounded exponent lies below 2^-126 and is inexact.
    Such results, and exact subnormal results, become zero of the same sign.
    """
    sf.set_exception_flags(0)
    result = bits32(op(*[f32(flush32(a)) for a in args]))
    flags = sf.get_exception_flags()
    if flags & sf.ExceptionFlag.OVERFLOW:
        EVENTS["overflow"] += 1
    if is_nan32(result):
        return QNAN32
    if (flags & sf.ExceptionFlag.UNDERFLOW) or (result & 0x7F800000) == 0:
        if result & 0x7FFFFFFF:
            EVENTS["flushed"] += 1
            if (result & 0x7F800000) != 0:
                EVENTS["flushed above 2^-126 in IEEE rounding"] += 1
        return result & 0x80000000
    return result


def ref_add(a, b):
    return finish32(sf.f32_add, a, b)


def ref_mul(a, b):
    return finish32(sf.f32_mul, a, b)


def ref_madd(a, b, c):
    return ref_add(ref_mul(a, b), c)


def ref_cmp(a, b):
    a, b = flush32(a), flush32(b)
    if is_nan32(a) or is_nan32(b):
        return 0b001
    lt = sf.f32_lt_quiet(f32(a), f32(b))
    eq = sf.f32_eq(f32(a), f32(b))
    return (int(lt) << 2) | (int(eq) << 1)


def ref_f16_to_f32(h):
    if (h & 0x7C00) == 0x7C00 and (h & 0x03FF) != 0:
        return QNAN32
    return bits32(sf.f16_to_f32(f16(h)))


def ref_f32_to_f16(f):
    f = flush32(f)
    if is_nan32(f):
        return QNAN16
    sf.set_exception_flags(0)
    h = bits16(sf.f32_to_f16(f32(f)))
    flags = sf.get_exception_flags()
    if flags & sf.ExceptionFlag.OVERFLOW:
        EVENTS["overflow"] += 1
    if (flags & sf.ExceptionFlag.UNDERFLOW) or (h & 0x7C00) == 0:
        if h & 0x7FFF:
            EVENTS["flushed"] += 1
        return h & 0x8000
    return h


def ref_f32_to_fix(f, width, frac_bits):
    f = flush32(f)
    if is_nan32(f):
        return 0
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    scaled = sf.f64_mul(sf.f32_to_f64(f32(f)), f64(2.0**frac_bits))
    if ((f >> 23) & 0xFF) > 127 + 62 - frac_bits:
        return (low if f >> 31 else high) & ((1 << width) - 1)
    value = sf.f64_to_i64(scaled, sf.RoundingMode.NEAR_EVEN, False).to_int()
    value = min(max(value, low), high)
    return value & ((1 << width) - 1)


def ref_fix_to_f32(fix, width, frac_bits):
    value = fix - (1 << width) if fix >> (width - 1) else fix
    rounded = sf.i64_to_f32(sf.Int64.from_int(value))
    return finish32(sf.f32_mul, bits32(rounded), bits32(sf.f64_to_f32(f64(2.0**-frac_bits))))


def scale32(bits, shift):
    """Multiplies a normal binary32 pattern by 2^shift, then flushes or overflows as the operators do."""
    sign = bits & 0x80000000
    exp = ((bits >> 23) & 0xFF) + shift
    if exp <= 0:
        return sign
    if exp >= 255:
        return sign | INF32
    return sign | (exp << 23) | (bits & 0x7FFFFF)


def bounded(a, root, bound):
    """Correctly rounded result and the extreme results within `bound` ulps for rcp, rsqrt and sqrt.

    The significand is rounded on its own, in [0.5, 2), and the power of two is applied after, so
    the acceptable range is formed as if the exponent were unbounded and the flush rule then applies
    to each end. Returns (a, correct, low, high) with low and high ordered by magnitude.
    """
    a = flush32(a)
    sign, exp, man = a >> 31, (a >> 23) & 0xFF, a & 0x7FFFFF
    if is_nan32(a):
        return a, QNAN32, QNAN32, QNAN32
    if root == "rcp":
        if exp == 0:
            y = (sign << 31) | INF32
        elif exp == 255:
            y = sign << 31
        else:
            sig = bits32(sf.f32_div(f32(0x3F800000), f32(0x3F800000 | man)))
            y, shift = sig | (sign << 31), 127 - exp
    else:
        if exp == 0:
            y = (sign << 31) | (INF32 if root == "rsqrt" else 0)
        elif sign:
            y = QNAN32
        elif exp == 255:
            y = 0 if root == "rsqrt" else INF32
        else:
            odd = (exp - 127) & 1
            x = (0x3F800000 | man) + (odd << 23)  # significand, doubled for an odd exponent
            half = (exp - 127 - odd) // 2
            if root == "sqrt":
                sig = bits32(sf.f32_sqrt(f32(x)))
                shift = half
            else:
                wide = sf.f128_div(sf.f32_to_f128(f32(0x3F800000)), sf.f128_sqrt(sf.f32_to_f128(f32(x))))
                sig = bits32(sf.f128_to_f32(wide))
                shift = -half
            y = sig
    if exp in (0, 255) or (sign and root != "rcp"):
        return a, y, y, y
    correct = scale32(y, shift)
    low = scale32(y - bound, shift)
    high = scale32(y + bound, shift)
    return a, correct, low, high


# OPERAND SOURCES
def rand_bits(rng):
    return rng.getrandbits(32)


def rand_exp(rng, low, high, sign=None):
    s = rng.getrandbits(1) if sign is None else sign
    e = rng.randint(low, high)
    return (s << 31) | (e << 23) | rng.getrandbits(23)


def rand_value(rng):
    """A binary32 pattern drawn from a mix of plain bits, specials and narrow exponent ranges."""
    pick = rng.random()
    if pick < 0.08:
        return rng.choice(SPECIALS32)
    if pick < 0.45:
        return rand_bits(rng)
    if pick < 0.85:
        return rand_exp(rng, 100, 154)
    if pick < 0.92:
        return rand_exp(rng, 0, 12)
    return rand_exp(rng, 240, 255)


def short_sig(rng, bits, low=1, high=254):
    """A binary32 value whose significand has at most `bits` significant bits."""
    man = rng.getrandbits(bits - 1) << (24 - bits)
    return (rng.getrandbits(1) << 31) | (rng.randint(low, high) << 23) | man


def add_operands(rng, count):
    pairs = [(a, b) for a in SPECIALS32 for b in SPECIALS32]
    for _ in range(count):
        pick = rng.random()
        a = rand_value(rng)
        if pick < 0.3:
            b = rand_value(rng)
        elif pick < 0.55:
            # cancellation: close exponents, opposite signs
            e = (a >> 23) & 0xFF
            e2 = min(max(e + rng.randint(-2, 2), 0), 255)
            b = ((~a & 0x80000000) | (e2 << 23) | (rng.getrandbits(23) if rng.random() < 0.6 else
                                                   (a & 0x7FFFFF) ^ (1 << rng.randint(0, 22))))
        elif pick < 0.7:
            # ties and near-ties: b sits at the guard position of a
            e = rng.randint(30, 220)
            a = (rng.getrandbits(1) << 31) | (e << 23) | rng.getrandbits(23)
            d = rng.randint(23, 26)
            b = (rng.getrandbits(1) << 31) | ((e - d) << 23) | (rng.getrandbits(23) if rng.random() < 0.4 else 0)
        elif pick < 0.8:
            # near underflow
            a = rand_exp(rng, 1, 3)
            b = rand_exp(rng, 1, 3)
        elif pick < 0.9:
            # near overflow
            a = rand_exp(rng, 252, 254)
            b = rand_exp(rng, 250, 254)
        else:
            e = (a >> 23) & 0xFF
            b = rand_exp(rng, max(e - 30, 0), min(e + 30, 255))
        pairs.append((a, b))
    return pairs


def mul_pair(rng):
    pick = rng.random()
    if pick < 0.3:
        return rand_value(rng), rand_value(rng)
    if pick < 0.5:
        # ties: short significands give products near 25 significant bits
        return short_sig(rng, 13, 64, 190), short_sig(rng, 12, 64, 190)
    if pick < 0.7:
        # product near 2^-126
        ea = rng.randint(1, 126)
        eb = min(max(127 - ea + rng.randint(-1, 2), 1), 254)
    elif pick < 0.85:
        # product near the overflow threshold
        ea = rng.randint(128, 254)
        eb = min(max(381 - ea + rng.randint(-2, 1), 1), 254)
    else:
        return rand_exp(rng, 90, 164), rand_exp(rng, 90, 164)
    a = (rng.getrandbits(1) << 31) | (ea << 23) | rng.getrandbits(23)
    b = (rng.getrandbits(1) << 31) | (eb << 23) | rng.getrandbits(23)
    if rng.random() < 0.3:
        a |= 0x7FFFFF
        b |= 0x7FFFFF
    return a, b


def sticky_pair(rng):
    """Significands whose product has the guard bit set and only the lowest bit below it.

    Such a product is just above a tie, which a sticky that misses any low bit gets wrong.
    """
    while True:
        a = (1 << 23) | rng.getrandbits(23) | 1
        b = (1 << 23) | (((1 << 22) + 1) * pow(a, -1, 1 << 23) % (1 << 23))
        if (a * b) >> 47 == 0:
            break
    sign = rng.getrandbits(1) << 31
    return sign | (rng.randint(100, 150) << 23) | (a & 0x7FFFFF), (rng.randint(100, 150) << 23) | (b & 0x7FFFFF)


# Products next to 2^-126: flushed although IEEE rounding reaches 2^-126, kept after rounding up, tiny
MUL_EDGES = [(0x3F7FFFFF, 0x00800000), (0xBF7FFFFF, 0x00800000), (0x3F7FFFFE, 0x00800001),
             (0x3F7FFFFF, 0x00800001), (0x3F000000, 0x00800001), (0x3F000000, 0x00FFFFFF),
             (0x3FFFFFFF, 0x00FFFFFF), (0x3F800001, 0x7F7FFFFF), (0x3FFFFFFF, 0x7F7FFFFF)]


def mul_operands(rng, count):
    pairs = [(a, b) for a in SPECIALS32 for b in SPECIALS32] + MUL_EDGES
    pairs += [sticky_pair(rng) for _ in range(count // 50)]
    return pairs + [mul_pair(rng) for _ in range(count)]


def madd_operands(rng, count):
    triples = []
    for _ in range(count):
        a, b = mul_pair(rng)
        pick = rng.random()
        if pick < 0.35:
            c = rand_value(rng)
        elif pick < 0.6:
            # addend cancels most or all of the rounded product
            p = ref_mul(a, b)
            c = p ^ 0x80000000
            if rng.random() < 0.7:
                c ^= rng.getrandbits(rng.randint(1, 8))
        else:
            p = ref_mul(a, b)
            e = (p >> 23) & 0xFF
            c = rand_exp(rng, max(e - 26, 0), min(e + 26, 255))
        triples.append((a, b, c))
    triples += [(a, b, c) for a in SPECIALS32[::3] for b in SPECIALS32[1::3] for c in SPECIALS32[::4]]
    return triples


def cmp_operands(rng, count):
    pairs = [(a, b) for a in SPECIALS32 for b in SPECIALS32]
    for _ in range(count):
        a = rand_value(rng)
        pick = rng.random()
        if pick < 0.3:
            b = a
        elif pick < 0.5:
            b = a ^ (1 << rng.randint(0, 31))
        elif pick < 0.6:
            b = rand_exp(rng, 0, 0)
        else:
            b = rand_value(rng)
        pairs.append((a, b))
    return pairs


def f16_operands():
    return list(range(1 << 16))


def to_f16_operands(rng, count):
    values = list(SPECIALS32)
    values += [0x477FE000, 0x477FEFFF, 0x477FF000, 0x477FF001, 0x47800000,  # near 65504
               0x38800000, 0x387FF000, 0x387FEFFF, 0x387FF001, 0x38000000, 0x33800000,  # near 2^-14
               0x3F801000, 0x3F803000, 0x3F801001, 0x3F802FFF]  # ties
    for _ in range(count):
        pick = rng.random()
        if pick < 0.5:
            f = rand_exp(rng, 100, 145)
        elif pick < 0.7:
            # exact ties and neighbours
            f = rand_exp(rng, 100, 145) & ~0x1FFF | 0x1000
            f ^= rng.choice([0, 0, 1, 0x2000])
        elif pick < 0.85:
            f = rand_exp(rng, 111, 113)
        else:
            f = rand_value(rng)
        values.append(f)
    return values


def to_fix_operands(rng, count, width, frac_bits):
    top = 126 + width - frac_bits  # biased exponent scaling to 2^(width-1)
    values = list(SPECIALS32)
    for k in (-2, -1, 0, 1):
        for s in (0, 1):
            values += [(s << 31) | ((top + k) << 23), (s << 31) | ((top + k) << 23) | 0x7FFFFF]
    for _ in range(count):
        pick = rng.random()
        if pick < 0.5:
            f = rand_exp(rng, max(126 - frac_bits - 3, 1), min(top + 2, 254))
        elif pick < 0.75:
            # half an LSB and neighbours
            e = rng.randint(max(127 - frac_bits - 1, 1), min(top, 254))
            lsb = 150 - frac_bits - e  # fraction bits below the fixed-point LSB
            f = rand_exp(rng, e, e)
            if 1 <= lsb <= 23:
                f = (f & ~((1 << lsb) - 1)) | (1 << (lsb - 1))
                f ^= rng.choice([0, 0, 1, 1 << lsb])
        else:
            f = rand_value(rng)
        values.append(f)
    return values


def fix_operands(rng, count, width):
    mask = (1 << width) - 1
    values = [0, 1, mask, 1 << (width - 1), (1 << (width - 1)) - 1, 1 << (width - 2)]
    for _ in range(count):
        pick = rng.random()
        if pick < 0.4:
            v = rng.getrandbits(width)
        elif pick < 0.7:
            # ties beyond 24 significant bits
            n = rng.randint(1, width)
            v = rng.getrandbits(n)
            if n > 25:
                v = (v & ~((1 << (n - 24)) - 1)) | (1 << (n - 25))
            v = (-v) & mask if rng.random() < 0.5 else v
        else:
            n = rng.randint(1, width)
            v = (-rng.getrandbits(n)) & mask if rng.random() < 0.5 else rng.getrandbits(n)
        values.append(v & mask)
    return values


def root_operands(rng, count, root):
    values = list(SPECIALS32)
    values += [(s << 31) | (e << 23) for e in range(1, 255) for s in (0, 1)]  # powers of two
    values += [(e << 23) | 0x7FFFFF for e in range(1, 255)]
    values += [(e << 23) | rng.getrandbits(23) for e in (1, 2, 3, 251, 252, 253, 254) for _ in range(50)]
    for _ in range(count):
        pick = rng.random()
        if pick < 0.6:
            f = rand_exp(rng, 1, 254, 0)
        elif pick < 0.8:
            # significands next to the seed table's interval edges
            e = rng.randint(1, 254)
            edge = rng.getrandbits(7) << 16
            f = (e << 23) | ((edge + rng.randint(-3, 3)) & 0x7FFFFF)
        elif pick < 0.9:
            f = rand_exp(rng, 1, 254, 0) | 0x7FFF00
        else:
            f = rand_value(rng)
        values.append(f)
    return values


# FILES
def write(path, rows, widths):
    """One vector a line, always four hex columns, unused ones zero."""
    events = ", ".join(f"{count} {name}" for name, count in sorted(EVENTS.items()))
    print(f"gen_vectors: {os.path.basename(path)}: {len(rows)} vectors" + (f", {events}" if events else ""))
    EVENTS.clear()
    with open(path, "w") as out:
        for row in rows:
            cells = [f"{v:0{w}x}" for v, w in zip(row, widths)]
            cells += ["0"] * (4 - len(cells))
            out.write(" ".join(cells) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    n = args.count

    def out(name):
        return os.path.join(args.out, name)

    write(out("add.hex"), [(a, b, ref_add(a, b)) for a, b in add_operands(rng, n)], (8, 8, 8))
    write(out("mul.hex"), [(a, b, ref_mul(a, b)) for a, b in mul_operands(rng, n)], (8, 8, 8))
    triples = madd_operands(rng, n)
    EVENTS.clear()
    write(out("madd.hex"), [(a, b, c, ref_madd(a, b, c)) for a, b, c in triples], (8, 8, 8, 8))
    write(out("cmp.hex"), [(a, b, ref_cmp(a, b)) for a, b in cmp_operands(rng, n)], (8, 8, 1))
    write(out("f16_to_f32.hex"), [(h, ref_f16_to_f32(h)) for h in f16_operands()], (4, 8))
    write(out("f32_to_f16.hex"), [(f, ref_f32_to_f16(f)) for f in to_f16_operands(rng, n)], (8, 4))
    for root, bound in ROOT_BOUNDS.items():
        rows = [bounded(a, root, bound) for a in root_operands(rng, 2 * n, root)]
        if root == "rcp":
            for a, correct, _, _ in rows:
                assert correct == finish32(sf.f32_div, 0x3F800000, a), hex(a)
        if root == "sqrt":
            for a, correct, _, _ in rows:
                assert correct == finish32(sf.f32_sqrt, a), hex(a)
        write(out(f"{root}.hex"), rows, (8, 8, 8, 8))
    for width, frac_bits in FIX_SHAPES:
        write(out(f"f32_to_fix_{width}_{frac_bits}.hex"),
              [(f, ref_f32_to_fix(f, width, frac_bits)) for f in to_fix_operands(rng, n // 2, width, frac_bits)],
              (8, 16))
        write(out(f"fix_to_f32_{width}_{frac_bits}.hex"),
              [(v, ref_fix_to_f32(v, width, frac_bits)) for v in fix_operands(rng, n // 2, width)], (16, 8))


if __name__ == "__main__":
    main()
