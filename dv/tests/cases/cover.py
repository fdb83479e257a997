"""Cases aimed at engine states: lane states at an abort, busy update slots, cache outcomes."""

import copy
import struct

from lg_case import Case
import lg_ref as ref
from update import flatten, versions

CASES = {}

PAGE = 4096
TABLE_FORMATS = ("FP32", "BF16", "FP16", "FP8", "INT8", "INT4")
POOLS = ("SUM", "MEAN", "WSUM", "MAX")


def case(function):
    CASES[function.__name__] = function
    return function


def f32(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def words(values, width):
    return b"".join(v.to_bytes(width, "little") for v in values)


# Abort against lane states

@case
def abort_each_lane_state(seed):
    # Queue 1 is aborted four times beside queue 0's traffic, each time with
    # its lanes held somewhere else: on index beats, on row reads, ended early
    # by an OOB record with rows still out, and finished with the write port
    # stalled. Latencies stay below 400 cycles, because an abort waits for
    # every late read of its queue and must still end within 1,000 cycles.
    c = Case("abort_each_lane_state", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=60)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=64, rows=512)
    c.activate(0, 1)
    slow = c.table(1, gen=1, fmt="BF16", dim=128, rows=256)
    c.activate(1, 1)
    c.line("lat_range", slow.base - slow.base % 64, slow.row_address(256) + 64, 300, 380)

    def background(tables=(0, 1)):
        if 0 in tables:
            c.submit(0, 0, c.random_bags(512, 24, 4, 12))
        if 1 in tables:
            c.submit(0, 1, c.random_bags(256, 12, 2, 6))

    # Index beats slow, so framed lanes wait for their indices
    background()
    bags = c.random_bags(512, 24, 20, 32)
    size = 4 * sum(len(b) for b in bags)
    c.skip_to(PAGE)
    c.line("lat_range", c.next_address, c.next_address + (size + 63) // 64 * 64, 300, 380)
    victim = c.submit(1, 0, bags)
    victim.may_abort = True
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + size, 100000)
    c.delay(40)
    c.abort(1)
    c.line("lg_queue_resume", 1)

    # Rows slow, so STRICT lanes hold landed rows behind unlanded ones. Only
    # the victim reads the slow table here, so its row reads mark its lanes.
    c.wait()
    background(tables=(0,))
    victim = c.submit(1, 1, c.random_bags(256, 24, 6, 12))
    victim.may_abort = True
    c.line("wait_ar", slow.base, slow.row_address(256), 100000)
    c.delay(150)
    c.abort(1)
    c.line("lg_queue_resume", 1)

    # Early OOB ends with rows still in flight
    c.wait()
    background(tables=(0,))
    bags = []
    for _ in range(24):
        bag = [c.rng.randrange(256) for _ in range(16)]
        bag[c.rng.randrange(3, 10)] = 256 + c.rng.randrange(50)
        bags.append(bag)
    victim = c.submit(1, 1, bags, oob="ERROR", order="RELAXED")
    victim.may_abort = True
    c.line("wait_ar", slow.base, slow.row_address(256), 100000)
    c.delay(150)
    c.abort(1)
    c.line("lg_queue_resume", 1)

    # Finished bags that cannot leave while the write port refuses AW
    c.wait()
    c.cfg(aw_stall=100)
    victim = c.submit(1, 0, c.random_bags(512, 40, 1, 3), pool="MEAN")
    victim.may_abort = True
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 64, 100000)
    c.delay(600)
    c.abort_start(1)
    c.delay(60)
    c.cfg(aw_stall=10)
    c.abort_wait(1)
    c.line("lg_queue_resume", 1)

    # Both queues run new work after the last RESUME
    for q in (0, 1):
        c.submit(q, q, c.random_bags(512 if q == 0 else 256, 16, 1, 8))
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.refcounts_zero(1)
    c.end()
    return c


