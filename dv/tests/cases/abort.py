"""Abort cases."""

import copy

from lg_case import Case
import lg_ref as ref
from update import flatten, versions

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


@case
def abort_shared_row_slverr(seed):
    # One row shared by bags of three queues while one queue aborts and the fetch fails
    c = Case("abort_shared_row_slverr", seed)
    c.cfg(rd_lat_min=150, rd_lat_max=400)
    c.standard_start(queues=(0, 1, 2))
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=32)
    c.activate(0, 1)
    c.row_error(t, 9, ref.RESP_SLVERR)
    jobs = []
    for q in (0, 1, 2):
        bags = [[9, c.rng.randrange(32)] if b % 2 == 0 else [c.rng.randrange(32) for _ in range(4)]
                for b in range(30)]
        jobs.append(c.submit(q, 0, bags))
    c.line("wait_ar", t.row_address(9) - t.row_address(9) % 64, t.row_address(9) + 256, 100000)
    c.line("lg_queue_abort", 1)
    jobs[1].may_abort = True
    c.wait(queues=[0, 2])
    c.line("wait_cq", 1, 1, 100000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.end()
    return c


@case
def abort_stalled_stream(seed):
    c = Case("abort_stalled_stream", seed)
    c.cfg(sink_stall=100)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=64, rows=32)
    c.activate(0, 1)
    first = c.submit(0, 0, c.random_bags(32, 20, 1, 4), stream=True)
    c.delay(2000)
    c.line("lg_queue_abort", 0)
    first.may_abort = True
    c.cfg(sink_stall=0)
    c.line("wait_cq", 0, 1, 100000)
    c.line("lg_queue_resume", 0)
    c.submit(0, 0, c.random_bags(32, 5, 1, 4), stream=True)
    c.wait()
    c.end()
    return c


def queue_reg(q, offset):
    return 0x1000 + 0x40 * q + offset


