"""Register, table command, admission and reset cases."""

from lg_case import Case, TBL_INVALID, TBL_NOT_DEFINED
import lg_ref as ref
from lg_regmap import (REG_ID, REG_CAPS, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_RETIRED_LO,
                       REG_TBL_DIM, REG_TBL_CMD, REG_TBL_CMD_STAT, REG_TBL_SEL, REG_TBL_INFO,
                       REG_TBL_REFCNT, REG_TBL_GENS, queue_reg)

CASES = {}

SLVERR = 2


def case(function):
    CASES[function.__name__] = function
    return function


@case
def register_access(seed):
    c = Case("register_access", seed)
    c.reset()
    c.expect_read(REG_ID, 0x4C475231)
    c.expect_read(REG_CAPS, (16 << 8) | (64 << 16) | (8 << 24), mask=0xFFFFFF00)
    c.expect_read(REG_STATUS, 3, mask=3)
    c.expect_read(queue_reg(3, 0x30), 1)
    c.expect_read(queue_reg(3, 0x2C), 0, mask=7)

    # Refused accesses answer SLVERR and change nothing
    c.expect_read(0x0030, 0, resp=SLVERR)
    c.expect_read(0x2000, 0, resp=SLVERR)
    c.expect_write(0x0030, 1, resp=SLVERR)
    c.expect_write(REG_TBL_DIM, 0x40, resp=SLVERR, strobe=0x3)
    c.expect_read(REG_TBL_DIM, 0)
    c.expect_write(REG_ID, 5, resp=SLVERR)
    c.expect_write(REG_STATUS, 5, resp=SLVERR)
    c.expect_write(queue_reg(3, 0x30), 0, resp=SLVERR)
    c.expect_read(queue_reg(3, 0x30), 1)
    c.expect_write(queue_reg(3, 0x30), 9)
    c.expect_read(queue_reg(3, 0x30), 9)
    c.expect_write(queue_reg(3, 0x28), 2, resp=SLVERR)
    c.expect_write(queue_reg(3, 0x28), 3, resp=SLVERR)
    c.expect_read(queue_reg(3, 0x28), 0)
    c.expect_write(queue_reg(3, 0x28), 0, resp=SLVERR)
    c.expect_write(queue_reg(3, 0x28), 5, resp=SLVERR)
    c.expect_write(queue_reg(3, 0x30), 0x10, resp=SLVERR)
    c.expect_read(queue_reg(3, 0x30), 9)
    c.expect_read(0x0002, 0, resp=SLVERR)
    c.expect_write(queue_reg(3, 0x31), 3, resp=SLVERR)
    c.expect_read(queue_reg(3, 0x30), 9)
    c.expect_read(REG_TBL_CMD, 0)
    c.expect_write(REG_TBL_CMD, 0x0005)
    c.expect_read(REG_TBL_CMD_STAT, 0, mask=1)
    c.expect_write(queue_reg(3, 0x00), 0x12345FFF)
    c.expect_read(queue_reg(3, 0x00), 0x12345F80)
    c.expect_write(queue_reg(3, 0x14), 0x12345FFF)
    c.expect_read(queue_reg(3, 0x14), 0x12345FE0)

    # Ring registers are locked while the queue runs
    c.queue(0)
    c.expect_read(queue_reg(0, 0x2C), 1, mask=7)
    c.expect_write(queue_reg(0, 0x08), 4, resp=SLVERR)
    c.expect_read(queue_reg(0, 0x08), 6)
    c.expect_write(queue_reg(0, 0x28), 1, resp=SLVERR)

    # Table commands, read-back and interrupts
    c.expect_write(REG_IRQ_ENABLE, (1 << 0) | (1 << 17))
    c.table(2, gen=0x1234, fmt="FP32", dim=16, rows=32)
    c.line("expect_irq", 1)
    c.expect_read(REG_IRQ_STATUS, 1 << 17, mask=1 << 17)
    c.expect_write(REG_IRQ_STATUS, 1 << 17)
    c.line("expect_irq", 0)
    c.activate(2, 0x1234)
    c.expect_read(REG_TBL_CMD_STAT, (2 << 8) | 0, mask=0x3FF1)
    c.expect_write(REG_TBL_SEL, 2)
    c.expect_read(REG_TBL_INFO, 0b101, mask=0xF)
    c.expect_read(REG_TBL_GENS, 0x1234 << 16, mask=0xFFFF0000)
    c.expect_read(REG_TBL_REFCNT, 0)
    c.expect_write(REG_IRQ_STATUS, 1 << 17)
    c.submit(0, 2, [[1, 2], [3]])
    c.wait()
    c.line("expect_irq", 1)
    c.expect_read(REG_IRQ_STATUS, 1, mask=1)
    c.expect_write(REG_IRQ_STATUS, 1)
    c.line("expect_irq", 0)
    c.expect_read(REG_TBL_REFCNT, 0)
    c.end()
    return c


