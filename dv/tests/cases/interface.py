"""Cases for register-port and ring rules of the interface specification."""

from lg_case import Case, JobRecord, TBL_OK
import lg_ref as ref
from lg_regmap import (REG_ID, REG_CAPS, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                       REG_RETIRED_LO, REG_TBL_CMD_STAT, REG_TBL_SEL, REG_TBL_INFO, REG_TBL_GEN,
                       REG_TBL_BASE_LO, REG_TBL_BASE_HI, REG_TBL_ROWS_LO, REG_TBL_ROWS_HI,
                       REG_TBL_DIM, REG_TBL_FMT, REG_TBL_STRIDE, REG_INV_FIRST, REG_INV_COUNT_LO,
                       REG_INV_COUNT_HI, Q_SQ_BASE_LO, Q_SQ_HEAD, Q_CQ_TAIL, Q_CQ_HEAD, Q_WEIGHT,
                       queue_reg)

CASES = {}

SLVERR = 2
DEFINE = 1
ACTIVATE = 2
INVALIDATE = 3
ID_VALUE = 0x4C475231


def case(function):
    CASES[function.__name__] = function
    return function


def table_command(op, t):
    return op << 8 | t


def stage(c, table):
    for address, value in ((REG_TBL_BASE_LO, table.base & 0xFFFFFFFF),
                           (REG_TBL_BASE_HI, table.base >> 32),
                           (REG_TBL_ROWS_LO, table.rows & 0xFFFFFFFF),
                           (REG_TBL_ROWS_HI, table.rows >> 32), (REG_TBL_DIM, table.dim),
                           (REG_TBL_FMT, table.fmt | table.cache << 8),
                           (REG_TBL_STRIDE, table.stride), (REG_TBL_GEN, table.gen)):
        c.expect_write(address, value)


# Write IDs

@case
def iface_write_ids(seed):
    # Results, error records of every gather cause that writes one, stream
    # packets, UPDATE rows and completion records in one run, so that every
    # write of the engine is judged by its AWID.
    c = Case("iface_write_ids", seed)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(0, 1)
    table = c.slots[0][c.live[0]]
    c.row_error(table, 5)
    c.submit(0, 0, [[1, 2], [3, 70, 4], [6], [9, -7, 2]], oob="ERROR")
    c.submit(0, 0, [[5], [6, 5, 7], [8, 9]])
    job = c.submit(1, 0, [[1], [2, 3], [4], [10, 11]], out_stride=256)
    out = job.job.out_base
    c.error_range(out + 256, out + 256 + 64, ref.RESP_SLVERR, read=False, write=True)
    c.submit(1, 0, c.random_bags(64, 6, 1, 6), out="BF16")
    c.submit(0, 0, c.random_bags(64, 5, 1, 6), stream=True)
    if c.build["update"]:
        c.table(1, gen=1, fmt="FP32", dim=16, rows=32)
        c.activate(1, 1)
        c.submit_update(1, 1, [3, 4, 40, 3], oob="ERROR")
    c.wait()
    c.end()
    return c


# TBL_CMD while a command is pending

