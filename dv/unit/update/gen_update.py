#!/usr/bin/env python3
"""Stimulus and expected rows for the lg_update_data unit test.

Expected values come from the reference model's binary32 arithmetic
(dv/ref/lg_fp.py) and its update formulas (dv/ref/lg_ref.py), except the
Adagrad sum of squares, which is worked out here from the order given in the
specification (Update, ROWWISE_ADAGRAD).
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ref"))

import lg_fp as fp  # noqa: E402
import lg_ref as ref  # noqa: E402

LINE = 64
SGD = 0
ADAGRAD = 1
FORMATS = (fp.FMT_FP32, fp.FMT_BF16, fp.FMT_FP16)
DIMS = (4, 36, 128, 1024)
NUM_SLOTS = 8


def rand_f32(rng, special):
    """A binary32 pattern: mostly moderate normals, sometimes the edges."""
    if special and rng.random() < 0.15:
        kind = rng.choice(["nan", "inf", "sub", "zero", "huge", "tiny"])
        sign = rng.getrandbits(1) << 31
        if kind == "nan":
            return sign | 0x7F800000 | rng.randrange(1, 1 << 23)
        if kind == "inf":
            return sign | 0x7F800000
        if kind == "sub":
            return sign | rng.randrange(1, 1 << 23)
        if kind == "zero":
            return sign
        if kind == "huge":
            return sign | (rng.randrange(0xF0, 0xFF) << 23) | rng.getrandbits(23)
        return sign | (rng.randrange(0x01, 0x20) << 23) | rng.getrandbits(23)
    sign = rng.getrandbits(1) << 31
    return sign | (rng.randrange(0x70, 0x88) << 23) | rng.getrandbits(23)


def rand_half(rng, special):
    """A BF16 or FP16 pattern, as 16 random bits with the edges mixed in."""
    value = rng.getrandbits(16)
    if not special:
        value = (value & 0x83FF) | (rng.randrange(8, 23) << 10)
    return value


def row_values(rng, fmt, dim, special):
    if fmt == fp.FMT_FP32:
        raw = b"".join(rand_f32(rng, special).to_bytes(4, "little") for _ in range(dim))
    elif fmt == fp.FMT_BF16:
        # BF16 patterns: the upper half of an FP32 pattern
        raw = b"".join((rand_f32(rng, special) >> 16).to_bytes(2, "little") for _ in range(dim))
    else:
        raw = b"".join(rand_half(rng, special).to_bytes(2, "little") for _ in range(dim))
    return fp.decode_row(fmt, dim, raw)


def sum_of_squares(gradient):
    """Four partial sums per lane, folded pairwise, then the lane tree."""
    partial = [[None] * 4 for _ in range(16)]
    for j, g in enumerate(gradient):
        lane, k = j % 16, (j // 16) % 4
        square = fp.mul(g, g)
        old = partial[lane][k]
        partial[lane][k] = square if old is None else fp.add(old, square)
    q = [[0 if x is None else x for x in lane] for lane in partial]
    p = [fp.add(fp.add(q[l][0], q[l][1]), fp.add(q[l][2], q[l][3])) for l in range(16)]

    def quad(a):
        return fp.add(fp.add(p[a], p[a + 1]), fp.add(p[a + 2], p[a + 3]))

    return fp.add(fp.add(quad(0), quad(4)), fp.add(quad(8), quad(12)))


def expected_row(opt, lr, eps, state, gradient, row):
    """Updated row and state, by the formulas of the reference model."""
    dim = len(gradient)
    if opt == SGD:
        step = [fp.mul(lr, g) for g in gradient]
        new_state = 0
    else:
        s = sum_of_squares(gradient)
        new_state = fp.add(state, fp.mul(s, fp.recip(dim)))
        factor = ref._div(lr, fp.add(ref._sqrt(new_state), eps))
        step = [fp.mul(factor, g) for g in gradient]
    return [ref._sub(w, d) for w, d in zip(row, step)], new_state


def beats_of(data, offset, rng):
    """Memory beats holding data at byte offset, with junk around it."""
    count = (offset + len(data) + LINE - 1) // LINE
    image = bytearray(rng.getrandbits(8) for _ in range(count * LINE))
    image[offset:offset + len(data)] = data
    return [bytes(image[b * LINE:(b + 1) * LINE]) for b in range(count)]


def hex_le(data):
    return "%0*x" % (2 * len(data), int.from_bytes(data, "little"))


def chunks_of(fmt, dim, row, rng):
    """Row chunks as lg_convert delivers them: 64 lanes, FP32 in half groups."""
    chunks = []
    groups = (dim + 63) // 64
    for group in range(groups):
        halves = ((0, 32), (32, 64)) if fmt == fp.FMT_FP32 else ((0, 64),)
        for low, high in halves:
            mask = 0
            lanes = [rng.getrandbits(32) for _ in range(64)]
            for lane in range(low, high):
                element = 64 * group + lane
                if element < dim:
                    mask |= 1 << lane
                    lanes[lane] = row[element]
            if mask:
                data = b"".join(v.to_bytes(4, "little") for v in lanes)
                chunks.append((group, mask, data))
    return chunks


def make_case(rng, slot, fmt, dim, opt, special, grad_offset=None, row_offset=None,
              cancel=-1):
    element = 4 if fmt == fp.FMT_FP32 else 2
    if grad_offset is None:
        grad_offset = 4 * rng.randrange(16)
    if row_offset is None:
        row_offset = element * rng.randrange(LINE // element)
    gradient = [rand_f32(rng, special) for _ in range(dim)]
    row = row_values(rng, fmt, dim, special)
    lr = rng.randrange(0x3A000000, 0x3F800000)
    eps = rng.randrange(0x30000000, 0x3C000000)
    state = rng.randrange(0x00000000, 0x42000000)
    if special and rng.random() < 0.3:
        state = rng.choice([0x7F800000, 0x7FC00001, 0xBF800000, 0x00000001, 0x80000000])
    new_row, new_state = expected_row(opt, lr, eps, state, gradient, row)

    grad_beats = beats_of(b"".join(g.to_bytes(4, "little") for g in gradient), grad_offset, rng)
    order = list(range(len(grad_beats)))
    rng.shuffle(order)
    out_beats = beats_of(ref.encode_row(fmt, new_row), row_offset, rng)
    row_bytes = element * dim
    strobes = []
    for b in range(len(out_beats)):
        strb = 0
        for q in range(LINE):
            if row_offset <= b * LINE + q < row_offset + row_bytes:
                strb |= 1 << q
        strobes.append(strb)
    return {
        "slot": slot, "job": (slot * 4 + rng.randrange(4)) % 32, "fmt": fmt, "dim": dim,
        "opt": opt, "lr": lr, "eps": eps, "goff": grad_offset, "roff": row_offset,
        "state": state, "cancel": cancel, "grad": [(b, grad_beats[b]) for b in order],
        "chunks": chunks_of(fmt, dim, row, rng), "new_state": new_state,
        "out": list(zip(strobes, out_beats)),
    }


def write_batch(out, name, cases):
    out.write("batch %s\n" % name)
    for c in cases:
        out.write("case %d %d %d %d %d %08x %08x %d %d %08x %d\n" % (
            c["slot"], c["job"], c["fmt"], c["dim"], c["opt"], c["lr"], c["eps"], c["goff"],
            c["roff"], c["state"], c["cancel"]))
        for beat, data in c["grad"]:
            out.write("g %d %s\n" % (beat, hex_le(data)))
        for index, (group, mask, data) in enumerate(c["chunks"]):
            out.write("c %d %016x %d %d %s\n" % (
                group, mask, int(index == 0), int(index == len(c["chunks"]) - 1), hex_le(data)))
        out.write("s %08x\n" % (c["new_state"] if c["opt"] == ADAGRAD else 0))
        for index, (strb, data) in enumerate(c["out"]):
            out.write("o %016x %d %s\n" % (strb, int(index == len(c["out"]) - 1), hex_le(data)))
        out.write("e\n")
    out.write("end\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    batches = []

    # Every optimizer, format and dimension, eight slots interleaved per batch
    plain = [(opt, fmt, dim) for opt in (SGD, ADAGRAD) for fmt in FORMATS for dim in DIMS]
    rng.shuffle(plain)
    for first in range(0, len(plain), NUM_SLOTS):
        cases = [make_case(rng, slot, fmt, dim, opt, False)
                 for slot, (opt, fmt, dim) in enumerate(plain[first:first + NUM_SLOTS])]
        batches.append(("formats%d" % (first // NUM_SLOTS), cases))

    # Rows of 65 beats: gradient and row both start at byte 60
    batches.append(("unaligned", [
        make_case(rng, 0, fp.FMT_FP32, 1024, ADAGRAD, False, 60, 60),
        make_case(rng, 1, fp.FMT_FP32, 1024, SGD, False, 4, 4),
        make_case(rng, 2, fp.FMT_BF16, 1024, ADAGRAD, False, 60, 62),
        make_case(rng, 3, fp.FMT_FP16, 1024, SGD, False, 32, 2),
        make_case(rng, 4, fp.FMT_FP32, 36, ADAGRAD, False, 0, 0),
        make_case(rng, 5, fp.FMT_BF16, 4, SGD, False, 60, 62),
    ]))

    # NaN, infinity, subnormals and signed zeros in gradients, rows and states
    for index in range(3):
        cases = []
        for slot in range(NUM_SLOTS):
            cases.append(make_case(rng, slot, rng.choice(FORMATS), rng.choice(DIMS),
                                   rng.choice((SGD, ADAGRAD)), True))
        batches.append(("special%d" % index, cases))

    # Cancels: mid-row with chunks still arriving, during the gradient, and the
    # slot started again in the next batch
    cancels = [
        make_case(rng, 0, fp.FMT_FP32, 1024, ADAGRAD, False, cancel=5),
        make_case(rng, 1, fp.FMT_BF16, 128, SGD, False, cancel=1),
        make_case(rng, 2, fp.FMT_FP16, 1024, SGD, False, cancel=-2),
        make_case(rng, 3, fp.FMT_FP32, 128, SGD, False),
        make_case(rng, 4, fp.FMT_FP16, 36, ADAGRAD, False),
    ]
    batches.append(("cancel", cancels))
    batches.append(("restart", [
        make_case(rng, slot, rng.choice(FORMATS), rng.choice(DIMS), rng.choice((SGD, ADAGRAD)),
                  False) for slot in range(NUM_SLOTS)]))

    with open(args.out, "w") as out:
        for name, cases in batches:
            write_batch(out, name, cases)


if __name__ == "__main__":
    main()
