"""Top-level gather cases, in the order the features are brought up."""

import struct

from lg_case import Case, TBL_BUSY
import lg_fp as fp
import lg_ref as ref

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


def f32(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def fp32_row(bits):
    return b"".join(b.to_bytes(4, "little") for b in bits)


def simple(name, seed, queues=(0,), **knobs):
    c = Case(name, seed)
    c.cfg(**knobs)
    c.standard_start(queues)
    return c


@case
def gather_fp32_basic(seed):
    c = simple("gather_fp32_basic", seed, rd_lat_min=4, rd_lat_max=12, ar_stall=0, r_gap=0,
               aw_stall=0, w_stall=0, b_gap=0)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(0, 1)
    c.submit(0, 0, [[0], [1, 2], [3, 4, 5, 6]])
    c.wait()
    c.end()
    return c


@case
def gather_fp32_random(seed):
    c = simple("gather_fp32_random", seed)
    c.table(0, gen=1, fmt="FP32", dim=64, rows=256)
    c.activate(0, 1)
    for _ in range(4):
        c.submit(0, 0, c.random_bags(256, 24, 0, 12))
    c.wait()
    c.end()
    return c


@case
def pool_modes(seed):
    c = simple("pool_modes", seed)
    c.table(0, gen=1, fmt="FP32", dim=32, rows=128)
    c.activate(0, 1)
    for pool in ("SUM", "MEAN", "WSUM", "MAX"):
        c.submit(0, 0, c.random_bags(128, 16, 1, 10), pool=pool)
    c.wait()
    c.end()
    return c


@case
def relaxed_order(seed):
    c = simple("relaxed_order", seed, r_interleave=1, rd_lat_min=2, rd_lat_max=150)
    c.table(0, gen=1, fmt="FP32", dim=32, rows=128)
    c.activate(0, 1)
    for pool in ("SUM", "MEAN", "WSUM", "MAX"):
        c.submit(0, 0, c.random_bags(128, 16, 1, 24), pool=pool, order="RELAXED")
        c.submit(0, 0, c.random_bags(128, 8, 1, 24), pool=pool, order="STRICT")
    c.wait()
    c.end()
    return c


@case
def output_formats(seed):
    c = simple("output_formats", seed, sink_stall=30)
    c.table(0, gen=1, fmt="FP32", dim=40, rows=64)
    c.activate(0, 1)
    bags = c.random_bags(64, 12, 0, 6)
    c.submit(0, 0, bags, out="FP32")
    c.submit(0, 0, bags, out="BF16")
    c.submit(0, 0, bags, out="FP32", stream=True)
    c.submit(0, 0, bags, out="BF16", stream=True)
    c.submit(0, 0, bags, out="BF16", out_stride=128)
    c.wait()
    c.end()
    return c


@case
def index_widths(seed):
    c = simple("index_widths", seed)
    rows = 3 << 20
    c.table(0, gen=1, fmt="BF16", dim=16, rows=rows, data="func")
    c.activate(0, 1)
    bags = c.random_bags(rows, 10, 1, 8)
    bags.append([rows - 1, 0, (1 << 20) + 5])
    c.submit(0, 0, bags, idx64=False)
    c.submit(0, 0, bags, idx64=True)
    c.submit(0, 0, [[rows - 1, rows, -1, -7, 1 << 33]], idx64=True, oob="CLAMP", pad=-7)
    c.submit(0, 0, [[5, 0x7FFFFFFF, -2]], idx64=False, oob="SKIP", pad=-1)
    c.wait()
    c.end()
    return c


@case
def pad_and_oob(seed):
    c = simple("pad_and_oob", seed)
    c.table(0, gen=1, fmt="FP32", dim=8, rows=32)
    c.activate(0, 1)
    bags = [[1, 2, 3], [4, -1, 5], [32, 6], [-3, 7], [8, 40, 9], [-1, -1], [10, 31, 0]]
    for oob in ("ERROR", "SKIP", "CLAMP"):
        for pool in ("SUM", "MEAN"):
            c.submit(0, 0, bags, oob=oob, pool=pool, pad=-1)
    c.submit(0, 0, [[3, 5, 3], [5, 5]], pad=5, oob="ERROR")
    c.submit(0, 0, [[1, 2], [0xFFFFFFFE, 3]], pad=-2, oob="ERROR")
    c.wait()
    c.end()
    return c


@case
def empty_and_pad_tails(seed):
    c = simple("empty_and_pad_tails", seed)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    bags = [[], [-1] * 5, [3] + [-1] * 99, [40, 41], [], [7, -1, 8] + [-1] * 70, [2]]
    for pool in ("SUM", "MEAN", "WSUM", "MAX"):
        c.submit(0, 0, bags, pool=pool, oob="SKIP")
        c.submit(0, 0, bags, pool=pool, oob="SKIP", stream=True)
    c.wait()
    c.end()
    return c


@case
def oob_error_mid_bag(seed):
    c = simple("oob_error_mid_bag", seed, rd_lat_min=50, rd_lat_max=200)
    c.table(0, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(0, 1)
    bags = []
    for b in range(24):
        bag = [c.rng.randrange(64) for _ in range(40)]
        if b % 3 == 0:
            bag[10 + b % 7] = 64 + b
        bags.append(bag)
    c.submit(0, 0, bags, oob="ERROR")
    c.submit(0, 0, c.random_bags(64, 16, 1, 20), oob="ERROR")
    c.wait()
    c.end()
    return c


@case
def merge_across_queues(seed):
    c = simple("merge_across_queues", seed, queues=(0, 1, 2), rd_lat_min=100, rd_lat_max=300)
    c.table(0, gen=1, fmt="FP32", dim=64, rows=6)
    c.activate(0, 1)
    for q in (0, 1, 2):
        c.submit(q, 0, c.random_bags(6, 16, 4, 16))
        c.submit(q, 0, c.random_bags(6, 16, 4, 16), pool="MAX", order="RELAXED")
    c.wait()
    c.end()
    return c


@case
def row_straddles_beat_and_page(seed):
    c = simple("row_straddles_beat_and_page", seed)
    # FP32 rows of 112 bytes: row 40 starts 24 bytes below a 4 KB boundary
    c.skip_to(4096)
    page = c.next_address + 8192
    t = c.table(0, gen=1, fmt="FP32", dim=28, rows=48, stride=112, at=page - 24 - 40 * 112)
    assert (t.row_address(40) + 24) % 4096 == 0 and t.row_address(40) % 64 != 0
    c.activate(0, 1)
    c.submit(0, 0, [[40], [39, 40, 41], [40, 40]])
    c.submit(0, 0, [[40, 41]], pool="MAX", stream=True)
    # BF16 rows of dimension 128 at an odd 2-byte offset over a boundary
    c.skip_to(4096)
    page = c.next_address + 8192
    t1 = c.table(1, gen=1, fmt="BF16", dim=128, rows=4, stride=258, at=page - 130)
    c.activate(1, 1)
    c.submit(0, 1, [[0], [0, 1], [1, 0]])
    c.wait()
    c.end()
    return c


@case
def row_read_errors(seed):
    c = simple("row_read_errors", seed, queues=(0, 1))
    t = c.table(0, gen=1, fmt="FP32", dim=16, rows=64, stride=64)
    c.activate(0, 1)
    c.row_error(t, 5, ref.RESP_SLVERR)
    c.row_error(t, 9, ref.RESP_DECERR)
    c.submit(0, 0, [[1, 5, 2], [5, 5], [9, 1], [1, 2, 3], [3, 9, 5], [7]])
    c.submit(1, 0, [[5], [4, 4, 4], [2, 9], [6]], order="RELAXED")
    c.submit(0, 0, [[8, 5, 200]], oob="ERROR")
    c.wait()
    c.end()
    return c


@case
def index_read_errors(seed):
    c = simple("index_read_errors", seed)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(0, 1)
    good = c.random_bags(64, 40, 4, 8)
    j0 = c.submit(0, 0, good)
    # Index beat 3 of job 0 fails with SLVERR
    c.error_range(j0.job.idx_base + 192, j0.job.idx_base + 256, ref.RESP_SLVERR)
    j1 = c.submit(0, 0, good)
    c.error_range(j1.job.off_base + 64, j1.job.off_base + 128, ref.RESP_DECERR)
    j2 = c.submit(0, 0, good, pool="WSUM")
    c.error_range(j2.job.wgt_base + 512, j2.job.wgt_base + 576, ref.RESP_SLVERR)
    c.wait()
    c.end()
    return c


@case
def max_nan_and_zeros(seed):
    c = simple("max_nan_and_zeros", seed)
    t = c.table(0, gen=1, fmt="FP32", dim=8, rows=8)
    q = 0x7F800001
    rows = [
        [q, 0, 0x80000000, f32(1.0), 0x80000000, 0xFFC00001, f32(-2.0), 0],
        [f32(1.0), 0x80000000, 0, q, 0x80000000, f32(3.0), 0xFF800000, 0x7F800000],
        [0x80000000] * 8,
        [0] * 8,
    ]
    for r, bits in enumerate(rows):
        c.write_row(t, r, fp32_row(bits))
    c.activate(0, 1)
    bags = [[0], [0, 1], [1, 0], [2, 3], [3, 2], [2, 2], [2], [1]]
    for order in ("STRICT", "RELAXED"):
        c.submit(0, 0, bags, pool="MAX", order=order)
        c.submit(0, 0, bags, pool="MAX", order=order, out="BF16")
    c.submit(0, 0, bags, pool="SUM")
    # FP16 NaN 0x7C01 becomes 0x7FC00000, so 0x7FC0 in BF16
    t1 = c.table(1, gen=1, fmt="FP16", dim=4, rows=2)
    c.write_row(t1, 0, bytes.fromhex("017c0080ff7f0000"))
    c.activate(1, 1)
    for pool in ("SUM", "MAX", "MEAN", "WSUM"):
        c.submit(0, 1, [[0], [0, 1]], pool=pool, out="BF16")
    c.wait()
    c.end()
    return c


@case
def wrr_sixteen_queues(seed):
    queues = tuple(range(16))
    c = simple("wrr_sixteen_queues", seed, queues=queues)
    c.table(0, gen=1, fmt="BF16", dim=32, rows=4096, data="func")
    c.activate(0, 1)
    for q in queues:
        c.weight(q, 1 + q % 15)
    for q in queues:
        c.submit(q, 0, c.random_bags(4096, 20, 1, 10), stream=(q % 4 == 3))
    c.wait()
    c.end()
    return c


@case
def activate_between_index_reads(seed):
    c = simple("activate_between_index_reads", seed, rd_lat_min=40, rd_lat_max=120)
    old = c.table(0, gen=1, fmt="FP32", dim=16, rows=512)
    c.activate(0, 1)
    c.table(0, gen=2, fmt="FP32", dim=16, rows=512)
    bags = c.random_bags(512, 120, 8, 16)
    first = c.submit(0, 0, bags)
    # Activate once the job's index reads have passed its first 2 KB
    c.line("wait_ar", first.job.idx_base + 2048, first.job.idx_base + 8192, 200000)
    c.activate(0, 2)
    first.candidates = [(1, old)]
    c.submit(0, 0, bags)
    c.wait()
    c.end()
    return c


@case
def define_busy_then_retire(seed):
    c = simple("define_busy_then_retire", seed, rd_lat_min=150, rd_lat_max=300)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=256)
    c.activate(0, 1)
    busy = c.submit(0, 0, c.random_bags(256, 200, 8, 16))
    c.line("wait_ar", busy.job.idx_base, busy.job.idx_base + 64, 100000)
    c.table(0, gen=2, fmt="FP32", dim=16, rows=256)
    c.activate(0, 2)
    # The pending slot is the one the running job holds
    gen3 = c.table(0, gen=3, fmt="FP32", dim=16, rows=256, expect=TBL_BUSY)
    c.wait()
    c.line("poll", 0x0020, 1, 1, 20000)
    c.line("write", 0x0020, 1)
    c.define(0, gen3)
    # Slot 0 has no job, so it retires before PENDING clears
    c.activate(0, 3)
    c.expect_read(0x0020, 1, mask=1)
    c.submit(0, 0, c.random_bags(256, 8, 1, 8))
    c.wait()
    # A retired slot stays defined and can be made live again
    c.activate(0, 2)
    c.submit(0, 0, c.random_bags(256, 8, 1, 8))
    c.wait()
    c.end()
    return c


@case
def pause_resume_drain(seed):
    c = simple("pause_resume_drain", seed, queues=(0, 1, 2))
    c.table(0, gen=1, fmt="BF16", dim=64, rows=1024, data="func")
    c.activate(0, 1)
    for q in (0, 1, 2):
        for _ in range(3):
            c.submit(q, 0, c.random_bags(1024, 30, 2, 12))
    c.delay(300)
    c.line("lg_queue_pause", 0)
    c.delay(2000)
    c.line("lg_queue_pause", 1)
    c.line("lg_queue_resume", 0)
    c.line("lg_queue_drain", 2)
    c.delay(500)
    c.line("lg_queue_resume", 1)
    # Drain leaves later descriptors in the ring, so queue 2 is resumed once IDLE
    c.line("poll", 0x1000 + 0x40 * 2 + 0x2C, 7, 0, 200000)
    c.line("lg_queue_resume", 2)
    c.wait()
    c.end()
    return c


@case
def reset_mid_traffic(seed):
    c = simple("reset_mid_traffic", seed, queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=32, rows=512)
    c.activate(0, 1)
    for q in (0, 1):
        c.submit(q, 0, c.random_bags(512, 60, 4, 16))
    c.delay(400)
    c.reset(5)
    c.queue(0)
    c.queue(1)
    t = c.table(0, gen=7, fmt="FP32", dim=32, rows=512)
    c.activate(0, 7)
    for q in (0, 1):
        c.submit(q, 0, c.random_bags(512, 20, 1, 8))
    c.wait()
    c.end()
    return c


@case
def stalled_stream_sink(seed):
    c = simple("stalled_stream_sink", seed, queues=(0, 1), sink_stall=60, sink_hold=400)
    c.table(0, gen=1, fmt="FP32", dim=256, rows=64)
    c.activate(0, 1)
    c.submit(0, 0, c.random_bags(64, 24, 0, 6), stream=True)
    c.submit(1, 0, c.random_bags(64, 24, 0, 6), stream=True, out="BF16")
    c.submit(1, 0, c.random_bags(64, 8, 0, 6))
    c.wait()
    c.end()
    return c


@case
def row_formats(seed):
    c = simple("row_formats", seed)
    for t, (fmt, dim) in enumerate([("FP32", 20), ("BF16", 36), ("FP16", 44), ("FP8", 52),
                                    ("INT8", 68), ("INT4", 100)]):
        c.table(t, gen=1, fmt=fmt, dim=dim, rows=64)
        c.activate(t, 1)
        c.submit(0, t, c.random_bags(64, 10, 0, 6), pool=("SUM", "MEAN", "WSUM", "MAX")[t % 4])
    c.wait()
    c.end()
    return c


@case
def random_mix(seed):
    c = simple("random_mix", seed, queues=(0, 1, 2, 3), r_interleave=1)
    tables = []
    for t, (fmt, dim) in enumerate([("FP32", 16), ("BF16", 128), ("FP32", 100)]):
        tables.append(c.table(t, gen=1, fmt=fmt, dim=dim, rows=300, offset=4 * c.rng.randrange(16)))
        c.activate(t, 1)
    c.row_error(tables[0], 17, ref.RESP_SLVERR)
    for n in range(12):
        q = c.rng.randrange(4)
        t = c.rng.randrange(3)
        c.submit(q, t, c.random_bags(300, c.rng.randint(1, 30), 0, 20),
                 pool=c.rng.choice(["SUM", "MEAN", "WSUM", "MAX"]),
                 order=c.rng.choice(["STRICT", "RELAXED"]), out=c.rng.choice(["FP32", "BF16"]),
                 oob=c.rng.choice(["ERROR", "SKIP", "CLAMP"]), stream=c.rng.random() < 0.3)
    c.wait()
    c.end()
    return c


@case
def measure_bf16_throughput(seed):
    c = simple("measure_bf16_throughput", seed, queues=(0, 1, 2, 3), ar_log=0, rd_fixed=1, rd_fixed_lat=200,
               aw_stall=0, w_stall=0, b_gap=0, b_lat_min=2, b_lat_max=2, timeout=2000000)
    rows = 1 << 20
    t = c.table(0, gen=1, fmt="BF16", dim=128, rows=rows, stride=256, data="func")
    c.activate(0, 1)
    c.line("meas_range", t.base, t.base + rows * 256)
    c.line("meas_start")
    for q in range(4):
        c.submit(q, 0, [[c.rng.randrange(rows) for _ in range(32)] for _ in range(192)])
    c.wait(limit=2000000)
    c.line("meas_stop")
    c.targets["row_beat_percent"] = (">=", 85.0)
    c.end()
    return c


@case
def measure_int8_reduction(seed):
    # The reduction capacity is 64 lanes of one FP32 element per cycle. The
    # rate is the elements of every looked-up row (indices times dimension)
    # over 64 times the cycles from the first row read to the last row beat.
    c = simple("measure_int8_reduction", seed, queues=(0, 1, 2, 3), ar_log=0, rd_fixed=1,
               rd_fixed_lat=200, aw_stall=0, w_stall=0, b_gap=0, b_lat_min=2, b_lat_max=2,
               timeout=2000000)
    rows = 1 << 20
    dim = 256
    t = c.table(0, gen=1, fmt="INT8", dim=dim, rows=rows, data="func")
    c.activate(0, 1)
    c.line("meas_range", t.base, t.base + rows * t.stride)
    c.line("meas_start")
    lookups = 0
    for q in range(4):
        bags = [[c.rng.randrange(rows) for _ in range(32)] for _ in range(128)]
        lookups += sum(len(bag) for bag in bags)
        c.submit(q, 0, bags)
    c.wait(limit=2000000)
    c.line("meas_stop")
    c.lane_elements = lookups * dim
    c.targets["reduction_percent"] = (">=", 90.0)
    c.end()
    return c


@case
def relaxed_error_bound(seed):
    # RELAXED sums in arrival order, with reads reordered across IDs, long
    # bags and elements over a wide range of magnitudes, so that the order
    # changes the rounding. The checker holds every element to
    # (n-1) * 2^-24 * sum |x_i| of the exact sum, computed with fractions.
    c = simple("relaxed_error_bound", seed, r_interleave=1, rd_lat_min=2, rd_lat_max=200)
    dim = 64
    rows = 96
    t = c.table(0, gen=1, fmt="FP32", dim=dim, rows=rows)
    c.activate(0, 1)
    for r in range(rows):
        elements = [(c.rng.getrandbits(1) << 31) | (c.rng.randint(100, 150) << 23) | c.rng.getrandbits(23)
                    for _ in range(dim)]
        c.write_row(t, r, fp32_row(elements))
    for pool in ("SUM", "WSUM", "SUM"):
        c.submit(0, 0, c.random_bags(rows, 12, 2, 48), pool=pool, order="RELAXED")
    c.wait()
    c.end()
    return c


@case
def measure_activation_stall(seed):
    # The same load runs three times, each from a reset: as a control, with
    # generation 1 placed where generation 2 will be, and with the ACTIVATE.
    # Register accesses have no random delays, so the three runs see the same
    # script timing and differ only in what each changes.
    queues = (0, 1, 2, 3)
    c = simple("measure_activation_stall", seed, queues=queues, ar_log=0, rd_fixed=1,
               rd_fixed_lat=200, aw_stall=0, w_stall=0, b_gap=0, b_lat_min=2, b_lat_max=2,
               timeout=2000000, axil_quick=1)
    rings = {q: (c.queues[q]["sq"], c.queues[q]["cq"]) for q in queues}
    rows = 1 << 20
    quarter = rows // len(queues)
    old = c.table(0, gen=1, fmt="BF16", dim=128, rows=rows, stride=256, data="func", define=False)

    # Generation 2 sits 4 GB above generation 1, a distance at which the read
    # timing was found not to change. The moved run checks this every time.
    c.next_address = old.base + (1 << 32)
    new = c.table(0, gen=2, fmt="BF16", dim=128, rows=rows, stride=256, data="func", define=False)
    assert new.base == old.base + (1 << 32)
    moved = ref.Table(base=new.base, rows=rows, dim=128, fmt=old.fmt, stride=256, gen=1, cache=0)

    # Each queue draws from its own quarter of the rows, so that a row read's
    # address names both its queue and its generation
    regions = {}
    for q in queues:
        low = q * quarter
        regions[q] = tuple(c.log_reads(t.row_address(low), t.row_address(low + quarter))
                           for t in (old, new))
    bags = {q: [[[q * quarter + c.rng.randrange(quarter) for _ in range(32)] for _ in range(4)]
                for _ in range(14)] for q in queues}

    # Later runs read the control's arrays and write their results 64 GB apart
    first = []
    runs = []

    def run(name, table, activate):
        if first:
            c.reset()
            for q in queues:
                c.queue(q, at=rings[q])
        c.define(0, table)
        c.activate(0, 1)
        c.define(0, new)
        c.mark(name + "_start")
        records = []

        def load(jobs):
            for k in jobs:
                for q in queues:
                    override = None
                    if first:
                        job = first[len(records)].job
                        shift = len(runs) * (1 << 36)
                        override = {"idx_base": job.idx_base, "off_base": job.off_base,
                                    "out_base": job.out_base + shift,
                                    "err_base": job.err_base + shift}
                    records.append(c.submit(q, 0, bags[q][k], override=override))

        # A backlog in every ring, so that admissions go on across the activation
        load(range(10))
        c.delay(7000)
        c.activate_between_heads(0, 2, queues, control=None if activate else name + "_switch")
        load(range(10, 14))
        c.wait(limit=2000000)
        runs.append(name)
        return records

    first.extend(run("control", old, False))
    run("moved", moved, False)
    run("measured", old, True)
    c.stall = {"window": 4000, "regions": regions, "runs": ("control", "moved", "measured")}
    c.targets["activation_stall"] = ("<=", 64)
    c.end()
    return c


@case
def wrr_weights_order(seed):
    queues = (0, 1, 2, 3)
    c = simple("wrr_weights_order", seed, queues=queues, rd_lat_min=20, rd_lat_max=60)
    c.table(0, gen=1, fmt="BF16", dim=64, rows=4096, data="func")
    c.activate(0, 1)
    for q in queues:
        c.weight(q, 1 << q)
    bags = [[c.rng.randrange(4096) for _ in range(4)] for _ in range(240)]
    jobs = [c.submit(q, 0, bags) for q in queues]
    # Heavier queues start more bags per round, so they finish first
    for q in (1, 2, 3):
        c.before.append(("record", jobs[q].job.tag, jobs[q - 1].job.tag))
    c.wait()
    c.end()
    return c


@case
def fence_waits_for_completion(seed):
    c = simple("fence_waits_for_completion", seed, rd_lat_min=50, rd_lat_max=150)
    c.table(0, gen=1, fmt="FP32", dim=32, rows=256)
    c.activate(0, 1)
    first = c.submit(0, 0, c.random_bags(256, 60, 4, 12))
    fenced = c.submit(0, 0, c.random_bags(256, 4, 1, 4), fence=True)
    log = c.log_reads(fenced.job.off_base, fenced.job.off_base + 64)
    c.before.append(("reads", first.job.tag, log))
    c.wait()
    c.end()
    return c
