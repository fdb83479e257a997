#!/usr/bin/env python3
"""Test vectors for the FP32 units, with expected values from softfloatpy and ml_dtypes."""

import argparse
import os
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7FC0


def to_f32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def from_f32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canon32(bits):
    return QNAN32 if is_nan32(bits) else bits


def ref_add(a, b):
    return canon32(from_f32(sf.f32_add(to_f32(a), to_f32(b))))


def ref_mul(a, b):
    return canon32(from_f32(sf.f32_mul(to_f32(a), to_f32(b))))


def ref_div(a, b):
    return canon32(from_f32(sf.f32_div(to_f32(a), to_f32(b))))


def ref_sqrt(a, _b):
    return canon32(from_f32(sf.f32_sqrt(to_f32(a))))


def ref_max(a, b):
    if is_nan32(a) or is_nan32(b):
        return QNAN32
    fa = to_f32(a)
    fb = to_f32(b)
    if sf.f32_eq(fa, fb):
        # Equal values differ only for zeros, where +0 wins
        return b if a == 0x80000000 else a
    return b if sf.f32_lt(fa, fb) else a


def ref_fp32_to_bf16(a):
    if is_nan32(a):
        return QNAN16
    soft = int.from_bytes(sf.f32_to_bf16(to_f32(a)).to_bytes(), "big")
    lib = int(np.array([a], dtype=np.uint32).view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
    if soft != lib:
        sys.exit(f"reference disagreement on bf16 rounding of {a:08x}: {soft:04x} {lib:04x}")
    return soft


def ref_fp32_to_fp16(a):
    if is_nan32(a):
        return 0x7E00
    soft = int.from_bytes(sf.f32_to_f16(to_f32(a)).to_bytes(), "big")
    lib = int(np.array([a], dtype=np.uint32).view(np.float32).astype(np.float16).view(np.uint16)[0])
    if soft != lib:
        sys.exit(f"reference disagreement on fp16 rounding of {a:08x}: {soft:04x} {lib:04x}")
    return soft


def narrow_to_fp32(codes, dtype, width):
    """Exact widening with ml_dtypes, NaN made canonical."""
    raw = np.array(codes, dtype=np.uint16 if width == 16 else np.uint8).view(dtype)
    wide = raw.astype(np.float32)
    bits = wide.view(np.uint32).astype(np.int64)
    out = []
    for value, bit in zip(wide, bits):
        out.append(QNAN32 if np.isnan(value) else int(bit))
    return out


# Operand sources
SPECIALS = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x00800001, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
    0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FBFFFFF,
    0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x33800000, 0x34000000,
    0x00400000, 0x00000002, 0x7F000000, 0x7E800000, 0x3F000000, 0x4B800000,
]


def rand_bits(rng, n):
    return rng.integers(0, 1 << 32, n, dtype=np.uint64).astype(np.int64)


def with_exp(rng, exps, n):
    frac = rng.integers(0, 1 << 23, n, dtype=np.int64)
    sign = rng.integers(0, 2, n, dtype=np.int64)
    return (sign << 31) | (np.asarray(exps, dtype=np.int64) << 23) | frac


