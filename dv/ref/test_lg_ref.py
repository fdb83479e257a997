"""Hand-worked checks of the reference model against the arithmetic and index rules."""

import struct

from fractions import Fraction

import numpy as np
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


# UPDATE

class UpdateBuilder:
    """One table, its state words and one UPDATE job."""

    def __init__(self, fmt=fp.FMT_FP32, dim=4, rows=16, stride=64):
        self.mem = ref.Memory()
        self.table = ref.Table(base=0x10000, rows=rows, dim=dim, fmt=fmt, stride=stride)

    def row(self, row, raw):
        self.mem.write(self.table.row_address(row), raw)

    def job(self, indices, gradients, opt="SGD", lr=1.0, eps=0.0, oob="SKIP", pad=-1,
            index_size=4):
        for k, index in enumerate(indices):
            self.mem.write(0x1000 + index_size * k,
                           (index & (2 ** (8 * index_size) - 1)).to_bytes(index_size, "little"))
        for k, gradient in enumerate(gradients):
            self.mem.write(0x4000 + 4 * self.table.dim * k, fp32_row(gradient))
        return ref.Job(queue=5, table=0, tag=0x77, bags=0, num_indices=len(indices),
                       idx_base=0x1000, off_base=0, out_base=0, out_stride=0, err_base=0x9000,
                       op=ref.OP_UPDATE, wgt_base=0x4000, state_base=0xA000,
                       opt=ref.OPT_ADAGRAD if opt == "ADAGRAD" else ref.OPT_SGD,
                       lr=f(lr), eps=f(eps), oob=ref.OOB[oob], pad=pad,
                       flags=ref.JF_IDX64 if index_size == 8 else 0)

    def fp32(self, row):
        return list(struct.unpack("<%df" % self.table.dim,
                                  self.mem.read(self.table.row_address(row), 4 * self.table.dim)))

    def halves(self, row):
        raw = self.mem.read(self.table.row_address(row), 2 * self.table.dim)
        return [int.from_bytes(raw[2 * i:2 * i + 2], "little") for i in range(self.table.dim)]


def test_update_sgd_applies_repeats_in_index_order():
    b = UpdateBuilder()
    b.row(2, fp32_row([1.0, 2.0, 3.0, 4.0]))
    job = b.job([2, 2], [[0.5, -1.0, 0.0, 2.0]] * 2, lr=0.5)
    out = ref.apply_update(b.mem, job, b.table)
    # w - 0.5 g twice
    assert b.fp32(2) == [0.5, 3.0, 3.0, 2.0]
    assert [i.row for i in out] == [2, 2] and all(i.applied and not i.records for i in out)
    # SGD neither reads nor writes the state
    assert not any(0xA000 <= line < 0xB000 for line in b.mem.lines)


def test_update_sgd_rounds_the_product_then_the_difference():
    b = UpdateBuilder()
    b.row(0, fp32_row([1.0, 1.0, 2.0**24, 0.0]))
    # lr x g = (1 + 2^-12)^2 rounds to 1 + 2^-11 before the subtraction
    g = 1 + 2**-12
    job = b.job([0], [[g, 0.0, -1.0, 0.0]], lr=g)
    ref.apply_update(b.mem, job, b.table)
    got = b.fp32(0)
    assert got[0] == -(2**-11)
    assert got[1] == 1.0
    # 2^24 + (1 + 2^-12) rounds to 2^24 + 2 (the nearer of 2^24 and 2^24 + 2)
    assert got[2] == 2.0**24 + 2
    # +0 - (+0 x 1) is +0
    assert struct.pack("<f", got[3]) == bytes(4)


def test_update_adagrad_hand_worked():
    b = UpdateBuilder()
    b.row(3, fp32_row([10.0] * 4))
    # s = 1 + 4 + 4 + 16 = 25, state = 0 + 25 x 0.25 = 6.25, sqrt = 2.5,
    # m = 3 / (2.5 + 0.5) = 1, w = 10 - g
    job = b.job([3], [[1.0, 2.0, 2.0, 4.0]], opt="ADAGRAD", lr=3.0, eps=0.5)
    ref.apply_update(b.mem, job, b.table)
    assert b.mem.u(0xA000 + 4 * 3, 4) == f(6.25)
    assert b.fp32(3) == [9.0, 8.0, 8.0, 6.0]
    # The second application starts from the new state: 6.25 + 6.25 = 12.5
    job = b.job([3], [[1.0, 2.0, 2.0, 4.0]], opt="ADAGRAD", lr=3.0, eps=0.5)
    ref.apply_update(b.mem, job, b.table)
    assert b.mem.u(0xA000 + 4 * 3, 4) == f(12.5)
    # numpy's binary32 sqrt, add, divide and subtract as an independent check
    single = np.float32
    m = single(3.0) / (np.sqrt(single(12.5)) + single(0.5))
    assert b.fp32(3) == [float(single(w) - m * single(g)) for w, g in zip([9, 8, 8, 6], [1, 2, 2, 4])]


