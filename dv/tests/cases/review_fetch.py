"""Row geometry across re-admission of a job slot."""

from lg_case import Case
from update import flatten, versions

CASES = {}

PAGE = 4096

# Row r of table 5, its last row
ROW = 3

# Read latency of row r in table 5 (the update holds its hazard this long) and
# of the rows that fill one read port
SLOW = 4000
LOAD = 5000


def case(function):
    CASES[function.__name__] = function
    return function


def parity(address):
    """Read port of a burst, the XOR of its address bits 63 to 12."""
    return bin(address >> 12).count("1") & 1


def geometry(c, cache):
    """Tables 5 and 7 with one format and dimension but another base and stride.

    Row r is the last row of table 5, and table 7 follows it, so the bytes
    from row r of table 5 to row r of table 7 hold only rows that no job
    reads. A read there after the marks is a fetch of row r under one of the
    two geometries.
    """
    c.skip_to(PAGE)
    first = c.table(5, gen=1, fmt="FP32", dim=32, rows=ROW + 1, stride=128, cache=cache)
    c.activate(5, 1)
    second = c.table(7, gen=1, fmt="FP32", dim=32, rows=16, stride=320, cache=cache)
    c.activate(7, 1)
    assert second.base > first.row_address(ROW)
    return first, second


def watch_row(c, first, second):
    """Log every later read of row r under both geometries.

    Reads of table 7's rows up to r come only from a fetch that took table
    7's geometry for a lookup of table 5, so they are counted apart and must
    not happen.
    """
    low = first.row_address(ROW)
    high = second.row_address(ROW) + second.row_bytes
    log = c.log_reads(low, high)
    c.mark("window")
    c.read_counts["foreign_row_reads"] = (second.base, high, "window", "finished")
    c.targets["foreign_row_reads"] = ("<=", 0)
    return log


def readmit(c, q, second, log, rows=True, admit_first=True):
    """Two jobs of table 7 fill both job slots of queue q and complete.

    With admit_first set, row r must not be fetched before both completion
    records, which shows that the re-admission came first.
    """
    jobs = []
    for _ in range(2):
        if rows:
            bags = [[c.rng.randrange(ROW + 1, second.rows) for _ in range(3)] for _ in range(4)]
        else:
            bags = [[], []]
        jobs.append(c.submit(q, 7, bags))
    c.wait(queues=[q])
    c.mark("readmitted")
    if admit_first:
        for record in jobs:
            c.before.append(("reads", record.job.tag, log))
    return jobs


def finish(c):
    c.wait()
    c.mark("finished")
    c.refcounts_zero(5)
    c.refcounts_zero(7)
    c.end()


def oob_readmit(name, seed, cache, order="STRICT", admit_first=True):
    # Queue 3's lookup of row r waits behind queue 9's UPDATE of r, and its bag
    # ends at the out-of-range index after r. Jobs of table 7 take both of
    # queue 3's slots before the release, and queue 5 then gathers r. A STRICT
    # bag reports its first failure in index order, so its record waits for
    # the outcome of row r and the re-admission cannot come first. A RELAXED
    # bag ends at once.
    c = Case(name, seed)
    c.standard_start(queues=(3, 5, 9))
    first, second = geometry(c, cache)
    row = first.row_address(ROW)
    c.line("lat_range", row, row + first.row_bytes, SLOW, SLOW)

    update = c.submit_update(9, 5, [ROW])
    _, after = versions(c, [update])
    c.line("wait_ar", row, row + first.row_bytes, 100000)
    log = watch_row(c, first, second)

    c.submit(3, 5, [[ROW, first.rows + 1000]], oob="ERROR", order=order)
    c.submit(3, 5, [[0, 1], []])
    c.wait(queues=[3])
    readmit(c, 3, second, log, admit_first=admit_first)

    c.submit(5, 5, [[ROW], [ROW, 2]]).mem = flatten(after)
    c.wait(queues=[5, 9])
    c.submit(5, 5, [[ROW], [2, ROW]]).mem = flatten(after)
    finish(c)
    return c


def abort_readmit(name, seed, cache):
    # Queues 3 and 5 share the WAIT_WRITE entry of row r behind queue 9's
    # UPDATE of r. Queue 3 is aborted, and after RESUME jobs of table 7 take
    # both of its slots before the release.
    c = Case(name, seed)
    c.standard_start(queues=(3, 5, 9))
    first, second = geometry(c, cache)
    row = first.row_address(ROW)
    c.line("lat_range", row, row + first.row_bytes, SLOW, SLOW)

    update = c.submit_update(9, 5, [ROW])
    _, after = versions(c, [update])
    c.line("wait_ar", row, row + first.row_bytes, 100000)
    log = watch_row(c, first, second)

    c.submit(3, 5, [[ROW], [ROW, 1]]).may_abort = True
    c.submit(3, 5, [[]]).may_abort = True
    c.delay(300)
    shared = c.submit(5, 5, [[ROW], [1, ROW]])
    shared.mem = flatten(after)
    c.delay(300)
    c.abort(3)
    c.wait(queues=[3])
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.line("lg_queue_resume", 3)
    readmit(c, 3, second, log)

    c.wait(queues=[5, 9])
    c.submit(5, 5, [[ROW], [2, ROW]]).mem = flatten(after)
    finish(c)
    return c


