"""Row cache cases: the cache must never change a result."""

import copy

from lg_case import Case
import lg_ref as ref

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


def twin(c, t, table, cache):
    """Define table t over the same rows as another table, with its own cache bit."""
    other = ref.Table(**dict(vars(table), cache=cache))
    c.define(t, other)
    c.activate(t, other.gen)
    return other


def simple_start(name, seed, ar_log):
    """Four queues with the memory at a fixed 200-cycle read latency, as the targets are measured."""
    c = Case(name, seed)
    c.cfg(ar_log=ar_log, rd_fixed=1, rd_fixed_lat=200, aw_stall=0, w_stall=0, b_gap=0,
          b_lat_min=2, b_lat_max=2, timeout=2000000)
    c.standard_start(queues=(0, 1, 2, 3))
    return c


def skewed_bags(c, rows, count, size, hot=64, share=0.8):
    """Bags whose indices come from a few hot rows most of the time."""
    return [[c.rng.randrange(hot) if c.rng.random() < share else c.rng.randrange(rows)
             for _ in range(size)] for _ in range(count)]


@case
def cache_skewed_hits(seed):
    # The same bags three times: on a table with the cache off, then twice on
    # a table over the same rows with the cache on (cold, then warm).
    #
    # Row reads are AR bursts into the table's rows between two marks, and
    # every row is one aligned 256-byte burst. The hit figure is
    # 100 * (1 - row reads / counted lookups), where counted lookups are the
    # bags' indices (no pad, every index in bounds). The cache-off figure is
    # the same ratio without the cache, which is what tracker merges alone give.
    c = Case("cache_skewed_hits", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200, ar_log=1, timeout=1000000)
    c.standard_start(queues=(0, 1))
    rows = 4096
    cached = c.table(0, gen=1, fmt="FP32", dim=64, rows=rows, stride=256, data="func", cache=1)
    c.activate(0, 1)
    plain = twin(c, 1, cached, cache=0)
    bags = skewed_bags(c, rows, 96, 16)
    lookups = sum(len(b) for b in bags)
    span = (cached.base, cached.base + rows * cached.stride)

    runs = []
    for name, t in (("off", 1), ("cold", 0), ("warm", 0)):
        c.mark(name + "_start")
        # Two queues share the bags, so lookups of one row meet across queues
        runs.append([c.submit(0, t, bags[:48]), c.submit(1, t, bags[48:])])
        c.wait()
        c.mark(name + "_stop")
        c.read_counts["row_reads_" + name] = span + (name + "_start", name + "_stop")
    c.hit_rates["cache_off_read_saving_percent"] = ("row_reads_off", lookups)
    c.hit_rates["cache_cold_hit_percent"] = ("row_reads_cold", lookups)
    c.hit_rates["cache_warm_hit_percent"] = ("row_reads_warm", lookups)
    for run in runs[1:]:
        for first, second in zip(runs[0], run):
            c.identical.append((first, second))
    c.end()
    return c


@case
def cache_set_conflict_burst(seed):
    # Hits with their copies still queued, then misses that need a victim in
    # the same set. The set is a hash of the key that the testbench does not
    # know, so we use many rows: the warm-up fills the cache with 512 rows,
    # each burst bag repeats one hot row and then reads warm rows (hits in
    # every set the hash uses), and the cold rows that follow are 512 distinct
    # misses over 128 sets, so by pigeonhole some set gets at least four misses
    # while hit copies are queued (it takes only 385). Rows are 512 bytes
    # (eight beats) and memory answers in a few cycles, so a fill lands while
    # copies ahead of it still wait.
    c = Case("cache_set_conflict_burst", seed)
    c.cfg(rd_lat_min=2, rd_lat_max=8, ar_stall=0, r_gap=0)
    c.standard_start(queues=(0, 1))
    rows = 2048
    c.table(0, gen=1, fmt="FP32", dim=128, rows=rows, stride=512, data="func", cache=1)
    c.activate(0, 1)
    warm = list(range(512))
    c.submit(0, 0, [warm[i:i + 16] for i in range(0, 512, 16)])
    c.wait()

    cold = list(range(1024, 2048))
    c.rng.shuffle(cold)
    # Row reads over lookups of the burst, so merges in the tracker count as saved reads too
    c.mark("burst_start")
    for q in (0, 1):
        bags = []
        for b in range(32):
            hot = c.rng.randrange(512)
            hits = [c.rng.randrange(512) for _ in range(8)]
            misses = [cold.pop() for _ in range(8)]
            bags.append([hot] * 24 + hits + misses)
        c.submit(q, 0, bags)
    c.wait()
    c.mark("burst_stop")
    table = c.slots[0][c.live[0]]
    c.read_counts["burst_row_reads"] = (table.base, table.base + rows * table.stride,
                                        "burst_start", "burst_stop")
    c.hit_rates["burst_hit_percent"] = ("burst_row_reads", 2 * 32 * 40)
    # Everything once more, now that victims have been replaced
    c.submit(0, 0, [c.rng.sample(range(rows), 16) for _ in range(32)])
    c.wait()
    c.end()
    return c


