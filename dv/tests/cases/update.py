"""UPDATE cases."""

import copy

from lg_case import Case
import lg_ref as ref

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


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
    t = c.table(0, gen=1, fmt="FP32", dim=128, rows=8, stride=512 + 64)
    c.activate(0, 1)
    gather = c.submit(1, 0, [[4]] * 40)
    update = c.submit_update(0, 0, [4, 4])
    versions = []
    mem = copy.deepcopy(c.mem)
    for k in range(2):
        step = copy.deepcopy(update.job)
        step.idx_base += 4 * k
        step.wgt_base += 4 * t.dim * k
        step.num_indices = 1
        ref.apply_update(mem, step, t)
        versions.append(copy.deepcopy(mem))
    gather.alt_mems = versions
    c.wait()
    c.end()
    return c
