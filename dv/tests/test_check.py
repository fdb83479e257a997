"""The scoreboard passes a dump built from the model and catches corrupted ones."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "cases"))
sys.path.insert(0, os.path.join(HERE, "..", "ref"))

import check  # noqa: E402
import gather  # noqa: E402
import update  # noqa: E402
import lg_ref as ref  # noqa: E402


class FakeDump:
    """What a correct engine would have shown the testbench."""

    def __init__(self, case):
        self.lines = []
        self.burst = 0
        self.cycle = 100
        self.ring_index = {}
        for op, t, result in case.table_results:
            self.lines.append("T 1 %d %d %d %d" % (op, t, result, t))
        self.mem = case.mem.fork()
        for record in case.jobs:
            job = record.job
            slot, table = record.candidates[-1]
            if job.op == ref.OP_UPDATE:
                raw = self.update(job, table, slot)
                self.complete(case, job, raw)
                continue
            outcomes = ref.evaluate_job(getattr(record, "mem", None) or case.mem, job, table)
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
            self.complete(case, job, raw)
        self.lines.append("DONE %d 0" % self.cycle)

    def complete(self, case, job, raw):
        q = job.queue
        index = self.ring_index.get(q, 0)
        self.ring_index[q] = index + 1
        ring = case.queues[q]
        self.write(2, ring["cq"] + 32 * (index % (1 << ring["cq_log"])), raw)
        self.lines.append("C %d %d %d %x" % (self.cycle, q, index, int.from_bytes(raw, "little")))

    def update(self, job, table, slot):
        """Rows, state words and error records of an UPDATE job, index by index."""
        indices = ref.classify_update(self.mem, job, table)
        for index in indices:
            if index.applied:
                row, state = ref.update_row(self.mem, job, table, index.position, index.row)
                self.write(3, table.row_address(index.row), row)
                if state is not None:
                    self.write(3, ref.update_state_address(job, index.row), state)
            if index.records:
                self.write(1, job.err_base + 16 * index.position,
                           index.record.encode(job, index.position))
        status, ended, errored = ref.update_completion(indices)
        return ref.update_completion_bytes(job, status, ended, errored, table.gen, slot)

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


UPDATE_CASES = ("update_sgd_repeated_rows", "update_adagrad_formats", "update_while_gather_in_flight",
                "update_same_row_twice_gather_in_flight", "update_two_queues_same_rows",
                "update_read_and_write_errors", "update_oob_modes", "update_repeated_row_order",
                "update_gather_random_mix")


def test_clean_update_dumps_pass(tmp_path):
    for name in UPDATE_CASES:
        case = update.CASES[name](3)
        assert judge(case, FakeDump(case).lines, tmp_path) == [], name


def replace_beat(lines, index, data=None, awid=None, strb=None):
    words = lines[index].split()
    if data is not None:
        words[6] = "%x" % data
    if awid is not None:
        words[3] = str(awid)
    if strb is not None:
        words[5] = "%x" % strb
    return lines[:index] + [" ".join(words)] + lines[index + 1:]


def test_corrupted_update_dumps_fail(tmp_path):
    case = update.CASES["update_read_and_write_errors"](3)
    lines = FakeDump(case).lines
    beats = [i for i, l in enumerate(lines) if l.startswith("W")]
    row_beat = next(i for i in beats if lines[i].split()[3] == "3")
    record_beat = next(i for i in beats if lines[i].split()[3] == "1")
    words = lines[row_beat].split()

    # One flipped bit of an updated row
    assert judge(case, replace_beat(lines, row_beat, data=int(words[6], 16) ^ (1 << 9)), tmp_path)
    # A row written with the error-record ID
    address_line = next(i for i, l in enumerate(lines) if l.startswith("A") and l.split()[2] == words[2])
    relabelled = list(lines)
    a = lines[address_line].split()
    relabelled[address_line] = " ".join(a[:3] + ["1"] + a[4:])
    assert judge(case, replace_beat(relabelled, row_beat, awid=1), tmp_path)
    # A row beat with a byte left out of WSTRB
    assert judge(case, replace_beat(lines, row_beat, strb=int(words[5], 16) & ~(1 << 3)), tmp_path)
    # A row written twice
    assert judge(case, lines[:row_beat + 1] + [lines[row_beat]] + lines[row_beat + 1:], tmp_path)
    # An error record with another cause
    rec = lines[record_beat].split()
    data = int(rec[6], 16)
    strb = int(rec[5], 16)
    first = (strb & -strb).bit_length() - 1
    assert judge(case, replace_beat(lines, record_beat, data=data ^ (1 << (8 * (first + 8)))), tmp_path)
    # A lost error record
    assert judge(case, lines[:record_beat] + lines[record_beat + 1:], tmp_path)

    # Counts and status of the completion record
    first_record = next(i for i, l in enumerate(lines) if l.startswith("C"))
    for byte, value in ((12, 15), (16, 4), (4, 0)):
        w = lines[first_record].split()
        raw = bytearray(int(w[4], 16).to_bytes(32, "little"))
        raw[byte] = value
        bad = list(lines)
        bad[first_record] = " ".join(w[:4] + ["%x" % int.from_bytes(raw, "little")])
        assert judge(case, bad, tmp_path), byte

    # An SGD job that writes a state word
    sgd = update.CASES["update_sgd_repeated_rows"](3)
    lines = FakeDump(sgd).lines
    job = sgd.jobs[0].job
    stray = lines[:-1] + ["A 1 900 3 %x 1" % job.state_base,
                          "W 2 900 3 %x f 0" % job.state_base, "B 3 900 3 0", lines[-1]]
    assert judge(sgd, stray, tmp_path)


def test_update_order_across_jobs_is_free_within_host_order(tmp_path):
    case = update.CASES["update_two_queues_same_rows"](3)
    # The fake dump applies the jobs in submission order; the second job first is legal too
    first, second, third = case.jobs
    swapped = list(case.jobs)
    swapped[0], swapped[1] = second, first
    original = case.jobs
    case.jobs = swapped
    lines = FakeDump(case).lines
    case.jobs = original
    assert judge(case, lines, tmp_path) == []
    # The third job was submitted after both completed, so it may not come first
    case.jobs = [third, first, second]
    lines = FakeDump(case).lines
    case.jobs = original
    assert judge(case, lines, tmp_path)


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


def test_update_order_from_submission_and_record_cycles(tmp_path):
    case = update.CASES["update_two_queues_same_rows"](3)
    first, second, third = case.jobs
    third.after = set()
    original = case.jobs
    case.jobs = [third, first, second]
    lines = FakeDump(case).lines
    case.jobs = original
    # With no host ordering known, the third job may come first
    assert judge(case, lines, tmp_path) == []
    # Submitted after both records were written, it may not
    late = max(int(l.split()[1]) for l in lines if l.startswith("W")) + 10
    submits = ["J %d %d %x" % (late if r is third else 1, r.job.queue, r.job.tag) for r in original]
    assert judge(case, submits + lines, tmp_path)


def next_float(bits, up):
    """FP32 neighbour of a finite pattern, toward +inf (up) or -inf."""
    if bits & 0x7FFFFFFF == 0:
        return 1 if up else 0x80000001
    toward_larger_magnitude = up == (bits >> 31 == 0)
    return bits + 1 if toward_larger_magnitude else bits - 1


def edge_of_bound(expected, outside):
    """The FP32 value at the upper edge of an element's RELAXED bound, just inside or outside it."""
    import struct
    import lg_fp as fp
    from fractions import Fraction
    exact, magnitude, n, _ = expected
    limit = exact + (n - 1) * Fraction(1, 2**24) * magnitude + Fraction(1, 2**149)
    bits = struct.unpack("<I", struct.pack("<f", float(limit)))[0]
    while fp.to_fraction(bits) > limit:
        bits = next_float(bits, up=False)
    while fp.to_fraction(next_float(bits, up=True)) <= limit:
        bits = next_float(bits, up=True)
    return next_float(bits, up=True) if outside else bits


