"""The scoreboard passes a dump built from the model and catches corrupted ones."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "cases"))
sys.path.insert(0, os.path.join(HERE, "..", "ref"))

import check  # noqa: E402
import gather  # noqa: E402
import lg_ref as ref  # noqa: E402


class FakeDump:
    """What a correct engine would have shown the testbench."""

    def __init__(self, case):
        self.lines = []
        self.burst = 0
        self.cycle = 100
        for op, t, result in case.table_results:
            self.lines.append("T 1 %d %d %d %d" % (op, t, result, t))
        ring_index = {}
        for record in case.jobs:
            job = record.job
            slot, table = record.candidates[-1]
            outcomes = ref.evaluate_job(case.mem, job, table)
            errored = 0
            for b, outcome in enumerate(outcomes):
                if outcome.errored:
                    errored += 1
                    self.write(1, job.err_base + 16 * b, outcome.errors[0].encode(job, b))
                elif job.stream:
                    self.packet(job, b, ref.result_bytes(job, outcome.result or self.exact(outcome)))
                else:
                    data = ref.result_bytes(job, outcome.result or self.exact(outcome))
                    self.write(0, job.out_base + job.out_stride * b, data)
            status = ref.CS_ERRORS if errored else ref.CS_OK
            raw = ref.completion_bytes(job, status, errored, table.gen, slot)
            q = job.queue
            index = ring_index.get(q, 0)
            ring_index[q] = index + 1
            ring = case.queues[q]
            self.write(2, ring["cq"] + 32 * (index % (1 << ring["cq_log"])), raw)
            self.lines.append("C %d %d %d %x" % (self.cycle, q, index, int.from_bytes(raw, "little")))
        self.lines.append("DONE %d 0" % self.cycle)

    @staticmethod
    def exact(outcome):
        import lg_fp as fp
        out = []
        for exact, magnitude, _, scale in outcome.exact:
            if magnitude is None:
                out.append(exact)
                continue
            value = float(exact * (fp.to_fraction(scale) if scale is not None else 1))
            import struct
            out.append(struct.unpack("<I", struct.pack("<f", value))[0])
        return out

    def write(self, awid, address, data):
        number = self.burst
        self.burst += 1
        start = address - address % 64
        end = address + len(data)
        beats = (end - start + 63) // 64
        self.lines.append("A %d %d %d %x %d" % (self.cycle, number, awid, start, beats))
        for i in range(beats):
            beat = start + 64 * i
            raw = bytearray(64)
            strb = 0
            for b in range(64):
                a = beat + b
                if address <= a < end:
                    raw[b] = data[a - address]
                    strb |= 1 << b
            self.cycle += 1
            self.lines.append("W %d %d %d %x %x %x" % (self.cycle, number, awid, beat, strb,
                                                       int.from_bytes(raw, "little")))
        self.cycle += 1
        self.lines.append("B %d %d %d 0" % (self.cycle, number, awid))
        self.cycle += 1

    def packet(self, job, bag, data):
        tuser = job.queue | (job.tag << 8) | (bag << 40)
        for i in range(0, len(data), 64):
            chunk = data[i:i + 64]
            keep = (1 << len(chunk)) - 1
            last = 1 if i + 64 >= len(data) else 0
            self.cycle += 1
            self.lines.append("S %d %x %x %d %x" % (self.cycle, tuser, keep, last,
                                                    int.from_bytes(chunk, "little")))


def judge(case, lines, tmp_path):
    path = tmp_path / "dump.txt"
    path.write_text("\n".join(lines) + "\n")
    return check.Checker(case, check.Dump(str(path))).run()


def test_clean_dump_passes(tmp_path):
    for name in ("gather_fp32_basic", "pool_modes", "output_formats", "pad_and_oob",
                 "row_read_errors", "empty_and_pad_tails"):
        case = gather.CASES[name](1)
        fake = FakeDump(case)
        assert judge(case, fake.lines, tmp_path) == [], name


def test_corrupted_dumps_fail(tmp_path):
    case = gather.CASES["pool_modes"](1)
    lines = FakeDump(case).lines
    first_result = next(i for i, l in enumerate(lines) if l.startswith("W") and l.split()[3] == "0")
    words = lines[first_result].split()

    # One flipped result bit
    flipped = list(lines)
    data = int(words[6], 16) ^ (1 << 5)
    flipped[first_result] = " ".join(words[:6] + ["%x" % data])
    assert judge(case, flipped, tmp_path)

    # A lost result beat
    lost = lines[:first_result] + lines[first_result + 1:]
    assert judge(case, lost, tmp_path)

    # A result beat written twice
    twice = lines[:first_result + 1] + [lines[first_result]] + lines[first_result + 1:]
    assert judge(case, twice, tmp_path)

    # A completion record written before the data's B response
    late = [l for l in lines if not (l.startswith("B") and l.split()[2] == words[2])]
    assert judge(case, late, tmp_path)

    # A stray write
    stray = lines[:-1] + ["W 1 999 0 10 1 ff", lines[-1]]
    assert judge(case, stray, tmp_path)

    # No end of script
    assert judge(case, lines[:-1], tmp_path)


def test_abort_lines(tmp_path):
    case = gather.CASES["gather_fp32_basic"](1)
    lines = FakeDump(case).lines
    start = "Q 100 0 abort_start 0"
    good = "AB 1100 0 1010 16 1 1 1"
    assert judge(case, [start, good] + lines, tmp_path) == []
    # Over 1,000 cycles, not quiet, no interrupt, no Q_CMD write
    for bad in ([start, "AB 1101 0 1010 16 1 1 1"], [start, "AB 500 0 400 6 1 1 1"],
                [start, "AB 500 0 400 16 1 1 0"], ["AB 500 0 400 16 1 1 1"]):
        assert judge(case, bad + lines, tmp_path), bad


def test_aborted_job_needs_an_abort_after_its_admission(tmp_path):
    case = gather.CASES["gather_fp32_basic"](1)
    record = case.jobs[0]
    record.may_abort = True
    job = record.job
    lines = [l for l in FakeDump(case).lines if not l.startswith(("A", "W", "B", "C"))]
    raw = bytearray(ref.completion_bytes(job, ref.CS_ABORTED, 0, 1, 1))
    raw[12:16] = bytes(4)
    ring = case.queues[job.queue]
    fake = FakeDump.__new__(FakeDump)
    fake.lines, fake.burst, fake.cycle = [], 0, 100
    fake.write(2, ring["cq"], raw)
    fake.lines.append("C %d 0 0 %x" % (fake.cycle, int.from_bytes(raw, "little")))
    marks = ["K 1 reset"]
    # SQ_HEAD 1 at the abort: the job was admitted, no bag ended
    marks.append("Q 200 0 abort_start 0")
    assert judge(case, marks + ["AB 500 0 300 16 1 1 1"] + fake.lines + lines, tmp_path) == []
    # SQ_HEAD 0: the job was still in the ring and must not be ABORTED
    assert judge(case, marks + ["AB 500 0 300 16 0 0 1"] + fake.lines + lines, tmp_path)


def test_job_memory_and_read_counts(tmp_path):
    import copy
    case = gather.CASES["gather_fp32_basic"](1)
    lines = FakeDump(case).lines
    record = case.jobs[0]
    table = record.candidates[0][1]
    new = copy.deepcopy(case.mem)
    new.write(table.row_address(0), bytes(4 * table.dim))
    record.mem = new
    assert judge(case, lines, tmp_path)
    record.mem = None
    case.read_counts["reads"] = (table.base, table.base + 64 * table.stride, "go", "stop")
    case.hit_rates["hits"] = ("reads", 4)
    case.targets["hits"] = (">=", 50.0)
    extra = ["K 10 go", "Y 11 0 0 %x 1" % table.base, "Y 12 0 0 %x 1" % (table.base - 64),
             "K 20 stop", "Y 21 0 0 %x 1" % table.base]
    assert judge(case, extra + lines, tmp_path) == []
    extra.insert(2, "Y 11 1 0 %x 1" % table.base)
    extra.insert(2, "Y 11 1 1 %x 1" % table.base)
    assert judge(case, extra + lines, tmp_path)
    # No address log at all is a failure, not a zero
    assert judge(case, ["K 10 go", "K 20 stop"] + lines, tmp_path)