def test_adagrad_sum_uses_the_specified_tree():
    # g0^2 = 2^24 and fifteen ones. The tree gives (2^24 + 1) -> 2^24 (tie to
    # even), + 2 -> 2^24 + 2, then + 4, + 4 + 4 = 2^24 + 14. A left-to-right sum
    # would stay at 2^24, because every + 1 ties back to it.
    gradient = [f(4096.0)] + [f(1.0)] * 15
    assert ref.adagrad_sum(gradient) == f(2.0**24 + 14)
    b = UpdateBuilder(dim=16)
    b.row(1, fp32_row([0.0] * 16))
    job = b.job([1], [[4096.0] + [1.0] * 15], opt="ADAGRAD")
    ref.apply_update(b.mem, job, b.table)
    # RNE(1/16) is exact and (2^24 + 14) / 16 = 2^20 + 0.875 fits in 24 bits
    assert b.mem.u(0xA000 + 4, 4) == f(2.0**20 + 0.875)


def test_adagrad_sum_folds_past_sixteen_in_lane_order():
    # dim 20: j = 16 to 19 go into the second partial sums of lanes 0 to 3.
    # p0 = (1 + 2^24) + (0 + 0) -> 2^24 (tie), p1 = p2 = p3 = 2, p4 to p15 = 1,
    # so s = (2^24 + 2 + 4) + 4 + 4 + 4 = 2^24 + 18.
    gradient = [f(1.0)] * 16 + [f(4096.0), f(1.0), f(1.0), f(1.0)]
    assert ref.adagrad_sum(gradient) == f(2.0**24 + 18)
    # A lane with no product is +0: dim 4 gives p4 to p15 = +0
    assert ref.adagrad_sum([f(3.0), 0, 0, f(-4.0)]) == f(25.0)


def lane_tree(p):
    quads = [(p[a] + p[a + 1]) + (p[a + 2] + p[a + 3]) for a in range(0, 16, 4)]
    return (quads[0] + quads[1]) + (quads[2] + quads[3])


def squares(gradient):
    return [np.float32(g) * np.float32(g) for g in gradient]


def sum_one_per_lane(gradient):
    """The earlier order: one running sum per lane, j mod 16, then the lane tree."""
    p = [np.float32(0)] * 16
    for j, square in enumerate(squares(gradient)):
        p[j % 16] = p[j % 16] + square
    return lane_tree(p)


