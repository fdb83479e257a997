"""Transaction-level reference model of the Lagos-EGR gather path.

The model works on a byte-addressed memory image and computes, for one job and
the table generation it captured, the outcome of every bag: a result vector, an
error record, or a set of outcomes that are all legal where the order of events
is free.
"""

from dataclasses import dataclass, field
from fractions import Fraction

import lg_fp as fp

LINE = 64

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# Error record causes
EC_OOB = 1
EC_MALFORMED = 2
EC_ROW_READ = 3
EC_INDEX_READ = 4
EC_WRITE = 5
EC_ABORTED = 6

# Completion status
CS_OK = 0
CS_ERRORS = 1
CS_REJECTED = 2
CS_ABORTED = 3

# Descriptor encodings
OP_GATHER = 0
OP_UPDATE = 1
POOL = {"SUM": 0, "MEAN": 1, "WSUM": 2, "MAX": 3}
OOB = {"ERROR": 0, "SKIP": 1, "CLAMP": 2}
JF_FENCE = 1
JF_IDX64 = 2
JF_RELAXED = 4
JF_OUT_BF16 = 8
JF_OUT_STREAM = 16

MAX_BAG = 65535


def mix32(value):
    """Integer hash shared with the testbench memory model."""
    x = (value * 0x9E3779B1) & 0xFFFFFFFF
    x ^= x >> 16
    x = (x * 0x85EBCA6B) & 0xFFFFFFFF
    x ^= x >> 13
    x = (x * 0xC2B2AE35) & 0xFFFFFFFF
    x ^= x >> 16
    return x


def func_half(address, seed):
    """Halfword at an even address of a generated region: a BF16 of modest size."""
    x = mix32(((address >> 1) ^ seed) & 0xFFFFFFFF)
    sign = (x >> 15) & 1
    exponent = 0x79 + ((x >> 7) & 7)
    return (sign << 15) | (exponent << 7) | (x & 0x7F)


class Memory:
    """Sparse byte memory with generated regions and error ranges."""

    def __init__(self):
        self.lines = {}
        self.funcs = []
        self.errors = []
        self.parent = None

    def fork(self):
        """A copy that reads through to this image until it writes a line."""
        child = Memory()
        child.funcs = self.funcs
        child.errors = self.errors
        child.parent = self
        return child

    def add_func(self, low, high, seed):
        assert low % LINE == 0 and high % LINE == 0
        self.funcs.append((low, high, seed))

    def add_error(self, low, high, resp, read=True, write=False):
        self.errors.append((low, high, resp, read, write))

    def _fresh_line(self, line):
        for low, high, seed in self.funcs:
            if low <= line < high:
                data = bytearray()
                for offset in range(0, LINE, 2):
                    data += func_half(line + offset, seed).to_bytes(2, "little")
                return data
        return bytearray(LINE)

    def line(self, line):
        data = self.lines.get(line)
        if data is None:
            if getattr(self, "parent", None) is not None:
                return self.parent.line(line)
            return self._fresh_line(line)
        return data

    def write(self, address, data, mask=None):
        for i, byte in enumerate(data):
            if mask is not None and not mask[i]:
                continue
            a = address + i
            line = a - a % LINE
            if line not in self.lines:
                self.lines[line] = bytearray(self.line(line))
            self.lines[line][a % LINE] = byte

    def write_kept(self, address, data):
        """Write as the memory keeps it: a beat that answers an error keeps its old bytes.

        Returns the response of the first failing beat in address order.
        """
        first = RESP_OKAY
        mask = []
        for i in range(len(data)):
            a = address + i
            if i == 0 or a % LINE == 0:
                resp = self.write_resp(a - a % LINE, LINE)
                first = first or resp
            mask.append(not resp)
        self.write(address, data, mask)
        return first

    def read(self, address, size):
        out = bytearray()
        a = address
        while len(out) < size:
            line = a - a % LINE
            take = min(size - len(out), LINE - a % LINE)
            out += self.line(line)[a % LINE:a % LINE + take]
            a += take
        return bytes(out)

    def read_resp(self, address, size, write=False):
        """Response of the first failing beat that covers [address, address+size)."""
        if size <= 0:
            return RESP_OKAY
        first = address - address % LINE
        last = address + size - 1
        last -= last % LINE
        for low, high, resp, read, writes in self.errors:
            if (writes if write else read) and low <= last + LINE - 1 and first < high:
                for line in range(first, last + LINE, LINE):
                    if low < line + LINE and line < high:
                        return resp
        return RESP_OKAY

    def write_resp(self, address, size):
        return self.read_resp(address, size, write=True)

    def u(self, address, size):
        return int.from_bytes(self.read(address, size), "little")

    def s(self, address, size):
        value = self.u(address, size)
        if value >> (8 * size - 1):
            value -= 1 << (8 * size)
        return value


