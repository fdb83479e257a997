"""Cases for rules of the interface specification that no other case checks."""

import copy

from lg_case import Case, TBL_INVALID, TBL_NOT_DEFINED
import lg_fp as fp
import lg_ref as ref
from update import straddling_table
import lg_regmap as rm
from lg_regmap import (REG_ID, REG_CAPS, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_RETIRED_LO,
                       REG_RETIRED_HI, REG_TBL_CMD_STAT, REG_TBL_SEL, REG_TBL_INFO, REG_TBL_REFCNT,
                       REG_TBL_GENS, Q_SQ_BASE_LO, Q_SQ_BASE_HI, Q_SQ_SIZE, Q_SQ_TAIL, Q_SQ_HEAD,
                       Q_CQ_BASE_LO, Q_CQ_BASE_HI, Q_CQ_SIZE, Q_CQ_TAIL, Q_CQ_HEAD, Q_CMD, Q_STATUS,
                       Q_WEIGHT, queue_reg)

CASES = {}

SLVERR = 2

IDLE = rm.QS_IDLE
RUNNING = rm.QS_RUNNING
PAUSED = rm.QS_PAUSED
DRAINING = rm.QS_DRAINING
ERROR = rm.QS_ERROR
ABORTING = rm.QS_ABORTING
ABORTED = rm.QS_ABORTED

# Read-write registers and the bits of their fields
GLOBAL_FIELDS = [
    (REG_IRQ_ENABLE, 0x000FFFFF),
    (rm.REG_TBL_BASE_LO, 0xFFFFFFFF),
    (rm.REG_TBL_BASE_HI, 0xFFFFFFFF),
    (rm.REG_TBL_ROWS_LO, 0xFFFFFFFF),
    (rm.REG_TBL_ROWS_HI, 0x00000001),
    (rm.REG_TBL_DIM, 0x000007FF),
    (rm.REG_TBL_FMT, 0x00000107),
    (rm.REG_TBL_STRIDE, 0xFFFFFFFF),
    (rm.REG_TBL_GEN, 0x0000FFFF),
    (rm.REG_INV_FIRST, 0xFFFFFFFF),
    (rm.REG_INV_COUNT_LO, 0xFFFFFFFF),
    (rm.REG_INV_COUNT_HI, 0x00000001),
    (REG_TBL_SEL, 0x0000003F),
]
QUEUE_FIELDS = [
    (Q_SQ_BASE_LO, 0xFFFFFF80),
    (Q_SQ_BASE_HI, 0xFFFFFFFF),
    (Q_SQ_SIZE, 0x0000000F),
    (Q_CQ_BASE_LO, 0xFFFFFFE0),
    (Q_CQ_BASE_HI, 0xFFFFFFFF),
    (Q_CQ_SIZE, 0x0000000F),
    (Q_WEIGHT, 0x0000000F),
]
READ_ONLY = [REG_ID, REG_CAPS, REG_STATUS, REG_TBL_CMD_STAT, REG_TBL_INFO, REG_TBL_REFCNT,
             REG_TBL_GENS]
# Q_STATUS.quiet shows a condition, so it is left out of the reset value
QUEUE_READ_ONLY = [(Q_SQ_HEAD, 0xFFFF), (Q_CQ_TAIL, 0xFFFF), (Q_STATUS, 0xFF67)]


def case(function):
    CASES[function.__name__] = function
    return function


def expect_state(c, q, state, limit=None):
    if limit is None:
        c.expect_read(queue_reg(q, Q_STATUS), state, mask=7)
    else:
        c.line("poll", queue_reg(q, Q_STATUS), 7, state, limit)


def command(c, q, op, resp=0):
    c.expect_write(queue_reg(q, Q_CMD), op, resp=resp)


def resubmit(c, record, **fields):
    """Replace the doorbell line of the last submission with one for changed fields."""
    c.script.pop()
    job = record.job
    for name, value in fields.items():
        setattr(job, name, value)
    c.line("lg_submit", job.queue, job.op, job.table, job.flags, job.modes, job.tag, job.pad,
           job.bags, job.num_indices, job.idx_base, job.off_base, job.wgt_base, job.out_base,
           job.out_stride, job.err_base, job.state_base, job.lr, job.eps)


def poke_descriptor(c, q, index, job, reserved=0):
    """Write a descriptor straight into ring entry index, with its reserved bytes filled."""
    raw = bytearray(job.descriptor())
    if reserved:
        raw[60:64] = bytes([reserved] * 4)
        raw[88:128] = bytes([reserved] * 40)
    ring = c.queues[q]
    slot = ring["sq"] + (index % (1 << ring["sq_log"])) * 128
    for half in range(2):
        data = int.from_bytes(bytes(raw[64 * half:64 * half + 64]), "little")
        c.script.append("poke_line %x %0128x" % (slot + 64 * half, data))