def pairs_add(rng, n):
    """Mixed distributions weighted toward the adder's hard cases."""
    kinds = rng.integers(0, 8, n)
    a = rand_bits(rng, n)
    b = rand_bits(rng, n)
    ea = rng.integers(1, 255, n)

    # Exponents close together, with cancellation
    close = kinds == 1
    a[close] = with_exp(rng, ea[close], close.sum())
    eb = np.clip(ea[close] + rng.integers(-3, 4, close.sum()), 0, 254)
    b[close] = with_exp(rng, eb, close.sum())

    # Near-cancellation: flip a few low bits and the sign
    near = kinds == 2
    a[near] = with_exp(rng, ea[near], near.sum())
    flips = rng.integers(0, 1 << 24, near.sum(), dtype=np.int64) >> rng.integers(0, 24, near.sum())
    b[near] = a[near] ^ flips ^ (1 << 31)

    # Alignment edge: exponent differences around the guard and sticky bits
    edge = kinds == 3
    a[edge] = with_exp(rng, ea[edge], edge.sum())
    eb = np.clip(ea[edge] - rng.integers(22, 28, edge.sum()), 0, 254)
    low = with_exp(rng, eb, edge.sum())
    # Clear low fraction bits to make exact ties likely
    mask = rng.integers(0, 2, edge.sum()) * ((1 << 23) - 1)
    b[edge] = low & ~mask

    # Subnormal and tiny operands
    tiny = kinds == 4
    a[tiny] = with_exp(rng, rng.integers(0, 3, tiny.sum()), tiny.sum())
    b[tiny] = with_exp(rng, rng.integers(0, 3, tiny.sum()), tiny.sum())

    # Near overflow
    huge = kinds == 5
    a[huge] = with_exp(rng, rng.integers(250, 255, huge.sum()), huge.sum())
    b[huge] = with_exp(rng, rng.integers(250, 255, huge.sum()), huge.sum())

    # Specials against anything
    spec = kinds == 6
    a[spec] = rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum())
    b[spec] = np.where(rng.integers(0, 2, spec.sum()) == 1,
                       rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum()), b[spec])
    return a, b


def pairs_mul(rng, n):
    """Mixed distributions weighted toward the multiplier's hard cases."""
    kinds = rng.integers(0, 8, n)
    a = rand_bits(rng, n)
    b = rand_bits(rng, n)

    # Results near the subnormal range and underflow to zero
    under = kinds == 1
    ea = rng.integers(1, 127, under.sum())
    eb = np.clip(127 - ea + rng.integers(-27, 3, under.sum()), 0, 254)
    a[under] = with_exp(rng, ea, under.sum())
    b[under] = with_exp(rng, eb, under.sum())

    # Results near overflow
    over = kinds == 2
    ea = rng.integers(127, 255, over.sum())
    eb = np.clip(381 - ea + rng.integers(-2, 3, over.sum()), 0, 254)
    a[over] = with_exp(rng, ea, over.sum())
    b[over] = with_exp(rng, eb, over.sum())

    # Short mantissas make exact ties
    ties = kinds == 3
    ea = rng.integers(64, 190, ties.sum())
    eb = rng.integers(64, 190, ties.sum())
    a[ties] = with_exp(rng, ea, ties.sum()) & ~((1 << 11) - 1)
    b[ties] = with_exp(rng, eb, ties.sum()) & ~((1 << 10) - 1)

    # Subnormal operands against large ones
    sub = kinds == 4
    a[sub] = with_exp(rng, np.zeros(sub.sum(), dtype=np.int64), sub.sum()) >> rng.integers(0, 20, sub.sum())
    b[sub] = with_exp(rng, rng.integers(100, 255, sub.sum()), sub.sum())

    # Specials against anything
    spec = kinds == 5
    a[spec] = rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum())
    b[spec] = np.where(rng.integers(0, 2, spec.sum()) == 1,
                       rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum()), b[spec])

    # Swap operand order half the time
    swap = rng.integers(0, 2, n) == 1
    a2 = np.where(swap, b, a)
    b2 = np.where(swap, a, b)
    return a2, b2


