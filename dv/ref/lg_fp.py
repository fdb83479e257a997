"""Binary32 arithmetic and row-format conversions for the reference model."""

import numpy as np
import ml_dtypes
import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7FC0
ONE32 = 0x3F800000

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def f32(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def canon(bits):
    return QNAN32 if is_nan32(bits) else bits


def add(a, b):
    return canon(bits32(sf.f32_add(f32(a), f32(b))))


def mul(a, b):
    return canon(bits32(sf.f32_mul(f32(a), f32(b))))


def from_uint(n):
    return bits32(sf.ui32_to_f32(sf.UInt32.from_int(n)))


def recip(n):
    return bits32(sf.f32_div(f32(ONE32), f32(from_uint(n))))


def fmax(a, b):
    if is_nan32(a) or is_nan32(b):
        return QNAN32
    if (a & 0x7FFFFFFF) == 0 and (b & 0x7FFFFFFF) == 0:
        return a if a == 0 else b
    return b if sf.f32_lt(f32(a), f32(b)) else a


def to_bf16(bits):
    # Integer RNE on the upper half; exact for subnormals and overflow to infinity
    if is_nan32(bits):
        return QNAN16
    lsb = (bits >> 16) & 1
    return ((bits + 0x7FFF + lsb) >> 16) & 0xFFFF


# Row formats, numbered as in the register header
FMT_FP32 = 0
FMT_BF16 = 1
FMT_FP16 = 2
FMT_FP8 = 3
FMT_INT8 = 4
FMT_INT4 = 5

FORMAT_NAMES = {"FP32": 0, "BF16": 1, "FP16": 2, "FP8": 3, "INT8": 4, "INT4": 5}


def row_bytes(fmt, dim):
    return {
        FMT_FP32: 4 * dim,
        FMT_BF16: 2 * dim,
        FMT_FP16: 2 * dim,
        FMT_FP8: dim,
        FMT_INT8: 8 + dim,
        FMT_INT4: 8 + dim // 2,
    }[fmt]


def _from_dtype(raw, dtype, count):
    values = np.frombuffer(bytes(raw), dtype=dtype, count=count).astype(np.float32)
    return [canon(int(x)) for x in values.view(np.uint32)]


def decode_row(fmt, dim, raw):
    """Row bytes to a list of FP32 bit patterns, as the engine sees them."""
    if fmt == FMT_FP32:
        return [canon(int(x)) for x in np.frombuffer(bytes(raw), dtype="<u4", count=dim)]
    if fmt == FMT_BF16:
        return _from_dtype(raw, ml_dtypes.bfloat16, dim)
    if fmt == FMT_FP16:
        return _from_dtype(raw, np.float16, dim)
    if fmt == FMT_FP8:
        return _from_dtype(raw, ml_dtypes.float8_e4m3fn, dim)
    scale = int.from_bytes(raw[0:4], "little")
    bias = int.from_bytes(raw[4:8], "little")
    if fmt == FMT_INT8:
        codes = list(raw[8:8 + dim])
    else:
        codes = []
        for byte in raw[8:8 + dim // 2]:
            codes.append(byte & 0xF)
            codes.append(byte >> 4)
    out = []
    for q in codes:
        product = mul(from_uint(q), scale)
        out.append(add(product, bias))
    return out


def to_fraction(bits):
    """Exact value of a finite binary32 pattern."""
    from fractions import Fraction
    sign = -1 if bits >> 31 else 1
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    if exponent == 0:
        return sign * Fraction(mantissa, 1 << 149)
    return sign * Fraction(mantissa | 0x800000, 1) * Fraction(2) ** (exponent - 150)


def is_finite32(bits):
    return (bits & 0x7F800000) != 0x7F800000