@case
def cache_invalidate_in_flight(seed):
    # Rows 128 to 383 are cached in part and read by a running job when the
    # host rewrites them and invalidates the range. The memory model takes a
    # burst's data at AR, so fills that started before the rewrite carry the
    # old rows and may land after the invalidate is done. The running job may
    # see either version; a job submitted after the done status must see the
    # new rows only.
    c = Case("cache_invalidate_in_flight", seed)
    c.cfg(rd_lat_min=200, rd_lat_max=500, rd_early=1)
    c.standard_start(queues=(0, 1))
    rows = 512
    t = c.table(0, gen=1, fmt="FP32", dim=32, rows=rows, cache=1)
    c.activate(0, 1)
    first, count = 128, 256
    inside = list(range(first, first + count))
    outside = [r for r in range(rows) if r not in inside]
    c.submit(0, 0, [list(range(i, i + 8)) for i in range(0, 256, 8)])
    c.wait()

    # One row of the range per bag, so a bag is wholly old or wholly new
    running = c.submit(0, 0, [[c.rng.choice(inside)] + c.rng.sample(outside, 3)
                              for _ in range(160)])
    c.line("wait_ar", t.row_address(256), t.row_address(first + count), 100000)
    new = copy.deepcopy(c.mem)
    for r in inside:
        c.host_write(new, t.row_address(r), c.random_row(t.fmt, t.dim))
    c.invalidate(0, first, count)
    running.alt_mems = [new]
    after = c.submit(1, 0, [[c.rng.choice(inside) for _ in range(4)] for _ in range(64)])
    after.mem = new
    c.wait()
    last = c.submit(0, 0, [inside[i:i + 8] for i in range(0, count, 8)])
    last.mem = new
    c.wait()
    c.end()
    return c


@case
def cache_define_cached_slot(seed):
    # Slot 1 holds generation 1 and its rows are cached. Generation 2 goes
    # live in slot 0, the host rewrites generation 1's rows, and generation 3
    # is defined into slot 1 over the same base while a slot 0 job runs.
    # Cached lines of slot 1 carry the tags generation 3 will look up, so the
    # define must drop them.
    c = Case("cache_define_cached_slot", seed)
    c.cfg(rd_lat_min=50, rd_lat_max=200)
    c.standard_start(queues=(0, 1))
    rows = 256
    gen1 = c.table(0, gen=1, fmt="BF16", dim=64, rows=rows, cache=1)
    c.activate(0, 1)
    everything = [list(range(i, i + 8)) for i in range(0, rows, 8)]
    c.submit(0, 0, everything)
    c.wait()

    c.table(0, gen=2, fmt="BF16", dim=64, rows=rows, cache=1)
    c.activate(0, 2)
    c.submit(0, 0, everything)
    c.wait()

    new = copy.deepcopy(c.mem)
    for r in range(rows):
        c.host_write(new, gen1.row_address(r), c.random_row(gen1.fmt, gen1.dim))
    live = c.submit(1, 0, c.random_bags(rows, 64, 4, 12))
    live.mem = new
    gen3 = ref.Table(**dict(vars(gen1), gen=3))
    c.define(0, gen3)
    c.wait()
    c.activate(0, 3)
    for q in (0, 1):
        record = c.submit(q, 0, everything if q == 0 else c.random_bags(rows, 64, 4, 12))
        record.mem = new
    c.wait()
    c.end()
    return c