class BoundDump(FakeDump):
    """RELAXED sums placed at the edge of the bound instead of at the exact sum."""

    def __init__(self, case, outside_elements):
        self.outside_left = outside_elements
        super().__init__(case)

    def exact(self, outcome):
        out = []
        for expected in outcome.exact:
            outside = self.outside_left > 0
            self.outside_left -= outside
            out.append(edge_of_bound(expected, outside))
        return out


def test_relaxed_bound_catches_wrong_sums(tmp_path, monkeypatch):
    case = gather.CASES["relaxed_error_bound"](38)
    assert all(record.job.relaxed for record in case.jobs)
    assert judge(case, FakeDump(case).lines, tmp_path) == []

    # Every element at the bound passes, one element a step past it fails
    assert judge(case, BoundDump(case, 0).lines, tmp_path) == []
    assert judge(case, BoundDump(case, 1).lines, tmp_path)

    # A sum that lost the last row of every bag
    real = ref.reduce_exact
    monkeypatch.setattr(ref, "reduce_exact", lambda values, weights, pool: real(values[:-1], weights[:-1], pool))
    lines = FakeDump(case).lines
    monkeypatch.undo()
    assert judge(case, lines, tmp_path)


def relabel(lines, awid, new_id):
    """Every burst of one write ID moved to another, address and data lines alike."""
    first = next(l.split()[2] for l in lines if l.startswith("A") and l.split()[3] == str(awid))
    out = []
    for l in lines:
        w = l.split()
        if w[0] in ("A", "W", "B") and w[2] == first:
            w[3] = str(new_id)
        out.append(" ".join(w))
    return out


