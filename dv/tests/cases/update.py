"""UPDATE cases."""

from lg_case import Case
import lg_fp as fp
import lg_ref as ref

CASES = {}

PAGE = 4096


def case(function):
    CASES[function.__name__] = function
    return function


def snapshot(mem):
    """A fixed copy of a forked image (the lines it wrote), over the same parent."""
    copy = mem.parent.fork() if mem.parent is not None else ref.Memory()
    copy.lines = {k: bytearray(v) for k, v in mem.lines.items()}
    return copy


def flatten(mem):
    """A forked image as one standalone image."""
    out = ref.Memory()
    out.funcs = mem.funcs
    out.errors = mem.errors
    chain = []
    while mem is not None:
        chain.append(mem)
        mem = mem.parent
    for image in reversed(chain):
        out.lines.update({k: bytearray(v) for k, v in image.lines.items()})
    return out


def versions(c, records, table=None):
    """Images after each applied index of the UPDATE jobs, taken in the order given.

    A lookup may see a row before or after any one update write, so a bag that
    holds at most one updated row must match the initial image or one of these.
    """
    mem = c.mem.fork()
    out = []
    for record in records:
        job = record.job
        tbl = record.candidates[0][1]
        for index in ref.classify_update(c.mem, job, tbl):
            if index.applied:
                ref.update_row(mem, job, tbl, index.position, index.row)
                if table is None or tbl is table:
                    out.append(snapshot(mem))
    return out, mem


@case
def update_sgd_repeated_rows(seed):
    c = Case("update_sgd_repeated_rows", seed)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=32, rows=16)
    c.activate(0, 1)
    c.submit_update(0, 0, [3, 5, 3, 3, 7, 12, 5])
    c.wait()
    c.end()
    return c


@case
def update_adagrad_formats(seed):
    c = Case("update_adagrad_formats", seed)
    c.standard_start()
    for t, fmt in enumerate(("FP32", "BF16", "FP16")):
        c.table(t, gen=1, fmt=fmt, dim=36, rows=16)
        c.activate(t, 1)
        c.submit_update(0, t, [c.rng.randrange(16) for _ in range(12)], opt="ROWWISE_ADAGRAD")
        c.wait()
    c.end()
    return c


@case
def update_while_gather_in_flight(seed):
    # One row updated twice in a row while single-row bags of it are gathered
    c = Case("update_while_gather_in_flight", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=300)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=128, rows=8, stride=512 + 64)
    c.activate(0, 1)
    gather = c.submit(1, 0, [[4]] * 40)
    update = c.submit_update(0, 0, [4, 4])
    gather.alt_mems, _ = versions(c, [update])
    c.wait()
    c.end()
    return c