@case
def abort_row_error_three_queues(seed):
    # Row 9 is shared by bags of three queues and its read fails only after
    # queue 1 has been aborted, so queues 0 and 2 get ROW_READ records and
    # queue 1 gets ABORTED records and nothing else.
    c = Case("abort_row_error_three_queues", seed)
    c.cfg(rd_lat_min=300, rd_lat_max=500)
    c.standard_start(queues=(0, 1, 2))
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(0, 1)
    c.row_error(t, 9, ref.RESP_SLVERR)
    jobs = []
    for q in (0, 1, 2):
        bags = [[c.rng.randrange(10, 64) for _ in range(3)] + ([9] if b % 3 == 0 else [])
                for b in range(24)]
        jobs.append(c.submit(q, 0, bags))
    row = t.row_address(9)
    c.line("wait_ar", row - row % 64, row + t.row_bytes, 100000)
    c.abort(1)
    jobs[1].may_abort = True
    jobs[1].only_aborted = True
    c.wait(queues=[0, 2])
    c.line("wait_cq", 1, 1, 100000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_staged_unframed(seed):
    # Queue 0 holds every lane with eight long bags, so queue 1's job is
    # admitted and its index blocks are staged but none of its bags is
    # framed. Queue 1 is aborted while the staged reads are still in flight,
    # and queue 2 stages its own bags right after.
    c = Case("abort_staged_unframed", seed)
    c.cfg(rd_lat_min=300, rd_lat_max=600)
    c.standard_start(queues=(0, 1, 2))
    rows = 4096
    t = c.table(0, gen=1, fmt="BF16", dim=64, rows=rows, data="func")
    c.activate(0, 1)
    c.submit(0, 0, [[c.rng.randrange(rows) for _ in range(400)] for _ in range(8)])
    c.line("wait_ar", t.base, t.base + rows * t.stride, 100000)
    victim = c.submit(1, 0, c.random_bags(rows, 24, 4, 8))
    victim.may_abort = True
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 4 * 24 * 8, 100000)
    c.abort(1)
    c.submit(2, 0, c.random_bags(rows, 32, 4, 8))
    c.wait(queues=[0, 2])
    c.line("wait_cq", 1, 1, 100000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_strict_landed_unlanded(seed):
    # Latencies from 20 to 600 cycles leave each STRICT bag of queue 1 with
    # rows that have landed behind an earlier row that has not. Half of the
    # rows are shared with queue 0. The queue is then resumed with new work,
    # which reuses the lanes that were draining.
    c = Case("abort_strict_landed_unlanded", seed)
    c.cfg(rd_lat_min=20, rd_lat_max=600)
    c.standard_start(queues=(0, 1))
    rows = 2048
    c.table(0, gen=1, fmt="FP32", dim=64, rows=rows, data="func")
    c.activate(0, 1)
    c.submit(0, 0, [[c.rng.randrange(256) for _ in range(32)] for _ in range(48)])
    victim = c.submit(1, 0, [[c.rng.randrange(256) if i % 2 else c.rng.randrange(256, rows)
                              for i in range(32)] for _ in range(48)])
    victim.may_abort = True
    c.line("wait_ar", victim.job.idx_base, victim.job.idx_base + 64, 100000)
    c.delay(600)
    c.abort(1)
    c.line("lg_queue_resume", 1)
    c.submit(1, 0, [[c.rng.randrange(rows) for _ in range(32)] for _ in range(24)])
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_hazard_chain(seed):
    # Eight updates of one row in a row chain their write hazards, and
    # single-row gathers of it from queues 0 and 1 wait behind the chain.
    # Queue 1 is aborted right after the first update read of the row.
    c = Case("abort_hazard_chain", seed)
    c.cfg(rd_lat_min=150, rd_lat_max=250)
    c.standard_start(queues=(0, 1, 2))
    t = c.table(0, gen=1, fmt="FP32", dim=128, rows=16, stride=512)
    c.activate(0, 1)
    update = c.submit_update(2, 0, [4] * 8)
    gathers = [c.submit(q, 0, [[4]] * 32) for q in (0, 1)]
    versions = []
    mem = copy.deepcopy(c.mem)
    for k in range(8):
        step = copy.deepcopy(update.job)
        step.idx_base += 4 * k
        step.wgt_base += 4 * t.dim * k
        step.num_indices = 1
        ref.apply_update(mem, step, t)
        versions.append(copy.deepcopy(mem))
    for record in gathers:
        record.alt_mems = versions
    gathers[1].may_abort = True
    row = t.row_address(4)
    c.line("wait_ar", row, row + t.row_bytes, 100000)
    c.abort(1)
    c.wait(queues=[0, 2])
    c.line("wait_cq", 1, 1, 100000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.end()
    return c


@case
def abort_during_activation(seed):
    # Generation 2 goes live while queue 1 is aborting. Jobs admitted before
    # the change use generation 1, and slot 1 retires once the last of them,
    # aborted or not, is gone.
    c = Case("abort_during_activation", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=300)
    c.standard_start(queues=(0, 1))
    rows = 1024
    c.table(0, gen=1, fmt="BF16", dim=64, rows=rows, data="func")
    c.activate(0, 1)
    for q in (0, 1):
        for _ in range(3):
            record = c.submit(q, 0, c.random_bags(rows, 40, 4, 16))
            record.may_abort = q == 1
    c.table(0, gen=2, fmt="BF16", dim=64, rows=rows, data="func")
    c.delay(800)
    c.abort_start(1)
    c.activate(0, 2)
    c.abort_wait(1)
    c.line("lg_queue_resume", 1)
    for q in (0, 1):
        c.submit(q, 0, c.random_bags(rows, 20, 4, 16))
    c.wait()
    c.line("poll", 0x0020, 1, 1, 20000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_paused_queue(seed):
    # Queue 1 is paused with a deep backlog, which leaves bags staged but not
    # started, and then aborted. RESUME runs the descriptors left in its ring.
    c = Case("abort_paused_queue", seed)
    c.cfg(rd_lat_min=50, rd_lat_max=250)
    c.standard_start(queues=(0, 1))
    rows = 1024
    c.table(0, gen=1, fmt="BF16", dim=64, rows=rows, data="func")
    c.activate(0, 1)
    c.submit(0, 0, c.random_bags(rows, 60, 4, 16))
    for _ in range(4):
        c.submit(1, 0, c.random_bags(rows, 40, 4, 16)).may_abort = True
    c.delay(400)
    c.line("lg_queue_pause", 1)
    c.expect_read(queue_reg(1, 0x2C), 2, mask=7)
    c.abort(1)
    c.expect_read(queue_reg(1, 0x2C), 6, mask=7)
    c.line("lg_queue_resume", 1)
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_reset_mid_abort(seed):
    # Reset lands while queue 1 is ABORTING. The first cycle after reset
    # takes a register read, every queue is IDLE, and new work runs.
    c = Case("abort_reset_mid_abort", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=400)
    c.standard_start(queues=(0, 1))
    rows = 512
    c.table(0, gen=1, fmt="FP32", dim=64, rows=rows)
    c.activate(0, 1)
    for q in (0, 1):
        c.submit(q, 0, c.random_bags(rows, 60, 8, 16)).may_abort = q == 1
    c.delay(600)
    c.abort_start(1)
    c.delay(20)
    c.reset(6)
    for q in (0, 1):
        c.expect_read(queue_reg(q, 0x2C), 0, mask=7)
        c.expect_read(queue_reg(q, 0x10), 0)
    c.queue(0)
    c.queue(1)
    c.table(0, gen=5, fmt="FP32", dim=64, rows=rows)
    c.activate(0, 5)
    for q in (0, 1):
        c.submit(q, 0, c.random_bags(rows, 20, 1, 8))
    c.wait()
    c.end()
    return c


@case
def abort_resume_from_head(seed):
    # Six jobs wait in queue 0's ring when it is aborted. The jobs admitted
    # before the abort (those below SQ_HEAD) may end ABORTED; RESUME must run
    # every later one from SQ_HEAD to a normal completion.
    c = Case("abort_resume_from_head", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=300)
    c.standard_start(queues=(0, 1))
    rows = 1024
    c.table(0, gen=1, fmt="FP32", dim=32, rows=rows)
    c.activate(0, 1)
    jobs = [c.submit(0, 0, c.random_bags(rows, 24, 4, 12)) for _ in range(6)]
    for record in jobs:
        record.may_abort = True
    c.submit(1, 0, c.random_bags(rows, 60, 4, 12))
    c.line("wait_ar", jobs[0].job.idx_base, jobs[0].job.idx_base + 64, 100000)
    c.delay(300)
    c.abort(0)
    c.line("lg_queue_resume", 0)
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_two_queues_together(seed):
    # Queues 2 and 3 are aborted by two Q_CMD writes back to back while
    # queues 0 and 1 carry the BF16 load of the throughput case. Each abort is
    # timed on its own, and both queues run new work after RESUME.
    c = Case("abort_two_queues_together", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200, ar_log=0, aw_stall=0, w_stall=0, b_gap=0,
          b_lat_min=2, b_lat_max=2)
    c.standard_start(queues=(0, 1, 2, 3))
    rows = 1 << 20
    c.table(0, gen=1, fmt="BF16", dim=128, rows=rows, stride=256, data="func")
    c.activate(0, 1)

    def load(bags):
        return [[c.rng.randrange(rows) for _ in range(32)] for _ in range(bags)]

    loaded = [c.submit(q, 0, load(48)) for q in (0, 1)]
    c.loaded_through_aborts = [r.job.tag for r in loaded]
    for q in (2, 3):
        for _ in range(2):
            c.submit(q, 0, load(16)).may_abort = True
    c.delay(1500)
    c.line("lg_queue_abort_burst", 0b1100)
    c.line("lg_queue_abort_wait_all")
    for q in (2, 3):
        c.line("lg_queue_resume", q)
        c.submit(q, 0, load(8))
    c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


FULL_PORTS = dict(rd_fixed=1, rd_fixed_lat=200, ar_log=0, aw_stall=0, w_stall=0, b_gap=0,
                  b_lat_min=2, b_lat_max=2)
LOAD_ROWS = 1 << 20


def load_table(c, t):
    """The BF16 table of the throughput case, dimension 128 over a million rows."""
    c.table(t, gen=1, fmt="BF16", dim=128, rows=LOAD_ROWS, stride=256, data="func")
    c.activate(t, 1)


def load(c, bags, rows=LOAD_ROWS, indices=32):
    return [[c.rng.randrange(rows) for _ in range(indices)] for _ in range(bags)]


def wait_write_phase(c, t, gather_queues, update_queue):
    """Abort one of two queues whose lanes wait for row 7 behind UPDATE writes.

    Row 7 of table t is written three times in a row, so it stays under a
    hazard for about three read round trips. The update's read of row 40
    shows that the first lookup of row 7 has taken its hazard.
    """
    table = c.slots[t][c.live[t]]
    aborted, other = gather_queues
    for q in gather_queues:
        c.weight(q, 2)
    shared = [c.submit(q, t, [[7] + [c.rng.randrange(8, 40) for _ in range(3)] for _ in range(64)])
              for q in gather_queues]
    c.delay(1000)
    update = c.submit_update(update_queue, t, [7, 40, 7, 7])
    images, _ = versions(c, [update])
    for record in shared:
        record.alt_mems = images
    shared[0].may_abort = True
    c.line("wait_ar", table.row_address(40), table.row_address(40) + table.row_bytes, 100000)
    c.delay(600)
    c.abort_start(aborted)
    # Looked up once the first write is pending, so the original row is wrong
    later = c.submit(other, t, [[7] + [c.rng.randrange(8, 40) for _ in range(3)] for _ in range(16)])
    later.mem = flatten(images[0])
    later.alt_mems = images[1:]
    c.abort_wait(aborted)
    for q in gather_queues:
        c.weight(q, 1)
    return shared, later


def straddle_table(c, t):
    """FP32 rows of 512 bytes at a 576-byte stride, so about one in seven crosses 4 KB."""
    table = c.table(t, gen=1, fmt="FP32", dim=128, rows=32, stride=576)
    c.activate(t, 1)
    return table


def update_abort_phase(c, t, gather_queues, update_queue):
    """Abort an UPDATE while gathers of two other queues wait for its rows.

    The update names rows 0 to 23 of table t once each, and every bag holds
    one of them, so each bag must see its row wholly old or wholly new.
    """
    for q in gather_queues:
        c.weight(q, 2)
    gathers = [c.submit(q, t, [[c.rng.randrange(24)] + [c.rng.randrange(24, 32) for _ in range(2)]
                               for _ in range(64)])
               for q in gather_queues]
    c.delay(800)
    rows = list(range(24))
    c.rng.shuffle(rows)
    update = c.submit_update(update_queue, t, rows)
    update.may_abort = True
    update.must_abort = True
    images, _ = versions(c, [update])
    for record in gathers:
        record.alt_mems = images
    c.line("wait_ar", update.job.wgt_base, update.job.wgt_base + 512, 100000)
    c.delay(600)
    c.abort(update_queue)
    for q in gather_queues:
        c.weight(q, 1)
    return gathers, update


def all_queues_phase(c, gather_table, cached_table, update_table):
    """Load every queue, then abort all 16 with back-to-back Q_CMD writes.

    Queues 0 to 11 share 2,048 rows of the BF16 table and queues 12 and 13
    share 256 rows of the cached one. Queue 14 gathers rows that queue 15
    updates.
    """
    records = []
    for q in range(12):
        for _ in range(2):
            records.append(c.submit(q, gather_table, load(c, 12, 2048)))
    for q in (12, 13):
        for _ in range(2):
            records.append(c.submit(q, cached_table, [[c.rng.randrange(256) for _ in range(16)]
                                                      for _ in range(12)]))
    gathers = c.submit(14, update_table, [[c.rng.randrange(16)] + [c.rng.randrange(16, 64)
                                                                   for _ in range(3)]
                                          for _ in range(40)])
    update = c.submit_update(15, update_table, c.rng.sample(range(16), 16))
    images, _ = versions(c, [update])
    gathers.alt_mems = images
    records += [gathers, update]
    for record in records:
        record.may_abort = True
    c.delay(1500)
    c.line("lg_queue_abort_burst", 0xFFFF)
    c.line("lg_queue_abort_wait_all")
    for q in range(16):
        c.line("lg_queue_resume", q)
    return records


@case
def abort_all_queues(seed):
    # Each queue's abort is timed from its own Q_CMD write, and every queue
    # frames new bags after RESUME.
    c = Case("abort_all_queues", seed)
    c.cfg(**FULL_PORTS)
    c.standard_start(queues=range(16))
    load_table(c, 0)
    c.table(1, gen=1, fmt="BF16", dim=64, rows=1024, cache=1, data="func")
    c.activate(1, 1)
    c.table(2, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(2, 1)
    all_queues_phase(c, 0, 1, 2)
    for q in range(12):
        c.submit(q, 0, load(c, 2, 2048))
    for q in (12, 13):
        c.submit(q, 1, [[c.rng.randrange(256) for _ in range(16)] for _ in range(4)])
    c.wait()
    c.line("abort_report", "abort_all_cycles")
    c.targets["abort_cycles_max"] = ("<=", 1000)
    for t in (0, 1, 2):
        c.refcounts_zero(t)
    c.end()
    return c


@case
def abort_wait_write_shared(seed):
    # Design review case R3-5. Four queues of 64-index bags keep both read
    # ports full, so every read of row 7 queues behind the load.
    c = Case("abort_wait_write_shared", seed)
    c.cfg(**FULL_PORTS)
    c.standard_start(queues=(0, 1, 2, 3, 4, 5, 9))
    load_table(c, 0)
    c.table(1, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(1, 1)
    loaded = [c.submit(q, 0, load(c, 12, indices=64)) for q in (0, 1, 2, 4)]
    c.loaded_through_aborts = [r.job.tag for r in loaded]
    wait_write_phase(c, 1, (3, 5), 9)
    c.wait(queues=[0, 1, 2, 4, 5, 9])
    c.line("wait_cq", 3, 1, 100000)
    c.line("abort_report", "abort_wait_write_cycles")
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(1)
    c.end()
    return c


@case
def abort_update_gathers_waiting(seed):
    # Design review case R3-3, with both read ports full
    c = Case("abort_update_gathers_waiting", seed)
    c.cfg(**FULL_PORTS)
    c.standard_start(queues=(0, 1, 2, 3, 4, 6, 9))
    load_table(c, 0)
    straddle_table(c, 1)
    loaded = [c.submit(q, 0, load(c, 12, indices=64)) for q in (0, 1, 2, 3)]
    c.loaded_through_aborts = [r.job.tag for r in loaded]
    update_abort_phase(c, 1, (4, 6), 9)
    c.wait(queues=[0, 1, 2, 3, 4, 6])
    c.line("wait_cq", 9, 1, 100000)
    c.line("abort_report", "abort_update_cycles")
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(1)
    c.end()
    return c


@case
def measure_abort_time(seed):
    # BF16 rows of dimension 128, uniform over a million rows, 32 indices per
    # bag, STRICT, fixed 200-cycle latency. All 16 queues are aborted
    # together first. Then queues 0 to 2 carry the load while queue 3 is
    # aborted six times, and the wait-write and update abort phases follow.
    c = Case("measure_abort_time", seed)
    c.cfg(timeout=2000000, **FULL_PORTS)
    c.standard_start(queues=range(16))
    load_table(c, 0)
    c.table(1, gen=1, fmt="BF16", dim=64, rows=1024, cache=1, data="func")
    c.activate(1, 1)
    c.table(2, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(2, 1)
    straddle_table(c, 3)
    c.table(4, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(4, 1)

    all_queues_phase(c, 0, 1, 2)
    c.line("abort_report", "abort_all_cycles")

    # Enough work on queues 0 to 2 to keep them busy past the last abort
    loaded = [c.submit(q, 0, load(c, 48)) for q in (0, 1, 2) for _ in range(3)]
    c.loaded_through_aborts = [r.job.tag for r in loaded]
    for round_ in range(6):
        for _ in range(2):
            c.submit(3, 0, load(c, 16)).may_abort = True
        c.delay(1500)
        c.abort(3)
        c.line("lg_queue_resume", 3)
    c.line("abort_report", "abort_alone_cycles")

    wait_write_phase(c, 4, (5, 6), 9)
    c.line("abort_report", "abort_wait_write_cycles")
    update_abort_phase(c, 3, (11, 12), 10)
    c.line("abort_report", "abort_update_cycles")

    c.wait(limit=2000000)
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.end()
    return c


@case
def abort_behind_page_results(seed):
    # Every lane ahead of queue 7's bags in the output holds a 4 KB FP32
    # result of queue 12 (single-row MAX bags of dimension 1,024, two bursts
    # where a result crosses 4 KB), and queue 2's row-wise Adagrad updates of
    # the same rows write 4 KB rows on the same port. Queue 7's framed bags
    # must still leave as ABORTED records, and its jobs complete, within the
    # bound. Each round updates 16 rows of its own, so every gather of a round
    # sees its row as it was before the round or after one of its updates.
    c = Case("abort_behind_page_results", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200, ar_log=0, aw_stall=0, w_stall=0, b_gap=0,
          b_lat_min=2, b_lat_max=40)
    c.standard_start(queues=(2, 7, 12))
    c.table(12, gen=1, fmt="FP32", dim=1024, rows=48, stride=4096)
    c.activate(12, 1)
    rows = 100000
    c.table(3, gen=1, fmt="BF16", dim=128, rows=rows, data="func")
    c.activate(3, 1)
    order = list(range(48))
    c.rng.shuffle(order)
    state = None
    for round_ in range(3):
        picked = order[16 * round_:16 * round_ + 16]
        halves = (picked[:8], picked[8:])
        gathers = [c.submit(12, 12, [[r] for r in half], pool="MAX") for half in halves]
        updates = []
        for half in halves:
            update = c.submit_update(2, 12, half, opt="ROWWISE_ADAGRAD", state_base=state)
            state = update.job.state_base
            updates.append(update)
        images, _ = versions(c, updates)
        for record in gathers:
            record.alt_mems = images
        for _ in range(3):
            victim = c.submit(7, 3, c.random_bags(rows, c.rng.randint(12, 16), 8, 32),
                              pool=c.rng.choice(("SUM", "MEAN", "MAX", "WSUM")),
                              order=c.rng.choice(("STRICT", "RELAXED")),
                              out=c.rng.choice(("FP32", "BF16")))
            victim.may_abort = True
        c.delay(1490)
        c.abort(7)
        c.line("lg_queue_resume", 7)
        c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    for t in (3, 12):
        c.refcounts_zero(t)
    c.end()
    return c


UPDATE_PAGE_QUEUES = ((2, 12), (5, 13), (9, 14))


@case
def abort_beside_update_writes(seed):
    # Two or three update queues each hold three UPDATE jobs of 4 KB FP32
    # rows, so every row leaves as one 64-beat burst that owns the write port
    # while the update unit computes it. Queue 7 fills all eight lanes with
    # bags of table 3 and is aborted five times while those jobs run, and its
    # ABORTED error and completion records must still be written within the
    # bound. Nobody updates table 3 and every update job has rows of its own,
    # so gathers and row updates are checked as usual.
    c = Case("abort_beside_update_writes", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200, r_interleave=0, ar_log=0, aw_stall=0, w_stall=0,
          b_gap=0, b_lat_min=2, b_lat_max=40)
    c.standard_start(queues=[q for q, _ in UPDATE_PAGE_QUEUES] + [7])
    state = {}
    for _, t in UPDATE_PAGE_QUEUES:
        c.skip_to(4096)
        c.table(t, gen=1, fmt="FP32", dim=1024, rows=64, stride=4096)
        c.activate(t, 1)
        state[t] = c.alloc(4 * 64)
        c.mem.write(state[t], b"".join(((c.rng.randint(118, 126) << 23)
                                        | c.rng.getrandbits(23)).to_bytes(4, "little")
                                       for _ in range(64)))
    rows = 100000
    c.table(3, gen=1, fmt="BF16", dim=128, rows=rows, data="func")
    c.activate(3, 1)

    for _ in range(2):
        opt = c.rng.choice(("SGD", "ROWWISE_ADAGRAD"))
        for q, t in UPDATE_PAGE_QUEUES[:c.rng.choice((2, 3))]:
            picked = c.rng.sample(range(64), 48)
            for job in range(3):
                count = c.rng.randint(8, 16)
                c.submit_update(q, t, picked[16 * job:16 * job + count], opt=opt,
                                state_base=state[t])

        # Row writes are under way before queue 7 rings
        c.delay(1000)
        for _ in range(5):
            for _ in range(2):
                victim = c.submit(7, 3, c.random_bags(rows, c.rng.randint(8, 12), 64, 200),
                                  pool=c.rng.choice(("SUM", "MEAN", "MAX", "WSUM")),
                                  order=c.rng.choice(("STRICT", "RELAXED")),
                                  out=c.rng.choice(("FP32", "BF16")))
                victim.may_abort = True
            c.delay(c.rng.randint(600, 2000))
            c.abort(7)
            c.line("lg_queue_resume", 7)
        c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    for t in [t for _, t in UPDATE_PAGE_QUEUES] + [3]:
        c.refcounts_zero(t)
    c.end()
    return c


# 1024.0 in FP32
FILLED = 0x44800000


def lane_reuse(name, seed, latency, delays):
    """Abort queue 7 once per delay while queue 0's bags wait for its lanes.

    Queue 7 sums rows of table 37, whose every element is 1024.0, and queue 0
    sums ordinary rows of table 36, whose sums of four stay below 512 in
    magnitude. Queue 0 rings 30 cycles after queue 7, so queue 7 holds six
    lanes and queue 0 two, and queue 0's later bags are framed on queue 7's
    lanes as soon as the abort frees them. A partial sum of queue 7, a
    multiple of 1024.0, shows plainly in any result of queue 0 that takes it.
    """
    c = Case(name, seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=latency, ring_batch=1)
    c.standard_start(queues=(0, 7))
    filled = c.table(37, gen=1, fmt="FP32", dim=16, rows=64, stride=64)
    for row in range(filled.rows):
        c.write_row(filled, row, FILLED.to_bytes(4, "little") * filled.dim)
    c.activate(37, 1)
    c.table(36, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(36, 1)

    for delay in delays:
        victim = c.submit(7, 37, [[c.rng.randrange(64) for _ in range(4)] for _ in range(6)])
        victim.may_abort = True
        victim.only_aborted = True
        c.submit(0, 36, [[c.rng.randrange(64) for _ in range(4)] for _ in range(6)])
        c.line("doorbell", 7)
        c.delay(30)
        c.line("doorbell", 0)
        c.delay(delay)
        c.abort(7)
        c.line("lg_queue_resume", 7)
        c.wait()

    c.targets["abort_cycles_max"] = ("<=", 1000)
    for t in (36, 37):
        c.refcounts_zero(t)
    c.end()
    return c


@case
def abort_lane_reuse(seed):
    # The abort must land while an end marker of one of queue 7's bags is
    # between lg_assemble and lg_reduce. That window is a few cycles wide and
    # the register port's random delays move it, so we try every delay.
    return lane_reuse("abort_lane_reuse", seed, 30, range(140, 211))


@case
def abort_lane_reuse_fast_memory(seed):
    return lane_reuse("abort_lane_reuse_fast_memory", seed, 10, range(60, 121))


@case
def abort_behind_row_reads(seed):
    # Queues 10 to 12 gather 4 KB FP32 rows of table 20 into FP32 or BF16
    # results, some of which cross 4 KB, and queues 2 and 3 run row-wise
    # Adagrad updates of rows that cross 4 KB. The gathers are rung first, so
    # their row bursts and the updates' gradient reads fill both read ports
    # together. Queue 7 is aborted 550 to 620 cycles after its doorbells,
    # around the reads of its second index blocks, so those reads return
    # behind the row bursts already on their port.
    c = Case("abort_behind_row_reads", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200, r_interleave=0, ar_log=0, aw_stall=0, w_stall=0,
          b_gap=0, b_lat_min=2, b_lat_max=40)
    updaters = {2: 12, 3: 13}
    gatherers = (10, 11, 12)
    victim_queue = 7
    c.standard_start(queues=sorted(updaters) + [victim_queue] + list(gatherers))
    for t in updaters.values():
        c.skip_to(4096, 64 * c.rng.randint(1, 63))
        c.table(t, gen=1, fmt="FP32", dim=1024, rows=64, stride=4096)
        c.activate(t, 1)
    page_rows = 200000
    c.skip_to(4096)
    c.table(20, gen=1, fmt="FP32", dim=1024, rows=page_rows, data="func")
    c.activate(20, 1)
    rows = 100000
    c.table(3, gen=1, fmt="BF16", dim=128, rows=rows, data="func")
    c.activate(3, 1)

    states = {}
    for round_ in range(4):
        for q in gatherers:
            for _ in range(2):
                out = c.rng.choice(("FP32", "BF16"))
                size = 1024 * (4 if out == "FP32" else 2)
                c.submit(q, 20, c.random_bags(page_rows, c.rng.randint(4, 8), 4, 8),
                         pool=c.rng.choice(("SUM", "MEAN", "MAX", "WSUM")), out=out,
                         out_stride=size + 4 * c.rng.choice((0, 0, 1, 15)))
        for q, t in updaters.items():
            first = c.rng.randint(8, 16)
            picked = c.rng.sample(range(64), first + c.rng.randint(8, 16))
            for part in (picked[:first], picked[first:]):
                update = c.submit_update(q, t, part, opt="ROWWISE_ADAGRAD",
                                         state_base=states.get(t))
                states[t] = update.job.state_base
        for _ in range(3):
            victim = c.submit(victim_queue, 3, c.random_bags(rows, c.rng.randint(12, 16), 8, 32),
                              pool=c.rng.choice(("SUM", "MEAN", "MAX", "WSUM")),
                              order=c.rng.choice(("STRICT", "RELAXED")),
                              out=c.rng.choice(("FP32", "BF16")))
            victim.may_abort = True
        c.delay(c.rng.randint(550, 620))
        c.abort(victim_queue)
        c.line("lg_queue_resume", victim_queue)
        c.wait()
    c.targets["abort_cycles_max"] = ("<=", 1000)
    for t in (3, 20) + tuple(updaters.values()):
        c.refcounts_zero(t)
    c.end()
    return c