@dataclass
class Table:
    base: int
    rows: int
    dim: int
    fmt: int
    stride: int
    gen: int = 1
    cache: int = 0

    @property
    def row_bytes(self):
        return fp.row_bytes(self.fmt, self.dim)

    def row_address(self, row):
        return self.base + row * self.stride


@dataclass
class Job:
    queue: int
    table: int
    tag: int
    bags: int
    num_indices: int
    idx_base: int
    off_base: int
    out_base: int
    out_stride: int
    err_base: int
    op: int = OP_GATHER
    flags: int = 0
    pool: int = 0
    oob: int = 0
    opt: int = 0
    pad: int = -1
    wgt_base: int = 0
    state_base: int = 0
    lr: int = 0
    eps: int = 0

    @property
    def modes(self):
        return (self.pool & 3) | ((self.oob & 3) << 2) | ((self.opt & 1) << 4)

    @property
    def index_size(self):
        return 8 if self.flags & JF_IDX64 else 4

    @property
    def relaxed(self):
        return bool(self.flags & JF_RELAXED)

    @property
    def out_bf16(self):
        return bool(self.flags & JF_OUT_BF16)

    @property
    def stream(self):
        return bool(self.flags & JF_OUT_STREAM)

    def descriptor(self):
        d = bytearray(128)
        d[0] = self.op
        d[1] = self.table
        d[2] = self.flags
        d[3] = self.modes
        d[4:8] = self.tag.to_bytes(4, "little")
        d[8:16] = (self.pad & (2**64 - 1)).to_bytes(8, "little")
        d[16:20] = self.bags.to_bytes(4, "little")
        d[20:24] = self.num_indices.to_bytes(4, "little")
        d[24:32] = self.idx_base.to_bytes(8, "little")
        d[32:40] = self.off_base.to_bytes(8, "little")
        d[40:48] = self.wgt_base.to_bytes(8, "little")
        d[48:56] = self.out_base.to_bytes(8, "little")
        d[56:60] = self.out_stride.to_bytes(4, "little")
        d[64:72] = self.err_base.to_bytes(8, "little")
        d[72:80] = self.state_base.to_bytes(8, "little")
        d[80:84] = self.lr.to_bytes(4, "little")
        d[84:88] = self.eps.to_bytes(4, "little")
        return bytes(d)


@dataclass
class ErrorRecord:
    cause: int
    resp: int = 0
    position: int = 0
    # INDEX_READ positions are not pinned down, so they are not compared
    check_position: bool = True

    def matches(self, cause, resp, position):
        if cause != self.cause or resp != self.resp:
            return False
        return position == self.position or not self.check_position

    def encode(self, job, bag):
        r = bytearray(16)
        r[0:4] = job.tag.to_bytes(4, "little")
        r[4:8] = bag.to_bytes(4, "little")
        r[8] = self.cause
        r[9] = self.resp
        r[10] = job.queue
        r[12:16] = self.position.to_bytes(4, "little")
        return bytes(r)


@dataclass
class BagOutcome:
    """Expected outcome of one bag.

    result holds the FP32 element patterns (STRICT, or RELAXED MAX). For a
    RELAXED sum, exact holds (exact sum, sum of magnitudes, count, scale) per
    element instead. errors lists every error record that is legal; when it is
    not empty and result is None the bag must end in one of them.
    """
    rows: list = field(default_factory=list)
    result: list = None
    exact: list = None
    errors: list = field(default_factory=list)
    # Records a bag with a result may still get, because a failed burst
    # can carry stream data that the bag shares with a bag that needed it
    maybe: list = field(default_factory=list)

    @property
    def errored(self):
        return self.result is None and self.exact is None


def decode_index(mem, job, position):
    size = job.index_size
    return mem.s(job.idx_base + size * position, size)


PAGE = 4096


