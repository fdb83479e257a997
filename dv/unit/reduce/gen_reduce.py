#!/usr/bin/env python3
"""Chunk streams and expected bag results for the lg_reduce testbench.

Expected values come from softfloatpy binary32 arithmetic applied in the order
the chunks are sent, which is the order the pooling rules define for one lane.
"""

import argparse
import os
import random

import softfloatpy as sf

QNAN = 0x7FC00000
ONE = 0x3F800000
NEG_ZERO = 0x80000000
POOL_SUM, POOL_MEAN, POOL_WSUM, POOL_MAX = range(4)
LANES = 8
GROUP = 64


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def raw(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canon(bits):
    return QNAN if is_nan(bits) else bits


def fadd(a, b):
    return canon(raw(sf.f32_add(f32(a), f32(b))))


def fmul(a, b):
    return canon(raw(sf.f32_mul(f32(a), f32(b))))


def fmax(a, b):
    if is_nan(a) or is_nan(b):
        return QNAN
    if sf.f32_eq(f32(a), f32(b)):
        # Only the zeros compare equal with different encodings, +0 wins
        return b if a == NEG_ZERO else a
    return b if sf.f32_lt(f32(a), f32(b)) else a


def recip(count):
    return raw(sf.f32_div(f32(ONE), sf.ui32_to_f32(sf.UInt32.from_int(count))))


class Values:
    """Random binary32 values with a chosen share of special encodings."""

    SPECIAL = [0x00000000, NEG_ZERO, 0x7F800000, 0xFF800000, QNAN, 0x00000001,
               0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF,
               0x7F800001, 0xFFC00000]

    def __init__(self, rng, special=0.0, subnormal=0.02):
        self.rng = rng
        self.special = special
        self.subnormal = subnormal

    def get(self):
        rng = self.rng
        pick = rng.random()
        if pick < self.special:
            return rng.choice(self.SPECIAL)
        if pick < self.special + self.subnormal:
            return (rng.getrandbits(1) << 31) | rng.getrandbits(23)
        # Exponents close together so that sums round and cancel
        exp = rng.randint(118, 136)
        return (rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23)


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.lines = []
        self.expect = []
        self.jobs = {}
        self.open = {}
        self.next_bag = 0

    def job(self, job, pool, dim):
        self.jobs[job] = (pool, dim)
        self.lines.append(f"J {job} {pool} {dim}")

    def frame(self, lane, job):
        bag = self.next_bag
        self.next_bag += 1
        pool, dim = self.jobs[job]
        self.lines.append(f"F {lane} {job} {bag}")
        self.open[lane] = {"bag": bag, "job": job, "pool": pool, "dim": dim,
                           "acc": [None] * dim, "rows": 0, "aborted": False}
        return bag

    def chunks(self, lane, half_groups, values, weight):
        """Chunks of one row, in group order, each as (group, first, mask, data, weight)."""
        bag = self.open[lane]
        dim = bag["dim"]
        first = 1 if bag["rows"] == 0 else 0
        bag["rows"] += 1
        row = [values.get() for _ in range(dim)]
        parts = []
        for group in range((dim + GROUP - 1) // GROUP):
            spans = [(0, 32), (32, 64)] if half_groups else [(0, 64)]
            for low, high in spans:
                lanes = [i for i in range(low, high) if group * GROUP + i < dim]
                if not lanes:
                    continue
                mask = 0
                data = [0] * GROUP
                for i in lanes:
                    mask |= 1 << i
                    data[i] = row[group * GROUP + i]
                parts.append((group, first, mask, data, weight))
        return parts

    def apply(self, lane, part):
        """Adds one chunk to the lane's expected accumulators."""
        bag = self.open[lane]
        if bag["aborted"]:
            return
        group, first, mask, data, weight = part
        pool = bag["pool"]
        for i in range(GROUP):
            if not (mask >> i) & 1:
                continue
            element = group * GROUP + i
            x = data[i]
            w = weight if pool == POOL_WSUM else ONE
            product = fmul(w, x)
            acc = bag["acc"][element]
            if first:
                bag["acc"][element] = product
            elif pool == POOL_MAX:
                bag["acc"][element] = fmax(acc, product)
            else:
                bag["acc"][element] = fadd(acc, product)

    def chunk_line(self, lane, part, gap=0):
        group, first, mask, data, weight = part
        # Only the masked lanes are listed, the testbench fills the rest
        words = " ".join(f"{data[i]:08x}" for i in range(GROUP) if (mask >> i) & 1)
        self.lines.append(f"C {lane} {group} {mask:016x} {first} {weight:08x} {gap} {words}")
        self.apply(lane, part)

    def end(self, lane, cause=0, resp=0, pos=0, gap=0, count=None):
        bag = self.open.pop(lane)
        rows = bag["rows"] if count is None else count
        self.lines.append(f"E {lane} {rows} {cause} {resp} {pos} {gap}")
        if bag["aborted"]:
            return
        self.result(bag, cause, resp, pos, rows)

    def result(self, bag, cause, resp, pos, rows):
        dim = bag["dim"]
        self.expect.append(f"B {bag['bag']} {cause} {resp} {pos}")
        if cause != 0:
            return
        if rows == 0:
            values = [0] * dim
        elif bag["pool"] == POOL_MEAN:
            scale = recip(rows)
            values = [fmul(a, scale) for a in bag["acc"]]
        else:
            values = list(bag["acc"])
        for group in range((dim + GROUP - 1) // GROUP):
            mask = 0
            data = []
            for i in range(GROUP):
                element = group * GROUP + i
                if element < dim:
                    mask |= 1 << i
                    data.append(values[element])
                else:
                    data.append(0)
            words = " ".join(f"{d:08x}" for d in data)
            self.expect.append(f"G {group} {mask:016x} {words}")

    def abort(self, *queues):
        mask = sum(1 << queue for queue in queues)
        self.lines.append(f"A {mask:x}")
        for lane, bag in self.open.items():
            if bag["job"] >> 1 in queues and not bag["aborted"]:
                bag["aborted"] = True
                self.expect.append(f"B {bag['bag']} 6 0 0")

    def reset(self, cycles):
        # Bags framed before the reset are lost, whatever their state
        self.lines.append(f"R {cycles}")
        for bag in self.open.values():
            bag["aborted"] = True

    def latency(self, cycles):
        self.lines.append(f"L {cycles}")

    def rate(self, low, high):
        self.lines.append(f"M {low} {high}")

    def write(self, folder):
        with open(os.path.join(folder, self.name + ".scn"), "w") as handle:
            handle.write("\n".join(self.lines + ["Q"]) + "\n")
        with open(os.path.join(folder, self.name + ".exp"), "w") as handle:
            handle.write("\n".join(self.expect + ["Q"]) + "\n")


def interleaved(scn, bags, pools, dims, rows, half_choice, values, gap=0.0,
                weights=None, errors=0.0, abort_at=None, lanes=LANES, reset_at=()):
    """Runs bags over the lanes, taking one chunk from a random lane each step."""
    rng = scn.rng
    jobs = {}
    job_id = 0
    pending = {}
    framed = 0
    total_steps = 0
    weights = weights or Values(rng)
    while framed < bags or pending:
        for lane in range(lanes):
            if lane not in pending and framed < bags:
                pool = rng.choice(pools)
                dim = rng.choice(dims)
                half = rng.choice(half_choice)
                key = (pool, dim)
                if key not in jobs:
                    jobs[key] = job_id
                    scn.job(job_id, pool, dim)
                    job_id = (job_id + 1) % 32
                scn.frame(lane, jobs[key])
                framed += 1
                count = rng.choice(rows)
                parts = []
                for _ in range(count):
                    weight = weights.get()
                    parts.extend(scn.chunks(lane, half, values, weight))
                error = rng.random() < errors
                pending[lane] = {"parts": parts, "error": error}
        lane = rng.choice(sorted(pending))
        work = pending[lane]
        step_gap = rng.randint(1, 5) if rng.random() < gap else 0
        if work["parts"] and not (work["error"] and rng.random() < 0.3):
            scn.chunk_line(lane, work["parts"].pop(0), step_gap)
        else:
            if work["error"]:
                cause = rng.choice([1, 2, 3, 4])
                resp = rng.choice([2, 3]) if cause in (3, 4) else 0
                pos = rng.randint(0, 70000) if cause in (1, 3) else 0
                scn.end(lane, cause, resp, pos, step_gap)
            else:
                scn.end(lane, gap=step_gap)
            del pending[lane]
        total_steps += 1
        if abort_at is not None and total_steps == abort_at:
            scn.abort(rng.randint(0, 1))
        if total_steps in reset_at:
            scn.reset(rng.randint(1, 5))


def build(folder):
    os.makedirs(folder, exist_ok=True)
    all_pools = [POOL_SUM, POOL_MEAN, POOL_WSUM, POOL_MAX]
    scenarios = []

    # One lane, a few rows, every pool mode
    scn = Scenario("basic", 1)
    values = Values(scn.rng)
    for job, pool in enumerate(all_pools):
        scn.job(job, pool, 64)
        scn.frame(0, job)
        for _ in range(3):
            for part in scn.chunks(0, False, values, values.get()):
                scn.chunk_line(0, part)
        scn.end(0)
    scenarios.append(scn)

    # Lanes interleaved chunk by chunk, random modes, dimensions and gaps
    scn = Scenario("interleave", 2)
    dims = [4, 8, 60, 64, 68, 128, 132, 200, 256, 320, 1024]
    interleaved(scn, 240, all_pools, dims, [1, 2, 3, 5, 8], [False, True],
                Values(scn.rng, special=0.01), gap=0.2)
    scenarios.append(scn)

    # Back-to-back rows of one lane and one word, with gaps of 0 to 6 cycles
    # so that every forwarding distance is used
    scn = Scenario("one_lane", 3)
    values = Values(scn.rng)
    for job, pool in enumerate(all_pools):
        scn.job(job, pool, 4)
    for bag in range(16):
        job = bag % 4
        scn.frame(0, job)
        for _ in range(40):
            for part in scn.chunks(0, bag % 2 == 1, values, values.get()):
                scn.chunk_line(0, part, scn.rng.choice([0, 0, 0, 1, 2, 3, 4, 5, 6]))
        scn.end(0)
    scenarios.append(scn)

    # Rate of FP32 half groups: one lane with four (group, half) pairs, and
    # eight lanes with two pairs each. One chunk per cycle is the target.
    scn = Scenario("rate_fp32_one", 4)
    values = Values(scn.rng)
    scn.job(0, POOL_SUM, 128)
    scn.frame(0, 0)
    scn.rate(990, 1000)
    for _ in range(256):
        for part in scn.chunks(0, True, values, ONE):
            scn.chunk_line(0, part)
    scn.rate(0, 0)
    scn.end(0)
    scenarios.append(scn)

    scn = Scenario("rate_fp32_eight", 5)
    values = Values(scn.rng)
    scn.job(0, POOL_WSUM, 64)
    for lane in range(LANES):
        scn.frame(lane, 0)
    rows = [[] for _ in range(LANES)]
    for lane in range(LANES):
        for _ in range(64):
            rows[lane].extend(scn.chunks(lane, True, values, values.get()))
    scn.rate(990, 1000)
    for index in range(len(rows[0])):
        for lane in range(LANES):
            scn.chunk_line(lane, rows[lane][index])
    scn.rate(0, 0)
    for lane in range(LANES):
        scn.end(lane)
    scenarios.append(scn)

    # One (lane, group, half) only: the accumulate loop takes four cycles
    scn = Scenario("rate_one_key", 6)
    values = Values(scn.rng)
    scn.job(0, POOL_SUM, 32)
    scn.frame(0, 0)
    scn.rate(245, 255)
    for _ in range(200):
        for part in scn.chunks(0, True, values, ONE):
            scn.chunk_line(0, part)
    scn.rate(0, 0)
    scn.end(0)
    scenarios.append(scn)

    # MAX over NaN, infinities and signed zeros
    scn = Scenario("max_special", 7)
    values = Values(scn.rng, special=0.5)
    zeros = Values(scn.rng)
    zeros.get = lambda: scn.rng.choice([0, NEG_ZERO, 0, NEG_ZERO, QNAN, 0x3F800000])
    scn.job(0, POOL_MAX, 68)
    scn.job(1, POOL_MAX, 4)
    for bag in range(60):
        lane = bag % LANES
        job = bag % 2
        scn.frame(lane, job)
        source = zeros if bag % 3 == 0 else values
        for _ in range(scn.rng.randint(1, 6)):
            for part in scn.chunks(lane, bag % 4 < 2, source, ONE):
                scn.chunk_line(lane, part)
        scn.end(lane)
    scenarios.append(scn)

    # Empty bags in every mode between bags with rows
    scn = Scenario("empty", 8)
    values = Values(scn.rng, special=0.05)
    dims = [4, 64, 100, 1024]
    job = 0
    for pool in all_pools:
        for dim in dims:
            scn.job(job, pool, dim)
            job += 1
    for bag in range(48):
        lane = bag % LANES
        job = scn.rng.randrange(16)
        scn.frame(lane, job)
        if bag % 3 == 2:
            for part in scn.chunks(lane, False, values, values.get()):
                scn.chunk_line(lane, part)
        scn.end(lane)
    scenarios.append(scn)

    # MEAN of one row and of a few rows
    scn = Scenario("mean_small", 9)
    interleaved(scn, 80, [POOL_MEAN], [4, 64, 96, 512], [1, 1, 2, 3, 7, 10], [False, True],
                Values(scn.rng, special=0.02))
    scenarios.append(scn)

    # MEAN of 65,535 rows
    scn = Scenario("mean_65535", 10)
    values = Values(scn.rng)
    values.get = lambda: (scn.rng.getrandbits(1) << 31) | (scn.rng.randint(120, 127) << 23) | \
        scn.rng.getrandbits(23)
    scn.job(0, POOL_MEAN, 4)
    scn.job(1, POOL_MEAN, 64)
    scn.frame(0, 0)
    scn.frame(1, 1)
    for row in range(65535):
        for part in scn.chunks(0, False, values, ONE):
            scn.chunk_line(0, part)
        if row % 1000 == 0:
            for part in scn.chunks(1, False, values, ONE):
                scn.chunk_line(1, part)
    scn.end(0)
    scn.end(1)
    scenarios.append(scn)

    # WSUM with special weights
    scn = Scenario("wsum", 11)
    interleaved(scn, 120, [POOL_WSUM], [4, 64, 128, 252], [1, 2, 4, 9], [False, True],
                Values(scn.rng, special=0.01), weights=Values(scn.rng, special=0.05), gap=0.1)
    scenarios.append(scn)

    # Partial last groups
    scn = Scenario("partial", 12)
    dims = [4, 12, 36, 60, 68, 124, 196, 260, 508, 1020]
    interleaved(scn, 120, all_pools, dims, [1, 2, 3], [False, True], Values(scn.rng))
    scenarios.append(scn)

    # Bags ended by errors, some after rows
    scn = Scenario("errors", 13)
    interleaved(scn, 160, all_pools, [4, 64, 132], [1, 2, 4], [False, True],
                Values(scn.rng), errors=0.4)
    scenarios.append(scn)

    # Abort of queue 0 or 1 in mid-traffic
    scn = Scenario("abort", 14)
    interleaved(scn, 100, all_pools, [4, 64, 132], [2, 4, 6], [False, True],
                Values(scn.rng), abort_at=300)
    scenarios.append(scn)

    # Readouts while seven lanes keep the read port busy every cycle. A
    # readout must still finish within its bound.
    scn = Scenario("readout_share", 15)
    values = Values(scn.rng)
    scn.job(0, POOL_WSUM, 128)
    scn.job(1, POOL_MEAN, 64)
    for lane in range(1, LANES):
        scn.frame(lane, 0)
    streams = {lane: [] for lane in range(1, LANES)}
    for lane in streams:
        for _ in range(60):
            streams[lane].extend(scn.chunks(lane, False, values, values.get()))
    scn.latency(40)
    scn.rate(900, 1000)
    short = []
    for index in range(len(streams[1])):
        for lane in streams:
            scn.chunk_line(lane, streams[lane][index])
        if index % 12 == 0:
            if 0 in scn.open:
                scn.end(0)
            else:
                scn.frame(0, 1)
                for part in scn.chunks(0, False, values, ONE):
                    scn.chunk_line(0, part)
    scn.rate(0, 0)
    if 0 in scn.open:
        scn.end(0)
    for lane in streams:
        scn.end(lane)
    scenarios.append(scn)

    # Resets in mid-traffic, each followed at once by new work
    scn = Scenario("reset", 16)
    interleaved(scn, 120, all_pools, [4, 64, 132], [2, 4, 6], [False, True],
                Values(scn.rng), gap=0.1, reset_at=(150, 400, 401, 700))
    scenarios.append(scn)

    # Abort of queue 0 with three MEAN bags open and one ended, while queue 1
    # keeps its MEAN bags going. Lane 0 still gets its end marker after the
    # abort, lanes 1 and 2 never do, and lane 2 is cut inside a row.
    scn = Scenario("abort_mean", 17)
    values = Values(scn.rng)
    scn.job(0, POOL_MEAN, 64)
    scn.job(1, POOL_MEAN, 132)
    scn.job(2, POOL_MEAN, 64)
    scn.job(3, POOL_MEAN, 100)
    for lane in range(LANES):
        scn.frame(lane, [0, 1, 0, 1, 2, 3, 2, 3][lane])
    for _ in range(3):
        for lane in range(LANES):
            for part in scn.chunks(lane, lane % 2 == 1, values, ONE):
                scn.chunk_line(lane, part)
    scn.end(3)
    scn.chunk_line(2, scn.chunks(2, True, values, ONE)[0])
    scn.abort(0)
    scn.end(0)
    for lane in (1, 2):
        scn.open.pop(lane)
    for _ in range(2):
        for lane in range(4, LANES):
            for part in scn.chunks(lane, False, values, ONE):
                scn.chunk_line(lane, part)
    for lane in range(4, LANES):
        scn.end(lane)
    for lane, rows in ((0, 2), (1, 1), (2, 4), (3, 3)):
        scn.frame(lane, 2 + lane % 2)
        for _ in range(rows):
            for part in scn.chunks(lane, False, values, ONE):
                scn.chunk_line(lane, part)
        scn.end(lane)
    scenarios.append(scn)

    # Queues 0 and 2 aborted in one cycle and queue 1 in the next, while the
    # chunks of the first two are still in the pipeline. Queue 3 runs on and
    # its lanes take new bags of queue 3 afterwards.
    scn = Scenario("abort_together", 18)
    values = Values(scn.rng)
    for job in range(8):
        scn.job(job, [POOL_SUM, POOL_MEAN, POOL_WSUM, POOL_MAX][job % 4], [64, 132, 100, 32][job % 4])
    for lane in range(LANES):
        scn.frame(lane, lane)
    for _ in range(2):
        for lane in range(LANES):
            for part in scn.chunks(lane, lane % 2 == 1, values, values.get()):
                scn.chunk_line(lane, part)
    scn.abort(0, 2)
    scn.abort(1)
    for lane in range(6):
        scn.open.pop(lane)
    for lane in (6, 7):
        for part in scn.chunks(lane, False, values, values.get()):
            scn.chunk_line(lane, part)
        scn.end(lane)
    for lane in range(6):
        scn.frame(lane, 6 + lane % 2)
        for _ in range(2):
            for part in scn.chunks(lane, False, values, values.get()):
                scn.chunk_line(lane, part)
    # A fourth abort while the lanes of the first three may still drain
    scn.abort(3)
    for lane in range(6):
        scn.open.pop(lane)
    scenarios.append(scn)

    for scn in scenarios:
        scn.write(folder)
    with open(os.path.join(folder, "scenarios.txt"), "w") as handle:
        handle.write("\n".join(s.name for s in scenarios) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    args = parser.parse_args()
    build(args.folder)


if __name__ == "__main__":
    main()
