#!/usr/bin/env python3
"""Bag streams and expected memory and stream images for the lg_output testbench.

Expected bytes follow the result, error record and completion record layouts
of the interface specification. BF16 results are rounded with softfloatpy and
cross-checked against ml_dtypes.
"""

import argparse
import os
import random

import ml_dtypes
import numpy as np
import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7FC0
LANES = 8
EC_WRITE = 5
EC_ABORTED = 6


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def to_bf16(bits):
    if is_nan(bits):
        return QNAN16
    soft = int.from_bytes(sf.f32_to_bf16(sf.Float32.from_bytes(bits.to_bytes(4, "big"))).to_bytes(), "big")
    lib = int(np.array([bits], dtype=np.uint32).view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
    assert soft == lib, f"bf16 references disagree on {bits:08x}"
    return soft


def random_value(rng):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, QNAN32, 0x7F7FFFFF,
                           0x7F7FFFF0, 0x00000001, 0x3F808000, 0x3F818000, 0x3F80C000])
    return (rng.getrandbits(1) << 31) | (rng.randint(100, 150) << 23) | rng.getrandbits(23)


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.lines = []
        self.memory = {}
        self.packets = []
        self.done = {}
        self.cmp = []
        self.discard = {}
        self.updates = 0
        self.jobs = {}
        self.bad = []
        self.loose = []
        self.update_resp = []
        self.interleaved = 0
        self.next_bag = {}
        self.epoch = {}
        self.cmp_next = 0x4000_0000

    def put(self, addr, data):
        for i, byte in enumerate(data):
            assert addr + i not in self.memory, f"overlap at {addr + i:x}"
            self.memory[addr + i] = byte

    def job(self, job, dim, bf16, stream, stride=None, base=None, err_base=None):
        rng = self.rng
        esize = 2 if bf16 else 4
        if stride is None:
            stride = dim * esize + 4 * rng.randint(0, 40)
        if base is None:
            base = 0x1_0000_0000 * (job + 1) + 4 * rng.randint(0, 2000)
        if err_base is None:
            err_base = 0x8000_0000 + 0x100_0000 * job + 16 * rng.randint(0, 100)
        tag = rng.getrandbits(32)
        self.jobs[job] = {"dim": dim, "bf16": bf16, "stream": stream, "stride": stride,
                          "base": base, "err": err_base, "tag": tag}
        self.next_bag[job] = 0
        self.epoch[job] = self.epoch.get(job, -1) + 1
        self.done.setdefault(job, [0, 0])
        self.lines.append(f"J {job} {tag:08x} {dim} {int(bf16)} {int(stream)} {base:x} {stride} {err_base:x}")

    def record(self, job, bag, cause, resp, pos):
        info = self.jobs[job]
        data = (info["tag"].to_bytes(4, "little") + bag.to_bytes(4, "little") +
                bytes([cause, resp, job >> 1, 0]) + pos.to_bytes(4, "little"))
        self.put(info["err"] + 16 * bag, data)
        self.done.setdefault(job, [0, 0])[1] += 1
        self.discard[self.key(job, bag)] = 1 if cause != EC_WRITE else 0

    def bag(self, lane, job, cause=0, resp=0, pos=0, delay=None, write_error=0, aborted=False,
            done_after=None, failed_beat=None):
        rng = self.rng
        info = self.jobs[job]
        bag = self.next_bag[job]
        self.next_bag[job] += 1
        if delay is None:
            delay = rng.randint(0, 60)
        # Cycles from the frame to lane_done. The bags are usually given at
        # least four, about what lg_reduce takes for an empty bag.
        if done_after is None:
            done_after = delay + 4
        words = []
        if cause == 0:
            words = [random_value(rng) for _ in range(info["dim"])]
        self.lines.append(f"B {lane} {job} {bag} {cause} {resp} {pos} {done_after} {len(words)} " +
                          " ".join(f"{w:08x}" for w in words))
        if cause != 0:
            self.record(job, bag, cause, resp, pos)
            return bag
        if aborted:
            self.record(job, bag, EC_ABORTED, 0, 0)
            return bag
        if info["bf16"]:
            data = b"".join(to_bf16(w).to_bytes(2, "little") for w in words)
        else:
            data = b"".join(w.to_bytes(4, "little") for w in words)
        if info["stream"]:
            user = (bag << 40) | (info["tag"] << 8) | (job >> 1)
            self.packets.append((job, bag, user, data))
            self.done.setdefault(job, [0, 0])[0] += 1
            self.discard[self.key(job, bag)] = 0
            return bag
        addr = info["base"] + bag * info["stride"]
        if write_error and failed_beat is not None:
            # One 64-byte line inside the result fails. The bytes of the bursts
            # that do not fail are written, which ones depends on the split.
            line = (addr & ~63) + 64 * failed_beat
            assert addr < line and line + 64 < addr + len(data)
            self.bad.append((line, 64, write_error))
            self.lines.append(f"X {line:x} 64 {write_error}")
            self.put(addr, data)
            self.loose.append((addr, len(data)))
            self.record(job, bag, EC_WRITE, write_error, 0)
        elif write_error:
            self.bad.append((addr, len(data), write_error))
            self.lines.append(f"X {addr:x} {len(data)} {write_error}")
            self.record(job, bag, EC_WRITE, write_error, 0)
        else:
            self.put(addr, data)
            self.done.setdefault(job, [0, 0])[0] += 1
            self.discard[self.key(job, bag)] = 0
        return bag

    def completion(self, queue, error=0):
        addr = self.cmp_next
        self.cmp_next += 32 * self.rng.randint(1, 3)
        data = bytes(self.rng.getrandbits(8) for _ in range(32))
        self.lines.append(f"C {queue} {addr:x} {data[::-1].hex()}")
        if error:
            self.lines.append(f"X {addr:x} 32 {error}")
        else:
            self.put(addr, data)
        self.cmp.append((queue, error))

    def update(self, beats, failed_beat=None, resp=2):
        if beats <= 8:
            addr = 0x6000_0000 + 64 * self.rng.randint(0, 1000) * 8
        else:
            # Longer bursts start where they cannot cross 4 KB
            addr = 0x6800_0000 + 4096 * self.rng.randint(0, 4000) + 64 * self.rng.randint(0, 64 - beats)
        self.lines.append(f"U {addr:x} {beats}")
        for beat in range(beats):
            data = bytes(self.rng.getrandbits(8) for _ in range(64))
            strb = self.rng.getrandbits(64)
            self.lines.append(f"{data[::-1].hex()} {strb:016x}")
            for i in range(64):
                if (strb >> i) & 1:
                    self.put(addr + 64 * beat + i, bytes([data[i]]))
        if failed_beat is not None:
            self.lines.append(f"X {addr + 64 * failed_beat:x} 64 {resp}")
            self.loose.append((addr, 64 * beats))
        self.update_resp.append(resp if failed_beat is not None else 0)
        self.updates += 1

    def key(self, job, bag):
        # A slot that is admitted again starts its bags from 0, so the
        # admission count tells its jobs apart
        return (job, self.epoch[job], bag)

    def retire(self, job):
        # The slot is freed once every bag given to it so far has ended
        self.lines.append(f"F {job} {sum(self.done[job])}")

    def reset(self, cycles):
        # Work before a reset is not checked, only what follows it
        self.lines.append(f"R {cycles}")
        self.memory = {}
        self.packets = []
        self.done = {}
        self.cmp = []
        self.discard = {}
        self.updates = 0
        self.bad = []
        self.update_resp = []

    def write(self, folder):
        with open(os.path.join(folder, self.name + ".scn"), "w") as handle:
            handle.write("\n".join(self.lines + ["Q"]) + "\n")
        out = []
        addresses = sorted(self.memory)
        start = 0
        while start < len(addresses):
            end = start
            while end + 1 < len(addresses) and addresses[end + 1] == addresses[end] + 1 and \
                    end - start < 255:
                end += 1
            chunk = bytes(self.memory[a] for a in addresses[start:end + 1])
            out.append(f"M {addresses[start]:x} {len(chunk)} {chunk.hex()}")
            start = end + 1
        for job, bag, user, data in self.packets:
            out.append(f"S {job} {bag} {user:018x} {len(data)} {data.hex()}")
        for job, (ok, err) in sorted(self.done.items()):
            out.append(f"D {job} {ok} {err}")
        for queue, error in self.cmp:
            out.append(f"K {queue} {error}")
        for key, value in sorted(self.discard.items()):
            out.append(f"Z {key[0]} {key[1]} {key[2]} {value}")
        out.append(f"V {self.updates}")
        for resp in self.update_resp:
            out.append(f"H {resp}")
        for addr, length in self.loose:
            out.append(f"Y {addr:x} {length}")
        out.append(f"I {self.interleaved}")
        with open(os.path.join(folder, self.name + ".exp"), "w") as handle:
            handle.write("\n".join(out + ["Q"]) + "\n")


