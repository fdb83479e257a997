"""Bags that end early on an error while their lookups are still outstanding."""

from lg_case import Case
import lg_ref as ref
from update import flatten, versions

CASES = {}

PAGE = 4096

# Read latency of the rows an update holds, so its hazard lasts about this long
SLOW = 4000


def case(function):
    CASES[function.__name__] = function
    return function


def unwritten(c, low, high):
    """Fail unless memory from low to high still holds the initial image.

    The testbench compares its memory model when it reaches this line, so a
    write that has already landed there shows up as a difference.
    """
    for line in range(low - low % 64, high, 64):
        data = bytes(c.mem.line(line))
        c.script.append("expect_line %x %0128x" % (line, int.from_bytes(data, "little")))


def held_rows(c, rows, failing=()):
    """Queue 9 updates rows of table 5 whose reads take SLOW cycles.

    Reads of the failing rows answer SLVERR, so their updates end with an
    error record and write nothing. Returns the table, the update, the image
    after it, and the read log of the first row, which starts once the
    update has read it, so only the fetch that follows the release is logged.
    """
    c.skip_to(PAGE)
    table = c.table(5, gen=1, fmt="FP32", dim=32, rows=16, stride=128)
    c.activate(5, 1)
    low = table.row_address(min(rows))
    high = table.row_address(max(rows)) + table.row_bytes
    c.line("lat_range", low, high, SLOW, SLOW)
    # Error ranges reach the jobs' stream reads by page, so arrays go elsewhere
    for row in failing:
        c.row_error(table, row)
    c.skip_to(PAGE)

    update = c.submit_update(9, 5, rows)
    _, after = versions(c, [update])
    c.line("wait_ar", low, high, 100000)
    c.delay(200)
    first = table.row_address(rows[0])
    log = c.log_reads(first, first + table.row_bytes)
    return table, update, flatten(after), log


def ended_before_write(c, record, update, log, table, row):
    """The errored job completes while the update of row r still waits for its read."""
    c.wait(queues=[record.job.queue])
    c.mark("ended")
    low = table.row_address(row)
    unwritten(c, low, low + table.row_bytes)
    c.before.append(("reads", record.job.tag, log))
    c.before.append(("record", record.job.tag, update.job.tag))


def following_bags(c, row, updated, order):
    """Bags of queues 3 and 5 once the errored job is done, and again after the
    update; every lookup of row r follows the hazard, so it reads the update."""
    during = c.submit(3, 5, [[0, 1], [row, 2], [], [3, row, 4]], order=order)
    during.mem = updated
    other = c.submit(5, 5, [[row], [1, row], [6, 7]], order=order)
    other.mem = updated
    c.wait()

    for q in (3, 5):
        later = c.submit(q, 5, [[row], [row, row], [2, row, 8]], order=order)
        later.mem = updated
    c.wait()
    c.refcounts_zero(5)
    c.end()


def oob_wait_write(name, seed, order):
    # Queue 3's bags look up row r, or row f, behind queue 9's UPDATE of both,
    # and then meet an out-of-range index. Reads of row f fail, so a STRICT
    # bag must report f's ROW_READ at position 0 ahead of its out-of-range
    # index, and its end waits for f. A RELAXED bag may report either, so its
    # record, and the job's completion, must not wait for the update.
    row, failing = 5, 9
    c = Case(name, seed)
    c.standard_start(queues=(3, 5, 9))
    table, update, updated, log = held_rows(c, [row, failing], failing=[failing])

    bags = [[row, table.rows + 1000], [failing, -7], [0, 1], []]
    ended = c.submit(3, 5, bags, order=order, oob="ERROR")
    if order == "RELAXED":
        ended_before_write(c, ended, update, log, table, row)
    else:
        c.wait(queues=[3])

    following_bags(c, row, updated, order)
    return c


@case
def early_end_oob_wait_write(seed):
    return oob_wait_write("early_end_oob_wait_write", seed, "STRICT")


@case
def early_end_oob_wait_write_relaxed(seed):
    return oob_wait_write("early_end_oob_wait_write_relaxed", seed, "RELAXED")


def failing_index_job(c, q, row, order):
    """One bag whose first index is row r and whose index beat at position
    128 answers SLVERR. Pads fill positions 1 to 127, so the failing beat is
    read in a later index block than row r, and that block is slowed too, so
    the lookup of r is surely issued before the error. The arrays sit on
    pages of their own, so no other job's stream reads share a page with the
    failing beat.
    """
    c.skip_to(PAGE)
    bag = [row] + [-1] * 127 + [7] * 16 + [8, 9]
    record = c.submit(q, 5, [bag], order=order)
    failing = record.job.idx_base + 4 * 128
    c.error_range(failing, failing + 64, ref.RESP_SLVERR)
    c.line("lat_range", record.job.idx_base + 256, record.job.idx_base + 4 * len(bag), 600, 600)
    c.skip_to(PAGE)
    return record


@case
def early_end_index_read_error(seed):
    # Queue 3's RELAXED bag must end without waiting for row r. Queue 5's
    # STRICT bag of the same shape may wait, and is judged on its record only.
    row = 5
    c = Case(name="early_end_index_read_error", seed=seed)
    c.standard_start(queues=(3, 5, 9))
    table, update, updated, log = held_rows(c, [row])

    ended = failing_index_job(c, 3, row, "RELAXED")
    failing_index_job(c, 5, row, "STRICT")
    ended_before_write(c, ended, update, log, table, row)

    following_bags(c, row, updated, "STRICT")
    return c