@case
def iface_tbl_cmd_while_pending(seed):
    # Each step writes TBL_CMD twice back to back. The second command is an
    # ACTIVATE or DEFINE of a table of its own whose TBL_INFO shows whether it
    # ran. How long the first command stays pending is not specified, so the
    # check judges each pair by the IRQ_STATUS read that follows it.
    c = Case("iface_tbl_cmd_while_pending", seed)
    c.cfg(rd_lat_min=100, rd_lat_max=200)
    c.standard_start()
    gen = 7

    # Targets of the second write: pending slot defined with the staged generation
    def ready_to_activate(t):
        c.table(t, gen=gen - 1, fmt="FP32", dim=16, rows=32)
        c.activate(t, gen - 1)
        c.table(t, gen=gen, fmt="FP32", dim=16, rows=32)

    # Live slot 1 with slot 0 defined reads 7, and 6 once slot 0 is live
    activate_info = (0x1, 1, 0)
    # An undefined table reads 0, and slot 1 defined reads 4
    define_info = (0x6, 0, 4)

    # Invalidation of every row of a cached table
    c.table(2, gen=1, fmt="FP32", dim=16, rows=512, cache=1)
    c.activate(2, 1)
    c.submit(0, 2, c.random_bags(512, 40, 4, 12))
    c.wait()
    for t in (20, 21, 22):
        ready_to_activate(t)
    for t in (20, 21, 22):
        c.expect_write(REG_TBL_GEN, gen)
        c.expect_write(REG_INV_FIRST, 0)
        c.expect_write(REG_INV_COUNT_LO, 0)
        c.expect_write(REG_INV_COUNT_HI, 1)
        c.tbl_cmd_overlap(table_command(INVALIDATE, 2), table_command(ACTIVATE, t),
                          (TBL_OK, TBL_OK), activate_info)

    # DEFINE of a table whose cache lines and fetches must be hidden
    hidden = c.table(3, gen=gen, fmt="FP32", dim=16, rows=256, cache=1, define=False)
    for t in (23, 24):
        stage(c, hidden)
        c.tbl_cmd_overlap(table_command(DEFINE, 3), table_command(DEFINE, t),
                          (TBL_OK, TBL_OK), define_info)

    # ACTIVATE under load, which waits for a gap between two admissions
    c.table(4, gen=gen - 1, fmt="FP32", dim=16, rows=256)
    c.activate(4, gen - 1)
    c.table(4, gen=gen, fmt="FP32", dim=16, rows=256)
    for t in (25, 26):
        ready_to_activate(t)
    for _ in range(4):
        c.submit(0, 4, c.random_bags(256, 40, 4, 16))
    c.delay(300)
    c.expect_write(REG_TBL_GEN, gen)
    c.tbl_cmd_overlap(table_command(ACTIVATE, 4), table_command(ACTIVATE, 25),
                      (TBL_OK, TBL_OK), activate_info)
    c.switch_live(4)
    c.wait()

    # A count of zero finishes at once, so here the second write may be taken
    c.expect_write(REG_INV_FIRST, 0)
    c.expect_write(REG_INV_COUNT_LO, 0)
    c.expect_write(REG_INV_COUNT_HI, 0)
    c.tbl_cmd_overlap(table_command(INVALIDATE, 2), table_command(ACTIVATE, 26),
                      (TBL_OK, TBL_OK), activate_info)

    # Tables 2 and 4 still serve lookups afterwards
    c.submit(0, 2, c.random_bags(512, 8, 1, 8))
    c.submit(0, 4, c.random_bags(256, 8, 1, 8))
    c.wait()
    c.end()
    return c


# Register-port PROT and the first cycle after reset

RW_FIELDS = [
    (REG_IRQ_ENABLE, 0x000FFFFF),
    (REG_TBL_BASE_LO, 0xFFFFFFFF),
    (REG_TBL_ROWS_HI, 0x00000001),
    (REG_TBL_DIM, 0x000007FF),
    (REG_TBL_GEN, 0x0000FFFF),
    (REG_TBL_SEL, 0x0000003F),
]