@case
def cache_gather_after_update(seed):
    c = Case("cache_gather_after_update", seed)
    c.standard_start(queues=(0, 1))
    rows = 64
    t = c.table(0, gen=1, fmt="FP32", dim=32, rows=rows, cache=1)
    c.activate(0, 1)
    everything = [list(range(i, i + 8)) for i in range(0, rows, 8)]
    c.submit(0, 0, everything)
    c.wait()
    update = c.submit_update(1, 0, [3, 7, 3, 20, 41, 7, 63, 0])
    c.wait()
    new = copy.deepcopy(c.mem)
    ref.apply_update(new, update.job, t)
    for q in (0, 1):
        c.submit(q, 0, everything).mem = new
    c.wait()
    c.end()
    return c


@case
def cache_fill_slverr(seed):
    # The first lookup of rows 9 and 33 misses and its fill fails. Once the
    # memory answers again, the rows must come from memory, not from a line
    # the failed fill left behind.
    c = Case("cache_fill_slverr", seed)
    c.cfg(rd_lat_min=50, rd_lat_max=200)
    c.standard_start(queues=(0, 1))
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=64, cache=1)
    c.activate(0, 1)
    c.row_error(t, 9, ref.RESP_SLVERR)
    c.row_error(t, 33, ref.RESP_DECERR)
    c.submit(0, 0, [[1, 9, 2], [9], [4, 5], [33, 9], [6, 33, 7], [8]])
    c.submit(1, 0, [[9, 9], [10, 11], [33], [12]], order="RELAXED")
    c.wait()
    c.line("clear_errors")
    clean = copy.deepcopy(c.mem)
    clean.errors = []
    for q in (0, 1):
        c.submit(q, 0, [[9], [33, 1], [9, 33, 9], [2]]).mem = clean
    c.wait()
    c.end()
    return c


@case
def cache_abort_hit_copies(seed):
    # Queue 1 is aborted while copies of cached rows and fetches of cold ones
    # are in flight for it, and queue 2 allocates entries right after.
    c = Case("cache_abort_hit_copies", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=300)
    c.standard_start(queues=(0, 1, 2))
    rows = 1024
    c.table(0, gen=1, fmt="FP32", dim=128, rows=rows, stride=512, data="func", cache=1)
    c.activate(0, 1)
    c.submit(0, 0, [list(range(i, i + 16)) for i in range(0, 256, 16)])
    c.wait()

    def bags(count):
        return [[c.rng.randrange(256) for _ in range(12)] + [c.rng.randrange(256, rows) for _ in range(4)]
                for _ in range(count)]

    c.submit(0, 0, bags(48))
    victim = c.submit(1, 0, bags(48))
    victim.may_abort = True
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 64, 100000)
    c.delay(150)
    c.abort(1)
    c.submit(2, 0, bags(48))
    c.wait(queues=[0, 2])
    c.line("wait_cq", 1, 1, 100000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def cache_row_spans(seed):
    # Rows of 512 bytes or less that span nine beats (FP32 dimension 124 at
    # byte 48 of a beat) must not fill past a 512-byte line, next to rows of
    # exactly eight beats and rows that cross 4 KB.
    c = Case("cache_row_spans", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=120)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=124, rows=96, stride=496, offset=48, cache=1)
    c.activate(0, 1)
    c.table(1, gen=1, fmt="FP32", dim=128, rows=96, stride=512, cache=1)
    c.activate(1, 1)
    c.skip_to(4096)
    c.table(2, gen=1, fmt="BF16", dim=100, rows=96, stride=200, offset=4096 - 100, cache=1)
    c.activate(2, 1)
    for _ in range(3):
        for t in (0, 1, 2):
            c.submit(t % 2, t, c.random_bags(96, 24, 4, 12))
        c.wait()
    c.end()
    return c


def hot_bags(c, hot, count, rows, oob_share):
    """Bags of six hot rows, some with an out-of-bounds index partway in."""
    bags = []
    for _ in range(count):
        bag = [c.rng.randrange(hot) for _ in range(c.rng.randint(8, 24))]
        if c.rng.random() < oob_share:
            bag[c.rng.randrange(2, len(bag))] = c.rng.choice([rows, rows + 7, -2])
        bags.append(bag)
    return bags