@case
def abort_stopped_and_freed_lanes(seed):
    # Two lane states that only last while a lane waits after its bag has
    # stopped. In the first rounds the first bag of queue 1 ends on an OOB
    # index at position 1. Its first index block comes back fast and the
    # next one, read at the same time, takes 500 to 560 cycles, so the lane
    # stays busy long after its error record is taken. In the last rounds
    # every other bag reads a row that returns SLVERR, which stops its lane,
    # and the write port is slowed, so the stopped lanes wait for the output
    # engine to take their records. Queue 1 is aborted in every round.
    c = Case("abort_stopped_and_freed_lanes", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=60)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=64, rows=512)
    c.activate(0, 1)
    wide = c.table(1, gen=1, fmt="FP32", dim=512, rows=256)
    c.activate(1, 1)
    for row in range(200, 208):
        c.row_error(wide, row, ref.RESP_SLVERR)

    # Slow second index block behind an early OOB end
    block = 256
    length = 320
    for delay in (200, 300, 400):
        bags = []
        for _ in range(16):
            bag = [c.rng.randrange(512) for _ in range(length)]
            bag[1] = 512 + c.rng.randrange(100)
            bags.append(bag)
        c.skip_to(PAGE)
        first = c.next_address
        for i in range(len(bags)):
            start = first + 4 * length * i
            c.line("lat_range", start, start + block, 20, 40)
        c.line("lat_range", first, first + 4 * length * len(bags), 500, 560)
        victim = c.submit(1, 0, bags, oob="ERROR", order="RELAXED")
        victim.may_abort = True
        c.line("wait_ar", first, first + block, 100000)
        c.delay(delay)
        c.abort(1)
        c.line("lg_queue_resume", 1)
        c.wait()

    # Lanes stopped by a row error, records queued behind a slow write port.
    # AW is refused outright in even rounds, so the first record the output
    # engine picks holds it, and WREADY is held off in 70 % of cycles in odd
    # rounds, so every 2 KB result takes about a hundred cycles.
    for number in range(4):
        knob = ("aw_stall", "w_stall")[number % 2]
        c.submit(0, 0, c.random_bags(512, 16, 4, 12))
        bags = []
        for i in range(24):
            bag = [c.rng.randrange(200)]
            if i % 2:
                bag.append(200 + c.rng.randrange(8))
            bags.append(bag)
        c.cfg(**{knob: (100, 70)[number % 2]})
        victim = c.submit(1, 1, bags, order=("STRICT", "RELAXED")[number // 2])
        victim.may_abort = True
        c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 64, 100000)
        c.delay(300)
        c.abort_start(1)
        c.delay(40)
        c.cfg(**{knob: 0})
        c.abort_wait(1)
        c.line("lg_queue_resume", 1)
        c.wait()

    # Both queues run new work after the last RESUME
    for q in (0, 1):
        c.submit(q, 0, c.random_bags(512, 8, 1, 6))
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.refcounts_zero(1)
    c.end()
    return c


@case
def abort_stream_buffer_full(seed):
    # The sink stalls for good while queue 0's 16-beat packets fill the
    # stream buffer, so queue 1's finished stream bags cannot start to leave.
    # Queue 1 is aborted with the sink still stalled and must end within
    # 1,000 cycles, with ABORTED records for the bags that never left.
    c = Case("abort_stream_buffer_full", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=80, sink_stall=100)
    c.standard_start(queues=(0, 1, 2))
    c.table(0, gen=1, fmt="FP32", dim=256, rows=64)
    c.activate(0, 1)
    c.submit(0, 0, c.random_bags(64, 24, 1, 3), stream=True)
    victim = c.submit(1, 0, c.random_bags(64, 24, 1, 3), stream=True, out="BF16")
    victim.may_abort = True
    c.submit(2, 0, c.random_bags(64, 16, 1, 3))
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 64, 100000)
    c.delay(1500)
    c.abort(1)
    c.cfg(sink_stall=20)
    c.line("lg_queue_resume", 1)
    c.submit(1, 0, c.random_bags(64, 8, 1, 3), stream=True)
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


# Update slots and write hazards

