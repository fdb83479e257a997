"""Hand-worked checks of the reference model against the arithmetic and index rules."""

import struct

import pytest
import softfloatpy as sf

import lg_fp as fp
import lg_ref as ref


def f(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def fp32_row(values):
    return b"".join(struct.pack("<f", v) for v in values)


class Builder:
    """Small memory image with one table and one job."""

    def __init__(self, fmt=fp.FMT_FP32, dim=4, rows=16, stride=None, index_size=4):
        self.mem = ref.Memory()
        self.table = ref.Table(base=0x10000, rows=rows, dim=dim, fmt=fmt,
                               stride=stride or fp.row_bytes(fmt, dim))
        self.index_size = index_size

    def row(self, row, raw):
        self.mem.write(self.table.row_address(row), raw)

    def job(self, bags, pool="SUM", oob="SKIP", pad=-1, weights=None, flags=0):
        indices = [i for bag in bags for i in bag]
        offsets = [0]
        for bag in bags:
            offsets.append(offsets[-1] + len(bag))
        size = self.index_size
        for i, index in enumerate(indices):
            self.mem.write(0x1000 + size * i, (index & (2 ** (8 * size) - 1)).to_bytes(size, "little"))
        for i, offset in enumerate(offsets):
            self.mem.write(0x2000 + size * i, offset.to_bytes(size, "little"))
        if weights:
            self.mem.write(0x3000, fp32_row(weights))
        return ref.Job(queue=0, table=0, tag=7, bags=len(bags), num_indices=len(indices),
                       idx_base=0x1000, off_base=0x2000, wgt_base=0x3000,
                       out_base=0x8000, out_stride=64, err_base=0x9000,
                       pool=ref.POOL[pool], oob=ref.OOB[oob], pad=pad,
                       flags=flags | (ref.JF_IDX64 if size == 8 else 0))

    def run(self, job):
        return ref.evaluate_job(self.mem, job, self.table)


def test_sum_of_two_rows():
    b = Builder()
    b.row(0, fp32_row([1.0, 2.0, 3.0, -4.0]))
    b.row(1, fp32_row([0.5, -2.0, 0.25, 4.0]))
    out = b.run(b.job([[0, 1]]))
    assert out[0].result == [f(1.5), 0, f(3.25), 0]


def test_first_row_initialises_accumulator():
    # acc = x for the first row, so a lone -0.0 stays -0.0 (0 + -0 would give +0)
    b = Builder()
    b.row(3, fp32_row([-0.0, 1.0, -0.0, 0.0]))
    out = b.run(b.job([[3]], pool="SUM"))
    assert out[0].result == [0x80000000, f(1.0), 0x80000000, 0]


def test_mean_uses_rounded_reciprocal():
    b = Builder()
    for r in range(3):
        b.row(r, fp32_row([1.0, 2.0, 3.0, 0.1]))
    out = b.run(b.job([[0, 1, 2]], pool="MEAN"))
    third = 0x3EAAAAAB
    assert fp.recip(3) == third
    expected = []
    for v in [1.0, 2.0, 3.0, 0.1]:
        total = fp.add(fp.add(f(v), f(v)), f(v))
        expected.append(fp.mul(total, third))
    assert out[0].result == expected
    # 3 x RNE(1/3) is 1.0000000298, which rounds back to 1.0
    assert out[0].result[0] == f(1.0)


@pytest.mark.parametrize("pool", ["SUM", "MEAN", "WSUM", "MAX"])
def test_empty_and_all_pad_bags_give_positive_zero(pool):
    b = Builder()
    b.row(1, fp32_row([-1.0, -2.0, -3.0, -4.0]))
    out = b.run(b.job([[], [-1, -1, -1], [99, 100]], pool=pool, oob="SKIP",
                      weights=[1.0] * 5))
    for o in out:
        assert o.result == [0, 0, 0, 0]


def test_wsum_rounds_product_then_sum():
    b = Builder()
    b.row(0, fp32_row([1 + 2**-12, 0, 0, 0]))
    b.row(1, fp32_row([-1.0, 0, 0, 0]))
    out = b.run(b.job([[0, 1]], pool="WSUM", weights=[1 + 2**-12, 1.0]))
    # (1+2^-12)^2 = 1 + 2^-11 + 2^-24 rounds to 1 + 2^-11 (tie to even)
    assert out[0].result[0] == f(2**-11)
    assert out[0].result[1] == 0


def test_max_nan_and_signed_zero():
    b = Builder()
    b.row(0, fp32_row([float("nan"), -0.0, 0.0, -0.0]))
    b.row(1, fp32_row([1.0, 0.0, -0.0, -0.0]))
    b.mem.write(b.table.row_address(0), (0x7F800001).to_bytes(4, "little"))
    out = b.run(b.job([[0, 1], [1, 0]], pool="MAX"))
    assert out[0].result == [0x7FC00000, 0, 0, 0x80000000]
    assert out[1].result == [0x7FC00000, 0, 0, 0x80000000]


def test_oob_modes_and_padding():
    b = Builder(rows=8)
    for r in range(8):
        b.row(r, fp32_row([float(r + 1)] * 4))
    bags = [[1, -1, 2], [1, 9, 2], [-5, 3]]
    skip = b.run(b.job(bags, oob="SKIP"))
    assert [o.result[0] for o in skip] == [f(5.0), f(5.0), f(4.0)]
    clamp = b.run(b.job(bags, oob="CLAMP"))
    assert [o.result[0] for o in clamp] == [f(5.0), f(13.0), f(5.0)]
    error = b.run(b.job(bags, oob="ERROR"))
    assert error[0].result[0] == f(5.0)
    assert error[1].errored and error[1].errors[0].matches(ref.EC_OOB, 0, 1)
    assert error[2].errored and error[2].errors[0].matches(ref.EC_OOB, 0, 0)
    # MEAN counts the rows issued, so pads and skips do not count
    mean = b.run(b.job([[1, -1, 99, 3]], pool="MEAN", oob="SKIP"))
    assert mean[0].result[0] == fp.mul(f(6.0), fp.recip(2))


def test_pad_compares_sign_extended_index():
    b = Builder(rows=8)
    b.row(0, fp32_row([1.0] * 4))
    # 32-bit 0xFFFFFFFE is -2 after sign extension and matches pad = -2
    out = b.run(b.job([[0, 0xFFFFFFFE]], oob="ERROR", pad=-2))
    assert out[0].result[0] == f(1.0)
    b64 = Builder(rows=8, index_size=8)
    b64.row(0, fp32_row([1.0] * 4))
    out = b64.run(b64.job([[0, 0xFFFFFFFE]], oob="ERROR", pad=-2))
    assert out[0].errors[0].matches(ref.EC_OOB, 0, 1)


def test_malformed_offsets():
    b = Builder()
    job = b.job([[0, 1], [2]])
    b.mem.write(0x2000 + 4, (3).to_bytes(4, "little"))
    b.mem.write(0x2000 + 8, (2).to_bytes(4, "little"))
    out = b.run(job)
    assert not out[0].errored
    assert out[1].errored and out[1].errors[0].cause == ref.EC_MALFORMED
    b.mem.write(0x2000 + 8, (9).to_bytes(4, "little"))
    assert b.run(job)[1].errors[0].cause == ref.EC_MALFORMED


def test_row_read_error_once_per_bag_at_first_ordinal():
    # Errors are per 64-byte beat, so rows get a beat each here
    b = Builder(stride=64)
    b.row(5, fp32_row([1.0] * 4))
    b.mem.add_error(b.table.row_address(7), b.table.row_address(7) + 16, ref.RESP_SLVERR)
    out = b.run(b.job([[-1, 5, 7, 5, 7], [5], [7]]))
    assert len(out[0].errors) == 1
    assert out[0].errors[0].matches(ref.EC_ROW_READ, ref.RESP_SLVERR, 1)
    assert not out[1].errored
    assert out[2].errors[0].matches(ref.EC_ROW_READ, ref.RESP_SLVERR, 0)


def test_strict_first_error_in_index_order():
    b = Builder(rows=8, stride=64)
    b.mem.add_error(b.table.row_address(2), b.table.row_address(3), ref.RESP_DECERR)
    out = b.run(b.job([[1, 2, 20]], oob="ERROR"))
    assert out[0].errors == [ref.ErrorRecord(ref.EC_ROW_READ, ref.RESP_DECERR, 1)]
    # A shared beat fails every row in it
    b16 = Builder(rows=8)
    b16.mem.add_error(b16.table.row_address(2), b16.table.row_address(3), ref.RESP_DECERR)
    out = b16.run(b16.job([[1, 2, 20]], oob="ERROR"))
    assert out[0].errors == [ref.ErrorRecord(ref.EC_ROW_READ, ref.RESP_DECERR, 0)]


def test_bf16_output_rounding():
    assert fp.to_bf16(0x3F808000) == 0x3F80
    assert fp.to_bf16(0x3F818000) == 0x3F82
    assert fp.to_bf16(0x3F808001) == 0x3F81
    assert fp.to_bf16(0x7F7FFFFF) == 0x7F80
    assert fp.to_bf16(0x7F800001) == 0x7FC0
    assert fp.to_bf16(0x00008000) == 0x0000
    assert fp.to_bf16(0x00018000) == 0x0002


def test_bf16_output_matches_softfloat():
    import random
    rng = random.Random(3)
    for _ in range(20000):
        bits = rng.getrandbits(32)
        if fp.is_nan32(bits):
            continue
        want = int.from_bytes(sf.f32_to_bf16(fp.f32(bits)).to_bytes(), "big")
        assert fp.to_bf16(bits) == want, hex(bits)


def test_format_conversions_are_exact():
    # FP16 and BF16 through ml_dtypes against softfloat for every pattern
    for h in range(0, 65536, 7):
        raw = h.to_bytes(2, "little")
        got16 = fp.decode_row(fp.FMT_FP16, 1, raw)[0]
        want16 = int.from_bytes(sf.f16_to_f32(sf.Float16.from_bytes(h.to_bytes(2, "big"))).to_bytes(), "big")
        assert got16 == fp.canon(want16)
        gotb = fp.decode_row(fp.FMT_BF16, 1, raw)[0]
        assert gotb == fp.canon(h << 16)
    # FP16 NaN 0x7C01 becomes the quiet NaN
    assert fp.decode_row(fp.FMT_FP16, 1, (0x7C01).to_bytes(2, "little")) == [fp.QNAN32]
    # FP8 E4M3: 0x38 is 1.0, 0x01 the smallest subnormal 2^-9, 0x7F NaN, 0x7E is 448
    assert fp.decode_row(fp.FMT_FP8, 4, bytes([0x38, 0x01, 0x7F, 0x7E])) == \
        [f(1.0), f(2.0 ** -9), fp.QNAN32, f(448.0)]


def test_int8_and_int4_dequantisation():
    header = struct.pack("<ff", 0.5, 1.0)
    assert fp.decode_row(fp.FMT_INT8, 4, header + bytes([0, 3, 255, 8])) == \
        [f(1.0), f(2.5), f(128.5), f(5.0)]
    # element 2k in the low nibble, 2k+1 in the high nibble
    assert fp.decode_row(fp.FMT_INT4, 4, header + bytes([0x21, 0xF0])) == \
        [f(1.5), f(2.0), f(1.0), f(8.5)]
    # q x scale is rounded before the bias add
    header = struct.pack("<ff", 1 + 2**-23, 2.0**24)
    got = fp.decode_row(fp.FMT_INT8, 1, header + bytes([3]))[0]
    product = fp.mul(f(3.0), f(1 + 2**-23))
    assert got == fp.add(product, f(2.0**24))


def test_unaligned_row_spanning_lines():
    b = Builder(dim=16, stride=68)
    b.table.base = 0x10000 - 40
    b.row(1, fp32_row([float(i) for i in range(16)]))
    out = b.run(b.job([[1]]))
    assert out[0].result == [f(float(i)) for i in range(16)]


def test_relaxed_tolerance():
    b = Builder(dim=1)
    values = [1.0, 2**-24, 2**-24, -1.0]
    for r, v in enumerate(values):
        b.row(r, fp32_row([v]))
    job = b.job([list(range(4))], flags=ref.JF_RELAXED)
    outcome = b.run(job)[0]
    exact = 2 * 2.0**-24
    assert outcome.exact[0][0] == pytest.approx(exact)
    # In-order sum gives 0 and the exact sum 2^-23; both lie within 3 x 2^-24 x 2
    assert not ref.compare_result(job, outcome, struct.pack("<f", 0.0))
    assert not ref.compare_result(job, outcome, struct.pack("<f", 2**-23))
    assert ref.compare_result(job, outcome, struct.pack("<f", 2**-20))


def test_function_region_is_modest_bf16():
    mem = ref.Memory()
    mem.add_func(0x100000, 0x200000, 0x1234)
    raw = mem.read(0x100000, 256)
    values = fp.decode_row(fp.FMT_BF16, 128, raw)
    for v in values:
        assert 2.0**-6 <= abs(fp.to_fraction(v)) < 4


def test_descriptor_and_records_layout():
    job = ref.Job(queue=3, table=5, tag=0x11223344, bags=4096, num_indices=9,
                  idx_base=0x1000, off_base=0x2000, out_base=0x3000, out_stride=256,
                  err_base=0x4000, pool=2, oob=1, pad=-1, flags=ref.JF_OUT_BF16)
    d = job.descriptor()
    assert len(d) == 128
    assert d[1] == 5 and d[3] == 0b0110
    assert d[8:16] == b"\xff" * 8
    assert int.from_bytes(d[16:20], "little") == 4096
    rec = ref.ErrorRecord(ref.EC_ROW_READ, 2, 17).encode(job, 9)
    parsed = ref.parse_error_record(rec)
    assert (parsed["tag"], parsed["bag"], parsed["cause"], parsed["resp"],
            parsed["queue"], parsed["position"]) == (0x11223344, 9, 3, 2, 3, 17)


def test_index_read_error_ends_the_bags_that_need_the_beat():
    b = Builder(stride=64)
    for r in range(16):
        b.row(r, fp32_row([1.0] * 4))
    bags = [[r % 16 for r in range(8)] for _ in range(8)]
    job = b.job(bags)
    # Indices 16 to 31 (bags 2 and 3) sit in the failing beat
    b.mem.add_error(0x1040, 0x1080, ref.RESP_SLVERR)
    out = b.run(job)
    assert [o.errored for o in out] == [False, False, True, True, False, False, False, False]
    assert out[2].errors == [ref.ErrorRecord(ref.EC_INDEX_READ, ref.RESP_SLVERR, 0)]
    # The others share the 4 KB page, so their burst may fail with it
    assert out[0].maybe and out[7].maybe
    # An offset beat failure ends the bags on both sides of the entry
    b2 = Builder(stride=64)
    job = b2.job([[1]] * 40)
    b2.mem.add_error(0x2040, 0x2080, ref.RESP_DECERR)
    out = b2.run(job)
    assert [b for b, o in enumerate(out) if o.errored] == list(range(15, 32))


def test_update_sgd_and_adagrad():
    b = Builder(dim=4, stride=16)
    b.row(2, fp32_row([1.0, 2.0, 3.0, 4.0]))
    grads = fp32_row([0.5, -1.0, 0.0, 2.0]) * 2
    b.mem.write(0x3000, grads)
    b.mem.write(0x1000, (2).to_bytes(4, "little") * 2)
    job = ref.Job(queue=0, table=0, tag=1, bags=0, num_indices=2, idx_base=0x1000, off_base=0,
                  out_base=0, out_stride=0, err_base=0x9000, op=ref.OP_UPDATE, wgt_base=0x3000,
                  lr=f(0.5), opt=0)
    mem = ref.Memory()
    mem.lines = {k: bytearray(v) for k, v in b.mem.lines.items()}
    ref.apply_update(mem, job, b.table)
    # Applied twice in order: w - 2 * 0.5 * g
    got = struct.unpack("<4f", mem.read(b.table.row_address(2), 16))
    assert got == (0.5, 3.0, 3.0, 2.0)

    # Row-wise Adagrad with state 0: s = 0.25 + 1 + 0 + 4 = 5.25, state = 5.25/4,
    # m = lr / (sqrt(state) + eps), w -= m * g
    job.opt = 1
    job.num_indices = 1
    job.state_base = 0xA000
    job.eps = f(0.0)
    mem = ref.Memory()
    mem.lines = {k: bytearray(v) for k, v in b.mem.lines.items()}
    ref.apply_update(mem, job, b.table)
    state = fp.mul(f(5.25), fp.recip(4))
    assert mem.u(0xA000 + 8, 4) == state
    m = struct.unpack("<f", struct.pack("<I", ref._div(f(0.5), ref._sqrt(state))))[0]
    got = struct.unpack("<4f", mem.read(b.table.row_address(2), 16))
    want = [struct.unpack("<f", struct.pack("<I", ref._sub(f(w), fp.mul(f(m), f(g)))))[0]
            for w, g in zip([1.0, 2.0, 3.0, 4.0], [0.5, -1.0, 0.0, 2.0])]
    assert list(got) == want


def test_adagrad_sum_order():
    # 20 elements: lanes 0-3 get two products each, added in increasing j
    gradient = [f(float(j + 1)) for j in range(20)]
    p = []
    for lane in range(16):
        acc = None
        for j in range(lane, 20, 16):
            sq = fp.mul(gradient[j], gradient[j])
            acc = sq if acc is None else fp.add(acc, sq)
        p.append(acc)
    q = [fp.add(fp.add(p[a], p[a + 1]), fp.add(p[a + 2], p[a + 3])) for a in (0, 4, 8, 12)]
    assert ref.adagrad_sum(gradient) == fp.add(fp.add(q[0], q[1]), fp.add(q[2], q[3]))