def lane_cycle():
    lane = 0
    while True:
        yield lane
        lane = (lane + 1) % LANES


def reuse_bag(scn, lane, job, step):
    # Every fourth bag ends in a lane error and every fifth result write of a
    # memory job fails, so records of both jobs of a slot are written
    if step % 4 == 3:
        cause = scn.rng.choice([1, 2, 3, 4])
        resp = scn.rng.choice([2, 3]) if cause in (3, 4) else 0
        pos = scn.rng.getrandbits(16) if cause in (1, 3) else 0
        scn.bag(lane, job, cause, resp, pos)
    elif step % 5 == 2 and not scn.jobs[job]["stream"]:
        scn.bag(lane, job, write_error=2)
    else:
        scn.bag(lane, job)


def build(folder):
    os.makedirs(folder, exist_ok=True)
    scenarios = []

    # FP32 and BF16 results at unaligned strides, some crossing 4 KB
    scn = Scenario("memory", 1)
    lanes = lane_cycle()
    scn.job(0, 64, False, False, stride=260, base=0x1_0000_0F00)
    scn.job(1, 100, True, False, stride=204, base=0x2_0000_0FF4)
    scn.job(2, 1024, False, False, stride=4100, base=0x3_0000_0004)
    scn.job(3, 1024, True, False, stride=2052, base=0x4_0000_07C4)
    scn.job(4, 4, False, False, stride=16, base=0x5_0000_0FF8)
    scn.job(5, 68, True, False)
    for _ in range(30):
        job = scn.rng.randrange(6)
        scn.bag(next(lanes), job)
    scenarios.append(scn)

    # Stream packets with a stalling sink, bags finishing out of order
    scn = Scenario("stream", 2)
    lanes = lane_cycle()
    scn.job(0, 64, False, True)
    scn.job(1, 128, True, True)
    scn.job(6, 36, False, True)
    scn.job(9, 1024, True, True)
    for _ in range(60):
        job = scn.rng.choice([0, 1, 6, 9])
        scn.bag(next(lanes), job, delay=scn.rng.randint(0, 200))
    scenarios.append(scn)

    # Lane errors and failed result writes
    scn = Scenario("errors", 3)
    lanes = lane_cycle()
    scn.job(0, 64, False, False)
    scn.job(1, 200, True, False, stride=404, base=0x2_0000_0F00)
    scn.job(2, 64, False, True)
    for _ in range(50):
        job = scn.rng.randrange(3)
        kind = scn.rng.random()
        if kind < 0.3:
            cause = scn.rng.choice([1, 2, 3, 4])
            resp = scn.rng.choice([2, 3]) if cause in (3, 4) else 0
            pos = scn.rng.getrandbits(32) if cause in (1, 3) else 0
            scn.bag(next(lanes), job, cause, resp, pos)
        elif kind < 0.5 and job != 2:
            scn.bag(next(lanes), job, write_error=scn.rng.choice([2, 3]))
        else:
            scn.bag(next(lanes), job)
    scenarios.append(scn)

    # Completion records and update writes between results
    scn = Scenario("records", 4)
    lanes = lane_cycle()
    scn.job(0, 64, True, False)
    scn.job(1, 32, False, True)
    for step in range(40):
        pick = scn.rng.random()
        if pick < 0.4:
            scn.bag(next(lanes), scn.rng.randrange(2))
        elif pick < 0.75:
            scn.completion(scn.rng.randrange(16), error=2 if scn.rng.random() < 0.15 else 0)
        else:
            scn.update(scn.rng.randint(1, 8))
    scenarios.append(scn)

    # Everything at once over many jobs
    scn = Scenario("mixed", 5)
    lanes = lane_cycle()
    for job in range(12):
        dim = scn.rng.choice([4, 8, 60, 64, 68, 128, 252, 256, 512, 1020, 1024])
        scn.job(job, dim, scn.rng.random() < 0.5, scn.rng.random() < 0.4)
    for step in range(200):
        pick = scn.rng.random()
        if pick < 0.75:
            job = scn.rng.randrange(12)
            kind = scn.rng.random()
            if kind < 0.1:
                scn.bag(next(lanes), job, scn.rng.choice([1, 2, 3, 4, 6]), 0, 0)
            elif kind < 0.15 and not scn.jobs[job]["stream"]:
                scn.bag(next(lanes), job, write_error=2)
            else:
                scn.bag(next(lanes), job)
        elif pick < 0.9:
            scn.completion(scn.rng.randrange(16))
        else:
            scn.update(scn.rng.randint(1, 4))
    scenarios.append(scn)

    # Resets in mid-traffic, with new work in the first cycle after each
    scn = Scenario("reset", 6)
    lanes = lane_cycle()
    scn.lines.append("P")
    for phase in range(3):
        jobs = list(range(phase * 8, phase * 8 + 8))
        for job in jobs:
            dim = scn.rng.choice([4, 64, 100, 256, 1024])
            scn.job(job, dim, scn.rng.random() < 0.5, scn.rng.random() < 0.4)
        for step in range(40):
            pick = scn.rng.random()
            if pick < 0.7:
                job = scn.rng.choice(jobs)
                if scn.rng.random() < 0.1:
                    scn.bag(next(lanes), job, 3, 2, 5, delay=scn.rng.randint(0, 20))
                else:
                    scn.bag(next(lanes), job, delay=scn.rng.randint(0, 20))
            elif pick < 0.85:
                scn.completion(scn.rng.randrange(16))
            else:
                scn.update(scn.rng.randint(1, 4))
        if phase < 2:
            scn.reset(scn.rng.randint(1, 4))
        if phase < 1:
            scn.lines.append("P")
    scenarios.append(scn)

    # Abort of a stream queue with the sink stalled. Bag 0's packet fills the
    # stream buffer, so bags 1 to 6 finish without room and must leave as
    # ABORTED records, while a memory queue keeps writing results
    scn = Scenario("abort_stream", 7)
    scn.lines.append("G 0")
    scn.job(2, 1024, False, True)
    scn.job(5, 64, False, False)
    scn.bag(0, 2, delay=0)
    for lane in range(1, 7):
        scn.bag(lane, 2, delay=0, aborted=True)
    scn.bag(7, 5, delay=0)
    scn.lines.append("W 400")
    scn.lines.append("A 2 300")
    for step in range(12):
        scn.bag(1 + step % 6, 5, delay=scn.rng.randint(0, 20))
    scn.lines.append("W 300")
    scn.lines.append("G 60")
    scenarios.append(scn)

    # Stream queues 1 and 3 aborted in one cycle and queue 4 in the next,
    # each with finished bags held by a stalled sink, while memory queue 5
    # keeps writing results. Queue 4's abort arrives while the ABORTED
    # records of the first two are still being written.
    scn = Scenario("abort_together", 9)
    scn.lines.append("G 0")
    scn.job(2, 1024, False, True)
    scn.job(6, 32, True, True)
    scn.job(8, 64, False, True)
    scn.job(10, 64, False, False)
    scn.bag(0, 2, delay=0)
    for lane, job in ((1, 2), (2, 6), (3, 6), (4, 8), (5, 8), (6, 2)):
        scn.bag(lane, job, delay=0, aborted=True)
    scn.bag(7, 10, delay=0)
    scn.lines.append("W 400")
    scn.lines.append("N a")
    scn.lines.append("A 10 300")
    for step in range(12):
        scn.bag(1 + step % 6, 10, delay=scn.rng.randint(0, 20))
    scn.lines.append("W 300")
    scn.lines.append("G 60")
    scenarios.append(scn)

    # A bag framed in the first cycle after a reset whose lane is done at
    # once. Its address is still in the four-stage address pipeline, so the
    # result must wait for it rather than use what the pipeline held in reset.
    scn = Scenario("reset_early_done", 8)
    scn.lines.append("P")
    scn.job(3, 64, False, False, stride=320, base=0x3_0000_1000)
    scn.bag(5, 3, delay=0)
    scn.lines.append("W 300")
    scn.reset(4)
    scn.bag(5, 3, done_after=0)
    scn.bag(6, 3, done_after=1)
    scenarios.append(scn)

    # Job slots completed and admitted again in the next cycle, each time
    # with another output base, stride, error base, tag, row size and format:
    # memory to memory (4), stream to stream (7), memory to stream (9) and
    # stream to memory (2). The sink is stalled while the old jobs end, so
    # their packets are still buffered when the new jobs arrive, and the
    # stream order of slot 7 must start again at bag 0.
    scn = Scenario("reuse", 10)
    lanes = lane_cycle()
    scn.lines.append("G 0")
    scn.job(4, 64, False, False, stride=260, base=0x5_0000_0F00, err_base=0x8400_0000)
    scn.job(7, 100, True, True, err_base=0x8700_0000)
    scn.job(9, 68, True, False, stride=140, base=0x9_0000_0000, err_base=0x8900_0000)
    scn.job(2, 32, False, True, err_base=0x8200_0000)
    old_bags = [4, 7, 9, 2, 4, 7, 9, 4, 2, 9, 7, 2]
    for step, job in enumerate(old_bags):
        reuse_bag(scn, next(lanes), job, step)
    for job, fields in ((4, dict(dim=256, bf16=True, stream=False, stride=1028,
                                 base=0x24_0000_0FC0, err_base=0x9400_0000)),
                        (7, dict(dim=36, bf16=False, stream=True, err_base=0x9700_0000)),
                        (9, dict(dim=8, bf16=False, stream=True, err_base=0x9900_0000)),
                        (2, dict(dim=1024, bf16=True, stream=False, stride=2112,
                                 base=0x22_0000_0800, err_base=0x9200_0000))):
        scn.retire(job)
        scn.job(job, **fields)
        if not fields["stream"]:
            reuse_bag(scn, next(lanes), job, 0)
    scn.lines.append("W 200")
    scn.lines.append("G 40")
    for step in range(24):
        reuse_bag(scn, next(lanes), scn.rng.choice([4, 7, 9, 2]), step + 1)
    scenarios.append(scn)

    # Results and updates of up to 65 beats leave as sub-bursts of 16, with
    # completion and error records between them. Update beats come every
    # third cycle, as lg_update computes them. One result and one update fail
    # in a middle sub-burst and must report that failure once.
    scn = Scenario("sub_bursts", 11)
    lanes = lane_cycle()
    scn.lines.append("T 2")
    scn.job(0, 1024, False, False, stride=4096 + 64 * 3, base=0x1_0000_0000)
    scn.job(1, 1020, False, False, stride=4100, base=0x2_0000_0A04)
    scn.job(2, 1024, True, False, stride=2048 + 36, base=0x3_0000_0C00)
    scn.job(3, 64, False, False)
    scn.bag(next(lanes), 0, write_error=2, failed_beat=24)
    scn.update(64, failed_beat=40, resp=3)
    for step in range(40):
        pick = scn.rng.random()
        if pick < 0.35:
            scn.bag(next(lanes), scn.rng.randrange(4))
        elif pick < 0.45:
            scn.bag(next(lanes), 3, scn.rng.choice([1, 2, 3, 4]), 0, 0)
        elif pick < 0.75:
            scn.completion(scn.rng.randrange(16))
        else:
            scn.update(scn.rng.choice([17, 32, 33, 48, 63, 64]))
        if step == 20:
            scn.bag(next(lanes), 1, write_error=3, failed_beat=30)
    scn.interleaved = 6
    scenarios.append(scn)

    # Abort of queue 3 while queue 4 writes 4 KB results and the update unit
    # writes 64-beat rows at one beat every third cycle. Queue 3's six bags
    # finish just after the abort and must leave as ABORTED records without
    # waiting for whole update rows between them.
    scn = Scenario("abort_hold", 12)
    scn.lines.append("T 2")
    scn.job(6, 64, False, False)
    scn.job(8, 1024, False, False, stride=4096, base=0x9_0000_0000)
    for _ in range(8):
        scn.update(64)
    scn.bag(6, 8, delay=0)
    scn.bag(7, 8, delay=0)
    for lane in range(6):
        scn.bag(lane, 6, done_after=110 + 2 * lane, aborted=True)
    scn.lines.append("W 100")
    scn.lines.append("A 8 120")
    for step in range(4):
        scn.bag(step, 8, delay=scn.rng.randint(0, 20))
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