def test_gather_write_ids(tmp_path):
    case = gather.CASES["row_read_errors"](1)
    lines = FakeDump(case).lines
    assert judge(case, lines, tmp_path) == []
    # A result written as an error record, an error record as a result, and a
    # completion record as a result
    for awid, new_id in ((0, 1), (1, 0), (2, 0), (0, 3)):
        failures = judge(case, relabel(lines, awid, new_id), tmp_path)
        assert any("AWID" in f for f in failures), (awid, new_id, failures)


def overlap_line(first, second, second_resp, pending, final_table, final_result, info):
    irq = 0 if pending else 1 << 17
    final = final_table << 8 | final_result << 4
    return "TO 500 %x %x 0 %d 1 %x %x %x" % (first, second, second_resp, irq, final, info)


def test_tbl_cmd_overlap_lines(tmp_path):
    import interface
    case = interface.CASES["iface_tbl_cmd_while_pending"](1)
    lines = FakeDump(case).lines

    def logged(choose):
        out = []
        for number, o in enumerate(case.overlaps):
            mask, refused, taken = o["info"]
            out.append(choose(number, o, refused, taken))
        return out

    def refused(number, o, info_refused, info_taken):
        return overlap_line(o["first"], o["second"], 2, True, o["first"] & 0x3F, 0, info_refused)

    def taken(number, o, info_refused, info_taken):
        return overlap_line(o["first"], o["second"], 0, False, o["second"] & 0x3F, 0, info_taken)

    assert judge(case, logged(refused) + lines, tmp_path) == []
    # Taken after the first command finished is legal, but some write must meet a pending one
    mixed = logged(lambda n, *a: refused(n, *a) if n == 0 else taken(n, *a))
    assert judge(case, mixed + lines, tmp_path) == []
    assert judge(case, logged(taken) + lines, tmp_path)
    # Taken while pending, refused but run anyway, or a lost overlap line
    bad = logged(refused)
    o = case.overlaps[1]
    bad[1] = overlap_line(o["first"], o["second"], 0, True, o["second"] & 0x3F, 0, o["info"][2])
    assert judge(case, bad + lines, tmp_path)
    bad[1] = overlap_line(o["first"], o["second"], 2, True, o["first"] & 0x3F, 0, o["info"][2])
    assert judge(case, bad + lines, tmp_path)
    assert judge(case, logged(refused)[1:] + lines, tmp_path)


def test_define_spin_lines(tmp_path):
    import interface
    case = interface.CASES["iface_define_reports_retirement"](1)
    lines = FakeDump(case).lines
    t = case.spins[0]

    def spins(busy=3, result=0, retired=1 << t, irq=1 << 18):
        return ["DS 900 %d %d %d %d %x 0 %x" % (t, busy, result, t, retired, irq)
                for _ in case.spins]

    assert judge(case, spins() + lines, tmp_path) == []
    for bad in (spins(retired=0), spins(irq=1 << 17), spins(result=1), spins(busy=0),
                spins()[1:]):
        assert judge(case, bad + lines, tmp_path), bad