@case
def update_eight_slots_busy(seed):
    # 48 distinct rows at a fixed 400-cycle latency. The testbench counts the
    # index positions with a gradient or row read outstanding, and the count
    # must reach the eight update slots. It rises by one read at a time, so
    # every count from two to eight is passed on the way.
    c = Case("update_eight_slots_busy", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=400)
    c.standard_start()
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=64, stride=256)
    c.activate(0, 1)
    count = 48
    grads = c.alloc(4 * t.dim * count, PAGE)
    c.line("busy_range", grads, grads + 4 * t.dim * count, 4 * t.dim, 0)
    c.line("busy_range", t.row_address(8), t.row_address(8 + count), t.stride, 0)
    c.line("busy_start")
    c.submit_update(0, 0, list(range(8, 8 + count)), grad_base=grads)
    c.wait()
    c.line("busy_stop")
    c.targets["busy_positions"] = (">=", 8)
    c.end()
    return c


@case
def gather_meets_update_write(seed):
    # For an FP32 table with the cache on and a BF16 one, an UPDATE's row
    # reads take about 500 cycles, and gathers from two queues are submitted
    # once the first row read is out, so their lookups find the row held for
    # the update's write. Each bag holds one updated row and must see it before
    # or after one of the writes. Gathers submitted after the update's
    # completion must see every write.
    c = Case("gather_meets_update_write", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=80)
    c.standard_start(queues=(0, 1, 2))
    for t, (fmt, dim, cache, opt) in enumerate([("FP32", 36, 1, "ROWWISE_ADAGRAD"),
                                                ("BF16", 128, 0, "SGD")]):
        table = c.table(t, gen=1, fmt=fmt, dim=dim, rows=32, cache=cache)
        c.activate(t, 1)
        # Warm the cache, so the held row is also a cached one
        c.submit(0, t, [list(range(i, i + 8)) for i in range(0, 32, 8)])
        c.wait()
        hot = [3, 17]
        low = table.row_address(hot[0]) - table.row_address(hot[0]) % 64
        c.line("lat_range", low, table.row_address(hot[0]) + table.row_bytes, 450, 550)
        low = table.row_address(hot[1]) - table.row_address(hot[1]) % 64
        c.line("lat_range", low, table.row_address(hot[1]) + table.row_bytes, 450, 550)
        update = c.submit_update(2, t, [hot[0], hot[1], hot[0]], opt=opt)
        first = table.row_address(hot[0]) - table.row_address(hot[0]) % 64
        c.line("wait_ar", first, first + 64, 100000)
        others = [r for r in range(32) if r not in hot]
        gathers = []
        for q in (0, 1):
            bags = [[c.rng.choice(hot)] + c.rng.sample(others, 2) for _ in range(10)]
            gathers.append(c.submit(q, t, bags, pool=POOLS[(t + q) % 4],
                                    order="RELAXED" if q else "STRICT"))
        images, after = versions(c, [update])
        for record in gathers:
            record.alt_mems = images
        c.wait()
        final = flatten(after)
        c.submit(0, t, [[hot[0]], [hot[1]], hot + others[:4]]).mem = final
        c.wait()
    c.end()
    return c


# Cache outcomes