def stream_ranges(job, bag, first, last):
    """Byte ranges of offsets, indices and weights that a bag needs."""
    size = job.index_size
    ranges = [(job.off_base + size * bag, 2 * size)]
    if last > first:
        ranges.append((job.idx_base + size * first, size * (last - first)))
        if job.pool == POOL["WSUM"]:
            ranges.append((job.wgt_base + 4 * first, 4 * (last - first)))
    return ranges


def page_resp(mem, address, size):
    """Failure of any beat in the 4 KB pages a range touches (bursts stay in a page)."""
    low = address - address % PAGE
    high = address + size + (-(address + size)) % PAGE
    return mem.read_resp(low, high - low)


def frame_bag(mem, job, table, bag):
    """Index rules of one bag: rows issued (row, weight), or the error outcomes."""
    size = job.index_size
    off_address = job.off_base + size * bag
    resp = mem.read_resp(off_address, 2 * size)
    if resp:
        return None, [ErrorRecord(EC_INDEX_READ, resp, 0)]
    first = mem.s(off_address, size)
    last = mem.s(off_address + size, size)
    if last < first or first < 0 or last > job.num_indices or last - first > MAX_BAG:
        return None, [ErrorRecord(EC_MALFORMED, 0, 0)]

    rows = []
    events = []
    for position in range(last - first):
        global_position = first + position
        resp = mem.read_resp(job.idx_base + size * global_position, size)
        if not resp and job.pool == POOL["WSUM"]:
            resp = mem.read_resp(job.wgt_base + 4 * global_position, 4)
        if resp:
            # Where an index read fails against a later event is left open
            events.append(ErrorRecord(EC_INDEX_READ, resp, 0))
            events[-1].order = position
            break
        index = decode_index(mem, job, global_position)
        weight = fp.ONE32
        if job.pool == POOL["WSUM"]:
            weight = mem.u(job.wgt_base + 4 * global_position, 4)
        if index == job.pad:
            continue
        if index < 0 or index >= table.rows:
            if job.oob == OOB["ERROR"]:
                events.append(ErrorRecord(EC_OOB, 0, position))
                events[-1].order = position
                break
            if job.oob == OOB["SKIP"]:
                continue
            index = 0 if index < 0 else table.rows - 1
        rows.append((index, weight, position))
    return rows, events


def reduce_strict(values_by_row, weights, pool):
    dim = len(values_by_row[0]) if values_by_row else 0
    n = len(values_by_row)
    out = []
    for e in range(dim):
        acc = None
        for values, weight in zip(values_by_row, weights):
            x = values[e]
            if pool == POOL["WSUM"]:
                x = fp.mul(weight, x)
            if acc is None:
                acc = x
            elif pool == POOL["MAX"]:
                acc = fp.fmax(acc, x)
            else:
                acc = fp.add(acc, x)
        if pool == POOL["MEAN"]:
            acc = fp.mul(acc, fp.recip(n))
        out.append(acc)
    return out


def reduce_exact(values_by_row, weights, pool):
    """Per element (exact sum or special pattern, sum of magnitudes, count, scale)."""
    n = len(values_by_row)
    dim = len(values_by_row[0])
    scale = fp.recip(n) if pool == POOL["MEAN"] else None
    out = []
    for e in range(dim):
        terms = []
        for values, weight in zip(values_by_row, weights):
            x = values[e]
            if pool == POOL["WSUM"]:
                x = fp.mul(weight, x)
            terms.append(x)
        special = None
        if any(fp.is_nan32(x) for x in terms):
            special = fp.QNAN32
        else:
            infinities = {x for x in terms if not fp.is_finite32(x)}
            if len(infinities) == 2:
                special = fp.QNAN32
            elif infinities:
                special = infinities.pop()
        if special is not None:
            out.append((special, None, n, scale))
            continue
        exact = sum((fp.to_fraction(x) for x in terms), Fraction(0))
        magnitude = sum((abs(fp.to_fraction(x)) for x in terms), Fraction(0))
        out.append((exact, magnitude, n, scale))
    return out


