"""Abort cases."""

from lg_case import Case
import lg_ref as ref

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
    c.targets["abort_cycles"] = ("<=", 1000)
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