def port_page(c, port, room=1024):
    """Move the allocator to a page of the given read port with room bytes left."""
    address = c.next_address
    while parity(address) != port or PAGE - address % PAGE < room:
        address = (address // PAGE + 1) * PAGE
    c.next_address = address


def full_port_readmit(name, seed, cache, order="STRICT", admit_first=True):
    # Rows of table 2 on row r's read port stay outstanding for LOAD cycles,
    # more rows than the port takes, so the fetch of row r for queue 3 waits
    # in lg_fetch. The bag ends at the out-of-range index after r, jobs of
    # table 7 take both of queue 3's slots, and queue 5 then gathers r while
    # the fetch still waits. As above, only a RELAXED bag lets the
    # re-admission come first.
    c = Case(name, seed)
    c.reset()
    for q in (0, 1):
        c.queue(q)
    first, second = geometry(c, cache)
    row = first.row_address(ROW)
    port = parity(row)

    # Queue 3 and 5 reads go to the other port, which stays free
    port_page(c, 1 - port, room=PAGE)
    for q in (3, 5):
        c.queue(q, sq_log=3, cq_log=3)

    # Eight-beat rows, 320 beats in 160 landing chunks, in two lanes. The
    # port takes 256 row beats, and the other eight rows wait in lg_fetch
    # ahead of row r. Many more would back up into the tracker and hold
    # queue 3's lookups there instead.
    c.skip_to(PAGE)
    large = c.table(2, gen=1, fmt="FP32", dim=128, rows=256, data="func")
    c.activate(2, 1)
    c.line("lat_range", large.base, large.row_address(large.rows), LOAD, LOAD)
    rows = [r for r in range(large.rows) if parity(large.row_address(r)) == port]
    c.rng.shuffle(rows)
    for k, q in enumerate((0, 1)):
        c.submit(q, 2, [rows[20 * k:20 * (k + 1)]])
    c.line("wait_ar", large.base, large.row_address(large.rows), 100000)
    c.delay(500)
    log = watch_row(c, first, second)

    port_page(c, 1 - port)
    c.submit(3, 5, [[ROW, first.rows + 1000]], oob="ERROR", order=order)
    c.submit(3, 5, [[]])
    c.wait(queues=[3])
    port_page(c, 1 - port)
    readmit(c, 3, second, log, rows=False, admit_first=admit_first)

    port_page(c, 1 - port)
    c.submit(5, 5, [[ROW, 1]])
    c.wait()
    c.submit(5, 5, [[ROW], [2, ROW]])
    finish(c)
    return c


# The STRICT cases cannot reach the window before the fetch of row r, so
# their order check runs as a test of its own (_order) and the rest of the
# case must pass without it.
@case
def readmit_after_oob_error(seed):
    return oob_readmit("readmit_after_oob_error", seed, cache=0, admit_first=False)


@case
def readmit_after_oob_error_cached(seed):
    return oob_readmit("readmit_after_oob_error_cached", seed, cache=1, admit_first=False)


@case
def readmit_after_oob_error_order(seed):
    return oob_readmit("readmit_after_oob_error_order", seed, cache=0)


@case
def readmit_after_oob_error_order_cached(seed):
    return oob_readmit("readmit_after_oob_error_order_cached", seed, cache=1)


@case
def readmit_after_shared_abort(seed):
    return abort_readmit("readmit_after_shared_abort", seed, cache=0)


@case
def readmit_after_shared_abort_cached(seed):
    return abort_readmit("readmit_after_shared_abort_cached", seed, cache=1)


@case
def readmit_behind_full_port(seed):
    return full_port_readmit("readmit_behind_full_port", seed, cache=0, admit_first=False)


@case
def readmit_behind_full_port_cached(seed):
    return full_port_readmit("readmit_behind_full_port_cached", seed, cache=1, admit_first=False)


@case
def readmit_behind_full_port_order(seed):
    return full_port_readmit("readmit_behind_full_port_order", seed, cache=0)


@case
def readmit_behind_full_port_order_cached(seed):
    return full_port_readmit("readmit_behind_full_port_order_cached", seed, cache=1)


@case
def readmit_after_oob_error_relaxed(seed):
    return oob_readmit("readmit_after_oob_error_relaxed", seed, cache=0, order="RELAXED")


@case
def readmit_after_oob_error_relaxed_cached(seed):
    return oob_readmit("readmit_after_oob_error_relaxed_cached", seed, cache=1, order="RELAXED")


@case
def readmit_behind_full_port_relaxed(seed):
    return full_port_readmit("readmit_behind_full_port_relaxed", seed, cache=0, order="RELAXED")


@case
def readmit_behind_full_port_relaxed_cached(seed):
    return full_port_readmit("readmit_behind_full_port_relaxed_cached", seed, cache=1, order="RELAXED")