def evaluate_bag(mem, job, table, bag):
    rows, events = frame_bag(mem, job, table, bag)
    outcome = BagOutcome()
    if rows is None:
        outcome.errors = events
        return outcome
    size = job.index_size
    first = mem.s(job.off_base + size * bag, size)
    last = mem.s(job.off_base + size * (bag + 1), size)
    for address, length in stream_ranges(job, bag, first, last):
        resp = page_resp(mem, address, length)
        if resp:
            outcome.maybe.append(ErrorRecord(EC_INDEX_READ, resp, 0))
    outcome.rows = [r for r, _, _ in rows]

    # Row read failures. STRICT reports the first failing ordinal, and RELAXED
    # may report any failing row, because which failure arrives first is free.
    row_events = []
    for ordinal, (row, _, position) in enumerate(rows):
        resp = mem.read_resp(table.row_address(row), table.row_bytes)
        if resp:
            row_events.append((position, ErrorRecord(EC_ROW_READ, resp, ordinal)))
            if not job.relaxed:
                break
    timeline = sorted([(e.order, e) for e in events] + row_events, key=lambda p: p[0])
    if timeline:
        if job.relaxed:
            outcome.errors = [e for _, e in timeline]
        else:
            outcome.errors = [timeline[0][1]]
            # An index read failure can be seen ahead of an earlier event
            outcome.errors += [e for _, e in timeline[1:] if e.cause == EC_INDEX_READ]
        return outcome

    if not rows:
        outcome.result = [0] * table.dim
        return outcome
    values = [fp.decode_row(table.fmt, table.dim, mem.read(table.row_address(r), table.row_bytes))
              for r, _, _ in rows]
    weights = [w for _, w, _ in rows]
    if job.relaxed and job.pool != POOL["MAX"] and len(rows) > 1:
        outcome.exact = reduce_exact(values, weights, job.pool)
    else:
        outcome.result = reduce_strict(values, weights, job.pool)
    return outcome


def evaluate_job(mem, job, table):
    """Bag outcomes of a GATHER job on the generation it captured."""
    return [evaluate_bag(mem, job, table, b) for b in range(job.bags)]


def result_bytes(job, result):
    out = bytearray()
    for bits in result:
        if job.out_bf16:
            out += fp.to_bf16(bits).to_bytes(2, "little")
        else:
            out += bits.to_bytes(4, "little")
    return bytes(out)


def result_size(job, table):
    return table.dim * (2 if job.out_bf16 else 4)


def _within(observed_bits, expected, bf16):
    """RELAXED check of one element against its exact sum."""
    exact, magnitude, n, scale = expected
    if magnitude is None:
        return observed_bits == (fp.to_bf16(exact) if bf16 else exact)
    if bf16:
        observed_bits = observed_bits << 16
        if fp.is_nan32(observed_bits) or not fp.is_finite32(observed_bits):
            return False
        value = fp.to_fraction(observed_bits)
        slack = Fraction(1, 2**8) * max(abs(value), abs(exact))
    else:
        if not fp.is_finite32(observed_bits):
            return False
        value = fp.to_fraction(observed_bits)
        slack = Fraction(0)
    bound = (n - 1) * Fraction(1, 2**24) * magnitude
    if scale is not None:
        s = fp.to_fraction(scale)
        exact *= s
        bound = bound * s + Fraction(1, 2**24) * abs(value) * Fraction(2**23 + 1, 2**23)
    return abs(value - exact) <= bound + slack + Fraction(1, 2**149)


def compare_result(job, outcome, data):
    """Return a list of mismatching element indices for a bag's result bytes."""
    width = 2 if job.out_bf16 else 4
    elements = [int.from_bytes(data[i:i + width], "little") for i in range(0, len(data), width)]
    bad = []
    if outcome.result is not None:
        expected = result_bytes(job, outcome.result)
        want = [int.from_bytes(expected[i:i + width], "little") for i in range(0, len(expected), width)]
        bad = [i for i, (a, b) in enumerate(zip(elements, want)) if a != b]
        if len(elements) != len(want):
            bad.append(len(want))
        return bad
    for i, expected in enumerate(outcome.exact):
        if i >= len(elements) or not _within(elements[i], expected, job.out_bf16):
            bad.append(i)
    return bad


def expected_elements(job, outcome):
    """Printable expected values of a bag."""
    if outcome.result is not None:
        return [fp.to_bf16(x) if job.out_bf16 else x for x in outcome.result]
    return [float(e[0]) if e[1] is not None else e[0] for e in outcome.exact]


def completion_status(outcomes):
    errored = sum(1 for o in outcomes if o.errored)
    return (CS_ERRORS if errored else CS_OK), errored


def completion_bytes(job, status, errored, generation, slot, cause=0):
    r = bytearray(32)
    r[0:4] = job.tag.to_bytes(4, "little")
    r[4] = status
    r[5] = cause
    r[6] = job.queue
    r[7] = job.table
    r[8:10] = generation.to_bytes(2, "little")
    r[10] = slot
    r[12:16] = job.bags.to_bytes(4, "little")
    r[16:20] = errored.to_bytes(4, "little")
    return bytes(r)