@case
def init_within_600_cycles(seed):
    c = Case("init_within_600_cycles", seed)
    c.line("reset_access", 8, 0, 0x4C475231)
    c.line("poll", REG_STATUS, 1, 1, 600)
    # A second reset in the middle of the rebuild
    c.delay(100)
    c.line("reset_access", 30, REG_ID, 0x4C475231)
    c.expect_read(REG_STATUS, 2, mask=2)
    c.line("poll", REG_STATUS, 1, 1, 600)
    c.end()
    return c


@case
def doorbell_before_init(seed):
    c = Case("doorbell_before_init", seed)
    c.line("reset_access", 8, 0, 0x4C475231)
    c.queue(0)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    c.submit(0, 0, [[1, 2, 3], [4]])
    c.line("poll", REG_STATUS, 1, 1, 600)
    c.wait()
    c.end()
    return c


@case
def table_define_checks(seed):
    c = Case("table_define_checks", seed)
    c.standard_start()
    good = c.table(1, gen=1, fmt="FP32", dim=16, rows=32, define=False)
    c.activate(1, 1, expect=TBL_NOT_DEFINED)
    bad = [
        dict(dim=0), dict(dim=6), dict(dim=1028), dict(fmt=6), dict(rows=0),
        dict(stride=60), dict(base=good.base + 2), dict(stride=66),
    ]
    for change in bad:
        t = ref.Table(**dict(vars(good), **change))
        c.define(1, t, expect=TBL_INVALID)
    c.activate(1, 1, expect=TBL_NOT_DEFINED)
    c.define(1, good)
    c.activate(1, 2, expect=TBL_NOT_DEFINED)
    c.activate(1, 1)
    big = ref.Table(base=good.base, rows=1 << 32, dim=16, fmt=0, stride=64, gen=2)
    c.define(1, big)
    c.activate(1, 2)
    c.submit(0, 1, [[0], [5, 6]], table=big)
    c.wait()
    c.end()
    return c


@case
def rejected_jobs(seed):
    c = Case("rejected_jobs", seed)
    c.standard_start()
    t0 = c.table(0, gen=1, fmt="FP32", dim=16, rows=16)
    c.activate(0, 1)
    t1 = c.table(1, gen=1, fmt="INT8", dim=16, rows=16)
    c.activate(1, 1)
    c.submit(0, 0, [[1, 2]])
    expect = [
        (dict(table=t0, t=9), ref.CS_REJECTED, 1),
    (dict(table=t0, t=64), ref.CS_REJECTED, 2),
    (dict(table=t0, t=9, override={"op": 2}), ref.CS_REJECTED, 2),
    (dict(table=t0, t=9, out_stride=66), ref.CS_REJECTED, 3),
        (dict(override={"op": 2}), ref.CS_REJECTED, 2),
        (dict(oob="SKIP", override={"oob": 3}), ref.CS_REJECTED, 2),
        (dict(out_stride=66), ref.CS_REJECTED, 3),
        (dict(override={"err_base": None}), ref.CS_REJECTED, 3),
        (dict(override={"idx_base": None}), ref.CS_REJECTED, 3),
        (dict(override={"off_base": None}), ref.CS_REJECTED, 3),
        (dict(pool="WSUM", override={"wgt_base": None}), ref.CS_REJECTED, 3),
    ]
    for kwargs, _, cause in expect:
        kwargs = dict(kwargs)
        t = kwargs.pop("t", 0)
        override = kwargs.get("override")
        if override:
            record = c.submit(0, t, [[1]], **dict(kwargs, override={}))
            for key, value in override.items():
                if value is None:
                    value = getattr(record.job, key) + (8 if key == "err_base" else 2)
                setattr(record.job, key, value)
            c.script.pop()
            job = record.job
            c.line("lg_submit", 0, job.op, t, job.flags, job.modes, job.tag, job.pad, job.bags,
                   job.num_indices, job.idx_base, job.off_base, job.wgt_base, job.out_base,
                   job.out_stride, job.err_base, job.state_base, job.lr, job.eps)
        else:
            record = c.submit(0, t, [[1]], **kwargs)
        record.expect_reject = cause
    c.submit(0, 0, [[3]])
    c.wait()
    c.end()
    return c


@case
def caps_and_update_rejects(seed):
    c = Case("caps_and_update_rejects", seed)
    c.standard_start()
    caps = c.build["cache"] | (c.build["update"] << 1) | (16 << 8) | (64 << 16) | (8 << 24)
    c.expect_read(REG_CAPS, caps)
    c.table(0, gen=1, fmt="FP32", dim=16, rows=16)
    c.activate(0, 1)
    c.table(1, gen=1, fmt="INT8", dim=16, rows=16)
    c.activate(1, 1)
    # NO_UPDATE comes before FORMAT when both apply
    record = c.submit_update(0, 0, [1, 2])
    record.expect_reject = None if c.build["update"] else 5
    record = c.submit_update(0, 1, [1, 2])
    record.expect_reject = 4 if c.build["update"] else 5
    c.submit(0, 0, [[3]])
    c.wait()
    c.end()
    return c