def straddling_table(c, t, dim, row, cache=0):
    """FP32 table whose row starts 96 bytes before a 4 KB boundary on an odd page.

    The XOR of address bits 63:12 differs between an even page and the odd one
    after it, so the row's two bursts go to different read ports.
    """
    stride = 4 * dim + 4
    c.skip_to(PAGE)
    page = c.next_address + 2 * PAGE
    if (page // PAGE) % 2 == 0:
        page += PAGE
    base = page - 96 - row * stride
    table = c.table(t, gen=1, fmt="FP32", dim=dim, rows=8, stride=stride, cache=cache, at=base)
    return table, page


@case
def update_same_row_twice_gather_in_flight(seed):
    # The requirements' corner case: an UPDATE hits one row twice in a row while
    # a gather of it is in flight. The row crosses a beat and a 4 KB boundary, so
    # its bursts use both ports, and the table may be cached.
    c = Case("update_same_row_twice_gather_in_flight", seed)
    c.cfg(rd_lat_min=60, rd_lat_max=400)
    c.standard_start(queues=(0, 1, 2, 3))
    t, page = straddling_table(c, 0, dim=64, row=5, cache=1)
    c.activate(0, 1)
    # 4 KB rows of another table keep the landing chunks short while the update
    # looks its row up
    c.table(1, gen=1, fmt="FP32", dim=1024, rows=48, data="func")
    c.activate(1, 1)
    first = c.submit(1, 0, [[5]] * 24 + [[5, 2]] * 8)
    c.submit(3, 1, [[c.rng.randrange(48) for _ in range(4)] for _ in range(24)])
    c.line("wait_ar", page, page + 64, 100000)
    update = c.submit_update(0, 0, [5, 5], opt="ROWWISE_ADAGRAD")
    # A second gather looks the row up while the update holds it
    second = c.submit(2, 0, [[5]] * 24)
    alt, after = versions(c, [update])
    first.alt_mems = alt
    second.alt_mems = alt
    c.wait()
    # Once the record is in, every later gather sees both updates
    last = c.submit(1, 0, [[5]] * 8 + [[5, 2]] * 4)
    last.mem = flatten(after)
    c.wait()
    c.end()
    return c


@case
def update_straddle_slow_second_burst(seed):
    # A gather's second burst of a row that crosses 4 KB is slow, and an update
    # of the row is issued while it is out. The update must not write until the
    # gather's row has landed, or the gather returns half old and half new data.
    c = Case("update_straddle_slow_second_burst", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=80)
    c.standard_start(queues=(0, 1, 2))
    t, page = straddling_table(c, 0, dim=64, row=3)
    c.activate(0, 1)
    c.line("lat_range", page, page + 256, 1500, 1800)
    first = c.submit(1, 0, [[3]] * 4)
    c.line("wait_ar", page, page + 64, 100000)
    update = c.submit_update(0, 0, [3, 3])
    second = c.submit(2, 0, [[3]] * 16)
    alt, _ = versions(c, [update])
    first.alt_mems = alt
    second.alt_mems = alt
    c.wait()
    c.end()
    return c


@case
def update_two_queues_same_rows(seed):
    # Two UPDATE jobs from two queues on the same rows and state words. Their
    # order per row is free; a third job submitted after both completed is not.
    c = Case("update_two_queues_same_rows", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=300)
    c.standard_start(queues=(0, 1))
    t = c.table(0, gen=1, fmt="BF16", dim=32, rows=8)
    c.activate(0, 1)
    first = c.submit_update(0, 0, [0, 1, 2, 0, 3, 4, 5, 6, 1], opt="ROWWISE_ADAGRAD")
    c.submit_update(1, 0, [0, 2, 2, 4, 6, 7], opt="ROWWISE_ADAGRAD",
                    state_base=first.job.state_base)
    c.wait()
    c.submit_update(0, 0, [0, 1, 2], opt="ROWWISE_ADAGRAD", state_base=first.job.state_base)
    c.wait()
    c.end()
    return c


@case
def update_abort_with_gather_waiting(seed):
    # An UPDATE is aborted while a gather of another queue waits for its row.
    # Each index is applied or gets an ABORTED record, the job's record is
    # ABORTED, and the gather sees the row before or after.
    c = Case("update_abort_with_gather_waiting", seed)
    # An abort that never ends fails after 20,000 cycles rather than the default
    c.cfg(timeout=20000)
    c.standard_start(queues=(0, 1))
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=16)
    c.activate(0, 1)
    c.line("lat_range", t.base - t.base % 64, t.row_address(16), 500, 600)
    update = c.submit_update(0, 0, list(range(8)))
    c.line("wait_ar", t.row_address(0), t.row_address(0) + 256, 100000)
    gather = c.submit(1, 0, [[0]] * 12 + [[r] for r in range(8, 16)])
    c.delay(100)
    c.line("lg_queue_abort", 0)
    update.may_abort = True
    update.must_abort = True
    alt, _ = versions(c, [update])
    gather.alt_mems = alt
    c.line("wait_cq", 0, 1, 100000)
    update.open = False
    c.wait(queues=[1])
    # The queue runs again after RESUME
    c.line("lg_queue_resume", 0)
    c.submit_update(0, 0, [0, 9])
    c.wait()
    c.end()
    return c