def sum_four_per_lane(gradient):
    """The specified order, in numpy binary32: q(j mod 16, j / 16 mod 4), folded in pairs."""
    q = [[np.float32(0)] * 4 for _ in range(16)]
    for j, square in enumerate(squares(gradient)):
        lane, k = j % 16, (j // 16) % 4
        q[lane][k] = q[lane][k] + square
    return lane_tree([(a + b) + (c + d) for a, b, c, d in q])


def bits_of(value):
    return int(np.float32(value).view(np.uint32))


def test_adagrad_sum_uses_four_partial_sums_per_lane():
    # dim 128, lane 0 only: g0 = 4096 and g64 = 1 share q(0,0), g16 = g80 = 1
    # share q(0,1). q(0,0) = 2^24 + 1 -> 2^24 (tie), q(0,1) = 2, so
    # s = 2^24 + 2. One running sum per lane adds each 1 to 2^24 alone and
    # stays at 2^24.
    values = [0.0] * 128
    values[0] = 4096.0
    values[16] = values[64] = values[80] = 1.0
    assert bits_of(sum_one_per_lane(values)) == f(2.0**24)
    assert bits_of(sum_four_per_lane(values)) == f(2.0**24 + 2)
    assert ref.adagrad_sum([f(v) for v in values]) == f(2.0**24 + 2)

    # The pair fold: (q0 + q1) + (q2 + q3) with q = 2^24, 0, 1, 1 gives
    # 2^24 + 2, where ((q0 + q1) + q2) + q3 would give 2^24
    values = [0.0] * 64
    values[0] = 4096.0
    values[32] = values[48] = 1.0
    assert bits_of(sum_one_per_lane(values)) == f(2.0**24)
    assert ref.adagrad_sum([f(v) for v in values]) == f(2.0**24 + 2)

    # The order reaches the state word of an update
    b = UpdateBuilder(dim=128, stride=512)
    b.row(1, fp32_row([0.0] * 128))
    job = b.job([1], [values + [0.0] * 64], opt="ADAGRAD")
    ref.apply_update(b.mem, job, b.table)
    # RNE(1/128) is exact, so the state is (2^24 + 2) / 128
    assert b.mem.u(0xA000 + 4, 4) == f((2.0**24 + 2) / 128)


@pytest.mark.parametrize("dim", [4, 20, 64, 100, 128, 256, 1024])
@pytest.mark.parametrize("lanes", [16, 1])
def test_adagrad_sum_matches_numpy_in_specified_order(dim, lanes):
    # With one lane in use, its partial sums reach s unchanged and any other
    # order shows in the result
    rng = np.random.default_rng(dim)
    bits = [int(x) for x in (rng.integers(0, 2, dim) << 31)
            | (rng.integers(124, 130, dim) << 23) | rng.integers(0, 1 << 23, dim)]
    bits = [b if j % 16 < lanes else 0 for j, b in enumerate(bits)]
    values = [np.uint32(b).view(np.float32) for b in bits]
    assert ref.adagrad_sum(bits) == bits_of(sum_four_per_lane(values))


def test_update_state_uses_rounded_reciprocal_of_dim():
    b = UpdateBuilder(dim=12, stride=64)
    b.row(0, fp32_row([1.0] * 12))
    job = b.job([0], [[1.0] * 7 + [0.0] * 5], opt="ADAGRAD", lr=1.0, eps=0.0)
    ref.apply_update(b.mem, job, b.table)
    # s = 7. RNE(1/12) = 11184811 x 2^-27, and 7 times that is 78293677 x 2^-27,
    # which rounds to 9786710 x 2^-24. RNE(7/12) would be 9786709 x 2^-24.
    assert fp.recip(12) == 0x3DAAAAAB
    assert fp.to_fraction(b.mem.u(0xA000, 4)) == Fraction(9786710, 2**24)


def test_update_bf16_rounds_back_with_ties_to_even_and_overflow():
    b = UpdateBuilder(fmt=fp.FMT_BF16, dim=4, stride=64)
    b.row(0, bytes.fromhex("803f" "803f" "7f7f" "817f"))
    # 1 - 2^-9 ties to 1.0 (0x3F80), 1 - 3 x 2^-9 ties to 0x3F7E,
    # 0x7F7F0000 + 2^120 - 2^104 = 0x7F7FFFFF overflows to +inf,
    # and the signalling NaN 0x7F81 becomes 0x7FC0
    job = b.job([0], [[2.0**-9, 3 * 2.0**-9, -(2.0**120 - 2.0**104), 1.0]], lr=1.0)
    ref.apply_update(b.mem, job, b.table)
    assert b.halves(0) == [0x3F80, 0x3F7E, 0x7F80, 0x7FC0]


def test_update_fp16_rounds_back_with_ties_to_even_and_overflow():
    b = UpdateBuilder(fmt=fp.FMT_FP16, dim=4, stride=64)
    b.row(0, bytes.fromhex("ff7b" "ff7b" "003c" "017c"))
    # 65504 + 15 = 65519 rounds down, 65504 + 16 = 65520 ties to +inf (0x7C00),
    # 1 - 2^-12 ties to 1.0 (0x3C00), and the NaN 0x7C01 becomes 0x7E00
    job = b.job([0], [[-15.0, -16.0, 2.0**-12, 0.0]], lr=1.0)
    ref.apply_update(b.mem, job, b.table)
    assert b.halves(0) == [0x7BFF, 0x7C00, 0x3C00, 0x7E00]


def test_update_fp32_nan_is_the_quiet_nan():
    b = UpdateBuilder()
    b.row(0, (0x7F800001).to_bytes(4, "little") + fp32_row([1.0, 1.0, 1.0]))
    job = b.job([0], [[0.0, float("inf"), 0.0, 0.0]], lr=0.0)
    ref.apply_update(b.mem, job, b.table)
    # 0 x inf is NaN, and every NaN written is 0x7FC00000
    assert b.mem.u(b.table.row_address(0), 4) == fp.QNAN32
    assert b.mem.u(b.table.row_address(0) + 4, 4) == fp.QNAN32


def test_update_pad_and_oob_rules():
    grads = [[1.0] * 4] * 5
    # rows 16: index 7 is the pad, -3 and 20 are out of bounds
    for oob, rows, records in (
            ("ERROR", [None, None, None, 5, None], {1: ref.EC_OOB, 2: ref.EC_OOB}),
            ("SKIP", [None, None, None, 5, None], {}),
            ("CLAMP", [None, 0, 15, 5, None], {})):
        b = UpdateBuilder()
        job = b.job([7, -3, 20, 5, 7], grads, oob=oob, pad=7)
        out = ref.apply_update(b.mem, job, b.table)
        assert [i.row for i in out] == rows, oob
        assert {i.position: i.record.cause for i in out if i.records} == records, oob
        for i in out:
            if i.records:
                assert i.record == ref.ErrorRecord(ref.EC_OOB, 0, 0)
        status, ended, errored = ref.update_completion(out)
        assert ended == 5 and errored == len(records)
        assert status == (ref.CS_ERRORS if records else ref.CS_OK)
    # The pad is compared after sign extension of a 32-bit index
    b = UpdateBuilder()
    job = b.job([0xFFFFFFFE, 1], grads[:2], oob="ERROR", pad=-2)
    out = ref.apply_update(b.mem, job, b.table)
    assert out[0].row is None and not out[0].records and out[1].row == 1


def test_update_error_records_follow_the_table():
    # Gradients and rows of one beat each, state words of rows 20 and 40 in beats of their own
    dim = 16
    grads = [[1.0] * dim] * 6
    b = UpdateBuilder(dim=dim, rows=64, stride=64)
    for r in range(64):
        b.row(r, fp32_row([2.0] * dim))
    job = b.job([1, 2, 3, 20, 5, 40], grads, opt="ADAGRAD")
    # Index 1's gradient, row 3, state of row 20, row write of 5, state write of 40
    b.mem.add_error(0x4000 + 64, 0x4000 + 128, ref.RESP_DECERR)
    b.mem.add_error(b.table.row_address(3), b.table.row_address(3) + 64, ref.RESP_SLVERR)
    b.mem.add_error(0xA000 + 64, 0xA000 + 128, ref.RESP_DECERR)
    b.mem.add_error(b.table.row_address(5), b.table.row_address(5) + 64, ref.RESP_SLVERR,
                    read=False, write=True)
    b.mem.add_error(0xA000 + 128, 0xA000 + 192, ref.RESP_DECERR, read=False, write=True)
    out = ref.apply_update(b.mem, job, b.table)
    assert [i.record for i in out] == [
        None,
        ref.ErrorRecord(ref.EC_INDEX_READ, ref.RESP_DECERR, 0),
        ref.ErrorRecord(ref.EC_ROW_READ, ref.RESP_SLVERR, 0),
        ref.ErrorRecord(ref.EC_ROW_READ, ref.RESP_DECERR, 0),
        ref.ErrorRecord(ref.EC_WRITE, ref.RESP_SLVERR, 0),
        ref.ErrorRecord(ref.EC_WRITE, ref.RESP_DECERR, 0),
    ]
    assert [i.applied for i in out] == [True, False, False, False, True, True]
    # Every gradient shares a 4 KB page with index 1's failing gradient beat, and
    # every state word with row 20's, so a burst that carries them may fail too:
    # index 0 may get either record instead, and index 2 may report the gradient
    # rather than its row read
    assert out[0].maybe == [ref.ErrorRecord(ref.EC_INDEX_READ, ref.RESP_DECERR, 0),
                            ref.ErrorRecord(ref.EC_ROW_READ, ref.RESP_DECERR, 0)]
    assert ref.ErrorRecord(ref.EC_INDEX_READ, ref.RESP_DECERR, 0) in out[2].records
    # Failed reads leave row and state alone; a failed write keeps nothing of its beat
    for r in (2, 3, 20, 5):
        assert b.fp32(r) == [2.0] * dim, r
    assert b.fp32(1) != [2.0] * dim and b.fp32(40) != [2.0] * dim
    assert b.mem.u(0xA000 + 4 * 40, 4) == 0 and b.mem.u(0xA000 + 4, 4) != 0
    assert b.mem.u(0xA000 + 4 * 20, 4) == 0
    assert ref.update_completion(out) == (ref.CS_ERRORS, 6, 5)
    # The record goes to err_base + 16 k with the index position as its bag
    rec = ref.parse_error_record(out[2].record.encode(job, 2))
    assert (rec["tag"], rec["bag"], rec["cause"], rec["resp"], rec["queue"], rec["position"]) == \
        (0x77, 2, ref.EC_ROW_READ, ref.RESP_SLVERR, 5, 0)

    b = UpdateBuilder()
    job = b.job([1] * 20, [[1.0] * 4] * 20)
    b.mem.add_error(0x1040, 0x1080, ref.RESP_SLVERR)
    out = ref.apply_update(b.mem, job, b.table)
    # Indices 16 to 19 sit in the failing beat; the others share its 4 KB page,
    # so the burst that carries them may fail as well
    assert [k for k, i in enumerate(out) if i.records] == [16, 17, 18, 19]
    assert out[16].record == ref.ErrorRecord(ref.EC_INDEX_READ, ref.RESP_SLVERR, 0)
    assert all(i.maybe == [ref.ErrorRecord(ref.EC_INDEX_READ, ref.RESP_SLVERR, 0)]
               for k, i in enumerate(out) if k not in (16, 17, 18, 19))
    # SGD reads no state, so a failing state word does not matter
    b = UpdateBuilder()
    job = b.job([4], [[1.0] * 4])
    b.mem.add_error(0xA000, 0xA040, ref.RESP_SLVERR)
    assert ref.apply_update(b.mem, job, b.table)[0].applied


def test_update_partial_row_write_is_what_the_next_update_reads():
    # A 128-byte row whose second beat fails to write: the first half moves twice
    b = UpdateBuilder(dim=32, stride=128)
    b.row(0, fp32_row([1.0] * 32))
    job = b.job([0, 0], [[0.25] * 32] * 2, lr=1.0)
    b.mem.add_error(b.table.row_address(0) + 64, b.table.row_address(0) + 128, ref.RESP_DECERR,
                    read=False, write=True)
    out = ref.apply_update(b.mem, job, b.table)
    assert b.fp32(0) == [0.5] * 16 + [1.0] * 16
    assert [i.records for i in out] == [[ref.ErrorRecord(ref.EC_WRITE, ref.RESP_DECERR, 0)]] * 2


def test_update_not_applied_positions_are_left_out():
    b = UpdateBuilder()
    b.row(1, fp32_row([1.0] * 4))
    job = b.job([1, 1, 1], [[0.5] * 4] * 3, lr=1.0)
    ref.apply_update(b.mem, job, b.table, not_applied={1})
    assert b.fp32(1) == [0.0] * 4


def test_memory_fork_leaves_the_parent_alone():
    mem = ref.Memory()
    mem.write(0x100, b"\x01\x02")
    child = mem.fork()
    child.write(0x101, b"\x09")
    assert mem.read(0x100, 2) == b"\x01\x02" and child.read(0x100, 2) == b"\x01\x09"
    assert child.fork().read(0x100, 2) == b"\x01\x09"


def test_update_completion_record_counts_indices():
    b = UpdateBuilder()
    job = b.job([1, -1, 40, 2], [[1.0] * 4] * 4, oob="ERROR")
    out = ref.apply_update(b.mem, job, b.table)
    status, ended, errored = ref.update_completion(out)
    raw = ref.update_completion_bytes(job, status, ended, errored, generation=9, slot=1)
    rec = ref.parse_completion(raw)
    # The pad ends without a record, index 40 ends with an OOB record
    assert (rec["tag"], rec["status"], rec["queue"], rec["generation"], rec["gen_slot"]) == \
        (0x77, ref.CS_ERRORS, 5, 9, 1)
    assert (rec["bags"], rec["errored_bags"]) == (4, 1)
    assert rec["reserved0"] == 0 and rec["reserved1"] == bytes(12)