@case
def cache_each_outcome(seed):
    # One cached table of eight-beat rows goes through every lookup outcome.
    # Rows 0 to 63 miss and fill, and a second pass hits on some of them
    # (the others find the copy backlog full and are read again). Hot bags of
    # those rows from three queues at low latency queue more hits than the
    # copy backlog takes, so some are fetched without a fill. Rows 64 to 95
    # then miss with their reads held for about 800 cycles, the host
    # rewrites them, and an INVALIDATE runs while those fills are pending.
    # The memory gives each burst the data it held at AR, so a fill that
    # survived the sweep would leave an old row in the cache. Lookups right
    # after the INVALIDATE can find the row's way still fill-pending, and
    # every lookup after it must see the new rows.
    c = Case("cache_each_outcome", seed)
    c.cfg(rd_lat_min=4, rd_lat_max=16, ar_stall=0, r_gap=0, rd_early=1)
    c.standard_start(queues=(0, 1, 2))
    rows = 256
    t = c.table(0, gen=1, fmt="FP32", dim=128, rows=rows, stride=512, cache=1)
    c.activate(0, 1)
    plain = ref.Table(**dict(vars(t), cache=0))
    c.define(1, plain)
    c.activate(1, 1)

    # Miss with fill, then hits
    c.mark("cold_start")
    first = c.submit(0, 0, [list(range(i, i + 8)) for i in range(0, 64, 8)])
    c.wait()
    c.mark("cold_stop")
    again = c.submit(0, 0, [list(range(i, i + 8)) for i in range(0, 64, 8)])
    c.wait()
    c.mark("warm_stop")
    c.identical.append((first, again))
    span = (t.base, t.base + rows * t.stride)
    c.read_counts["cold_row_reads"] = span + ("cold_start", "cold_stop")
    c.read_counts["warm_row_reads"] = span + ("cold_stop", "warm_stop")

    # Hits past the copy backlog
    hot_bags = [[c.rng.randrange(64) for _ in range(24)] for _ in range(12)]
    hot = [c.submit(q, 0, hot_bags) for q in (0, 1, 2)]
    reference = c.submit(0, 1, hot_bags)
    c.wait()
    for record in hot:
        c.identical.append((reference, record))

    # Fills dropped by an INVALIDATE sweep
    inside = list(range(64, 96))
    outside = list(range(128, rows))
    c.line("lat_range", t.row_address(64), t.row_address(96), 700, 900)
    running = c.submit(0, 0, [[r] + c.rng.sample(outside, 2) for r in inside])
    c.line("wait_ar", t.row_address(64), t.row_address(96), 100000)
    c.delay(100)
    new = copy.deepcopy(c.mem)
    for r in inside:
        c.host_write(new, t.row_address(r), c.random_row(t.fmt, t.dim))
    c.invalidate(0, 64, 32)
    running.alt_mems = [new]
    # Looked up while the dropped fills are still pending
    during = c.submit(1, 0, [[r] + c.rng.sample(outside, 2) for r in inside])
    during.mem = new
    c.wait()

    # Every row from memory once more, twice, so a stale line would show
    for q in (0, 1):
        c.submit(q, 0, [inside[i:i + 8] for i in range(0, 32, 8)]).mem = new
        c.wait()
    c.end()
    return c


# Table generations under load

@case
def activate_under_load(seed):
    # Four queues gather from table 0 while generation 2 goes live, with
    # another format, dimension and base. Jobs admitted before the change run
    # to their end on generation 1, whose slot then retires. Generation 3 is
    # defined into that slot and activated under load in turn.
    c = Case("activate_under_load", seed)
    c.cfg(rd_lat_min=80, rd_lat_max=250)
    queues = (0, 1, 2, 3)
    c.standard_start(queues=queues)
    rows = 512
    gen1 = c.table(0, gen=1, fmt="FP32", dim=64, rows=rows, cache=1)
    c.activate(0, 1)
    gen2 = c.table(0, gen=2, fmt="BF16", dim=128, rows=rows)
    stride = 512

    def load(count):
        return [c.submit(q, 0, c.random_bags(rows, count, 2, 10), out_stride=stride,
                         pool=POOLS[q]) for q in queues]

    early = load(16)
    load(12)
    c.line("wait_ar", early[0].job.idx_base, early[0].job.idx_base + 64, 100000)
    c.line("wait_ar", gen1.base, gen1.row_address(rows), 100000)
    c.line("write", 0x0020, 0xFFFFFFFF)
    c.activate(0, 2)
    early[0].candidates = [(1, gen1)]
    load(8)
    # The old slot retires when its last job completes
    c.line("poll", 0x0020, 1, 1, 400000)
    c.line("write", 0x0020, 1)
    c.table(0, gen=3, fmt="INT8", dim=100, rows=rows, cache=1)
    late = load(16)
    c.line("wait_ar", late[0].job.idx_base, late[0].job.idx_base + 64, 100000)
    c.activate(0, 3)
    late[0].candidates = [(0, gen2)]
    load(8)
    c.wait()
    c.line("poll", 0x0020, 1, 1, 20000)
    c.refcounts_zero(0)
    c.end()
    return c