def pairs_div(rng, n):
    """Quotients near the subnormal and overflow limits, and exact ones."""
    kinds = rng.integers(0, 6, n)
    a = rand_bits(rng, n)
    b = rand_bits(rng, n)

    # Quotients that land in the subnormal range or underflow
    under = kinds == 1
    eb = rng.integers(100, 255, under.sum())
    ea = np.clip(eb - 127 - rng.integers(-2, 30, under.sum()), 0, 254)
    a[under] = with_exp(rng, ea, under.sum())
    b[under] = with_exp(rng, eb, under.sum())

    # Quotients near overflow
    over = kinds == 2
    ea = rng.integers(128, 255, over.sum())
    eb = np.clip(ea - 127 - rng.integers(-2, 3, over.sum()), 0, 254)
    a[over] = with_exp(rng, ea, over.sum())
    b[over] = with_exp(rng, eb, over.sum())

    # Exact quotients: a = b * c with short significands
    exact = kinds == 3
    b[exact] = with_exp(rng, rng.integers(90, 160, exact.sum()), exact.sum()) & ~((1 << 12) - 1)
    c = with_exp(rng, rng.integers(90, 160, exact.sum()), exact.sum()) & ~((1 << 12) - 1)
    a[exact] = np.array([ref_mul(int(x) & 0xFFFFFFFF, int(y) & 0xFFFFFFFF) for x, y in zip(b[exact], c)],
                        dtype=np.int64)

    # Subnormal operands and specials
    sub = kinds == 4
    a[sub] = with_exp(rng, np.zeros(sub.sum(), dtype=np.int64), sub.sum()) >> rng.integers(0, 20, sub.sum())
    spec = kinds == 5
    a[spec] = rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum())
    b[spec] = np.where(rng.integers(0, 2, spec.sum()) == 1,
                       rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum()), b[spec])
    swap = (kinds == 4) & (rng.integers(0, 2, n) == 1)
    a2 = np.where(swap, b, a)
    b2 = np.where(swap, a, b)
    return a2, b2


def values_sqrt(rng, n):
    """Squares, subnormals, negatives and specials."""
    kinds = rng.integers(0, 5, n)
    a = rand_bits(rng, n) & 0x7FFFFFFF
    square = kinds == 1
    root = with_exp(rng, rng.integers(64, 190, square.sum()), square.sum()) & 0x7FFFF000
    a[square] = np.array([ref_mul(int(r), int(r)) for r in root], dtype=np.int64)
    sub = kinds == 2
    a[sub] = with_exp(rng, np.zeros(sub.sum(), dtype=np.int64), sub.sum()) & 0x7FFFFF
    a[sub] >>= rng.integers(0, 23, sub.sum())
    neg = kinds == 3
    a[neg] = rand_bits(rng, neg.sum())
    spec = kinds == 4
    a[spec] = rng.choice(np.array(SPECIALS, dtype=np.int64), spec.sum())
    return a, np.zeros(n, dtype=np.int64)


def directed_pairs():
    pairs = []
    for x in SPECIALS:
        for y in SPECIALS:
            pairs.append((x, y))
    # Ties to even at 1.0
    pairs += [(0x3F800000, 0x33800000), (0x3F800001, 0x33800000), (0x3F800000, 0xB3800000),
              (0x3F800001, 0xB3800000), (0x4B7FFFFF, 0x3F000000), (0x4B7FFFFE, 0x3F000000)]
    # Overflow by rounding, sums to zero, subnormal to normal
    pairs += [(0x7F7FFFFF, 0x73000000), (0x7F7FFFFF, 0x72FFFFFF), (0x12345678, 0x92345678),
              (0x007FFFFF, 0x00000001), (0x00800000, 0x80000001), (0x00800001, 0x80800000)]
    return pairs


def write_lines(path, rows, widths):
    with open(path, "w") as out:
        for row in rows:
            out.write(" ".join(f"{v:0{w}x}" for v, w in zip(row, widths)) + "\n")


def gen_binary(kind, count, seed, path):
    rng = np.random.default_rng(seed)
    ref = {"add": ref_add, "mul": ref_mul, "max": ref_max, "div": ref_div, "sqrt": ref_sqrt}[kind]
    if kind == "mul":
        ra, rb = pairs_mul(rng, count)
    elif kind == "div":
        ra, rb = pairs_div(rng, count)
    elif kind == "sqrt":
        ra, rb = values_sqrt(rng, count)
    else:
        ra, rb = pairs_add(rng, count)
    directed = directed_pairs()
    if kind == "sqrt":
        directed = [(x, 0) for x in SPECIALS] + [(0x3F800000 + i, 0) for i in range(256)]
    pairs = directed + list(zip(ra.tolist(), rb.tolist()))
    rows = [(a & 0xFFFFFFFF, b & 0xFFFFFFFF) for a, b in pairs]
    rows = [(a, b, ref(a, b)) for a, b in rows]
    write_lines(path, rows, (8, 8, 8))
    return len(rows)