def parse_completion(data):
    return {
        "tag": int.from_bytes(data[0:4], "little"),
        "status": data[4],
        "reject_cause": data[5],
        "queue": data[6],
        "table": data[7],
        "generation": int.from_bytes(data[8:10], "little"),
        "gen_slot": data[10],
        "reserved0": data[11],
        "bags": int.from_bytes(data[12:16], "little"),
        "errored_bags": int.from_bytes(data[16:20], "little"),
        "reserved1": bytes(data[20:32]),
    }


def parse_error_record(data):
    return {
        "tag": int.from_bytes(data[0:4], "little"),
        "bag": int.from_bytes(data[4:8], "little"),
        "cause": data[8],
        "resp": data[9],
        "queue": data[10],
        "reserved": data[11],
        "position": int.from_bytes(data[12:16], "little"),
    }


# UPDATE jobs

def _sqrt(bits):
    return fp.canon(fp.bits32(fp.sf.f32_sqrt(fp.f32(bits))))


def _div(a, b):
    return fp.canon(fp.bits32(fp.sf.f32_div(fp.f32(a), fp.f32(b))))


def _sub(a, b):
    return fp.canon(fp.bits32(fp.sf.f32_sub(fp.f32(a), fp.f32(b))))


def to_f16(bits):
    """FP32 to FP16 with RNE, overflow to infinity; NaN is the quiet NaN 0x7E00."""
    if fp.is_nan32(bits):
        return 0x7E00
    return int.from_bytes(fp.sf.f32_to_f16(fp.f32(bits)).to_bytes(), "big")


def encode_row(fmt, values):
    """FP32 patterns rounded back to the row format."""
    if fmt == fp.FMT_FP32:
        return b"".join(fp.canon(v).to_bytes(4, "little") for v in values)
    if fmt == fp.FMT_BF16:
        return b"".join(fp.to_bf16(v).to_bytes(2, "little") for v in values)
    if fmt == fp.FMT_FP16:
        return b"".join(to_f16(v).to_bytes(2, "little") for v in values)
    raise ValueError("UPDATE applies to FP32, BF16 and FP16 rows only")


