#!/usr/bin/env python3
"""Jobs, memory images and expected outcomes for the lg_update unit test.

Expected rows, states, error records and counts come from the reference
model (dv/ref/lg_ref.py), which applies each job in index order.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ref"))

import lg_fp as fp  # noqa: E402
import lg_ref as ref  # noqa: E402

LINE = 64
SGD = ref.OPT_SGD
ADAGRAD = ref.OPT_ADAGRAD
SLVERR = ref.RESP_SLVERR
DECERR = ref.RESP_DECERR
NO_ABORT = 0
ABORT_AT_LOOKUP = 1
ABORT_AT_WRITE = 2
# Offered only while its queue aborts, so it ends at once with no index started
OFFERED_ABORTING = 3
# Offered while its queue aborts, with every job context taken and the front
# end walking a long job of another queue
OFFERED_HELD = 4

# Each job has a 4 MB region with its index array at 0, gradients at
# 0x1_0000, state words at 0x8_0000 and error records at 0x30_0000. Tables
# start at TABLE_OFFSET, so that a row write can never land in an array the
# job still reads.
REGION = 0x40_0000
TABLE_OFFSET = 0x10_0000
ERROR_OFFSET = 0x30_0000
ERROR_BYTES = 0x1_0000


def rand_f32(rng):
    sign = rng.getrandbits(1) << 31
    return sign | (rng.randrange(0x70, 0x88) << 23) | rng.getrandbits(23)


def rand_state(rng):
    return (rng.randrange(0x60, 0x84) << 23) | rng.getrandbits(23)


def row_bytes_of(rng, fmt, dim):
    if fmt == fp.FMT_FP32:
        return b"".join(rand_f32(rng).to_bytes(4, "little") for _ in range(dim))
    return b"".join((rand_f32(rng) >> 16).to_bytes(2, "little") for _ in range(dim))


class Spec:
    """One job of a batch with its table and the rows its indices name."""

    def __init__(self, job_slot, table_id, table, opt, indices, oob=ref.OOB["SKIP"], pad=-1,
                 idx64=False, abort=NO_ABORT, abort_count=0):
        self.job_slot = job_slot
        self.table_id = table_id
        self.table = table
        self.opt = opt
        self.indices = indices
        self.oob = oob
        self.pad = pad
        self.idx64 = idx64
        self.abort = abort
        self.abort_count = abort_count


def resolve(errors, specs, jobs):
    """Error lines named as (kind, job number, index or row, response)."""
    read_errors = []
    write_errors = []
    for kind, number, value, resp in errors:
        spec, job = specs[number], jobs[number]
        if kind == "grad":
            address = ref.update_gradient_address(job, spec.table, value)
        elif kind == "state":
            address = ref.update_state_address(job, value)
        else:
            address = spec.table.row_address(value)
        line = address - address % LINE
        (write_errors if kind == "write" else read_errors).append((line, resp))
    return read_errors, write_errors


def check_layout(spec, job):
    table = spec.table
    size = 8 if spec.idx64 else 4
    count = len(spec.indices)
    arrays = [("index", job.idx_base, size * count),
              ("gradient", job.wgt_base, 4 * table.dim * count),
              ("state", job.state_base, 4 * table.rows),
              ("error", job.err_base, ERROR_BYTES)]
    low = table.base
    high = table.base + table.rows * table.stride
    for name, start, length in arrays:
        assert high <= start or start + length <= low, \
            "table %d overlaps the %s array of job %d" % (spec.table_id, name, spec.job_slot)
    region = job.idx_base - job.idx_base % REGION
    assert region + TABLE_OFFSET <= low and high <= region + ERROR_OFFSET


def build(rng, specs, errors=()):
    """Memory image, jobs and expected outcome of a batch."""
    mem = ref.Memory()
    jobs = []
    for number, spec in enumerate(specs):
        region = 0x8_4000_0000 + number * REGION
        table = spec.table
        size = 8 if spec.idx64 else 4
        job = ref.Job(queue=spec.job_slot >> 1, table=spec.table_id, tag=0x1000 + number,
                      bags=0, num_indices=len(spec.indices), idx_base=region + 0x40 * rng.randrange(4),
                      off_base=0, out_base=0, out_stride=0, err_base=region + ERROR_OFFSET,
                      op=ref.OP_UPDATE, flags=ref.JF_IDX64 if spec.idx64 else 0, oob=spec.oob,
                      opt=spec.opt, pad=spec.pad, wgt_base=region + 0x1_0000 + 0x40 * rng.randrange(4),
                      state_base=region + 0x8_0000 + 4 * rng.randrange(16),
                      lr=rng.randrange(0x3C000000, 0x3F000000), eps=rng.randrange(0x30000000, 0x36000000))
        table.base += region + TABLE_OFFSET
        check_layout(spec, job)
        # Indices, gradients, the rows named and their state words
        mem.write(job.idx_base, b"".join((k & (2 ** (8 * size) - 1)).to_bytes(size, "little")
                                         for k in spec.indices))
        for k in range(len(spec.indices)):
            mem.write(ref.update_gradient_address(job, table, k),
                      b"".join(rand_f32(rng).to_bytes(4, "little") for _ in range(table.dim)))
        rows = sorted({r for r in (ref.classify_update_index(mem, job, table, k).row
                                   for k in range(len(spec.indices))) if r is not None})
        for r in rows:
            mem.write(table.row_address(r), row_bytes_of(rng, table.fmt, table.dim))
            if spec.opt == ADAGRAD:
                mem.write(ref.update_state_address(job, r), rand_state(rng).to_bytes(4, "little"))
        jobs.append(job)
    initial = {line: bytes(data) for line, data in mem.lines.items()}

    read_errors, write_errors = resolve(errors, specs, jobs)
    for low, resp in read_errors:
        mem.add_error(low, low + LINE, resp)
    for low, resp in write_errors:
        mem.add_error(low, low + LINE, resp, read=False, write=True)

    # Jobs of a batch name disjoint rows, so each one is applied on its own
    expect = []
    final = mem.fork()
    for spec, job in zip(specs, jobs):
        image = final if spec.abort == NO_ABORT else mem.fork()
        indices = ref.apply_update(image, job, spec.table)
        after = image
        expect.append((spec, job, indices, after))
    return mem, initial, final, jobs, expect, read_errors, write_errors


def hex_le(data):
    return "%0*x" % (2 * len(data), int.from_bytes(data, "little"))


def write_batch(out, name, rng, specs, errors=(), wm_max=40, row_latency=60, need_full=0):
    mem, initial, final, jobs, expect, read_errors, write_errors = build(rng, specs, errors)
    out.write("batch %s %d %d %d\n" % (name, wm_max, row_latency, need_full))
    for spec, job in zip(specs, jobs):
        t = spec.table
        out.write("job %d %d %d %d %d %d %x %d %x %x %x %x %d %d %d %d %08x %08x %d %d\n" % (
            spec.job_slot, spec.table_id, t.gen & 1, job.opt, job.oob, int(spec.idx64),
            job.pad & (2 ** 64 - 1), job.num_indices, job.idx_base, job.wgt_base, job.state_base,
            t.base, t.rows, t.dim, t.fmt, t.stride, job.lr, job.eps, spec.abort, spec.abort_count))
    for line in sorted(initial):
        out.write("m %x %s\n" % (line, hex_le(initial[line])))
    for low, resp in read_errors:
        out.write("rerr %x %d\n" % (low, resp))
    for low, resp in write_errors:
        out.write("werr %x %d\n" % (low, resp))

    # Lines that an aborted job may or may not have written are checked per index
    loose = set()
    for spec, job, indices, after in expect:
        if spec.abort in (NO_ABORT, OFFERED_ABORTING, OFFERED_HELD):
            continue
        t = spec.table
        for index in indices:
            assert index.applied and not index.records, "an aborted job names clean rows only"
            row_address = t.row_address(index.row)
            state_address = ref.update_state_address(job, index.row)
            assert row_address % LINE + t.row_bytes <= LINE
            loose.add(row_address - row_address % LINE)
            loose.add(state_address - state_address % LINE)
            out.write("ab %d %d %x %d %s %s %x %s %s\n" % (
                spec.job_slot, index.position, row_address, t.row_bytes,
                hex_le(mem.read(row_address, t.row_bytes)), hex_le(after.read(row_address, t.row_bytes)),
                state_address, hex_le(mem.read(state_address, 4)), hex_le(after.read(state_address, 4))))
    for line in sorted(initial):
        if line not in loose:
            out.write("x %x %s\n" % (line, hex_le(final.line(line))))

    for spec, job, indices, after in expect:
        if spec.abort in (OFFERED_ABORTING, OFFERED_HELD):
            out.write("done %d %d 0 0\n" % (spec.job_slot, ref.CS_ABORTED))
        if spec.abort != NO_ABORT:
            continue
        status, ended, errored = ref.update_completion(indices)
        out.write("done %d %d %d %d\n" % (spec.job_slot, status, ended, errored))
        for index in indices:
            if index.records:
                legal = " ".join("%d %d" % (r.cause, r.resp) for r in index.records)
                out.write("rec %d %d %d %s\n" % (spec.job_slot, index.position, len(index.records), legal))
    out.write("end\n")


def fp32_table(rows, dim, stride=None, base=0):
    return ref.Table(base=base, rows=rows, dim=dim, fmt=fp.FMT_FP32, stride=stride or 4 * dim)


def bf16_table(rows, dim, stride=None, base=0):
    return ref.Table(base=base, rows=rows, dim=dim, fmt=fp.FMT_BF16, stride=stride or 2 * dim)


def distinct(rng, count, rows):
    return rng.sample(range(rows), count)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    with open(args.out, "w") as out:
        # Eight slots in flight: distinct one-beat rows and a slow row return
        write_batch(out, "distinct", rng, [
            Spec(2, 5, fp32_table(4096, 16), SGD, distinct(rng, 40, 4096)),
            Spec(4, 6, bf16_table(1000, 40, 84), SGD, distinct(rng, 12, 1000)),
        ], wm_max=20, row_latency=200, need_full=1)

        # One row at positions 6, 7, 8 and 13 with the other slots busy, pads,
        # skipped indices and rows that cross a 4 KB page
        rows = distinct(rng, 16, 2000)
        indices = rows[:6] + [rows[6]] * 3 + rows[9:13] + [-1, rows[6], 5000, rows[13], rows[14]]
        write_batch(out, "repeat", rng, [
            Spec(6, 7, fp32_table(2000, 32), ADAGRAD, indices),
            Spec(9, 8, fp32_table(64, 128, 520, base=0xC40), SGD, [1, 7, 9, 9, 17, 33, 1, 49], idx64=True),
            Spec(13, 9, bf16_table(300, 36, 72), ADAGRAD, [3, 3, 3, 3, 17, 3, 250, 17]),
        ], wm_max=30, row_latency=80)

        # Watermark held back for a long time on every take
        write_batch(out, "watermark", rng, [
            Spec(3, 10, fp32_table(500, 24), ADAGRAD, distinct(rng, 10, 500) + [1, 1]),
            Spec(20, 11, bf16_table(500, 64), SGD, distinct(rng, 10, 500)),
        ], wm_max=400, row_latency=40)

        # OOB with oob ERROR, and gradient, state, row and write errors
        write_batch(out, "errors", rng, [
            Spec(8, 12, fp32_table(100, 16), SGD, [3, 4, 200, 5, -7, 6, 7, -1, 8], oob=ref.OOB["ERROR"]),
            Spec(10, 13, fp32_table(400, 16), ADAGRAD, [10, 11, 12, 13, 14, 15, 40, 41, 80, 81, 12, 90]),
            Spec(12, 14, fp32_table(400, 32), SGD, [20, 21, 22, 23, 24, 22, 25, 26]),
        ], errors=[
            ("grad", 0, 3, SLVERR),
            ("row", 1, 11, SLVERR),
            ("state", 1, 41, DECERR),
            ("grad", 1, 11, SLVERR),
            ("row", 2, 21, DECERR),
            ("write", 2, 24, DECERR),
            ("write", 2, 22, SLVERR),
        ])

        # Abort of a queue while another queue's job runs: once after a row
        # write has started, once with lookups in flight and nothing written
        write_batch(out, "abort_write", rng, [
            Spec(14, 15, fp32_table(3000, 16), ADAGRAD, distinct(rng, 30, 3000), abort=ABORT_AT_WRITE,
                 abort_count=3),
            Spec(16, 16, bf16_table(500, 32), SGD, distinct(rng, 20, 500)),
        ], wm_max=20, row_latency=60)
        write_batch(out, "abort_lookup", rng, [
            Spec(18, 17, fp32_table(3000, 16), SGD, distinct(rng, 30, 3000), abort=ABORT_AT_LOOKUP,
                 abort_count=4),
            Spec(22, 18, fp32_table(500, 16), ADAGRAD, distinct(rng, 12, 500)),
        ], wm_max=20, row_latency=120)

        # Abort of an UPDATE queue whose lookups are still out: the hazards
        # must go at once although the rows land late, as for orphan entries,
        # and a job of the queue offered during the abort ends as ABORTED
        write_batch(out, "abort_orphan", rng, [
            Spec(24, 19, fp32_table(3000, 16), SGD, distinct(rng, 30, 3000), abort=ABORT_AT_LOOKUP,
                 abort_count=6),
            Spec(26, 20, fp32_table(500, 16), ADAGRAD, distinct(rng, 12, 500)),
            Spec(25, 21, fp32_table(500, 16), SGD, distinct(rng, 8, 500), abort=OFFERED_ABORTING),
        ], wm_max=20, row_latency=200)

        # A job offered while its queue aborts must be taken and ended at
        # once, although the front end walks a long job of another queue and
        # the other three contexts wait for their error records' responses
        held = [distinct(rng, 6, 400) for _ in range(3)]
        write_batch(out, "abort_held", rng, [
            Spec(0, 22, fp32_table(400, 16), SGD, [900] + held[0], oob=ref.OOB["ERROR"]),
            Spec(2, 23, fp32_table(400, 16), ADAGRAD, held[1][:3] + [-5] + held[1][3:],
                 oob=ref.OOB["ERROR"]),
            Spec(4, 24, bf16_table(400, 32), SGD, held[2] + [1000], oob=ref.OOB["ERROR"]),
            Spec(28, 25, fp32_table(900, 16), SGD, distinct(rng, 160, 900)),
            Spec(31, 26, fp32_table(500, 16), SGD, distinct(rng, 8, 500), abort=OFFERED_HELD),
        ], wm_max=20, row_latency=150)


if __name__ == "__main__":
    main()