def gen_widen(kind, path):
    if kind == "e4m3":
        codes = list(range(256))
        out = narrow_to_fp32(codes, ml_dtypes.float8_e4m3fn, 8)
    elif kind == "fp16":
        codes = list(range(65536))
        out = narrow_to_fp32(codes, np.float16, 16)
    else:
        codes = list(range(65536))
        out = narrow_to_fp32(codes, ml_dtypes.bfloat16, 16)
    write_lines(path, [(c, 0, o) for c, o in zip(codes, out)], (8, 8, 8))
    return len(codes)


def gen_bf16(count, seed, path):
    rng = np.random.default_rng(seed)
    values = list(SPECIALS)
    # Every rounding pattern of the low half around a few high halves
    for high in (0x3F80, 0x7F7F, 0xFF7F, 0x0000, 0x8000, 0x007F, 0x4049):
        for low in (0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF):
            values.append((high << 16) | low)
    values += rand_bits(rng, count).tolist()
    tie = rng.integers(0, 1 << 16, count // 4, dtype=np.int64) << 16 | 0x8000
    values += tie.tolist()
    rows = [(v & 0xFFFFFFFF, 0, ref_fp32_to_bf16(v & 0xFFFFFFFF)) for v in values]
    write_lines(path, rows, (8, 8, 8))
    return len(rows)


def gen_fp16(count, seed, path):
    rng = np.random.default_rng(seed)
    values = list(SPECIALS)
    # Rounding patterns of the low 13 bits at the normal, subnormal and overflow edges
    for exp in list(range(0x65, 0x72)) + [0x70, 0x71, 0x8D, 0x8E, 0x8F, 0x7F]:
        for frac in (0x000000, 0x000FFF, 0x001000, 0x001001, 0x002000, 0x003000, 0x7FE000,
                     0x7FF000, 0x7FFFFF, 0x400000, 0x401000):
            for sign in (0, 1):
                values.append((sign << 31) | (exp << 23) | frac)
    values += rand_bits(rng, count).tolist()
    # Exponents near the binary16 range, where its rounding does its work
    near = (rng.integers(0x60, 0x92, count, dtype=np.int64) << 23) | rng.integers(0, 1 << 23, count, dtype=np.int64)
    near |= rng.integers(0, 2, count, dtype=np.int64) << 31
    values += near.tolist()
    rows = [(v & 0xFFFFFFFF, 0, ref_fp32_to_fp16(v & 0xFFFFFFFF)) for v in values]
    write_lines(path, rows, (8, 8, 8))
    return len(rows)


def gen_recip(path):
    rows = []
    for count in range(0, 1 << 17):
        if count == 0:
            expected = 0x7F800000
        else:
            expected = from_f32(sf.f32_div(to_f32(0x3F800000), sf.ui32_to_f32(sf.UInt32.from_int(count))))
        rows.append((count, 0, expected))
    write_lines(path, rows, (8, 8, 8))
    return len(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["add", "mul", "max", "div", "sqrt", "bf16", "fp16", "e4m3", "to_bf16", "to_fp16", "recip"])
    parser.add_argument("out")
    parser.add_argument("--count", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    if args.kind in ("add", "mul", "max", "div", "sqrt"):
        total = gen_binary(args.kind, args.count, args.seed, args.out)
    elif args.kind in ("bf16", "fp16", "e4m3"):
        total = gen_widen(args.kind, args.out)
    elif args.kind == "to_bf16":
        total = gen_bf16(args.count, args.seed, args.out)
    elif args.kind == "to_fp16":
        total = gen_fp16(args.count, args.seed, args.out)
    else:
        total = gen_recip(args.out)
    print(f"{args.kind}: {total} vectors in {args.out}")


if __name__ == "__main__":
    main()