# Bounds modes, formats and pools

@case
def oob_modes_every_pool(seed):
    # Out-of-range indices at the start, middle and end of bags, negative
    # ones and the pad, under each bounds mode and pool mode, STRICT and
    # RELAXED, to memory and to the stream. A table of 2^32 rows checks the
    # bound at the top of the 33-bit row count with 64-bit indices, where
    # 32-bit indices above 2^31 - 1 are negative.
    c = Case("oob_modes_every_pool", seed)
    c.cfg(sink_stall=20)
    c.standard_start(queues=(0, 1))
    rows = 40
    c.table(0, gen=1, fmt="FP32", dim=12, rows=rows)
    c.activate(0, 1)
    bags = [[rows, 1, 2], [3, rows + 5, 4], [5, 6, -3], [-1, 7, -1], [rows - 1, 0, 1 << 20],
            [-(1 << 31), 8], [9, 10, 11, 12, rows, 13], [rows, -2], [14, 15, 16]]
    for n, oob in enumerate(("ERROR", "SKIP", "CLAMP")):
        for m, pool in enumerate(POOLS):
            order = ("STRICT", "RELAXED")[(n + m) % 2]
            c.submit((n + m) % 2, 0, bags, oob=oob, pool=pool, order=order,
                     stream=(n + m) % 3 == 0, out=("FP32", "BF16")[m % 2])

    big = 1 << 32
    c.table(1, gen=1, fmt="BF16", dim=4, rows=big, stride=8, data="func")
    c.activate(1, 1)
    wide = [[big - 1, big], [0, big + 1, big - 2], [1 << 40, -9], [-5, big - 1], [-2, 0]]
    narrow = [[0x7FFFFFFF, 0], [-(1 << 31), 5], [-1, 0x7FFFFFFE]]
    for oob in ("ERROR", "SKIP", "CLAMP"):
        c.submit(0, 1, wide, oob=oob, idx64=True, pad=-5)
        c.submit(1, 1, narrow, oob=oob, pool="MAX", pad=-1)
    c.wait()
    c.end()
    return c