@case
def hot_rows_oob_and_abort(seed):
    # Two queues share six hot rows, so most lookups merge into entries that
    # have already landed. Bags end early on out-of-bounds indices while the
    # rest of their lookups are still merging, first with the cache off, then
    # on a cached twin while queue 1 is aborted. The pool checker at the end
    # finds any entry or chunk left behind by a merge that was never walked.
    c = Case("hot_rows_oob_and_abort", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=300, timeout=400000)
    c.standard_start(queues=(0, 1))
    rows = 64
    hot = 6
    cached = c.table(0, gen=1, fmt="FP32", dim=64, rows=rows, cache=1)
    c.activate(0, 1)
    twin(c, 1, cached, cache=0)

    # Early ends on the cache-off table
    for q in (0, 1):
        c.submit(q, 1, hot_bags(c, hot, 48, rows, 0.3), oob="ERROR",
                 order="RELAXED" if q else "STRICT")
    c.wait()

    # Abort of queue 1 with its hot-row bags in flight on the cached table
    c.submit(0, 0, hot_bags(c, hot, 64, rows, 0.2), oob="ERROR")
    victim = c.submit(1, 0, hot_bags(c, hot, 64, rows, 0.2), oob="ERROR")
    victim.may_abort = True
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 64, 100000)
    c.delay(2000)
    c.abort(1)
    c.wait(queues=[0])
    c.wait(queues=[1], limit=100000)
    c.targets["abort_cycles_max"] = ("<=", 1000)

    # Both queues again after RESUME
    c.line("lg_queue_resume", 1)
    for q in (0, 1):
        c.submit(q, q, hot_bags(c, hot, 32, rows, 0.2), oob="ERROR")
    c.wait()
    c.refcounts_zero(0)
    c.refcounts_zero(1)
    c.end()
    return c


def int8_skewed(name, seed, measured):
    # The same hot-row bags run twice, on a table with the cache on and on a
    # twin over the same rows with the cache off, and the measured table goes
    # second. Each run is timed from its first row read to its last
    # completion record, because hits read no row and the last row beat on
    # the ports would end the span too early.
    c = simple_start(name, seed, ar_log=1)
    rows = 1 << 20
    dim = 256
    hot = 256
    cached = c.table(0, gen=1, fmt="INT8", dim=dim, rows=rows, data="func", cache=1)
    c.activate(0, 1)
    twin(c, 1, cached, cache=0)
    load = [skewed_bags(c, rows, 128, 32, hot=hot, share=0.9) for _ in range(4)]
    order = ["uncached", "cached"] if measured == "cached" else ["cached", "uncached"]
    span = (cached.base, cached.base + rows * cached.stride)
    c.lane_rates = {}
    for kind in order:
        t = 0 if kind == "cached" else 1
        if kind == "cached":
            # Warm-up: every hot row is cached before the measured jobs start
            c.submit(0, t, [list(range(first, first + 32)) for first in range(0, hot, 32)])
            c.wait(limit=2000000)
        c.mark(kind + "_start")
        jobs = [c.submit(q, t, bags) for q, bags in enumerate(load)]
        c.wait(limit=2000000)
        c.mark(kind + "_stop")
        lookups = sum(len(bag) for bags in load for bag in bags)
        c.read_counts[kind + "_row_reads"] = span + (kind + "_start", kind + "_stop")
        c.hit_rates[kind + "_read_saving_percent"] = (kind + "_row_reads", lookups)
        c.read_spans[kind + "_cycles"] = span + (kind + "_start", [r.job.tag for r in jobs])
        c.lane_rates[kind + "_reduction_percent"] = (lookups * dim, kind + "_cycles")
    c.differences = {"cached_minus_uncached_percent": ("cached_reduction_percent",
                                                       "uncached_reduction_percent")}
    c.targets[measured + "_reduction_percent"] = (">=", 90.0)
    c.targets["cached_minus_uncached_percent"] = (">=", 0.0)
    c.end()
    return c


@case
def measure_int8_cached(seed):
    # INT8 row-wise rows of dimension 256 (five beats each), nine of ten
    # indices drawn from 256 hot rows that fit the cache. The cached run must
    # reach 90 % and must not be slower than the same jobs without the cache.
    return int8_skewed("measure_int8_cached", seed, "cached")


@case
def measure_int8_uncached(seed):
    # The same two runs in the other order, so the cache-off run is the one
    # held to 90 %. The cached run must still not be slower.
    return int8_skewed("measure_int8_uncached", seed, "uncached")


@case
def measure_bf16_cached(seed):
    # The BF16 load of measure_bf16_throughput on a table with the cache on.
    # Uniform indices over a million rows nearly always miss, so every lookup
    # takes a victim and a fill, and the port figure must not drop.
    c = simple_start("measure_bf16_cached", seed, ar_log=0)
    rows = 1 << 20
    t = c.table(0, gen=1, fmt="BF16", dim=128, rows=rows, stride=256, data="func", cache=1)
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
