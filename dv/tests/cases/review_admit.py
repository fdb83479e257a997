"""Drain, abort and slot reuse around an admission."""

from lg_case import Case

CASES = {}

QUEUE_DRAIN = 3
QUEUE_ABORT = 4


def case(function):
    CASES[function.__name__] = function
    return function


def job_arrays(record, dim=None):
    """Stream-read ranges of a job: indices, offsets and weights or gradients."""
    job = record.job
    size = job.index_size
    ranges = [(job.idx_base, job.idx_base + size * max(job.num_indices, 1))]
    if job.off_base:
        ranges.append((job.off_base, job.off_base + size * (job.bags + 1)))
    if job.wgt_base:
        width = 4 * dim if dim else 4
        ranges.append((job.wgt_base, job.wgt_base + width * max(job.num_indices, 1)))
    return ranges


@case
def abort_reuse_slot_index_reads(seed):
    # Both job slots of queue 1 hold jobs whose offset and index reads take
    # about 600 cycles. The queue is aborted right after the second job's
    # first look-ahead index read, resumed once ABORTED, and two new jobs
    # are admitted at once into the freed slots. Their indices are read at the
    # usual latency, so a late block of the old jobs would land while the new
    # ones stage theirs.
    c = Case("abort_reuse_slot_index_reads", seed)
    c.cfg(rd_lat_min=40, rd_lat_max=160, ring_batch=1)
    c.standard_start(queues=(1,))
    rows = 1024
    t = c.table(0, gen=1, fmt="FP32", dim=32, rows=rows, data="func")
    c.activate(0, 1)
    first = c.submit(1, 0, [[c.rng.randrange(rows) for _ in range(8)] for _ in range(4)])
    second = c.submit(1, 0, [[c.rng.randrange(rows) for _ in range(8)] for _ in range(24)])
    keys = []
    for record in (first, second):
        record.may_abort = True
        for low, high in job_arrays(record):
            c.line("lat_range", low, high, 560, 640)
            keys.append(c.watch_reads(low, high))
    keys.append(c.watch_reads(t.base, t.base + rows * t.stride))
    c.line("doorbell", 1)
    c.line("wait_ar", second.job.idx_base, second.job.idx_base + 4 * second.job.num_indices, 40000)
    c.abort(1)

    # Nothing of the old jobs may still be in flight once ABORTED shows
    for key in keys:
        c.reads_done(key)
    for _ in range(2):
        c.submit(1, 0, [[c.rng.randrange(rows) for _ in range(c.rng.randint(4, 12))]
                        for _ in range(16)])
    c.line("lg_queue_resume", 1)
    c.line("doorbell", 1)
    c.wait(queues=[1])
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def abort_reuse_slot_gradient_reads(seed):
    # The UPDATE form of the case above: gradient reads of the old jobs take
    # about 600 cycles, and the new jobs update other rows with their own
    # gradients, read at the usual latency.
    c = Case("abort_reuse_slot_gradient_reads", seed)
    c.cfg(rd_lat_min=40, rd_lat_max=160, ring_batch=1)
    c.standard_start(queues=(1,))
    t = c.table(0, gen=1, fmt="FP32", dim=64, rows=64)
    c.activate(0, 1)
    old = [c.submit_update(1, 0, [c.rng.randrange(32) for _ in range(12)], opt="ROWWISE_ADAGRAD")
           for _ in range(2)]
    keys = []
    for record in old:
        record.may_abort = True
        grads = record.job.wgt_base
        c.line("lat_range", grads, grads + 4 * t.dim * record.job.num_indices, 560, 640)
        for low, high in job_arrays(record, t.dim):
            keys.append(c.watch_reads(low, high))
        keys.append(c.watch_reads(record.job.state_base, record.job.state_base + 4 * t.rows))
    keys.append(c.watch_reads(t.base, t.base + t.rows * t.stride))
    c.line("doorbell", 1)
    grads = old[1].job.wgt_base
    c.line("wait_ar", grads, grads + 4 * t.dim * old[1].job.num_indices, 40000)
    c.abort(1)

    for key in keys:
        c.reads_done(key)
    for _ in range(2):
        c.submit_update(1, 0, [c.rng.randrange(32, 64) for _ in range(12)], opt="ROWWISE_ADAGRAD")
    c.line("lg_queue_resume", 1)
    c.line("doorbell", 1)
    c.wait(queues=[1])
    c.targets["abort_cycles_max"] = ("<=", 1000)
    c.refcounts_zero(0)
    c.end()
    return c


