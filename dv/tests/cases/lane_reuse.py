"""Bags framed on a lane right after an abort or an early end freed it."""

from lg_case import Case
import lg_fp as fp
import lg_ref as ref

CASES = {}

PAGE = 4096
POOLS = ("SUM", "MEAN", "WSUM", "MAX")

# Fill values of the tables that aborted and early-ended bags read. Ordinary
# rows stay below 2^8, so one stale row or partial sum of these moves a
# result far outside the RELAXED bound as well.
ABORT_FILL = 0x44800000
END_FILL = 0x47800000

# Early-end bags are padded to 128 positions (512 bytes). Their rows sit in
# the first index beat, and a late end sits at position 64 or later, past
# the first four beats, so that slowing the later beats alone times it.
SPAN = 128
LATE = 64


def case(function):
    CASES[function.__name__] = function
    return function


def filled_table(c, t, value, dim=16, rows=64):
    """FP32 table with every element equal to value."""
    stride = 4 * dim
    base = c.alloc(rows * stride + 64)
    row = value.to_bytes(4, "little") * dim
    for r in range(rows):
        c.mem.write(base + r * stride, row)
    table = ref.Table(base=base, rows=rows, dim=dim, fmt=fp.FMT_FP32, stride=stride, gen=1)
    c.define(t, table)
    c.activate(t, 1)
    return table


def ordinary_tables(c):
    """Tables 33 to 36 in four formats, with the cache on table 35 where it is built."""
    shapes = ((36, "FP32", 16, 0), (35, "BF16", 32, c.build["cache"]), (34, "INT8", 56, 0),
              (33, "FP16", 24, 0))
    for t, fmt, dim, cache in shapes:
        c.table(t, gen=1, fmt=fmt, dim=dim, rows=64, cache=cache)
        c.activate(t, 1)
    return [t for t, _, _, _ in shapes]


def short_bags(c, rows, count, most=4):
    bags = []
    for _ in range(count):
        length = 0 if c.rng.random() < 0.08 else c.rng.randint(1, most)
        bags.append([c.rng.randrange(rows) for _ in range(length)])
    return bags


def outside(c, table):
    # -1 is the pad, so values below zero start at -2
    if c.rng.random() < 0.5:
        return -2 - c.rng.randrange(1000)
    return table.rows + c.rng.randrange(1 << 20)


def checked_job(c, q, t, count):
    """Short bags in a random pool, order and output. STRICT jobs may meet an
    out-of-range index under oob ERROR."""
    table = c.slots[t][c.live[t]]
    order = c.rng.choice(("STRICT", "RELAXED"))
    bags = short_bags(c, table.rows, count)
    oob = "SKIP"
    if order == "STRICT" and c.rng.random() < 0.3:
        oob = "ERROR"
        for bag in bags:
            if bag and c.rng.random() < 0.2:
                bag.insert(c.rng.randrange(len(bag) + 1), outside(c, table))
    return c.submit(q, t, bags, pool=c.rng.choice(POOLS), order=order, oob=oob,
                    out=c.rng.choice(("FP32", "BF16")), stream=c.rng.random() < 0.2)


def victim_bags(c, rows):
    """The shape of the fault report (six bags of four) or six to twelve bags
    of one or two rows, which end more often."""
    if c.rng.random() < 0.5:
        return [[c.rng.choice(rows) for _ in range(4)] for _ in range(6)]
    return [[c.rng.choice(rows) for _ in range(c.rng.randint(1, 2))]
            for _ in range(c.rng.randint(6, 12))]


def victim_job(c, q, t, bags):
    record = c.submit(q, t, bags, pool=c.rng.choice(POOLS),
                      order=c.rng.choice(("STRICT", "RELAXED")),
                      out=c.rng.choice(("FP32", "BF16")))
    record.may_abort = True
    return record