# Registers

@case
def spec_register_fields(seed):
    # Every read-write field reads back what was written, read-only registers
    # refuse writes, W1C registers ignore writes of zero bits, and a reset
    # after traffic brings every register back to its reset value.
    c = Case("spec_register_fields", seed)
    c.reset()
    q = 7
    for pattern in (0xA5A5A5A5, 0x5A5A5A5A, 0xFFFFFFFF):
        for address, mask in GLOBAL_FIELDS:
            c.expect_write(address, pattern)
            c.expect_read(address, pattern, mask=mask)
        for offset, mask in QUEUE_FIELDS:
            c.expect_write(queue_reg(q, offset), pattern)
            c.expect_read(queue_reg(q, offset), pattern, mask=mask)
    c.expect_read(queue_reg(q, Q_SQ_BASE_LO), 0xFFFFFF80)
    c.expect_read(queue_reg(q, Q_CQ_BASE_LO), 0xFFFFFFE0)
    c.expect_write(REG_IRQ_ENABLE, 0)

    # Ring indices, kept within a ring of 2^15 entries
    for index in (0x25A5, 0x5A5A, 0x8000):
        for offset in (Q_SQ_TAIL, Q_CQ_HEAD):
            c.expect_write(queue_reg(q, offset), index)
            c.expect_read(queue_reg(q, offset), index, mask=0xFFFF)

    # A size write clears both indices of its ring
    c.expect_write(queue_reg(q, Q_SQ_SIZE), 3)
    c.expect_read(queue_reg(q, Q_SQ_TAIL), 0, mask=0xFFFF)
    c.expect_read(queue_reg(q, Q_CQ_HEAD), 0x8000, mask=0xFFFF)
    c.expect_write(queue_reg(q, Q_CQ_SIZE), 3)
    c.expect_read(queue_reg(q, Q_CQ_HEAD), 0, mask=0xFFFF)

    # Read-only registers
    for address in READ_ONLY:
        c.expect_write(address, 0xFFFFFFFF, resp=SLVERR)
    for offset, mask in QUEUE_READ_ONLY:
        c.expect_write(queue_reg(q, offset), 0xFFFFFFFF, resp=SLVERR)
        c.expect_read(queue_reg(q, offset), 0, mask=mask)
    c.expect_read(REG_ID, 0x4C475231)
    c.expect_read(REG_TBL_CMD_STAT, 0, mask=0x3FF1)

    # W1C registers with nothing set
    for address in (REG_IRQ_STATUS, REG_RETIRED_LO, REG_RETIRED_HI):
        c.expect_write(address, 0xFFFFFFFF)
        c.expect_read(address, 0)

    # Traffic, then a reset
    c.queue(0)
    c.table(3, gen=0x55, fmt="FP32", dim=16, rows=16)
    c.activate(3, 0x55)
    c.expect_write(REG_IRQ_ENABLE, 0x000FFFFF)
    c.expect_write(queue_reg(0, Q_WEIGHT), 12)
    c.submit(0, 3, [[1, 2], [3]])
    c.wait()
    c.line("expect_irq", 1)
    c.reset()
    c.line("expect_irq", 0)
    c.expect_read(REG_STATUS, 3, mask=3)
    for address, _ in GLOBAL_FIELDS:
        c.expect_read(address, 0)
    for address in (REG_IRQ_STATUS, REG_RETIRED_LO, REG_RETIRED_HI):
        c.expect_read(address, 0)
    c.expect_read(REG_TBL_CMD_STAT, 0)
    c.expect_write(REG_TBL_SEL, 3)
    for address in (REG_TBL_INFO, REG_TBL_REFCNT, REG_TBL_GENS):
        c.expect_read(address, 0)
    for offset, _ in QUEUE_FIELDS:
        c.expect_read(queue_reg(0, offset), 1 if offset == Q_WEIGHT else 0)
    for offset in (Q_SQ_TAIL, Q_CQ_HEAD):
        c.expect_read(queue_reg(0, offset), 0)
    for offset, mask in QUEUE_READ_ONLY:
        c.expect_read(queue_reg(0, offset), 0, mask=mask)

    # The table needs a new define after the reset
    c.queue(0)
    c.table(3, gen=0x56, fmt="FP32", dim=16, rows=16)
    c.activate(3, 0x56)
    c.submit(0, 3, [[4], [5, 6]])
    c.wait()
    c.end()
    return c


