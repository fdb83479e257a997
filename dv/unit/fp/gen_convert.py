#!/usr/bin/env python3
"""Chunk vectors for lg_convert, with expected lanes from ml_dtypes and softfloatpy."""

import argparse
import os

import ml_dtypes
import numpy as np
import softfloatpy as sf

from gen_vectors import SPECIALS, canon32, from_f32, narrow_to_fp32, to_f32

LANES = 64
CHUNK_BITS = 1024
FMT_FP32, FMT_BF16, FMT_FP16, FMT_FP8, FMT_INT8, FMT_INT4 = range(6)
ELEMENT_BITS = {FMT_FP32: 32, FMT_BF16: 16, FMT_FP16: 16, FMT_FP8: 8, FMT_INT8: 8, FMT_INT4: 4}


def dequantize(q, scale, bias):
    product = sf.f32_mul(sf.ui32_to_f32(sf.UInt32.from_int(q)), to_f32(scale))
    return canon32(from_f32(sf.f32_add(product, to_f32(bias))))


def random_fp32(rng):
    pick = rng.integers(0, 10)
    if pick == 0:
        return int(rng.choice(SPECIALS))
    if pick == 1:
        # Small exponents so products and sums reach the subnormal range
        return int(rng.integers(0, 2)) << 31 | int(rng.integers(0, 8)) << 23 | int(rng.integers(0, 1 << 23))
    if pick == 2:
        return int(rng.integers(0, 2)) << 31 | int(rng.integers(245, 255)) << 23 | int(rng.integers(0, 1 << 23))
    if pick < 6:
        # Everyday scales and biases
        return int(rng.integers(0, 2)) << 31 | int(rng.integers(110, 135)) << 23 | int(rng.integers(0, 1 << 23))
    return int(rng.integers(0, 1 << 32))


def make_chunk(rng, fmt):
    bits = ELEMENT_BITS[fmt]
    half = 0
    count = CHUNK_BITS // bits if fmt != FMT_INT4 else LANES
    count = min(count, LANES)
    codes = [int(c) for c in rng.integers(0, 1 << bits, count, dtype=np.uint64)]
    if fmt in (FMT_BF16, FMT_FP16, FMT_FP8) and rng.integers(0, 4) == 0:
        # Chunks made only of NaN, infinity, zero and subnormal codes
        top = {16: 0x7C00 if fmt == FMT_FP16 else 0x7F80, 8: 0x78}[bits]
        codes = [c | top if rng.integers(0, 2) else c & ~top & ((1 << bits) - 1) for c in codes]

    data = 0
    for i, code in enumerate(codes):
        data |= code << (i * bits)

    if fmt == FMT_FP32:
        half = int(rng.integers(0, 2))
        values = [canon32(c) for c in codes]
        lanes = values + values
    elif fmt == FMT_BF16:
        lanes = narrow_to_fp32(codes, ml_dtypes.bfloat16, 16)
    elif fmt == FMT_FP16:
        lanes = narrow_to_fp32(codes, np.float16, 16)
    elif fmt == FMT_FP8:
        lanes = narrow_to_fp32(codes, ml_dtypes.float8_e4m3fn, 8)
    else:
        lanes = None

    scale = random_fp32(rng)
    bias = random_fp32(rng)
    if fmt in (FMT_INT8, FMT_INT4):
        lanes = [dequantize(q, scale, bias) for q in codes]

    # Lane mask: a full chunk, the tail of a row, or any subset
    kind = rng.integers(0, 3)
    if kind == 0:
        mask = (1 << LANES) - 1
    elif kind == 1:
        mask = (1 << int(rng.integers(1, LANES + 1))) - 1
    else:
        mask = int(rng.integers(0, 1 << 63)) << 1 | 1
    if fmt == FMT_FP32:
        mask = (mask & 0xFFFFFFFF) << (32 * half)

    expected = 0
    for i, value in enumerate(lanes):
        expected |= value << (32 * i)
    return half, mask, scale, bias, data, expected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    rng = np.random.default_rng(args.seed)

    with open(args.out, "w") as out:
        for _ in range(args.count):
            fmt = int(rng.integers(0, 6))
            half, mask, scale, bias, data, expected = make_chunk(rng, fmt)
            side = [
                int(rng.integers(0, 8)),           # lane
                int(rng.integers(0, 32)),          # job slot
                int(rng.integers(0, 2)),           # update
                int(rng.integers(0, 8)),           # update slot
                int(rng.integers(0, 16)),          # group
                int(rng.integers(0, 2)),           # first
                int(rng.integers(0, 2)),           # last
                int(rng.integers(0, 1 << 32)),     # weight
                int(rng.integers(0, 8) == 0),      # end
                int(rng.integers(0, 1 << 17)),     # count
                int(rng.integers(0, 8)),           # cause
                int(rng.integers(0, 4)),           # resp
                int(rng.integers(0, 1 << 32)),     # position
            ]
            fields = [fmt, half, mask, scale, bias] + side + [data, expected]
            out.write(" ".join(f"{v:x}" for v in fields) + "\n")
    print(f"convert: {args.count} chunks in {args.out}")


if __name__ == "__main__":
    main()