def early_end_job(c, q, t, count, slow):
    """A RELAXED oob ERROR job whose bags mostly end early.

    Some bags meet the out-of-range index in their first beat, so they end at
    framing with their rows still to be fetched. Others meet it, or an index
    beat that answers SLVERR or DECERR, past their first four beats, which
    are read after a random extra latency drawn from slow, so the end falls
    anywhere among the deliveries of their rows. The job sits on pages of its
    own, because a failed beat makes every bag of its page a candidate for an
    INDEX_READ record.
    """
    table = c.slots[t][c.live[t]]
    c.skip_to(PAGE)
    bags = []
    late = []
    failing = []
    for b in range(count):
        rows = [c.rng.randrange(table.rows) for _ in range(c.rng.randint(1, 4))]
        bag = rows + [-1] * (SPAN - len(rows))
        kind = c.rng.choice(("plain", "early", "late", "late", "fail"))
        if kind == "early":
            bag[len(rows)] = outside(c, table)
        elif kind == "late":
            bag[LATE + c.rng.randrange(SPAN - LATE)] = outside(c, table)
            late.append(b)
        elif kind == "fail":
            failing.append(b)
        bags.append(bag)
    record = c.submit(q, t, bags, pool=c.rng.choice(POOLS), order="RELAXED", oob="ERROR",
                      out=c.rng.choice(("FP32", "BF16")))
    assert record.job.idx_base % (4 * SPAN) == 0

    for b in late + failing:
        start = record.job.idx_base + 4 * SPAN * b
        latency = c.rng.randint(*slow)
        c.line("lat_range", start + 64, start + 4 * SPAN, latency, latency)
    for b in failing:
        line = record.job.idx_base + 4 * SPAN * b + 4 * LATE + 64 * c.rng.randrange(4)
        c.error_range(line, line + 64, c.rng.choice((ref.RESP_SLVERR, ref.RESP_DECERR)))
    c.skip_to(PAGE)
    return record


def abort_round(c, victims, fill, checked, tables, offset, victim_first=False):
    """Abort one or two victims on the filled table offset cycles after the
    last row read of one of their bags, the watched bag.

    That row is used by no other bag of the round, so its read times the
    bag's end at the abort. The checked queues' bags are submitted first, so
    staged bags wait for every lane the abort frees. With victim_first the
    order of the fault report is kept instead: one job of one victim, then
    one checked queue 30 cycles later. That needs a fixed latency of at least
    30 cycles, so that the watched read comes after the second submission.
    """
    table = c.slots[fill][c.live[fill]]
    watched_row = c.rng.randrange(table.rows)
    others = [r for r in range(table.rows) if r != watched_row]
    if not victim_first:
        for q in checked:
            checked_job(c, q, c.rng.choice(tables), c.rng.randint(10, 20))

    jobs = [q for q in victims for _ in range(1 if victim_first else c.rng.randint(1, 2))]
    for number, q in enumerate(jobs):
        bags = victim_bags(c, others)
        if number == len(jobs) - 1:
            # Bag 2 or later of the last job, so that the watched read comes
            # after the line that waits for it
            bags[c.rng.randrange(2, len(bags))].append(watched_row)
        victim_job(c, q, fill, bags)
    if victim_first:
        c.delay(30)
        checked_job(c, checked[0], c.rng.choice(tables), c.rng.randint(10, 20))
    address = table.row_address(watched_row)
    c.line("wait_ar", address, address + 64, 20000)
    c.delay(offset)

    for number, q in enumerate(victims):
        if number:
            c.delay(c.rng.randint(0, 20))
        c.abort_start(q)
    for q in victims:
        c.abort_wait(q)

    # The freed lanes go to the other queues' staged bags, then to new work
    for q in victims:
        c.line("lg_queue_resume", q)
        checked_job(c, q, c.rng.choice(tables + [fill]), c.rng.randint(4, 10))


def finish(c, tables, aborts=True):
    c.wait()
    if aborts:
        c.targets["abort_cycles_max"] = ("<=", 1000)
    for t in tables:
        c.refcounts_zero(t)
    c.end()