@case
def early_end_many_bags_one_lane(seed):
    # Queue 9 updates rows 0 to 7, each held for SLOW cycles. Every bag of
    # queue 3's job looks up one or two of those rows and then meets an
    # out-of-range index. The job is RELAXED, so each bag ends at once and
    # leaves its lane draining. With 8 lanes of two waiter banks each, bags
    # past the sixteenth can only be framed in a lane whose old bank still
    # holds waiters linked in the WAIT_WRITE entries.
    c = Case("early_end_many_bags_one_lane", seed)
    c.standard_start(queues=(3, 5, 9))
    c.skip_to(PAGE)
    table = c.table(5, gen=1, fmt="FP32", dim=32, rows=32, stride=128)
    c.activate(5, 1)
    held = list(range(8))
    low = table.row_address(held[0])
    high = table.row_address(held[-1]) + table.row_bytes
    c.line("lat_range", low, high, SLOW, SLOW)

    update = c.submit_update(9, 5, held)
    _, after = versions(c, [update])
    updated = flatten(after)
    c.line("wait_ar", low, high, 100000)
    c.delay(300)

    bags = []
    for b in range(28):
        first = held[b % 8]
        beyond = table.rows + c.rng.randrange(1 << 20) if b % 3 else -2 - b
        if b % 4 == 1:
            bags.append([first, held[(b + 3) % 8], beyond, first])
        elif b % 4 == 2:
            bags.append([first, -1, beyond])
        else:
            bags.append([first, beyond])
    c.submit(3, 5, bags, order="RELAXED", oob="ERROR")
    c.wait(queues=[3])
    c.mark("ended")

    # Rows outside the update right away, then every row once it is done
    fresh = range(8, table.rows)
    c.submit(3, 5, [[c.rng.choice(fresh) for _ in range(c.rng.randint(1, 4))] for _ in range(20)])
    c.submit(5, 5, [[c.rng.choice(fresh) for _ in range(c.rng.randint(0, 4))] for _ in range(20)],
             pool="MAX")
    c.wait()
    for q in (3, 5):
        bags = [[c.rng.randrange(table.rows) for _ in range(c.rng.randint(1, 5))]
                for _ in range(24)]
        c.submit(q, 5, bags, pool="WSUM").mem = updated
    c.wait()
    c.refcounts_zero(5)
    c.end()
    return c


# Positions per bag in the partial-sum case: a bag starts every 512 bytes
BAG_SPAN = 128
# Position of the out-of-range index, past the bag's first four index beats
OOB_AT = 80


def padded(rows, length=BAG_SPAN):
    return rows + [-1] * (length - len(rows))


@case
def early_end_partial_sums(seed):
    # Each errored bag holds fast rows, one slow row and another fast row, then
    # the out-of-range index at position 80. The index beats after the bag's
    # first are slowed, so the fast rows have landed and been summed when the
    # out-of-range index is read. A RELAXED bag ends there with its slow row
    # still outstanding, and a STRICT bag ends once the slow row is in. Queues
    # 0 to 3 run STRICT and queues 4 to 7 RELAXED, one pool mode each, so
    # bags of both orders follow each other in the lanes, and every bag after
    # an errored one must start from a clean accumulator.
    c = Case("early_end_partial_sums", seed)
    c.standard_start(queues=tuple(range(8)))
    table = c.table(0, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(0, 1)
    slow = list(range(48, 64))
    fast = list(range(48))
    c.line("lat_range", table.row_address(slow[0]), table.row_address(slow[-1]) + table.row_bytes,
           800, 2500)

    pools = ("SUM", "MEAN", "WSUM", "MAX")
    for q in range(8):
        pool = pools[q % 4]
        bags = []
        ends = []
        for b in range(32):
            if b % 2 == 0:
                rows = [c.rng.choice(fast) for _ in range(c.rng.randint(1, 3))]
                rows += [c.rng.choice(slow), c.rng.choice(fast)]
                bag = padded(rows)
                bag[OOB_AT] = table.rows + b if b % 4 else -3
                bag[OOB_AT + 1] = c.rng.choice(fast)
                ends.append(b)
            else:
                bag = padded([c.rng.randrange(table.rows) for _ in range(c.rng.randint(1, 6))])
            bags.append(bag)
        # Bags start on 512-byte boundaries, so the slowed range of each errored
        # bag begins with its second index beat whatever the block alignment
        c.skip_to(512)
        record = c.submit(q, 0, bags, pool=pool, order="RELAXED" if q >= 4 else "STRICT",
                          oob="ERROR")
        assert record.job.idx_base % 512 == 0
        for b in ends:
            start = record.job.idx_base + 4 * BAG_SPAN * b
            c.line("lat_range", start + 64, start + 4 * BAG_SPAN, 300, 300)
    c.wait()

    # Lanes once every errored bag has drained
    for q, pool in enumerate(pools):
        c.submit(q, 0, [[c.rng.randrange(table.rows) for _ in range(c.rng.randint(0, 6))]
                        for _ in range(16)], pool=pool)
    c.wait()
    c.end()
    return c
