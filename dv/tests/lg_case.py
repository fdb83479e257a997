"""Case builder: memory image, host script and expectations of one top-level test."""

import os
import pickle
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "ref"))

import lg_fp as fp  # noqa: E402
import lg_ref as ref  # noqa: E402
import lg_regmap as regmap  # noqa: E402

TBL_OK = 0
TBL_BUSY = 1
TBL_INVALID = 2
TBL_NOT_DEFINED = 3


class JobRecord:
    """A submitted job with what the checker needs to judge it."""

    def __init__(self, job, candidates, stream):
        self.job = job
        self.candidates = candidates
        self.stream = stream
        self.may_abort = False
        # Tags of jobs whose completion the host had taken before this submission
        self.after = set()
        self.may_be_lost = False
        self.record_lost = False
        self.expect_reject = None
        self.mem = None
        self.only_aborted = False
        self.ring_index = 0
        self.epoch = 1


class Case:
    def __init__(self, name, seed=1):
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.mem = ref.Memory()
        self.script = []
        self.jobs = []
        self.slots = {}
        self.live = {}
        self.table_results = []
        self.queues = {}
        self.next_address = 0x1_0000_0000
        self.next_tag = 0x100
        self.ignore = []
        self.targets = {}
        self.before = []
        self.logged = []
        self.epoch = 0
        self.identical = []
        self.read_counts = {}
        self.hit_rates = {}
        self.spans = {}
        self.read_spans = {}
        self.ratios = {}
        self.rings = []
        self.overlaps = []
        self.spins = []
        self.watched = []
        build = os.environ.get("LG_BUILD", "default")
        self.build = {"cache": int(build in ("default", "noupdate")),
                      "update": int(build in ("default", "nocache"))}

    # Memory layout

    def alloc(self, size, align=64):
        address = (self.next_address + align - 1) // align * align
        self.next_address = address + max(size, 1)
        return address

    def skip_to(self, boundary, offset=0):
        """Move the allocator to offset bytes past the next multiple of boundary."""
        address = (self.next_address + boundary - 1) // boundary * boundary + offset
        self.next_address = address

    # Script lines

    def line(self, *words):
        out = []
        for w in words:
            if isinstance(w, int):
                out.append("%x" % (w & (2**64 - 1)))
            else:
                out.append(str(w))
        self.script.append(" ".join(out))

    def cfg(self, **knobs):
        for name, value in knobs.items():
            self.script.append("cfg %s %d" % (name, value))

    def reset(self, cycles=8, access=True):
        """Reset the engine and its peers; jobs still open may be lost."""
        if access:
            self.line("reset_access", cycles, 0, 0x4C475231)
        else:
            self.line("reset", cycles)
        self.line("wait_init", 600)
        self.forget()

    def reset_write(self, address, value, resp=0, read=None, cycles=8):
        """Reset, then write a register in the first cycle after it, with an optional
        read of (address, value) in the same cycle."""
        read_address, read_value = read if read else (0, 0)
        self.line("reset_write", cycles, address, value, resp, 1 if read else 0, read_address,
                  read_value)
        self.line("wait_init", 600)
        self.forget()

    def forget(self):
        """Bookkeeping of a reset: tables undefined, open jobs may be lost."""
        self.epoch += 1
        for t in list(self.live):
            self.live[t] = 0
            self.slots[t] = [None, None]
        for record in self.jobs:
            if record.open:
                record.may_be_lost = True
                record.open = False
        self.queues = {}

    def log_reads(self, low, high):
        """Log reads of a range; returns its number for read_after checks."""
        self.line("log_range", low, high)
        self.logged.append((low, high))
        return len(self.logged) - 1

    def expect_read(self, address, value, mask=0xFFFFFFFF, resp=0):
        self.line("expect_read", address, mask, value & mask, resp)

    def expect_write(self, address, value, resp=0, strobe=0xF):
        self.line("expect_write", address, value, resp, strobe)

    def delay(self, cycles):
        self.line("delay", cycles)

    def mark(self, name):
        self.line("mark", name)

    def host_write(self, mem, address, data):
        """Host write of memory during the run; mem is the image jobs after it see."""
        mem.write(address, data)
        first = address - address % 64
        for line in range(first, address + len(data), 64):
            raw = bytes(mem.line(line))
            self.script.append("poke_line %x %0128x" % (line, int.from_bytes(raw, "little")))

    def abort(self, q):
        self.line("lg_queue_abort", q)

    def abort_start(self, q):
        self.line("lg_queue_abort_start", q)

    def abort_wait(self, q):
        self.line("lg_queue_abort_wait", q)

    def watch_reads(self, low, high):
        """Count the reads of a range that are in flight; returns a key for reads_done."""
        key = (1 << 40) + len(self.watched)
        self.watched.append((low, high))
        self.line("busy_range", low, high, high - low, key)
        return key

    def reads_done(self, key):
        """Fail unless every read of a watched range has had its last beat."""
        low, high = self.watched[key - (1 << 40)]
        self.line("reads_done", key, low, high)

    def descriptor_range(self, record):
        ring = self.queues[record.job.queue]
        address = ring["sq"] + 128 * (record.ring_index % (1 << ring["sq_log"]))
        return address, address + 128

    def admit_calibrate(self, record):
        """Ring the doorbell of a job submitted with ring_batch set, and time its
        admission from the AR of its descriptor."""
        low, high = self.descriptor_range(record)
        self.line("admit_calibrate", record.job.queue, low, high)

    def admit_command(self, record, command, offset):
        """Ring the doorbell of a job submitted with ring_batch set and write Q_CMD
        (3 DRAIN, 4 ABORT) offset cycles after its calibrated admission."""
        low, high = self.descriptor_range(record)
        self.line("admit_command", record.job.queue, command, offset, low, high)

    def refcounts_zero(self, t, limit=4000):
        """Both slots of table t are released once every record is consumed."""
        self.line("write", 0x0140, t)
        self.line("poll", 0x0148, 0x003F003F, 0, limit)

    # Queues

    def queue(self, q, sq_log=6, cq_log=6, at=None):
        """Set up queue q, on new rings or on the (sq, cq) rings given."""
        sq, cq = at or (self.alloc(128 << sq_log, 128), self.alloc(32 << cq_log, 64))
        self.queues[q] = {"sq": sq, "sq_log": sq_log, "cq": cq, "cq_log": cq_log, "jobs": 0}
        self.rings.append((q, cq, cq + (32 << cq_log)))
        self.line("queue", q, sq, sq_log, cq, cq_log)

    def weight(self, q, w):
        self.line("lg_set_weight", q, w)

    # Tables

    def random_element(self, fmt):
        r = self.rng
        if fmt == fp.FMT_FP32:
            return (r.getrandbits(1) << 31) | (r.randint(121, 133) << 23) | r.getrandbits(23)
        if fmt == fp.FMT_BF16:
            return (r.getrandbits(1) << 15) | (r.randint(121, 133) << 7) | r.getrandbits(7)
        if fmt == fp.FMT_FP16:
            return (r.getrandbits(1) << 15) | (r.randint(9, 21) << 10) | r.getrandbits(10)
        if fmt == fp.FMT_FP8:
            value = r.getrandbits(8)
            return value if value & 0x7F != 0x7F else value ^ 1
        return r.getrandbits(8)

    def random_row(self, fmt, dim):
        if fmt in (fp.FMT_INT8, fp.FMT_INT4):
            scale = (self.rng.randint(119, 125) << 23) | self.rng.getrandbits(23)
            bias = (self.rng.getrandbits(1) << 31) | (self.rng.randint(120, 128) << 23) | self.rng.getrandbits(23)
            head = scale.to_bytes(4, "little") + bias.to_bytes(4, "little")
            if fmt == fp.FMT_INT8:
                return head + bytes(self.rng.getrandbits(8) for _ in range(dim))
            return head + bytes(self.rng.getrandbits(8) for _ in range(dim // 2))
        width = {fp.FMT_FP32: 4, fp.FMT_BF16: 2, fp.FMT_FP16: 2, fp.FMT_FP8: 1}[fmt]
        return b"".join(self.random_element(fmt).to_bytes(width, "little") for _ in range(dim))

    def table(self, t, gen, fmt="FP32", dim=16, rows=64, stride=None, offset=0, cache=0,
              data="random", define=True, expect=TBL_OK, at=None):
        """Lay out a table in memory and define it into the pending slot."""
        fmt = fp.FORMAT_NAMES[fmt] if isinstance(fmt, str) else fmt
        size = fp.row_bytes(fmt, dim)
        if stride is None:
            stride = (size + 3) // 4 * 4
        if data == "func":
            self.skip_to(64)
            base = self.next_address + offset
            end = base + rows * stride
            low = base - base % 64
            high = (end + 63) // 64 * 64
            self.mem.add_func(low, high, self.rng.getrandbits(32))
            self.next_address = high
        elif at is not None:
            base = at
            self.next_address = max(self.next_address, at + rows * stride + 64)
            for r in range(rows):
                self.mem.write(base + r * stride, self.random_row(fmt, dim))
        else:
            base = self.alloc(rows * stride + offset + 64, 64) + offset
            for r in range(rows):
                self.mem.write(base + r * stride, self.random_row(fmt, dim))
        table = ref.Table(base=base, rows=rows, dim=dim, fmt=fmt, stride=stride, gen=gen, cache=cache)
        if define:
            self.define(t, table, expect)
        return table

    def define(self, t, table, expect=TBL_OK):
        self.slots.setdefault(t, [None, None])
        self.live.setdefault(t, 0)
        self.line("lg_table_define", t, table.gen, table.base, table.rows, table.dim, table.fmt,
                  table.stride, table.cache)
        self.table_results.append((1, t, expect))
        if expect == TBL_OK:
            self.slots[t][1 - self.live[t]] = table

    def activate(self, t, gen, expect=TBL_OK):
        self.line("lg_table_activate", t, gen)
        self.table_results.append((2, t, expect))
        if expect == TBL_OK:
            self.live[t] = 1 - self.live[t]
            for record in self.jobs:
                if record.job.table == t and record.open:
                    record.candidates.append((self.live[t], self.slots[t][self.live[t]]))

    def activate_between_heads(self, t, gen, queues, control=None):
        """ACTIVATE with SQ_HEAD of each queue read just before and just after it.
        With control set, the same register traffic runs without the ACTIVATE,
        under a mark of that name."""
        first = sum(1 for line in self.script if line.startswith("read "))
        for q in queues:
            self.line("read", regmap.queue_reg(q, regmap.Q_SQ_HEAD))
        old = self.slots[t][self.live[t]]
        waiting = {q: self.queues[q]["jobs"] for q in queues}
        if control:
            # TBL_CMD command 0 starts nothing
            self.mark(control)
            self.line("write", regmap.REG_TBL_GEN, gen)
            self.line("write", regmap.REG_TBL_CMD, 0)
        else:
            self.mark("activate")
            self.activate(t, gen)
        for q in queues:
            self.line("read", regmap.queue_reg(q, regmap.Q_SQ_HEAD))
        if not control:
            self.switch = {"table": t, "old": old.gen, "new": gen, "queues": tuple(queues),
                           "first_read": first, "submitted": waiting, "epoch": self.epoch}

    def invalidate(self, t, first, count):
        self.line("lg_invalidate", t, first, count)
        self.table_results.append((3, t, TBL_OK))

    def switch_live(self, t):
        """Model of an ACTIVATE that the script issues on its own."""
        self.live[t] = 1 - self.live[t]
        for record in self.jobs:
            if record.job.table == t and record.open:
                record.candidates.append((self.live[t], self.slots[t][self.live[t]]))

    def tbl_cmd_overlap(self, first, second, results, info):
        """Two TBL_CMD writes back to back. results gives the results of the
        first and second command, info the (mask, refused, taken) values of
        TBL_INFO of the second command's table."""
        self.line("tbl_cmd_overlap", first, second, second & 0x3F)
        self.overlaps.append({"first": first, "second": second, "results": results,
                              "info": info})

    def define_spin(self, t, table, tries=4000):
        """DEFINE repeated while it answers BUSY; the check wants the old slot's
        retirement reported by the time it is taken."""
        self.slots.setdefault(t, [None, None])
        self.line("define_spin", t, table.gen, table.base, table.rows, table.dim, table.fmt,
                  table.stride, table.cache, tries)
        self.spins.append(t)
        self.slots[t][1 - self.live[t]] = table

    def write_row(self, table, row, raw):
        self.mem.write(table.row_address(row), raw)

    def row_error(self, table, row, resp=ref.RESP_SLVERR):
        address = table.row_address(row)
        self.error_range(address, address + table.row_bytes, resp)

    def error_range(self, low, high, resp=ref.RESP_SLVERR, read=True, write=False):
        self.mem.add_error(low, high, resp, read, write)

    # Jobs

    def submit(self, q, t, bags, pool="SUM", order="STRICT", out="FP32", oob="SKIP", pad=-1,
               idx64=False, weights=None, stream=False, out_stride=None, offsets=None,
               num_indices=None, fence=False, table=None, bag_count=None, override=None):
        """Lay out the arrays of a GATHER job and ring the doorbell."""
        tbl = table or self.slots[t][self.live[t]]
        flags = (ref.JF_IDX64 if idx64 else 0) | (ref.JF_RELAXED if order == "RELAXED" else 0)
        flags |= (ref.JF_OUT_BF16 if out == "BF16" else 0) | (ref.JF_OUT_STREAM if stream else 0)
        flags |= ref.JF_FENCE if fence else 0
        size = 8 if idx64 else 4
        indices = [i for bag in bags for i in bag]
        if offsets is None:
            offsets = [0]
            for bag in bags:
                offsets.append(offsets[-1] + len(bag))
        idx_base = self.alloc(size * max(len(indices), 1))
        self.mem.write(idx_base, b"".join((i & (2 ** (8 * size) - 1)).to_bytes(size, "little")
                                          for i in indices))
        off_base = self.alloc(size * len(offsets))
        self.mem.write(off_base, b"".join((o & (2 ** (8 * size) - 1)).to_bytes(size, "little")
                                          for o in offsets))
        wgt_base = 0
        if pool == "WSUM":
            if weights is None:
                weights = [(self.rng.getrandbits(1) << 31) | (self.rng.randint(122, 128) << 23)
                           | self.rng.getrandbits(23) for _ in indices]
            wgt_base = self.alloc(4 * max(len(indices), 1))
            self.mem.write(wgt_base, b"".join(w.to_bytes(4, "little") for w in weights))
        nbags = len(bags) if bag_count is None else bag_count
        result = tbl.dim * (2 if out == "BF16" else 4)
        if out_stride is None:
            out_stride = (result + 3) // 4 * 4
        out_base = self.alloc(out_stride * nbags + 64)
        err_base = self.alloc(16 * nbags + 64)
        tag = self.next_tag
        self.next_tag += 1
        job = ref.Job(queue=q, table=t, tag=tag, bags=nbags,
                      num_indices=len(indices) if num_indices is None else num_indices,
                      idx_base=idx_base, off_base=off_base, out_base=out_base,
                      out_stride=out_stride, err_base=err_base, flags=flags,
                      pool=ref.POOL[pool], oob=ref.OOB[oob], pad=pad, wgt_base=wgt_base)
        for key, value in (override or {}).items():
            setattr(job, key, value)
        record = JobRecord(job, [(self.live.get(t, 0), tbl)], stream)
        record.after = {r.job.tag for r in self.jobs if not r.open}
        record.open = True
        record.ring_index = self.queues[q]["jobs"]
        record.epoch = self.epoch
        self.jobs.append(record)
        self.queues[q]["jobs"] += 1
        self.line("lg_submit", q, job.op, t, job.flags, job.modes, tag, pad, job.bags,
                  job.num_indices, job.idx_base, job.off_base, job.wgt_base, job.out_base,
                  job.out_stride, job.err_base, job.state_base, job.lr, job.eps)
        return record

    def submit_update(self, q, t, indices, opt="SGD", lr=0x3DCCCCCD, eps=0x3727C5AC, idx64=False,
                      oob="SKIP", pad=-1, state_base=None, gradients=None, idx_base=None,
                      grad_base=None):
        """Lay out an UPDATE job: indices, one FP32 gradient row each, and the state."""
        tbl = self.slots[t][self.live[t]]
        size = 8 if idx64 else 4
        if idx_base is None:
            idx_base = self.alloc(size * len(indices))
        else:
            self.next_address = max(self.next_address, idx_base + size * len(indices))
        self.mem.write(idx_base, b"".join((i & (2 ** (8 * size) - 1)).to_bytes(size, "little")
                                          for i in indices))
        if grad_base is None:
            grad_base = self.alloc(4 * tbl.dim * len(indices))
        else:
            self.next_address = max(self.next_address, grad_base + 4 * tbl.dim * len(indices))
        for k in range(len(indices)):
            row = gradients[k] if gradients else [self.random_element(fp.FMT_FP32)
                                                  for _ in range(tbl.dim)]
            self.mem.write(grad_base + 4 * tbl.dim * k, b"".join(g.to_bytes(4, "little") for g in row))
        if state_base is None:
            state_base = self.alloc(4 * tbl.rows)
            self.mem.write(state_base, b"".join(((self.rng.randint(118, 126) << 23)
                                                 | self.rng.getrandbits(23)).to_bytes(4, "little")
                                                for _ in range(tbl.rows)))
        err_base = self.alloc(16 * len(indices) + 64)
        tag = self.next_tag
        self.next_tag += 1
        job = ref.Job(queue=q, table=t, tag=tag, bags=0, num_indices=len(indices),
                      idx_base=idx_base, off_base=0, out_base=0, out_stride=0, err_base=err_base,
                      op=ref.OP_UPDATE, flags=ref.JF_IDX64 if idx64 else 0, oob=ref.OOB[oob],
                      pad=pad, opt=1 if opt == "ROWWISE_ADAGRAD" else 0, wgt_base=grad_base,
                      state_base=state_base, lr=lr, eps=eps)
        record = JobRecord(job, [(self.live[t], tbl)], False)
        record.after = {r.job.tag for r in self.jobs if not r.open}
        record.open = True
        record.ring_index = self.queues[q]["jobs"]
        record.epoch = self.epoch
        self.jobs.append(record)
        self.queues[q]["jobs"] += 1
        self.line("lg_submit", q, job.op, t, job.flags, job.modes, tag, job.pad, 0,
                  job.num_indices, idx_base, 0, grad_base, 0, 0, err_base, state_base, lr, eps)
        return record

    def random_bags(self, rows, count, low=0, high=8):
        return [[self.rng.randrange(rows) for _ in range(self.rng.randint(low, high))]
                for _ in range(count)]

    def wait(self, queues=None, limit=400000):
        """Consume every completion record submitted so far on the queues."""
        for q in sorted(self.queues if queues is None else queues):
            self.line("wait_cq", q, self.queues[q]["jobs"], limit)
        for record in self.jobs:
            if queues is None or record.job.queue in queues:
                record.open = False

    def end(self):
        self.line("end")

    # Output

    def write(self, directory):
        os.makedirs(directory, exist_ok=True)
        with open(os.path.join(directory, "mem.txt"), "w") as f:
            for low, high, seed in self.mem.funcs:
                f.write("F %x %x %x\n" % (low, high, seed))
            for low, high, resp, read, write in self.mem.errors:
                f.write("E %x %x %x %x\n" % (low, high, resp, (1 if read else 0) | (2 if write else 0)))
            for line in sorted(self.mem.lines):
                data = self.mem.lines[line]
                f.write("L %x %0128x\n" % (line, int.from_bytes(bytes(data), "little")))
        # The testbench recomputes generated lines, so check a few against the model
        probes = []
        for low, high, _ in self.mem.funcs:
            for line in (low, high - 64, low + (high - low) // 128 * 64):
                data = self.mem._fresh_line(line)
                probes.append("expect_line %x %0128x" % (line, int.from_bytes(bytes(data), "little")))
        with open(os.path.join(directory, "script.txt"), "w") as f:
            f.write("\n".join(probes + self.script) + "\n")
        with open(os.path.join(directory, "case.pkl"), "wb") as f:
            pickle.dump(self, f)

    def standard_start(self, queues=(0,), sq_log=6, cq_log=6):
        self.reset()
        for q in queues:
            self.queue(q, sq_log, cq_log)