def slow_rows(c, t, first):
    """Rows from first to the end of table t answer after 100 to 600 cycles, so
    a bag that ends early leaves them in flight while its lane is framed again."""
    table = c.slots[t][c.live[t]]
    c.line("lat_range", table.row_address(first), table.row_address(table.rows), 100, 600)


@case
def lane_reuse_abort(seed):
    # Memory as in the fault report: fixed 30-cycle reads, ARREADY and RVALID
    # always high, and writes without stalls, so lanes are read out at once.
    c = Case("lane_reuse_abort", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=30, aw_stall=0, w_stall=0, b_gap=0, b_lat_min=2, b_lat_max=4)
    c.standard_start(queues=(0, 1, 2, 3, 6, 7))
    tables = ordinary_tables(c)
    filled_table(c, 37, ABORT_FILL)
    filled_table(c, 39, ABORT_FILL, dim=128)

    # Half the rounds keep the order of the fault report
    for _ in range(40):
        fill = c.rng.choice((37, 39))
        if c.rng.random() < 0.5:
            abort_round(c, [c.rng.choice((6, 7))], fill, [c.rng.randrange(4)], tables,
                        c.rng.randint(20, 80), victim_first=True)
        else:
            victims = c.rng.sample((6, 7), c.rng.choice((1, 1, 2)))
            checked = c.rng.sample((0, 1, 2, 3), c.rng.randint(1, 2))
            abort_round(c, victims, fill, checked, tables, c.rng.randint(0, 80))
        c.wait()
    finish(c, tables + [37, 39])
    return c


@case
def lane_reuse_early_end(seed):
    # Queues 0 to 3 run RELAXED jobs whose bags end early on the filled
    # table, while queues 4 to 7 run short bags of every pool, order and
    # output on the ordinary tables.
    c = Case("lane_reuse_early_end", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=20, aw_stall=0, w_stall=0, b_gap=0, b_lat_min=2, b_lat_max=4)
    c.standard_start(queues=tuple(range(8)))
    tables = ordinary_tables(c)
    filled_table(c, 38, END_FILL)
    slow_rows(c, 38, 56)

    for _ in range(5):
        for q in c.rng.sample(range(4), 3):
            early_end_job(c, q, 38, c.rng.randint(8, 14), (0, 60))
        for q in range(4, 8):
            checked_job(c, q, c.rng.choice(tables), c.rng.randint(12, 24))
        c.wait()
    finish(c, tables + [38], aborts=False)
    return c


@case
def lane_reuse_mix(seed):
    # Reads of the ordinary tables take 8 to 60 cycles and every other read
    # 30, which keeps the abort timing of the victims. Each round aborts one
    # or two of queues 6 and 7 while queues 0 to 3 run early-end jobs or
    # short bags beside queue 4's STRICT and RELAXED traffic.
    c = Case("lane_reuse_mix", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=30)
    c.standard_start(queues=(0, 1, 2, 3, 4, 6, 7))
    tables = ordinary_tables(c)
    for t in tables:
        table = c.slots[t][c.live[t]]
        c.line("lat_range", table.base, table.row_address(table.rows), 8, 60)
    filled_table(c, 37, ABORT_FILL)
    filled_table(c, 38, END_FILL)
    filled_table(c, 39, ABORT_FILL, dim=128)
    slow_rows(c, 38, 56)

    for _ in range(14):
        for q in c.rng.sample(range(4), 2):
            early_end_job(c, q, 38, c.rng.randint(6, 10), (0, 120))
        fill = c.rng.choice((37, 39))
        if c.rng.random() < 0.5:
            abort_round(c, [c.rng.choice((6, 7))], fill, [4], tables, c.rng.randint(20, 80),
                        victim_first=True)
        else:
            victims = c.rng.sample((6, 7), c.rng.choice((1, 2)))
            abort_round(c, victims, fill, [4] + c.rng.sample(range(4), 1), tables,
                        c.rng.randint(0, 80))
        c.wait()
    finish(c, tables + [37, 38, 39])
    return c