@case
def update_read_and_write_errors(seed):
    # SLVERR and DECERR on each read and write of an update, one place each
    c = Case("update_read_and_write_errors", seed)
    c.standard_start(queues=(0, 1))
    dim = 256
    t = c.table(0, gen=1, fmt="FP32", dim=dim, rows=2048, stride=1024, data="func")
    c.activate(0, 1)

    # Failing regions are whole 4 KB pages wherever a burst could hold more than
    # the failing index, so the records do not depend on how reads are cut
    c.skip_to(PAGE)
    states = c.alloc(4 * 2048, PAGE)
    c.mem.write(states, b"".join(((120 + r % 4) << 23 | (r * 2654435761) % (1 << 23)).to_bytes(4, "little")
                                 for r in range(2048)))
    c.error_range(states + 4096, states + 8192, ref.RESP_DECERR)
    c.error_range(states + 4 * 32, states + 4 * 48, ref.RESP_SLVERR, read=False, write=True)
    c.row_error(t, 11, ref.RESP_SLVERR)
    c.error_range(t.row_address(17) + 320, t.row_address(17) + 384, ref.RESP_DECERR,
                  read=False, write=True)
    c.skip_to(PAGE)
    grads = c.alloc(16 * 4 * dim, PAGE)
    c.error_range(grads + PAGE, grads + 2 * PAGE, ref.RESP_SLVERR)
    c.skip_to(PAGE)
    index_page = c.alloc(2 * PAGE, PAGE) + PAGE
    c.error_range(index_page, index_page + PAGE, ref.RESP_DECERR)

    # Positions: 0 and 10 row 10; 1 and 11 row 11 (row read); 2 row 1100 (state
    # read); 4 to 7 the failing gradient page; 8 row 17 (row write); 9 row 40
    # (state write); 12 to 15 in the failing index page
    indices = [10, 11, 1100, 12, 13, 14, 15, 16, 17, 40, 10, 11, 20, 21, 22, 23]
    c.submit_update(0, 0, indices, opt="ROWWISE_ADAGRAD", idx64=True, state_base=states,
                    idx_base=index_page - 8 * 12, grad_base=grads)
    # Gathers of rows whose update fails after its row read wait for the slot
    # to give the row up, and then see it unchanged
    c.submit(1, 0, [[1100]] * 6 + [[16]] * 6 + [[1100, 16]] * 4)
    c.wait()

    # SGD reads no state, so row 1100 is applied; its row read of row 11 fails
    c.submit_update(0, 0, [1100, 11, 30], state_base=states)
    c.wait()
    c.end()
    return c


@case
def update_oob_modes(seed):
    c = Case("update_oob_modes", seed)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=16, rows=16)
    c.activate(0, 1)
    indices = [3, -1, 16, -2, 5, 3, 0x7FFFFFFF]
    c.submit_update(0, 0, indices, oob="ERROR")
    c.submit_update(0, 0, indices, oob="SKIP")
    c.wait()
    c.submit_update(0, 0, indices, oob="CLAMP")
    # 64-bit indices: -5 is the pad, 0xFFFFFFFB is a large positive index
    c.submit_update(0, 0, [-5, 0xFFFFFFFB, 7, -5], oob="ERROR", pad=-5, idx64=True)
    c.wait()
    c.end()
    return c


@case
def update_repeated_row_order(seed):
    # Indices 6, 7 and 8 name one row while other slots are busy. A released
    # hazard must go to the oldest waiting index, or Adagrad state and row differ.
    c = Case("update_repeated_row_order", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=400)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=64, rows=32)
    c.activate(0, 1)
    c.submit_update(0, 0, [1, 2, 3, 4, 5, 6, 9, 9, 9, 7, 8, 10, 11, 9, 12], opt="ROWWISE_ADAGRAD")
    c.wait()
    c.end()
    return c


@case
def update_four_slots_busy(seed):
    # Index positions of one job with gradient or row reads outstanding together
    c = Case("update_four_slots_busy", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200)
    c.standard_start()
    t = c.table(0, gen=1, fmt="FP32", dim=128, rows=64, stride=512)
    c.activate(0, 1)
    count = 24
    grads = c.alloc(4 * t.dim * count, PAGE)
    c.line("busy_range", grads, grads + 4 * t.dim * count, 4 * t.dim, 0)
    c.line("busy_range", t.row_address(8), t.row_address(8 + count), t.stride, 0)
    c.line("busy_start")
    c.submit_update(0, 0, list(range(8, 8 + count)), grad_base=grads)
    c.wait()
    c.line("busy_stop")
    c.targets["busy_positions"] = (">=", 4)
    c.end()
    return c