def special_row(fmt, dim):
    """A row of the format's NaN, infinity, signed zero, subnormal and extreme codes."""
    if fmt == "FP32":
        codes = [0x7FC00001, 0xFF800000, 0x80000000, 0x00000001, 0x7F7FFFFF, f32(1.5)]
        return words([codes[i % len(codes)] for i in range(dim)], 4)
    if fmt == "BF16":
        codes = [0x7F81, 0xFF80, 0x8000, 0x0001, 0x7F7F, 0x3FC0]
        return words([codes[i % len(codes)] for i in range(dim)], 2)
    if fmt == "FP16":
        codes = [0x7E01, 0xFC00, 0x8000, 0x0001, 0x7BFF, 0x3E00]
        return words([codes[i % len(codes)] for i in range(dim)], 2)
    if fmt == "FP8":
        codes = [0x7F, 0xFF, 0x80, 0x01, 0x7E, 0xFE]
        return bytes(codes[i % len(codes)] for i in range(dim))
    head = words([f32(-0.75), f32(3.0)], 4)
    if fmt == "INT8":
        return head + bytes((0, 255, 1, 128)[i % 4] for i in range(dim))
    return head + bytes((0x0F, 0xF0, 0x00, 0xFF)[i % 4] for i in range(dim // 2))


@case
def formats_every_pool(seed):
    # Every row format under every pool mode, STRICT and RELAXED, with FP32
    # and BF16 output. Row 0 of each table holds the format's special codes,
    # so NaN, infinities and signed zeros pass through every pool. Dimensions
    # run from 4 to 264, so some rows take several groups of 64 lanes.
    c = Case("formats_every_pool", seed)
    c.standard_start(queues=(0, 1))
    dims = {"FP32": 4, "BF16": 132, "FP16": 64, "FP8": 264, "INT8": 200, "INT4": 68}
    rows = 48
    for t, fmt in enumerate(TABLE_FORMATS):
        table = c.table(t, gen=1, fmt=fmt, dim=dims[fmt], rows=rows)
        c.write_row(table, 0, special_row(fmt, dims[fmt]))
        c.activate(t, 1)
    for t, fmt in enumerate(TABLE_FORMATS):
        bags = c.random_bags(rows, 5, 1, 5) + [[0], [0, 5], [7, 0, 9], []]
        for m, pool in enumerate(POOLS):
            c.submit(m % 2, t, bags, pool=pool, order=("STRICT", "RELAXED")[(t + m) % 2],
                     out=("FP32", "BF16")[(t + m // 2) % 2])
    c.wait()
    c.end()
    return c


# Malformed bags and a full completion ring

@case
def malformed_bags(seed):
    # Offsets that go backwards, are negative, pass the job's index count or
    # give more than 65,535 indices, between good bags of the same jobs. The
    # long job's second bag is one index over the limit, so only that rule
    # applies, and the 64-bit job puts its bad offsets above bit 31.
    c = Case("malformed_bags", seed)
    c.standard_start()
    rows = 32
    c.table(0, gen=1, fmt="FP32", dim=16, rows=rows)
    c.activate(0, 1)
    indices = [c.rng.randrange(rows) for _ in range(40)]
    offsets = [0, 4, 2, 8, 8, -3, 12, 41, 16, 24, 90000, 30, 40]
    for pool, order in (("WSUM", "STRICT"), ("MAX", "RELAXED")):
        c.submit(0, 0, [indices], offsets=offsets, bag_count=len(offsets) - 1, pool=pool,
                 order=order)
    limit = 65535
    long_indices = [c.rng.randrange(rows) for _ in range(limit + 30)]
    offsets = [0, 5, limit + 6, limit + 30]
    c.submit(0, 0, [long_indices], offsets=offsets, bag_count=3, oob="ERROR")
    offsets = [0, 3, (1 << 32) + 3, 6, 10]
    c.submit(0, 0, [indices[:10]], offsets=offsets, bag_count=4, idx64=True, stream=True)
    c.wait()
    c.end()
    return c


@case
def completion_ring_full(seed):
    # A two-entry completion ring that the host leaves unread. Admission
    # needs a free entry, so exactly two jobs are admitted and complete, and
    # the rest wait in the submission ring until records are consumed.
    c = Case("completion_ring_full", seed)
    c.reset()
    c.queue(0, sq_log=3, cq_log=1)
    c.queue(1)
    c.table(0, gen=1, fmt="FP32", dim=32, rows=64)
    c.activate(0, 1)
    for _ in range(6):
        c.submit(0, 0, c.random_bags(64, 6, 1, 6))
    c.submit(1, 0, c.random_bags(64, 24, 1, 6))
    c.line("wait_cq", 1, 1, 100000)
    c.delay(1000)
    c.expect_read(0x1000 + 0x10, 2, mask=0xFFFF)
    c.expect_read(0x1000 + 0x20, 2, mask=0xFFFF)
    c.wait()
    c.end()
    return c


# Queue states

def queue_reg(q, offset):
    return 0x1000 + 0x40 * q + offset


@case
def abort_draining_and_error(seed):
    # Queue 1 is aborted while DRAINING and queue 2 while in ERROR, both with
    # admitted jobs still running beside queue 0's traffic. Queue 2 enters
    # ERROR on a failed read of its third descriptor, after its short first
    # job and while its long second job runs. RESUME then runs what each ring
    # still holds from SQ_HEAD.
    c = Case("abort_draining_and_error", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=300)
    c.standard_start(queues=(0, 1, 2))
    rows = 512
    c.table(0, gen=1, fmt="FP32", dim=64, rows=rows)
    c.activate(0, 1)
    c.submit(0, 0, c.random_bags(rows, 80, 4, 12))

    ring = c.queues[2]["sq"]
    c.error_range(ring + 2 * 128, ring + 3 * 128, ref.RESP_DECERR)
    c.submit(2, 0, c.random_bags(rows, 4, 1, 4)).may_abort = True
    c.submit(2, 0, c.random_bags(rows, 60, 8, 16)).may_abort = True
    for _ in range(2):
        c.submit(2, 0, c.random_bags(rows, 8, 1, 8))

    for _ in range(4):
        c.submit(1, 0, c.random_bags(rows, 40, 4, 16)).may_abort = True
    c.delay(1500)
    c.line("lg_queue_drain", 1)
    c.expect_read(queue_reg(1, 0x2C), 3, mask=7)
    c.abort(1)

    c.line("poll", queue_reg(2, 0x2C), 0xFF07, (1 << 8) | 4, 100000)
    c.delay(800)
    c.abort(2)
    c.line("clear_errors")
    for q in (1, 2):
        c.line("lg_queue_resume", q)
        c.expect_read(queue_reg(q, 0x2C), 1, mask=0xFF07)
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def drain_paused_then_new_ring(seed):
    # DRAIN from PAUSED gives back the staged bags and runs the admitted jobs
    # to the end, after which the queue is IDLE. RESUME runs the rest of the
    # ring. Once the queue is drained again, new ring registers clear the ring
    # indices and the queue runs from the new rings.
    c = Case("drain_paused_then_new_ring", seed)
    c.cfg(rd_lat_min=50, rd_lat_max=200)
    c.standard_start(queues=(0, 1))
    rows = 1024
    c.table(0, gen=1, fmt="BF16", dim=64, rows=rows, data="func")
    c.activate(0, 1)
    for _ in range(4):
        c.submit(0, 0, c.random_bags(rows, 30, 2, 12))
    c.submit(1, 0, c.random_bags(rows, 60, 2, 12))
    c.delay(300)
    c.line("lg_queue_pause", 0)
    c.expect_read(queue_reg(0, 0x2C), 2, mask=7)
    c.delay(400)
    c.line("lg_queue_drain", 0)
    c.line("poll", queue_reg(0, 0x2C), 0x67, 0, 200000)
    c.line("lg_queue_resume", 0)
    c.wait()

    c.line("lg_queue_drain", 0)
    c.line("poll", queue_reg(0, 0x2C), 0x67, 0, 20000)
    c.expect_read(queue_reg(0, 0x10), 4)
    c.expect_read(queue_reg(0, 0x0C), 4)
    c.queue(0, sq_log=2, cq_log=2)
    for offset in (0x0C, 0x10, 0x20, 0x24):
        c.expect_read(queue_reg(0, offset), 0)
    for _ in range(6):
        c.submit(0, 0, c.random_bags(rows, 6, 1, 6))
    c.wait()
    c.end()
    return c


# Invalidation ranges

@case
def invalidate_edge_ranges(seed):
    # INVALIDATE ranges that run past the last row, a range at the top of a
    # 2^32-row table, a count of zero and a table with no slot defined. Cached
    # rows in each range are rewritten by the host first, so a line the
    # command missed shows as an old row. The count of zero promises nothing,
    # so its rows are not read again.
    c = Case("invalidate_edge_ranges", seed)
    c.cfg(rd_lat_min=10, rd_lat_max=60)
    c.standard_start(queues=(0, 1))
    small = c.table(0, gen=1, fmt="FP32", dim=16, rows=64, stride=64, cache=1)
    c.activate(0, 1)
    top = 1 << 32
    big = c.table(1, gen=1, fmt="BF16", dim=32, rows=top, stride=64, data="func", cache=1)
    c.activate(1, 1)
    high = list(range(top - 8, top))
    for _ in range(2):
        c.submit(0, 0, [list(range(i, i + 8)) for i in range(0, 64, 8)])
        c.submit(1, 1, [list(range(8)), high], idx64=True)
        c.wait()

    new = copy.deepcopy(c.mem)
    for r in range(60, 64):
        c.host_write(new, small.row_address(r), c.random_row(small.fmt, small.dim))
    for r in [0, 1] + high[4:]:
        c.host_write(new, big.row_address(r), c.random_row(big.fmt, big.dim))
    c.invalidate(0, 60, top)
    c.invalidate(1, top - 16, 32)
    c.invalidate(1, 0, 0)
    c.invalidate(9, 0, 100)
    for q in (0, 1):
        c.submit(q, 0, [list(range(56, 64)), [63, 0, 60]]).mem = new
        c.submit(q, 1, [high, high[::-1], list(range(2, 8))], idx64=True).mem = new
        c.wait()
    c.end()
    return c


def same_set_rows(count, first=0, salt=5):
    """Rows whose low seven bits XOR the next seven give one value, so they share a cache set."""
    return [(h << 7) | (h ^ salt) for h in range(first, first + count)]


@case
def cache_fill_lands_in_sweep(seed):
    # A running job misses on rows 64 to 191 at 60 to 150 cycles of latency,
    # so fills land all the time. The host rewrites those rows and runs an
    # INVALIDATE over them in mid-job, so fills land while the sweep runs.
    # A fill read before the rewrite carries the old row (the memory takes
    # data at AR) and must not stay in the cache.
    c = Case("cache_fill_lands_in_sweep", seed)
    c.cfg(rd_lat_min=60, rd_lat_max=150, rd_early=1)
    c.standard_start(queues=(0, 1))
    rows = 512
    t = c.table(0, gen=1, fmt="FP32", dim=128, rows=rows, stride=512, cache=1)
    c.activate(0, 1)
    inside = list(range(64, 192))
    outside = list(range(256, rows))
    running = c.submit(0, 0, [[r] + c.rng.sample(outside, 2) for r in inside])
    c.line("wait_ar", t.row_address(64), t.row_address(192), 100000)
    c.delay(300)
    new = copy.deepcopy(c.mem)
    for r in inside:
        c.host_write(new, t.row_address(r), c.random_row(t.fmt, t.dim))
    c.invalidate(0, 64, 128)
    running.alt_mems = [new]
    for q in (1, 0):
        c.submit(q, 0, [inside[i:i + 8] for i in range(0, 128, 8)]).mem = new
        c.wait()
    c.end()
    return c


@case
def cache_fills_meet_update_invalidations(seed):
    # Every row here maps to one cache set. Three queues miss on 64 of them,
    # so fills land in that set every few cycles, while an UPDATE of 16 other
    # rows of the set invalidates it once per row. The gathers never read an
    # updated row, so every result comes from the initial image.
    c = Case("cache_fills_meet_update_invalidations", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=80)
    c.standard_start(queues=(0, 1, 2, 3))
    c.table(0, gen=1, fmt="BF16", dim=32, rows=1 << 14, stride=64, data="func", cache=1)
    c.activate(0, 1)
    gathered = same_set_rows(64)
    updated = same_set_rows(16, first=64)
    c.submit_update(3, 0, updated, lr=0x3C23D70A)
    for q in (0, 1, 2):
        c.submit(q, 0, [c.rng.sample(gathered, 8) for _ in range(16)],
                 order=("STRICT", "RELAXED")[q % 2])
    c.wait()
    c.end()
    return c


@case
def cache_sweeps_under_fill_load(seed):
    # Three queues miss on one-beat rows of a cached table at a few cycles of
    # latency, so a fill's validate record leaves its queue in most cycles.
    # Meanwhile the host invalidates a second cached table 32 times. Every
    # sweep drops the fills still queued, and the start of a sweep can meet a
    # record on its way out. Memory never changes, so every result must
    # equal the model's.
    c = Case("cache_sweeps_under_fill_load", seed)
    c.cfg(rd_lat_min=6, rd_lat_max=20, ar_stall=0, r_gap=0)
    c.standard_start(queues=(0, 1, 2))
    rows = 4096
    c.table(0, gen=1, fmt="FP32", dim=16, rows=rows, cache=1)
    c.activate(0, 1)
    c.table(1, gen=1, fmt="FP32", dim=16, rows=64, cache=1)
    c.activate(1, 1)
    for q in (0, 1, 2):
        c.submit(q, 0, c.random_bags(rows, 48, 24, 40), order=("STRICT", "RELAXED")[q % 2])
    c.delay(400)
    for _ in range(32):
        c.delay(c.rng.randrange(20, 120))
        c.invalidate(1, 0, 64)
    c.wait()
    c.end()
    return c