@case
def iface_axil_prot_first_write(seed):
    # AWPROT and ARPROT take a random value on every access of the run, and
    # every read, write and response must come out as with zero. Each reset
    # is followed by a write in its first cycle, some with a read beside it.
    c = Case("iface_axil_prot_first_write", seed)
    c.cfg(axil_prot=1)
    c.reset()
    caps = c.build["cache"] | c.build["update"] << 1 | 16 << 8 | 64 << 16 | 8 << 24
    for pattern in (0xA5A5A5A5, 0x5A5A5A5A, 0xFFFFFFFF, 0):
        for address, mask in RW_FIELDS:
            c.expect_write(address, pattern)
            c.expect_read(address, pattern, mask=mask)
        c.expect_write(queue_reg(4, Q_WEIGHT), pattern & 0xF or 3)
        c.expect_read(queue_reg(4, Q_WEIGHT), pattern & 0xF or 3, mask=0xF)
    c.expect_read(REG_ID, ID_VALUE)
    c.expect_read(REG_CAPS, caps)
    c.expect_write(REG_ID, 0, resp=SLVERR)
    c.expect_write(REG_TBL_CMD_STAT, 0, resp=SLVERR)
    c.expect_write(queue_reg(4, Q_WEIGHT), 0, resp=SLVERR)
    c.expect_write(0x0FFC, 1, resp=SLVERR)
    c.expect_read(0x0FFC, 0, resp=SLVERR)
    c.expect_write(REG_TBL_DIM, 0x40, resp=SLVERR, strobe=0x3)

    # A gather from start to end with every access under random PROT
    c.queue(0)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(0, 1)
    c.submit(0, 0, c.random_bags(64, 12, 1, 8))
    c.wait()

    # First-cycle writes: taken, refused, and taken beside a read
    c.reset_write(queue_reg(3, Q_WEIGHT), 9, read=(REG_ID, ID_VALUE))
    c.expect_read(queue_reg(3, Q_WEIGHT), 9, mask=0xF)
    c.reset_write(REG_ID, 0x12345678, resp=SLVERR)
    c.expect_read(REG_ID, ID_VALUE)
    c.reset_write(queue_reg(5, Q_WEIGHT), 0, resp=SLVERR, read=(REG_CAPS, caps))
    c.expect_read(queue_reg(5, Q_WEIGHT), 1, mask=0xF)
    c.reset_write(REG_IRQ_ENABLE, 0x0001_0001, read=(REG_ID, ID_VALUE))
    c.expect_read(REG_IRQ_ENABLE, 0x0001_0001)
    c.reset_write(queue_reg(2, Q_SQ_BASE_LO), 0x1234_5680)
    c.expect_read(queue_reg(2, Q_SQ_BASE_LO), 0x1234_5680)
    c.expect_write(REG_IRQ_ENABLE, 0)

    # The engine still runs a job after the last of these resets
    c.queue(0)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(0, 1)
    c.submit(0, 0, c.random_bags(64, 8, 1, 8))
    c.wait()
    c.end()
    c.targets["awprot_values"] = (">=", 8)
    c.targets["arprot_values"] = (">=", 8)
    return c


# Ring indices past 65,535

def empty_job(c, q, t, arrays):
    """A GATHER job with no bag, sharing its arrays with every other one."""
    tag = c.next_tag
    c.next_tag += 1
    job = ref.Job(queue=q, table=t, tag=tag, bags=0, num_indices=0, idx_base=arrays,
                  off_base=arrays, out_base=arrays, out_stride=64, err_base=arrays)
    record = JobRecord(job, [(c.live[t], c.slots[t][c.live[t]])], False)
    record.open = True
    record.ring_index = c.queues[q]["jobs"]
    record.epoch = c.epoch
    c.jobs.append(record)
    c.queues[q]["jobs"] += 1
    c.line("lg_submit", q, 0, t, 0, 0, tag, -1, 0, 0, arrays, arrays, 0, arrays, 64, arrays, 0, 0,
           0)


def consume(c, q, count, limit=400000):
    """Take records up to count; jobs are closed from the newest back."""
    c.line("wait_cq", q, count, limit)
    for record in reversed(c.jobs):
        if record.ring_index < count and not record.open:
            break
        if record.ring_index < count:
            record.open = False