@case
def update_gather_random_mix(seed):
    # GATHER and UPDATE jobs on shared rows from four queues. Each update job owns
    # its rows, and a bag holds at most one updated row, so every bag must match
    # the row before or after some update.
    c = Case("update_gather_random_mix", seed)
    c.cfg(rd_lat_min=10, rd_lat_max=250)
    c.standard_start(queues=(0, 1, 2, 3))
    tables = []
    for t, (fmt, dim) in enumerate([("FP32", 64), ("BF16", 128), ("FP16", 32)]):
        tables.append(c.table(t, gen=1, fmt=fmt, dim=dim, rows=64))
        c.activate(t, 1)
    free = {t: list(range(1, 48)) for t in range(3)}
    for t in free:
        c.rng.shuffle(free[t])
    updates = []
    gathers = []
    for _ in range(18):
        q = c.rng.randrange(4)
        t = c.rng.randrange(3)
        if c.rng.random() < 0.35 and len(free[t]) >= 5:
            rows = [free[t].pop() for _ in range(5)]
            indices = [c.rng.choice(rows) for _ in range(c.rng.randint(4, 10))]
            opt = c.rng.choice(["SGD", "ROWWISE_ADAGRAD"])
            updates.append(c.submit_update(q, t, indices, opt=opt, lr=0x3C23D70A))
            continue
        bags = []
        for _ in range(c.rng.randint(1, 24)):
            bag = [c.rng.choice([0, 63] + list(range(48, 63))) for _ in range(c.rng.randint(0, 8))]
            if c.rng.random() < 0.7:
                bag.insert(c.rng.randint(0, len(bag)), c.rng.randrange(1, 48))
            if c.rng.random() < 0.05:
                bag.append(c.rng.choice([64, -3]))
            bags.append(bag)
        gathers.append(c.submit(q, t, bags, pool=c.rng.choice(["SUM", "MEAN", "WSUM", "MAX"]),
                                order=c.rng.choice(["STRICT", "RELAXED"]),
                                out=c.rng.choice(["FP32", "BF16"]),
                                oob=c.rng.choice(["ERROR", "SKIP", "CLAMP"]),
                                stream=c.rng.random() < 0.2))
    for record in gathers:
        record.alt_mems, _ = versions(c, updates, tables[record.job.table])
    c.wait()
    c.end()
    return c


@case
def gate_gather_update(seed):
    # A short GATHER and UPDATE mix for the synthesized netlist, which runs far
    # slower than the RTL. A gather runs beside an update of two of its rows,
    # and a second gather after the update's record sees both writes.
    c = Case("gate_gather_update", seed)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=16, rows=16)
    c.activate(0, 1)
    first = c.submit(1, 0, [[1, 3], [5], [3, 8, 9]])
    update = c.submit_update(0, 0, [3, 5, 3])
    alt, after = versions(c, [update])
    first.alt_mems = alt
    c.wait()
    last = c.submit(1, 0, [[3, 2], [5]], pool="WSUM", out="BF16")
    last.mem = flatten(after)
    c.wait()
    c.end()
    return c

@case
def measure_update_throughput(seed):
    # Rows per 1,000 cycles for SGD and row-wise Adagrad on FP32 tables of
    # dimension 128 and 1,024, one job after the other, each on its own table.
    # Indices are drawn with repeats, so some rows wait for their own hazard.
    # A job's span runs from its first row read to its completion record.
    c = Case("measure_update_throughput", seed)
    c.cfg(ar_log=1, rd_fixed=1, rd_fixed_lat=200, aw_stall=0, w_stall=0, b_gap=0,
          b_lat_min=2, b_lat_max=2, timeout=2000000)
    c.standard_start()
    plans = [("sgd_dim128", "SGD", 128, 1024, 512),
             ("adagrad_dim128", "ROWWISE_ADAGRAD", 128, 1024, 512),
             ("sgd_dim1024", "SGD", 1024, 256, 128),
             ("adagrad_dim1024", "ROWWISE_ADAGRAD", 1024, 256, 128)]
    c.rates = {}
    for t, (name, opt, dim, rows, count) in enumerate(plans):
        table = c.table(t, gen=1, fmt="FP32", dim=dim, rows=rows, data="func")
        c.activate(t, 1)
        indices = [c.rng.randrange(rows) for _ in range(count)]
        # A few back-to-back repeats on top of the chance ones
        for k in range(8, count, count // 8):
            indices[k] = indices[k - 1]
        c.mark(name + "_start")
        record = c.submit_update(0, t, indices, opt=opt, lr=0x3C23D70A)
        c.wait(limit=2000000)
        span = name + "_cycles"
        c.read_spans[span] = (table.base, table.base + rows * table.stride, name + "_start",
                              [record.job.tag])
        c.rates[name + "_rows_per_1000_cycles"] = (count, span)
    c.end()
    return c