@case
def descriptor_read_error(seed):
    c = Case("descriptor_read_error", seed)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    ring = c.queues[0]["sq"]
    c.error_range(ring + 128, ring + 256, ref.RESP_DECERR)
    c.expect_write(REG_IRQ_ENABLE, 1 << 16)
    first = c.submit(0, 0, [[1, 2], [3]])
    second = c.submit(0, 0, [[4], [5, 6]])
    c.line("wait_cq", 0, 1, 200000)
    c.line("poll", queue_reg(0, 0x2C), 0xFF07, (1 << 8) | 4, 20000)
    c.expect_read(queue_reg(0, 0x10), 1)
    c.expect_read(REG_IRQ_STATUS, 1 << 16, mask=1 << 16)
    c.line("expect_irq", 1)
    c.expect_write(REG_IRQ_STATUS, 1 << 16)
    # Once the ring reads again, RESUME fetches the descriptor at SQ_HEAD
    c.line("clear_errors")
    c.expect_write(queue_reg(0, 0x28), 1)
    c.expect_read(queue_reg(0, 0x2C), 1, mask=0xFF07)
    c.wait()
    c.end()
    return c


@case
def completion_write_error(seed):
    c = Case("completion_write_error", seed)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    ring = c.queues[0]["cq"]
    c.error_range(ring, ring + 32, ref.RESP_SLVERR, read=False, write=True)
    first = c.submit(0, 0, [[1, 2], [3]])
    first.record_lost = True
    c.line("poll", queue_reg(0, 0x2C), 0xFF07, (2 << 8) | 4, 200000)
    c.expect_read(queue_reg(0, 0x20), 1)
    c.expect_read(REG_IRQ_STATUS, 1 << 16, mask=(1 << 16) | 1)
    c.line("clear_errors")
    c.line("cq_skip", 0, 1)
    c.expect_write(queue_reg(0, 0x28), 1)
    c.line("write", REG_IRQ_STATUS, 0xFFFFFFFF)
    c.submit(0, 0, [[4], [5, 6]])
    c.wait()
    c.end()
    return c


@case
def result_write_error(seed):
    c = Case("result_write_error", seed)
    c.standard_start()
    c.table(0, gen=1, fmt="FP32", dim=16, rows=32)
    c.activate(0, 1)
    job = c.submit(0, 0, [[1], [2, 3], [4], [5, 6, 7], [8]], out_stride=256)
    out = job.job.out_base
    c.error_range(out + 2 * 256, out + 2 * 256 + 64, ref.RESP_SLVERR, read=False, write=True)
    c.error_range(out + 4 * 256, out + 4 * 256 + 64, ref.RESP_DECERR, read=False, write=True)
    c.wait()
    c.end()
    return c


@case
def pause_two_deep_backlogs(seed):
    # Queues 2 and 3 run the same load twice: alone, and while queues 0 and 1
    # sit PAUSED with deep backlogs admitted and staged. The paused queues must
    # not take their rate: the second run may take at most 10 % longer than
    # the first, measured from the submission to the last completion record
    # write. Both runs read BF16 rows of dimension 128 uniformly over a
    # million rows at a fixed 200-cycle latency with the cache off.
    c = Case("pause_two_deep_backlogs", seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=200, ar_log=0, aw_stall=0, w_stall=0, b_gap=0,
          b_lat_min=2, b_lat_max=2, timeout=2000000)
    c.standard_start(queues=(0, 1, 2, 3))
    rows = 1 << 20
    c.table(0, gen=1, fmt="BF16", dim=128, rows=rows, stride=256, data="func")
    c.activate(0, 1)

    def load(bags):
        return [[c.rng.randrange(rows) for _ in range(32)] for _ in range(bags)]

    work = {q: load(64) for q in (2, 3)}
    c.mark("alone")
    alone = [c.submit(q, 0, work[q]) for q in (2, 3)]
    c.wait(queues=[2, 3], limit=1000000)

    for q in (0, 1):
        for _ in range(3):
            c.submit(q, 0, load(64))
    c.delay(300)
    for q in (0, 1):
        c.line("lg_queue_pause", q)
        c.expect_read(queue_reg(q, 0x2C), 0x12, mask=0x17)
    c.mark("beside_paused")
    beside = [c.submit(q, 0, work[q]) for q in (2, 3)]
    c.wait(queues=[2, 3], limit=1000000)
    for q in (0, 1):
        c.line("lg_queue_resume", q)
    c.wait(limit=2000000)

    c.spans["alone_cycles"] = ("alone", [r.job.tag for r in alone])
    c.spans["beside_paused_cycles"] = ("beside_paused", [r.job.tag for r in beside])
    c.ratios["paused_slowdown_percent"] = ("beside_paused_cycles", "alone_cycles")
    c.targets["paused_slowdown_percent"] = ("<=", 10.0)
    c.end()
    return c