@case
def iface_ring_index_wrap(seed):
    # Queue 0 runs 65,600 jobs, so SQ_HEAD, SQ_TAIL, CQ_TAIL and CQ_HEAD all
    # pass 0xFFFF. Jobs without bags carry the indices most of the way, and
    # jobs with bags sit on both sides of the wrap. The completion ring is
    # left full across the wrap (CQ_HEAD 0xFFF8, CQ_TAIL 0x0008) to check the
    # full rule and admission there.
    c = Case("iface_ring_index_wrap", seed)
    c.cfg(rd_lat_min=2, rd_lat_max=8, ar_stall=0, r_gap=0, aw_stall=0, w_stall=0, b_gap=0,
          b_lat_min=1, b_lat_max=4, ring_batch=1, max_cycles=8000000)
    c.reset()
    sq_log = 8
    cq_log = 4
    c.queue(0, sq_log=sq_log, cq_log=cq_log)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=64)
    c.activate(0, 1)
    arrays = c.alloc(64)
    c.mem.write(arrays, bytes(8))

    chunk = 1 << (sq_log - 1)
    real_from = 0xFFE0
    while c.queues[0]["jobs"] < real_from:
        for _ in range(min(chunk, real_from - c.queues[0]["jobs"])):
            empty_job(c, 0, 0, arrays)
        c.line("doorbell", 0)
        consume(c, 0, c.queues[0]["jobs"])

    # Jobs with bags up to CQ_HEAD 0xFFF8
    for _ in range(24):
        c.submit(0, 0, c.random_bags(64, 3, 1, 5), oob="ERROR").after = set()
    c.line("doorbell", 0)
    consume(c, 0, 0xFFF8)

    # Full across the wrap: 16 records written, the 17th job not admitted
    for number in range(40):
        bags = c.random_bags(64, 2, 1, 4)
        if number % 3 == 0:
            bags[0].append(99)
        c.submit(0, 0, bags, oob="ERROR").after = set()
    c.line("doorbell", 0)
    c.line("poll", queue_reg(0, Q_CQ_TAIL), 0xFFFF, 0x0008, 100000)
    c.delay(2000)
    c.expect_read(queue_reg(0, Q_CQ_TAIL), 0x0008, mask=0xFFFF)
    c.expect_read(queue_reg(0, Q_SQ_HEAD), 0x0008, mask=0xFFFF)
    c.expect_read(queue_reg(0, Q_CQ_HEAD), 0xFFF8, mask=0xFFFF)
    consume(c, 0, c.queues[0]["jobs"])
    c.expect_read(queue_reg(0, Q_SQ_HEAD), c.queues[0]["jobs"] & 0xFFFF, mask=0xFFFF)
    c.expect_read(queue_reg(0, Q_CQ_TAIL), c.queues[0]["jobs"] & 0xFFFF, mask=0xFFFF)
    c.end()
    return c


# DEFINE against a slot whose count has just reached zero

@case
def iface_define_reports_retirement(seed):
    # Each round runs jobs on the live slot, activates the other one and then
    # writes DEFINE again and again into the slot it left. The DEFINE is BUSY
    # while those jobs hold the slot. The one that is taken must find the
    # retirement already reported. The tries land a few cycles apart, so some
    # of them fall just after the last job's completion record.
    c = Case("iface_define_reports_retirement", seed)
    c.cfg(rd_lat_min=60, rd_lat_max=160)
    c.standard_start(queues=(0, 1))
    t = 9
    rows = 256
    c.table(t, gen=1, fmt="FP32", dim=16, rows=rows)
    c.activate(t, 1)
    c.table(t, gen=2, fmt="FP32", dim=16, rows=rows)
    for number in range(6):
        # Both jobs are admitted once their index arrays are read
        for q in (0, 1):
            job = c.submit(q, t, c.random_bags(rows, 10 + 6 * number, 2, 10)).job
            c.line("wait_ar", job.idx_base, job.idx_base + 64, 100000)
        c.expect_write(REG_RETIRED_LO, 1 << t)
        c.expect_write(REG_IRQ_STATUS, 1 << 18)
        c.activate(t, number + 2)
        following = c.table(t, gen=number + 3, fmt="FP32", dim=16, rows=rows, define=False)
        c.define_spin(t, following, tries=40000)
        c.wait()
    c.activate(t, 8)
    c.submit(0, t, c.random_bags(rows, 8, 1, 8))
    c.wait()
    c.end()
    return c