@case
def spec_queue_commands(seed):
    # Q_CMD against every queue state that an empty queue can reach, the
    # ring-register lock of an ERROR queue whose job slot is still busy, and
    # commands while slow row reads hold a queue in DRAINING or ABORTING.
    c = Case("spec_queue_commands", seed)
    c.reset()
    q = 4

    # IDLE
    for op in (2, 3, 4):
        command(c, q, op, SLVERR)
    expect_state(c, q, IDLE)
    c.queue(q)
    expect_state(c, q, RUNNING)

    # RUNNING
    command(c, q, 1, SLVERR)
    command(c, q, 2)
    expect_state(c, q, PAUSED)

    # PAUSED
    command(c, q, 2, SLVERR)
    c.expect_write(queue_reg(q, Q_CQ_BASE_HI), c.queues[q]["cq"] >> 32, resp=SLVERR)
    command(c, q, 1)
    expect_state(c, q, RUNNING)
    command(c, q, 2)
    command(c, q, 3)
    expect_state(c, q, IDLE, limit=2000)

    # IDLE after a drain
    for op in (2, 3, 4):
        command(c, q, op, SLVERR)
    c.expect_write(queue_reg(q, Q_CQ_BASE_HI), c.queues[q]["cq"] >> 32)
    command(c, q, 1)
    command(c, q, 3)
    expect_state(c, q, IDLE, limit=2000)
    command(c, q, 1)

    # ABORTED, from RUNNING and from PAUSED
    c.abort(q)
    for op in (2, 3, 4):
        command(c, q, op, SLVERR)
    c.expect_write(queue_reg(q, Q_CQ_BASE_HI), c.queues[q]["cq"] >> 32)
    command(c, q, 1)
    expect_state(c, q, RUNNING)
    command(c, q, 2)
    c.abort(q)
    command(c, q, 1)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    c.submit(q, 0, [[1, 2], [3]])
    c.wait()

    # ERROR with a job still running: its rows take about 2,000 cycles
    e = 5
    c.queue(e)
    slow = c.table(1, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(1, 1)
    c.line("lat_range", slow.base, slow.row_address(32), 2000, 2100)
    c.error_range(c.queues[e]["sq"] + 128, c.queues[e]["sq"] + 256, ref.RESP_DECERR)
    c.submit(e, 1, [[1, 2], [3]])
    c.line("wait_ar", slow.base, slow.row_address(32), 20000)
    c.submit(e, 0, [[4], [5, 6]])
    c.line("poll", queue_reg(e, Q_STATUS), 0xFF07, (1 << 8) | ERROR, 1500)
    c.expect_write(queue_reg(e, Q_SQ_SIZE), 6, resp=SLVERR)
    command(c, e, 2, SLVERR)
    command(c, e, 3, SLVERR)
    c.line("wait_cq", e, 1, 20000)
    c.line("poll", queue_reg(e, Q_STATUS), 0xFF67, (1 << 8) | ERROR, 2000)
    c.expect_write(queue_reg(e, Q_CQ_BASE_HI), c.queues[e]["cq"] >> 32)
    c.line("clear_errors")
    command(c, e, 1)
    c.expect_read(queue_reg(e, Q_STATUS), RUNNING, mask=0xFF07)
    c.wait()

    # DRAINING while a job's rows take about 2,000 cycles
    d = 6
    c.queue(d)
    c.submit(d, 1, [[4, 5], [6]])
    c.line("wait_ar", slow.base, slow.row_address(32), 20000)
    command(c, d, 3)
    expect_state(c, d, DRAINING)
    for op in (2, 3):
        command(c, d, op, SLVERR)
    command(c, d, 1)
    expect_state(c, d, RUNNING)
    command(c, d, 3)
    c.wait(queues=[d])
    expect_state(c, d, IDLE, limit=2000)
    command(c, d, 1)

    # ABORTING while row reads of 350 cycles are still out; the abort must
    # wait for them, so it lasts long enough for four refused commands
    fast = c.table(2, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(2, 1)
    c.line("lat_range", fast.base, fast.row_address(32), 350, 380)
    victim = c.submit(d, 2, [[1, 2], [3], [7, 8, 9]])
    victim.may_abort = True
    c.line("wait_ar", fast.base, fast.row_address(32), 20000)
    c.abort_start(d)
    expect_state(c, d, ABORTING)
    for op in (1, 2, 3, 4):
        command(c, d, op, SLVERR)
    c.abort_wait(d)
    command(c, d, 1)
    c.submit(d, 0, [[10]])
    c.wait()
    c.end()
    return c


@case
def spec_interrupts_and_counts(seed):
    # Interrupt enables, a queue's own completion bit, RETIRED_HI and the
    # retire interrupt, and the counts and flags that show jobs in flight.
    # Rows of table 40 take about 2,500 cycles, which holds two admitted jobs
    # on slot 1 while generation 8 goes live in slot 0.
    c = Case("spec_interrupts_and_counts", seed)
    q = 5
    c.standard_start(queues=(q,))
    c.expect_read(REG_IRQ_STATUS, 0)
    gen7 = c.table(40, gen=7, fmt="FP32", dim=32, rows=64)
    c.line("expect_irq", 0)
    c.expect_read(REG_IRQ_STATUS, 1 << 17)
    c.expect_write(REG_IRQ_ENABLE, 1 << 17)
    c.line("expect_irq", 1)
    c.expect_write(REG_IRQ_ENABLE, 1 << 16)
    c.line("expect_irq", 0)
    c.expect_write(REG_IRQ_STATUS, 1 << 17)

    # A first activation retires nothing
    c.activate(40, 7)
    c.expect_read(REG_RETIRED_HI, 0)
    c.expect_read(REG_IRQ_STATUS, 1 << 17)
    c.expect_write(REG_IRQ_STATUS, 1 << 17)
    c.expect_write(REG_TBL_SEL, 40)
    c.expect_read(REG_TBL_INFO, 0b0101, mask=0xF)
    c.expect_read(REG_TBL_GENS, 7 << 16)

    # Two jobs hold slot 1
    c.line("lat_range", gen7.base, gen7.row_address(64), 2500, 2600)
    early = [c.submit(q, 40, c.random_bags(64, 4, 1, 4)) for _ in range(2)]
    c.line("poll", REG_TBL_REFCNT, 0xFFFFFFFF, 2 << 16, 2000)
    # A bag is in flight once it has started, which may come after admission
    c.line("poll", queue_reg(q, Q_STATUS), 0x10, 0, 2000)
    c.expect_read(queue_reg(q, Q_STATUS), 0x61, mask=0x67)
    c.expect_read(REG_STATUS, 0, mask=2)

    # Generation 8 goes live while they run, and slot 1 is retiring
    gen8 = c.table(40, gen=8, fmt="BF16", dim=32, rows=64)
    c.expect_read(REG_TBL_INFO, 0b0111, mask=0xF)
    c.activate(40, 8)
    for record in early:
        record.candidates = [(1, gen7)]
    c.expect_read(REG_TBL_INFO, 0b1110, mask=0xF)
    c.expect_read(REG_TBL_REFCNT, 2 << 16)
    c.expect_read(REG_TBL_GENS, (7 << 16) | 8)
    c.expect_read(REG_RETIRED_HI, 0)
    c.expect_read(REG_IRQ_STATUS, 0, mask=(1 << 18) | (1 << q))

    # Slot 1 retires when both jobs have completed
    c.expect_write(REG_IRQ_ENABLE, (1 << 18) | (1 << q))
    c.line("expect_irq", 0)
    c.wait()
    c.line("poll", REG_RETIRED_HI, 0xFFFFFFFF, 1 << 8, 2000)
    c.expect_read(REG_RETIRED_LO, 0)
    c.expect_read(REG_IRQ_STATUS, (1 << 18) | (1 << q), mask=(1 << 18) | (1 << q))
    c.line("expect_irq", 1)
    c.expect_write(REG_RETIRED_HI, 1 << 8)
    c.expect_read(REG_RETIRED_HI, 0)
    c.expect_read(REG_TBL_INFO, 0b0110, mask=0xF)
    c.expect_read(REG_TBL_REFCNT, 0)
    c.expect_write(REG_IRQ_STATUS, 1 << 18)
    c.line("expect_irq", 1)
    c.expect_write(REG_IRQ_STATUS, 1 << q)
    c.line("expect_irq", 0)
    c.line("poll", REG_STATUS, 2, 2, 2000)
    c.expect_read(queue_reg(q, Q_STATUS), 0x11, mask=0x77)

    # INVALIDATE finishes with OK in every build, and later jobs use slot 0
    c.invalidate(40, 0, 16)
    c.submit(q, 40, c.random_bags(64, 4, 1, 4), table=gen8)
    c.wait()
    c.end()
    return c


# Admission checks

@case
def spec_reject_rules(seed):
    # Reject causes that no other case reaches, and their order of precedence:
    # FIELD, ALIGN, NO_UPDATE, TABLE, FORMAT.
    c = Case("spec_reject_rules", seed)
    c.standard_start()
    fp32 = c.table(0, gen=1, fmt="FP32", dim=16, rows=16)
    c.activate(0, 1)
    for t, fmt in ((1, "FP8"), (2, "INT4"), (3, "INT8")):
        c.table(t, gen=1, fmt=fmt, dim=16, rows=16)
        c.activate(t, 1)
    update = c.build["update"]
    undefined = 20

    record = c.submit(0, 0, [[1]])
    resubmit(c, record, out_base=record.job.out_base + 2)
    record.expect_reject = 3
    record = c.submit(0, 0, [[1]], idx64=True)
    resubmit(c, record, idx_base=record.job.idx_base + 4)
    record.expect_reject = 3
    record = c.submit(0, 0, [[1]], idx64=True)
    resubmit(c, record, off_base=record.job.off_base + 4)
    record.expect_reject = 3
    record = c.submit(0, 0, [[1]], out_stride=66)
    resubmit(c, record, op=2)
    record.expect_reject = 2
    record = c.submit(0, undefined, [[1]], table=fp32)
    resubmit(c, record, oob=3, err_base=record.job.err_base + 8)
    record.expect_reject = 2
    record = c.submit(0, undefined, [[1]], table=fp32)
    resubmit(c, record, out_base=record.job.out_base + 2)
    record.expect_reject = 3

    record = c.submit_update(0, 0, [1], state_base=c.alloc(4 * 16) + 2)
    record.expect_reject = 3
    for t in (1, 2):
        record = c.submit_update(0, t, [1])
        record.expect_reject = 4 if update else 5
    record = c.submit_update(0, 3, [1])
    resubmit(c, record, err_base=record.job.err_base + 8)
    record.expect_reject = 3
    record = c.submit_update(0, 0, [1])
    resubmit(c, record, table=undefined)
    record.expect_reject = 1 if update else 5

    c.submit(0, 0, [[2, 3]])
    c.wait()
    c.end()
    return c


@case
def spec_table_rules(seed):
    # Base and stride alignment by format, the 33-bit row count limit and
    # dimension 1,024. Tables at odd byte offsets and a 16-bit generation
    # then serve gathers.
    c = Case("spec_table_rules", seed)
    c.standard_start()
    base = c.alloc(4096, 64)

    def table(fmt, dim, offset=0, stride=None, rows=8, gen=1):
        size = fp.row_bytes(fmt, dim)
        return ref.Table(base=base + offset, rows=rows, dim=dim, fmt=fmt,
                         stride=size if stride is None else stride, gen=gen)

    bad = [
        table(fp.FMT_BF16, 16, offset=1),
        table(fp.FMT_FP16, 16, stride=33),
        table(fp.FMT_INT8, 16, offset=2),
        table(fp.FMT_INT4, 16, stride=26),
        table(fp.FMT_FP32, 16, stride=66),
        table(fp.FMT_FP32, 16, rows=(1 << 32) + 1),
        table(fp.FMT_FP8, 1028),
    ]
    for t in bad:
        c.define(0, t, expect=TBL_INVALID)
    c.activate(0, 1, expect=TBL_NOT_DEFINED)

    fp8 = c.table(0, gen=0xFFFF, fmt="FP8", dim=52, rows=40, stride=53, offset=1)
    c.activate(0, 0xFFFF)
    fp16 = c.table(1, gen=2, fmt="FP16", dim=20, rows=40, stride=42, offset=2)
    c.activate(1, 2)
    wide = c.table(2, gen=3, fmt="FP8", dim=1024, rows=8, stride=1027, offset=3)
    c.activate(2, 3)
    c.table(3, gen=4, fmt="INT4", dim=4, rows=40, stride=12, offset=4)
    c.activate(3, 4)
    for t, rows in ((0, 40), (1, 40), (2, 8), (3, 40)):
        c.submit(0, t, c.random_bags(rows, 6, 1, 6), pool=("SUM", "MAX", "MEAN", "WSUM")[t])
    c.wait()
    c.end()
    return c


@case
def spec_empty_and_offset_jobs(seed):
    # Jobs with no bags, with bags but no indices, and an UPDATE with no
    # indices complete with OK and zero counts. Offsets need not start at
    # zero, so bags may cover any stretch of the index array, with weights
    # taken at the same positions.
    c = Case("spec_empty_and_offset_jobs", seed)
    c.standard_start(queues=(0, 1))
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    c.submit(0, 0, [])
    c.submit(1, 0, [], stream=True)
    c.submit(0, 0, [[], [], []], pool="MEAN")
    record = c.submit_update(1, 0, [])
    record.expect_reject = None if c.build["update"] else 5

    indices = [c.rng.randrange(32) for _ in range(24)]
    for pool in ("SUM", "WSUM"):
        c.submit(0, 0, [indices], offsets=[5, 9, 9, 20], bag_count=3, pool=pool)
        c.submit(1, 0, [indices], offsets=[20, 24], bag_count=1, pool=pool, idx64=True,
                 stream=True)
    c.wait()
    c.end()
    return c


# Bounds and error positions

@case
def spec_bounds_positions(seed):
    # Error positions with pad and skipped indices ahead of the failure, and
    # a pad that is positive in 64 bits against a 32-bit index that is
    # negative after sign extension.
    c = Case("spec_bounds_positions", seed)
    c.standard_start()
    t = c.table(0, gen=1, fmt="FP32", dim=8, rows=32)
    c.activate(0, 1)
    c.row_error(t, 5, ref.RESP_SLVERR)
    c.submit(0, 0, [[-1, 3, 40, 5], [-1, -1, -1, 5], [40, -7, 5, 5], [-1, 2]], oob="SKIP")
    c.submit(0, 0, [[-1, -1, 40], [-1, 5, 40], [40, 5], [7, -1, 9, -3]], oob="ERROR")
    c.submit(0, 0, [[-1, 40, 5], [33, -1, 1]], oob="CLAMP")
    c.submit(0, 0, [[-1, 3, 40, 5], [2, 40, 5, 6]], oob="SKIP", order="RELAXED")

    pad = 0xFFFFFFFE
    for oob in ("ERROR", "SKIP"):
        c.submit(0, 0, [[1, pad, 2], [pad], [3]], oob=oob, pad=pad)
    c.submit(0, 0, [[1, pad, 2], [pad], [3]], oob="ERROR", pad=pad, idx64=True)
    c.wait()
    c.end()
    return c


@case
def spec_partial_row_error(seed):
    # A failure on one beat of a row fails the whole row: the last of four
    # beats of an aligned row, and the last beat of the second burst of a
    # row that crosses 4 KB, which goes to the other read port.
    c = Case("spec_partial_row_error", seed)
    c.standard_start(queues=(0, 1))
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=16, stride=256)
    c.activate(0, 1)
    row = t.row_address(6)
    c.error_range(row + 192, row + 256, ref.RESP_SLVERR)
    bags = [[6], [1, 6, 6], [2, 3], [5, 7], [7, 6]]
    c.submit(0, 0, bags)
    c.submit(1, 0, bags, order="RELAXED", pool="MAX")

    cross, page = straddling_table(c, 1, dim=64, row=5)
    c.activate(1, 1)
    c.error_range(page + 128, page + 192, ref.RESP_DECERR)
    # Row 6 starts inside the failing beat too
    bags = [[5], [0, 5], [5, 0, 5], [4, 6], [4, 7]]
    c.submit(0, 1, bags)
    c.submit(1, 1, bags, order="RELAXED", out="BF16")
    c.wait()
    c.end()
    return c


# Rings

@case
def spec_ring_rewrite(seed):
    # The descriptor at SQ_HEAD is replaced while the queue is IDLE after a
    # drain, while it is ABORTED, and while it is in ERROR after the read of
    # that descriptor failed. RESUME must run the new one. Its reserved bytes
    # are filled with ones, which the engine ignores.
    c = Case("spec_ring_rewrite", seed)
    q = 2
    c.standard_start(queues=(q,))
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    c.submit(q, 0, [[1, 2]])
    c.wait()

    for phase in ("drain", "abort", "error"):
        index = c.queues[q]["jobs"]
        if phase == "error":
            slot = c.queues[q]["sq"] + index * 128
            c.error_range(slot, slot + 128, ref.RESP_SLVERR)
            stale = c.submit(q, 0, [[3, 4], [5]])
            c.line("poll", queue_reg(q, Q_STATUS), 0xFF07, (1 << 8) | ERROR, 2000)
            c.line("clear_errors")
        else:
            c.line("lg_queue_pause", q)
            stale = c.submit(q, 0, [[3, 4], [5]])
            expect_state(c, q, PAUSED)
        c.expect_read(queue_reg(q, Q_SQ_HEAD), index, mask=0xFFFF)
        if phase == "drain":
            c.line("lg_queue_drain", q)
            expect_state(c, q, IDLE, limit=2000)
        elif phase == "abort":
            c.abort(q)
        c.jobs.remove(stale)
        c.queues[q]["jobs"] -= 1
        fresh = c.submit(q, 0, [[6], [7, 8, 9]], pool="MAX")
        c.script.pop()
        fresh.ring_index = index
        poke_descriptor(c, q, index, fresh.job, reserved=0xFF)
        c.line("lg_queue_resume", q)
        c.wait()
    c.end()
    return c


@case
def spec_fence_and_small_rings(seed):
    # A FENCE job waits for every earlier job of its own queue but holds no
    # other queue: queue 0's first job reads rows that take about 3,000
    # cycles, and queue 1's job, submitted after the fence, must complete
    # first. Queue 2 runs on rings of one entry each, and tags with their
    # high bits set must come back whole in records and TUSER.
    c = Case("spec_fence_and_small_rings", seed)
    c.standard_start(queues=(0, 1))
    c.queue(2, sq_log=0, cq_log=0)
    slow = c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    fast = c.table(1, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(1, 1)
    c.line("lat_range", slow.base, slow.row_address(32), 3000, 3100)

    first = c.submit(0, 0, [[1, 2], [3]])
    second = c.submit(0, 1, [[4], [5, 6]])
    fenced = c.submit(0, 1, [[7, 8]], fence=True)
    log = c.log_reads(fenced.job.off_base, fenced.job.off_base + 64)
    other = c.submit(1, 1, [[9], [10, 11]])
    c.before.append(("reads", first.job.tag, log))
    c.before.append(("reads", second.job.tag, log))
    c.before.append(("record", other.job.tag, first.job.tag))

    # A one-entry completion ring admits the next job only once the host has
    # taken the record, so each job is waited for before the next doorbell
    tags = (0xFEDCBA98, 0x80000001, 0xFFFFFFFF)
    for n, tag in enumerate(tags):
        record = c.submit(2, 1, [[1, 40, 2], [3]], oob="ERROR", stream=n % 2 == 1)
        resubmit(c, record, tag=tag)
        c.wait(queues=[2])
    c.wait()
    c.end()
    return c


# Row cache

@case
def spec_rows_never_cached(seed):
    # Rows of a table with cache enable clear, rows over eight beats and rows
    # whose read failed are never cached, so a second pass reads each of
    # them again from memory.
    c = Case("spec_rows_never_cached", seed)
    c.cfg(ar_log=1)
    c.standard_start()
    plain = c.table(0, gen=1, fmt="FP32", dim=64, rows=16, stride=256, cache=0)
    c.activate(0, 1)
    long_rows = c.table(1, gen=1, fmt="FP32", dim=144, rows=16, stride=576, cache=1)
    c.activate(1, 1)
    failed = c.table(2, gen=1, fmt="FP32", dim=64, rows=16, stride=256, cache=1)
    c.activate(2, 1)
    c.row_error(failed, 3, ref.RESP_SLVERR)

    bags = [list(range(i, i + 4)) for i in range(0, 16, 4)]
    for t in (0, 1):
        c.submit(0, t, bags)
    c.submit(0, 2, [[3], [1, 2]])
    c.wait()
    c.line("clear_errors")
    clean = copy.deepcopy(c.mem)
    clean.errors = []

    c.mark("again_start")
    for t in (0, 1):
        c.submit(0, t, bags)
    c.submit(0, 2, [[3]]).mem = clean
    c.wait()
    c.mark("again_stop")
    checks = (("plain", plain, 0, 16, 16), ("long", long_rows, 0, 16, 16),
              ("failed", failed, 3, 4, 1))
    for name, table, low, high, reads in checks:
        key = "%s_row_reads" % name
        c.read_counts[key] = (table.row_address(low), table.row_address(high), "again_start",
                              "again_stop")
        c.targets[key] = (">=", reads)
    c.end()
    return c


# Pooling and conversion corners

def int_row(scale, bias, codes, fmt):
    head = scale.to_bytes(4, "little") + bias.to_bytes(4, "little")
    if fmt == "INT8":
        return head + bytes(codes)
    return head + bytes(codes[k] | (codes[k + 1] << 4) for k in range(0, len(codes), 2))


@case
def spec_arithmetic_corners(seed):
    # WSUM weights of NaN, infinity, signed zero, subnormal and the largest
    # finite value, sums that stay subnormal, and row-wise scales and biases
    # that overflow, underflow or are NaN, so that each rounding and NaN rule
    # of the pool and conversion tables is met at the ports.
    c = Case("spec_arithmetic_corners", seed)
    c.standard_start(queues=(0, 1))
    one = 0x3F800000
    rows = [
        [one, 0x80000000, 0x7F800000, 0x00000001, 0x7F7FFFFF, 0x00800000, 0xBF800000, 0x40400000],
        [0x00000003, 0, 0xFF800000, 0x80000001, 0x7F7FFFFF, 0x80800000, one, 0xC0400000],
        [0x00400000] * 8,
        [0x80000000] * 8,
    ]
    t = c.table(0, gen=1, fmt="FP32", dim=8, rows=4)
    for r, bits in enumerate(rows):
        c.write_row(t, r, bits_row(bits, 4))
    c.activate(0, 1)
    bags = [[0, 1], [0], [1, 0], [2, 2, 2], [3, 3], [0, 1, 2, 3], [2, 3], []]
    specials = [0x7FC00001, 0x7F800000, 0x80000000, 0x00000001, 0x7F7FFFFF, 0x40000000,
                0xFF800000, 0x3F000000, 0x00800000]
    count = sum(len(bag) for bag in bags)
    weights = [specials[k % len(specials)] for k in range(count)]
    c.submit(0, 0, bags, pool="WSUM", weights=weights)
    c.submit(1, 0, bags, pool="WSUM", weights=weights[::-1], out="BF16")
    for pool in ("SUM", "MEAN"):
        c.submit(0, 0, bags, pool=pool)

    inf = 0x7F800000
    nan = 0x7FC00000
    quantized = [
        (inf, one, [0, 1, 2, 15]),
        (0x00000001, 0x80000000, [0, 1, 15, 7]),
        (one, nan, [3, 0, 1, 2]),
        (0x7F000000, 0xFF800000, [15, 0, 8, 1]),
    ]
    for n, fmt in enumerate(("INT8", "INT4")):
        table = c.table(1 + n, gen=1, fmt=fmt, dim=4, rows=4)
        for r, (scale, bias, codes) in enumerate(quantized):
            c.write_row(table, r, int_row(scale, bias, codes, fmt))
        c.activate(1 + n, 1)
        for pool in ("SUM", "MAX", "MEAN"):
            c.submit(n, 1 + n, [[0], [1], [2], [3], [1, 1], [0, 1, 2, 3]], pool=pool,
                     out=("FP32", "BF16")[n])
    c.wait()
    c.end()
    return c


@case
def spec_invalidate_both_slots(seed):
    # Generation 1 of a cached table is warmed, then generation 2 over the
    # same rows goes live and generation 1's slot retires. The host rewrites
    # the rows and runs INVALIDATE, which covers both slots, so when the
    # retired generation 1 is made live again its lookups must read memory.
    c = Case("spec_invalidate_both_slots", seed)
    c.standard_start()
    rows = 32
    gen1 = c.table(0, gen=1, fmt="FP32", dim=32, rows=rows, cache=1)
    c.activate(0, 1)
    everything = [list(range(i, i + 8)) for i in range(0, rows, 8)]
    for _ in range(2):
        c.submit(0, 0, everything)
        c.wait()

    gen2 = ref.Table(**dict(vars(gen1), gen=2))
    c.define(0, gen2)
    c.activate(0, 2)
    c.line("poll", REG_RETIRED_LO, 1, 1, 2000)
    new = copy.deepcopy(c.mem)
    for r in range(rows):
        c.host_write(new, gen1.row_address(r), c.random_row(gen1.fmt, gen1.dim))
    c.invalidate(0, 0, rows)
    c.activate(0, 1)
    for _ in range(2):
        c.submit(0, 0, everything).mem = new
        c.wait()
    c.end()
    return c


# Update arithmetic

def bits_row(values, width):
    return b"".join(v.to_bytes(width, "little") for v in values)


@case
def spec_update_specials(seed):
    # NaN, infinity, overflow and subnormal values through SGD on BF16 and
    # FP16 rows, and row-wise Adagrad at dimension 4 and at dimension 200,
    # where the partial sums of lanes 0 to 7 take a thirteenth element.
    c = Case("spec_update_specials", seed)
    c.standard_start()
    bf16 = c.table(0, gen=1, fmt="BF16", dim=4, rows=4)
    c.write_row(bf16, 0, bits_row([0x7F80, 0x3F80, 0xFF80, 0x0001], 2))
    c.activate(0, 1)
    fp16 = c.table(1, gen=1, fmt="FP16", dim=4, rows=4)
    c.write_row(fp16, 0, bits_row([0x7BFF, 0x7C00, 0x0001, 0x3C00], 2))
    c.activate(1, 1)
    small = c.table(2, gen=1, fmt="FP32", dim=4, rows=8)
    c.activate(2, 1)
    large = c.table(3, gen=1, fmt="FP32", dim=200, rows=8)
    c.activate(3, 1)
    half = c.table(4, gen=1, fmt="FP16", dim=4, rows=8)
    c.activate(4, 1)

    c.submit_update(0, 0, [0, 1], gradients=[[0x7F800000, 0x7F800001, 0xFF800000, 0],
                                             [0xFF800000, 0x7F7FFFFF, 0x00000001, 0x80000000]])
    c.submit_update(0, 1, [0, 1], gradients=[[0xC8000000, 0x7F800000, 0, 0x3F800000],
                                             [0x47800000, 0xC7800000, 0x33800000, 0x80000001]])
    c.wait()
    c.submit_update(0, 2, [1, 5, 1], opt="ROWWISE_ADAGRAD")
    c.submit_update(0, 3, [2, 6, 2], opt="ROWWISE_ADAGRAD")
    c.submit_update(0, 4, [3, 3], opt="ROWWISE_ADAGRAD", lr=0x3F800000, eps=0x358637BD)
    c.wait()
    c.end()
    return c


# Limits

@case
def spec_bag_limit(seed):
    # A bag of exactly 65,535 indices, the most the specification allows,
    # between two short bags. One index in 16 is a row and the rest are the
    # pad, which keeps the run short.
    c = Case("spec_bag_limit", seed)
    c.cfg(timeout=3000000)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=4, rows=16)
    c.activate(0, 1)
    limit = 65535
    long_bag = [c.rng.randrange(16) if k % 16 == 0 else -1 for k in range(limit)]
    c.submit(0, 0, [[1, 2], long_bag, [3]], pool="MEAN")
    c.wait(limit=3000000)
    c.end()
    return c