def test_first_write_line(tmp_path):
    case = gather.CASES["gather_fp32_basic"](1)
    lines = FakeDump(case).lines
    assert judge(case, ["FW 20 1030 1 1 0"] + lines, tmp_path) == []
    assert judge(case, ["FW 20 1030 1 0 0"] + lines, tmp_path)


# Waivers of dv/tests/known_failures.txt

import run_tests  # noqa: E402

ORDER = "read of logged range 0 at cycle *, before the completion record of job * at cycle *"
LATE_READ = "read of logged range 0 at cycle 4734, before the completion record of job 103 at cycle 9097"


def listed_waivers():
    names = {w[0] for w in run_tests.read_list(os.path.join(HERE, "tests.txt"))}
    waivers, problems = run_tests.read_waivers(os.path.join(HERE, "known_failures.txt"), names)
    assert problems == []
    return waivers


def finished_run(tmp_path, failures, checks=109, sim=(), dump=("DONE 9500 0",), measures=()):
    """Logs of one run as the testbench and check.py leave them."""
    (tmp_path / "sim.log").write_text("".join(l + "\n" for l in
                                              list(sim) + ["- tb_host.sv:1312: Verilog $finish"]))
    (tmp_path / "dump.txt").write_text("".join(l + "\n" for l in ["K 10 window"] + list(dump)))
    text = ["  %s" % m for m in measures]
    if failures:
        text.append("FAIL case: %d of %d checks failed" % (len(failures), checks))
        text += ["    " + f for f in failures]
    else:
        text.append("PASS case: %d checks" % checks)
    (tmp_path / "check.log").write_text("".join(l + "\n" for l in text))
    return str(tmp_path)


def test_waiver_file_names_one_check_per_test():
    waivers = listed_waivers()
    for name in ("readmit_after_oob_error_order", "readmit_after_oob_error_order_cached",
                 "readmit_behind_full_port_order", "readmit_behind_full_port_order_cached"):
        assert waivers[name][0] == ORDER
    for name in ("readmit_after_oob_error", "readmit_after_oob_error_cached",
                 "readmit_behind_full_port", "readmit_behind_full_port_cached"):
        assert name not in waivers


def test_waiver_file_problems(tmp_path):
    path = tmp_path / "known_failures.txt"
    path.write_text("# comment\n"
                    "gather_fp32_basic | %s | reason\n"
                    "gather_fp32_basic | %s | again\n"
                    "no_such_test | %s | reason\n"
                    "pool_modes %s reason\n"
                    "output_formats | testbench: watchdog: * | reason\n" % ((ORDER,) * 4))
    waivers, problems = run_tests.read_waivers(str(path), {"gather_fp32_basic", "pool_modes",
                                                           "output_formats"})
    assert list(waivers) == ["gather_fp32_basic"]
    assert len(problems) == 4


def test_waived_check_alone_is_known(tmp_path):
    second = LATE_READ.replace("103 at cycle 9097", "104 at cycle 9160")
    run = finished_run(tmp_path, [LATE_READ, second], measures=["foreign_row_reads = 0"])
    assert run_tests.unwaived(run, 0, ORDER) is None


def test_waived_figure_is_known(tmp_path):
    check = listed_waivers()["measure_int8_cached"][0]
    run = finished_run(tmp_path, ["cached_minus_uncached_percent = -0.6 misses the target >= 0.0"],
                       measures=["cached_reduction_percent = 94.7",
                                 "uncached_reduction_percent = 95.3"])
    assert run_tests.unwaived(run, 0, check) is None

    # The 90 % target of the same test is not waived
    run = finished_run(tmp_path, ["cached_minus_uncached_percent = -0.6 misses the target >= 0.0",
                                  "cached_reduction_percent = 88.1 misses the target >= 90.0"])
    assert run_tests.unwaived(run, 0, check)


def test_other_failure_of_a_waived_test_fails(tmp_path):
    others = [
        "job 103 (queue 3): status 1 cause 0, expected 0",
        "foreign_row_reads = 1 misses the target <= 0",
        "read of logged range 0 at cycle None, before the completion record of job 103 at cycle 9097",
        "no completion record of job 103",
        "testbench: reads still unanswered at the end: 1 and 0",
    ]
    for other in others:
        run = finished_run(tmp_path, [LATE_READ, other])
        assert run_tests.unwaived(run, 0, ORDER), other
        run = finished_run(tmp_path, [other])
        assert run_tests.unwaived(run, 0, ORDER), other