def adagrad_sum(gradient):
    """Sum of squares: four partial sums per lane, folded in pairs, then the lane tree."""
    partial = [[None] * 4 for _ in range(16)]
    for j, g in enumerate(gradient):
        square = fp.mul(g, g)
        lane, k = j % 16, (j // 16) % 4
        before = partial[lane][k]
        partial[lane][k] = square if before is None else fp.add(before, square)

    def pair(a, b):
        return fp.add(0 if a is None else a, 0 if b is None else b)

    p = [fp.add(pair(q[0], q[1]), pair(q[2], q[3])) for q in partial]

    def quad(a):
        return fp.add(fp.add(p[a], p[a + 1]), fp.add(p[a + 2], p[a + 3]))

    low = fp.add(quad(0), quad(4))
    high = fp.add(quad(8), quad(12))
    return fp.add(low, high)


OPT_SGD = 0
OPT_ADAGRAD = 1


@dataclass
class UpdateIndex:
    """What one index of an UPDATE job does.

    row is the table row it names after the pad and oob rules (None when it
    names none). records lists the error records that are legal for it; more
    than one means the specification leaves the choice open. An index with a
    WRITE record is still applied.
    """
    position: int
    row: int = None
    records: list = field(default_factory=list)
    applied: bool = False
    # Records the index may get instead of being applied, because a burst
    # that carries its data may also carry a failing beat of its 4 KB page
    maybe: list = field(default_factory=list)

    @property
    def record(self):
        return self.records[0] if self.records else None


def update_gradient_address(job, table, k):
    return job.wgt_base + 4 * table.dim * k


def update_state_address(job, row):
    return job.state_base + 4 * row


def classify_update_index(mem, job, table, k):
    """Index rules, read and write failures of index k (they do not depend on row data)."""
    out = UpdateIndex(k)
    size = job.index_size
    address = job.idx_base + size * k
    resp = mem.read_resp(address, size)
    if resp:
        out.records = [ErrorRecord(EC_INDEX_READ, resp, 0)]
        return out
    burst_failures = []
    resp = page_resp(mem, address, size)
    if resp:
        burst_failures.append(ErrorRecord(EC_INDEX_READ, resp, 0))
    index = mem.s(address, size)
    out.maybe = burst_failures
    if index == job.pad:
        return out
    if index < 0 or index >= table.rows:
        if job.oob == OOB["ERROR"]:
            out.records = [ErrorRecord(EC_OOB, 0, 0)] + burst_failures
            out.maybe = []
            return out
        if job.oob == OOB["SKIP"]:
            return out
        index = 0 if index < 0 else table.rows - 1
    out.row = index

    adagrad = job.opt == OPT_ADAGRAD
    gradient = update_gradient_address(job, table, k)
    gradient_resp = mem.read_resp(gradient, 4 * table.dim)
    row_resp = mem.read_resp(table.row_address(index), table.row_bytes)
    state = update_state_address(job, index)
    state_resp = mem.read_resp(state, 4) if adagrad else RESP_OKAY
    resp = page_resp(mem, gradient, 4 * table.dim)
    if resp and not gradient_resp:
        burst_failures.append(ErrorRecord(EC_INDEX_READ, resp, 0))
    resp = page_resp(mem, state, 4) if adagrad else RESP_OKAY
    if resp and not state_resp:
        burst_failures.append(ErrorRecord(EC_ROW_READ, resp, 0))
    # With more than one failed read the record is not pinned down, so each is legal
    if gradient_resp:
        out.records.append(ErrorRecord(EC_INDEX_READ, gradient_resp, 0))
    for resp in (row_resp, state_resp):
        if resp and all(r.resp != resp or r.cause != EC_ROW_READ for r in out.records):
            out.records.append(ErrorRecord(EC_ROW_READ, resp, 0))
    if out.records:
        out.records += [r for r in burst_failures if r not in out.records]
        out.maybe = []
        return out

    out.applied = True
    row_write = mem.write_resp(table.row_address(index), table.row_bytes)
    state_write = mem.write_resp(update_state_address(job, index), 4) if adagrad else RESP_OKAY
    for resp in (row_write, state_write):
        if resp and all(r.resp != resp for r in out.records):
            out.records.append(ErrorRecord(EC_WRITE, resp, 0))
    return out


def classify_update(mem, job, table):
    return [classify_update_index(mem, job, table, k) for k in range(job.num_indices)]


def update_row(mem, job, table, k, row):
    """Apply gradient k to a row in mem; writes are kept as the memory keeps them.

    Returns the row bytes and the state bytes (None for SGD) as written.
    """
    dim = table.dim
    address = table.row_address(row)
    weights = fp.decode_row(table.fmt, dim, mem.read(address, table.row_bytes))
    base = update_gradient_address(job, table, k)
    gradient = [mem.u(base + 4 * j, 4) for j in range(dim)]
    state_bytes = None
    if job.opt == OPT_SGD:
        step = [fp.mul(job.lr, g) for g in gradient]
    else:
        state_address = update_state_address(job, row)
        state = mem.u(state_address, 4)
        s = adagrad_sum(gradient)
        state = fp.add(state, fp.mul(s, fp.recip(dim)))
        state_bytes = state.to_bytes(4, "little")
        mem.write_kept(state_address, state_bytes)
        m = _div(job.lr, fp.add(_sqrt(state), job.eps))
        step = [fp.mul(m, g) for g in gradient]
    weights = [_sub(w, d) for w, d in zip(weights, step)]
    row_bytes = encode_row(table.fmt, weights)
    mem.write_kept(address, row_bytes)
    return row_bytes, state_bytes


def apply_update(mem, job, table, not_applied=()):
    """Apply an UPDATE job to mem in index order and return its UpdateIndex list.

    Positions in not_applied (an abort before their row write) are left out.
    """
    indices = classify_update(mem, job, table)
    for index in indices:
        if index.applied and index.position not in not_applied:
            update_row(mem, job, table, index.position, index.row)
    return indices


def update_completion(indices):
    """Status, indices ended and error records of an UPDATE job that was not aborted."""
    errored = sum(1 for index in indices if index.records)
    return (CS_ERRORS if errored else CS_OK), len(indices), errored


def update_completion_bytes(job, status, ended, errored, generation, slot):
    r = bytearray(completion_bytes(job, status, errored, generation, slot))
    r[12:16] = ended.to_bytes(4, "little")
    return bytes(r)