def command_after_admission(name, seed, command):
    # Memory timing is fixed apart from the rows, so the descriptor's AR
    # leads admission by a constant delay. The first job measures it, and
    # each later job gets the queue command at one offset from it, from
    # before the admission to past it. SQ_HEAD read after the command tells
    # whether the job got in first. The case fails unless one offset leaves
    # the job out and the next two let it in, which puts one command in the
    # cycle after admission whichever of the two wins a tie. Rows take 300 to
    # 400 cycles, so an admitted job is still running when the command is
    # taken.
    c = Case(name, seed)
    c.cfg(rd_fixed=1, rd_fixed_lat=40, ring_batch=1)
    q = 2
    c.standard_start(queues=(q,))
    rows = 256
    t = c.table(0, gen=1, fmt="FP32", dim=32, rows=rows)
    c.activate(0, 1)
    c.line("lat_range", t.base, t.base + rows * t.stride + 64, 300, 400)
    c.admit_calibrate(c.submit(q, 0, c.random_bags(rows, 4, 2, 6)))
    c.wait(queues=[q])
    for offset in range(-12, 5):
        record = c.submit(q, 0, c.random_bags(rows, 4, 2, 6))
        record.may_abort = command == QUEUE_ABORT
        c.admit_command(record, command, offset)
        c.line("lg_queue_resume", q)
        c.wait(queues=[q])
    c.line("admit_report")
    key = "drain_edge_covered" if command == QUEUE_DRAIN else "abort_edge_covered"
    c.targets[key] = (">=", 1)
    c.refcounts_zero(0)
    c.end()
    return c


@case
def drain_cycle_after_admission(seed):
    # A drain taken right after an admission waits for that job: the queue
    # shows a busy slot and DRAINING, and is IDLE only after its record
    return command_after_admission("drain_cycle_after_admission", seed, QUEUE_DRAIN)


@case
def abort_cycle_after_admission(seed):
    # An abort taken right after an admission ends that job with an ABORTED
    # record before the queue shows ABORTED
    return command_after_admission("abort_cycle_after_admission", seed, QUEUE_ABORT)


@case
def slot_reuse_across_activation(seed):
    # Queue 0 runs a long job of table 1 in one job slot, so every job of
    # table 0 reuses the other. Each of those is admitted, then the next
    # generation of table 0 is defined and activated, and the next job is
    # submitted while the previous one still runs. The define writes the slot
    # that the job before the previous one used, which that job's completion
    # must have released.
    c = Case("slot_reuse_across_activation", seed)
    c.cfg(rd_lat_min=300, rd_lat_max=500)
    c.standard_start(queues=(0,))
    rows = 256
    c.table(1, gen=1, fmt="BF16", dim=64, rows=64)
    c.activate(1, 1)
    c.table(0, gen=1, fmt="BF16", dim=64, rows=rows)
    c.activate(0, 1)
    hold = c.submit(0, 1, [[c.rng.randrange(64) for _ in range(4000)] for _ in range(2)])
    previous = c.submit(0, 0, c.random_bags(rows, 3, 2, 4))
    chain = [previous]
    for gen in range(2, 8):
        off = previous.job.off_base
        c.line("wait_ar", off, off + 4 * (previous.job.bags + 1), 100000)
        c.table(0, gen=gen, fmt="BF16", dim=64, rows=rows)
        c.activate(0, gen)
        # Admitted before the activation, so only its own generation is legal
        previous.candidates = previous.candidates[:1]
        previous = c.submit(0, 0, c.random_bags(rows, 3, 2, 4))
        chain.append(previous)
    c.wait()
    for first, second in zip(chain, chain[1:]):
        c.before.append(("record", first.job.tag, second.job.tag))
    c.before.append(("record", chain[-1].job.tag, hold.job.tag))
    c.refcounts_zero(0)
    c.refcounts_zero(1)
    c.end()
    return c