def test_hang_or_crash_of_a_waived_test_fails(tmp_path):
    # The host's hang watchdog ends the script and writes DONE
    hang = "watchdog: no transfer on any port for 20000 cycles while waiting (reads open 1/0, writes open 0)"
    run = finished_run(tmp_path, [LATE_READ, "testbench: " + hang],
                       sim=["[30000] ERROR: " + hang], dump=["X 30000 " + hang, "DONE 30500 1"])
    assert run_tests.unwaived(run, 0, ORDER)

    # The same with only the waived check printed
    run = finished_run(tmp_path, [LATE_READ], dump=["X 30000 " + hang, "DONE 30500 1"])
    assert run_tests.unwaived(run, 0, ORDER)

    # A fired assertion stops the simulation
    run = finished_run(tmp_path, [LATE_READ],
                       sim=["[12000] %Error: lg_top_inv_chk.sv:96: Assertion failed in "
                            "TOP.tb_top: invariant: more read bursts answered than issued"])
    assert run_tests.unwaived(run, 0, ORDER)
    run = finished_run(tmp_path, [LATE_READ])
    assert run_tests.unwaived(run, 134, ORDER)


def test_missing_end_of_a_waived_test_fails(tmp_path):
    run = finished_run(tmp_path, [LATE_READ], dump=[])
    assert run_tests.unwaived(run, 0, ORDER)

    # No summary line, as after a crash of check.py
    run = finished_run(tmp_path, [LATE_READ])
    (tmp_path / "check.log").write_text("Traceback (most recent call last):\n")
    assert run_tests.unwaived(run, 0, ORDER)

    # More failures counted than printed
    run = finished_run(tmp_path, [LATE_READ], checks=109)
    (tmp_path / "check.log").write_text("FAIL case: 2 of 109 checks failed\n    %s\n" % LATE_READ)
    assert run_tests.unwaived(run, 0, ORDER)
    (tmp_path / "check.log").write_text("FAIL case: 21 of 109 checks failed\n" +
                                        "    %s\n" % LATE_READ * 20 + "    ... 1 more\n")
    assert run_tests.unwaived(run, 0, ORDER)

    # No logs at all
    assert run_tests.unwaived(str(tmp_path / "missing"), 0, ORDER)


def test_check_log_format_is_what_the_waivers_read(tmp_path, capsys, monkeypatch):
    """check.py's own summary of a failed run is read as the waived check alone."""
    import pickle
    case = gather.CASES["gather_fp32_basic"](1)
    lines = FakeDump(case).lines
    case.targets["made_up_measure"] = (">=", 1.0)
    lines.insert(0, "M made_up_measure 0")
    (tmp_path / "dump.txt").write_text("\n".join(lines) + "\n")
    with open(tmp_path / "case.pkl", "wb") as f:
        pickle.dump(case, f)
    monkeypatch.setattr(sys, "argv", ["check.py", str(tmp_path)])
    assert check.main() == 1
    (tmp_path / "check.log").write_text(capsys.readouterr().out)
    (tmp_path / "sim.log").write_text("- tb_host.sv:1312: Verilog $finish\n")
    assert run_tests.unwaived(str(tmp_path), 0, "made_up_measure = * misses the target >= 1.0") is None
    assert run_tests.unwaived(str(tmp_path), 0, "made_up_measure = * misses the target >= 2.0")


def switch_case():
    """Two queues on their own halves of table 0, run as a control, with
    generation 1 moved to generation 2's rows, and with the ACTIVATE."""
    from lg_case import Case
    case = Case("switch", 1)
    case.standard_start((0, 1))
    rings = {q: (case.queues[q]["sq"], case.queues[q]["cq"]) for q in (0, 1)}
    old = case.table(0, gen=1, fmt="FP32", dim=16, rows=64, define=False)
    new = case.table(0, gen=2, fmt="FP32", dim=16, rows=64, define=False)
    moved = ref.Table(base=new.base, rows=64, dim=16, fmt=old.fmt, stride=old.stride, gen=1,
                      cache=0)
    regions = {q: tuple(case.log_reads(t.row_address(32 * q), t.row_address(32 * q + 32))
                        for t in (old, new)) for q in (0, 1)}
    for name, table in (("control", old), ("moved", moved), ("measured", old)):
        if name != "control":
            case.reset()
            for q in (0, 1):
                case.queue(q, at=rings[q])
        case.define(0, table)
        case.activate(0, 1)
        case.define(0, new)
        case.mark(name + "_start")
        for _ in range(3):
            for q in (0, 1):
                case.submit(q, 0, [[32 * q + case.rng.randrange(32) for _ in range(4)]])
        case.activate_between_heads(0, 2, (0, 1), control=None if name == "measured"
                                    else name + "_switch")
        for q in (0, 1):
            case.submit(q, 0, [[32 * q + case.rng.randrange(32) for _ in range(4)]])
        case.wait()
    case.stall = {"window": 100, "regions": regions, "runs": ("control", "moved", "measured")}
    case.targets["activation_stall"] = ("<=", 64)
    return case, regions


def switch_lines(case, regions, old_jobs, heads=((1, 1), (2, 2)), delay=(0, 0), offset=200,
                 length=700, extra=()):
    """A dump of the three runs, each starting 2,000 cycles after the last,
    with a row read every 10 cycles of each queue for length cycles. In the
    measured run the jobs old_jobs (queue, ring entry) name generation 1 and
    the others generation 2, and the reads of queue delay[0] after the
    ACTIVATE come delay[1] cycles later."""
    measured = case.switch["epoch"]
    for record in case.jobs:
        wanted = 1 if (record.job.queue, record.ring_index) in old_jobs else 2
        if record.epoch == measured:
            record.candidates.sort(key=lambda candidate: candidate[1].gen == wanted)
    lines = []
    for line in FakeDump(case).lines:
        words = line.split()
        if words[0] in ("A", "W", "B", "C"):
            words[1] = str(int(words[1]) + 20000)
        lines.append(" ".join(words))
    for number, name in enumerate(("control", "moved", "measured")):
        start = 1000 + 2000 * number
        lines.append("K %d %s_start" % (start, name))
        lines.append("K %d %s" % (start + (offset if name == "moved" else 200),
                                  "activate" if name == "measured" else name + "_switch"))
        for half in range(2):
            for q in (0, 1):
                head = heads[half][q] if name == "measured" else 0
                lines.append("R %d %x %x 0" % (start + 190 + 20 * half, 0x1010 + 0x40 * q, head))
        for q, (old, new) in regions.items():
            for cycle in range(0, length, 10):
                if name == "measured" and q == delay[0] and cycle > 200:
                    cycle += delay[1]
                region = new if name == "moved" or (name == "measured" and cycle >= 250) else old
                lines.append("F %d %d 0" % (start + cycle, region))
    return lines + list(extra)


def test_activation_switch_lines(tmp_path):
    good = {(0, 0), (1, 0), (0, 1)}

    def judge_switch(**options):
        case, regions = switch_case()
        jobs = options.pop("jobs", good)
        extra = [line % regions[q][g] for line, q, g in options.pop("extra", [])]
        return judge(case, switch_lines(case, regions, jobs, extra=extra, **options), tmp_path)

    assert judge_switch() == []
    # Queue 1's reads after the ACTIVATE 60 cycles late pass, 70 fail
    assert judge_switch(delay=(1, 60)) == []
    assert judge_switch(delay=(1, 70))
    # The load ends inside the window
    assert judge_switch(length=250)
    # A job admitted after the ACTIVATE on the old generation
    assert judge_switch(jobs=good | {(1, 2)})
    # Back to the old generation after the new one, between the two heads
    assert judge_switch(jobs={(0, 0), (1, 0), (0, 2)}, heads=((1, 1), (3, 3)))
    # A queue with nothing waiting when the ACTIVATE came
    assert judge_switch(heads=((3, 1), (3, 2)))
    # The switch at another time in one run
    assert judge_switch(offset=201)
    # A moved-run read at another cycle
    assert judge_switch(extra=[("F 3005 %d 0", 0, 1)])
    # A measured-run read before the ACTIVATE at another cycle
    assert judge_switch(extra=[("F 5005 %d 0", 1, 0)])
    # A generation 2 row read before the ACTIVATE
    assert judge_switch(extra=[("F 5195 %d 0", 0, 1)])
    # A generation 1 row read after the last job that named it
    assert judge_switch(extra=[("F 60000 %d 0", 1, 0)])
