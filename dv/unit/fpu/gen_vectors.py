#!/usr/bin/env python3
"""FP unit test vectors from SoftFloat."""

import argparse
import pathlib
import random

import softfloatpy as sf

NUM_RM = 5
RM_RTZ = 1

FMA_OPS = {
    # name: (product negated, addend negated, multiplier operand, addend operand)
    "OpFmacc": (0, 0, "vs2", "vs3"),
    "OpFnmacc": (1, 1, "vs2", "vs3"),
    "OpFmsac": (0, 1, "vs2", "vs3"),
    "OpFnmsac": (1, 0, "vs2", "vs3"),
    "OpFmadd": (0, 0, "vs3", "vs2"),
    "OpFnmadd": (1, 1, "vs3", "vs2"),
    "OpFmsub": (0, 1, "vs3", "vs2"),
    "OpFnmsub": (1, 0, "vs3", "vs2"),
}
ADD_OPS = ["OpFadd", "OpFsub", "OpFrsub", "OpFmul"]
SIMPLE_OPS = ["OpFmin", "OpFmax", "OpFsgnj", "OpFsgnjn", "OpFsgnjx", "OpFclass"]
CVT_OPS = ["OpFcvtXuF", "OpFcvtXF", "OpFcvtRtzXuF", "OpFcvtRtzXF", "OpFcvtFXu", "OpFcvtFX"]


class Fmt:
    def __init__(self, width):
        self.width = width
        self.exp_bits = 11 if width == 64 else 8
        self.man_bits = width - 1 - self.exp_bits
        self.bias = (1 << (self.exp_bits - 1)) - 1
        self.exp_max = (1 << self.exp_bits) - 1
        self.sign = 1 << (width - 1)
        self.mask = (1 << width) - 1
        self.qnan = (self.exp_max << self.man_bits) | (1 << (self.man_bits - 1))
        self.inf = self.exp_max << self.man_bits
        self.cls = sf.Float64 if width == 64 else sf.Float32
        self.prefix = "f64" if width == 64 else "f32"
        self.int_prefix = "i64" if width == 64 else "i32"
        self.uint_prefix = "ui64" if width == 64 else "ui32"

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | man

    def exp_of(self, bits):
        return (bits >> self.man_bits) & self.exp_max

    def man_of(self, bits):
        return bits & ((1 << self.man_bits) - 1)

    def is_nan(self, bits):
        return self.exp_of(bits) == self.exp_max and self.man_of(bits) != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.man_bits - 1)) & 1

    def to_sf(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def fn(self, name):
        return getattr(sf, f"{self.prefix}_{name}")


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def run(fmt, rm, func, *args):
    sf.set_rounding_mode(sf.RoundingMode(rm))
    sf.set_exception_flags(0)
    value = func(*args)
    return value, int(sf.get_exception_flags())


def canon(fmt, bits):
    return fmt.qnan if fmt.is_nan(bits) else bits


# Operand sources
class Operands:
    def __init__(self, fmt, rng):
        self.fmt = fmt
        self.rng = rng
        f = fmt
        top = f.man_bits - 1
        self.specials = [
            0, f.sign, f.inf, f.inf | f.sign, f.qnan, f.qnan | f.sign,
            f.inf | (1 << top) | 0x5a5, f.inf | 1, f.inf | f.sign | 0x123,
            1, f.sign | 1, f.pack(0, 0, (1 << f.man_bits) - 1),
            f.pack(0, 1, 0), f.pack(1, 1, 0), f.pack(0, f.exp_max - 1, (1 << f.man_bits) - 1),
            f.pack(0, f.bias, 0), f.pack(1, f.bias, 0), f.pack(0, f.bias - 1, 0),
        ]

    def man(self):
        return self.rng.getrandbits(self.fmt.man_bits)

    def near_one(self, spread=8):
        f = self.fmt
        return f.pack(self.rng.getrandbits(1), f.bias + self.rng.randint(-spread, spread), self.man())

    def any_finite(self):
        f = self.fmt
        return f.pack(self.rng.getrandbits(1), self.rng.randint(0, f.exp_max - 1), self.man())

    def subnormal(self):
        return self.fmt.pack(self.rng.getrandbits(1), 0, self.man() or 1)

    def special(self):
        return self.rng.choice(self.specials)

    def short(self, exp):
        # Keep a third of the mantissa so that products of two are exact
        f = self.fmt
        keep = f.man_bits // 3
        return f.pack(self.rng.getrandbits(1), exp, self.rng.getrandbits(keep) << (f.man_bits - keep))

    def mixed(self):
        pick = self.rng.random()
        if pick < 0.3:
            return self.special()
        if pick < 0.45:
            return self.subnormal()
        if pick < 0.7:
            return self.any_finite()
        return self.near_one()


# Fused multiply-add and its forms
def fma_shape(ops, kind, additive):
    f, rng = ops.fmt, ops.rng
    if kind == "cancel" and additive:
        x = ops.near_one(20)
        return x, 0, (x ^ f.sign) + rng.choice([-1, 0, 0, 1])
    if kind == "random":
        return ops.near_one(), ops.near_one(), ops.near_one()
    if kind == "mixed":
        return ops.mixed(), ops.mixed(), ops.mixed()
    if kind == "cancel":
        x, y = ops.short(f.bias + rng.randint(-20, 20)), ops.short(f.bias + rng.randint(-20, 20))
        product, _ = run(f, 0, f.fn("mul"), f.to_sf(x), f.to_sf(y))
        return x, y, (from_sf(product) ^ f.sign) + rng.choice([-1, 0, 0, 1])
    if kind == "overflow":
        high = f.exp_max - 1
        return (f.pack(rng.getrandbits(1), high - rng.randint(0, 2), ops.man()),
                f.pack(rng.getrandbits(1), f.bias + rng.randint(0, 3), ops.man()),
                rng.choice([0, ops.near_one(), f.pack(rng.getrandbits(1), high, ops.man())]))
    if kind == "underflow":
        low = f.bias - f.man_bits // 2
        return (f.pack(rng.getrandbits(1), rng.randint(1, low // 2), ops.man()),
                f.pack(rng.getrandbits(1), rng.randint(f.bias - low // 2 - 4, f.bias - low // 2), ops.man()),
                rng.choice([0, f.sign, ops.subnormal(), f.pack(rng.getrandbits(1), 1, ops.man())]))
    raise ValueError(kind)


def fma_expect(fmt, rm, name, op1, vs2, vs3):
    f = fmt
    if name in FMA_OPS:
        neg_product, neg_addend, mul_name, add_name = FMA_OPS[name]
        other = {"vs2": vs2, "vs3": vs3}
        x = op1 ^ (f.sign if neg_product else 0)
        z = other[add_name] ^ (f.sign if neg_addend else 0)
        value, flags = run(f, rm, f.fn("mul_add"), f.to_sf(x), f.to_sf(other[mul_name]), f.to_sf(z))
    elif name == "OpFadd":
        value, flags = run(f, rm, f.fn("add"), f.to_sf(vs2), f.to_sf(op1))
    elif name == "OpFsub":
        value, flags = run(f, rm, f.fn("sub"), f.to_sf(vs2), f.to_sf(op1))
    elif name == "OpFrsub":
        value, flags = run(f, rm, f.fn("sub"), f.to_sf(op1), f.to_sf(vs2))
    else:
        value, flags = run(f, rm, f.fn("mul"), f.to_sf(vs2), f.to_sf(op1))
    return canon(f, from_sf(value)), flags


def fma_operands(fmt, name, x, y, z):
    """Place x * y + z (before the form's own negation) on the operand roles."""
    if name in FMA_OPS:
        neg_product, neg_addend, mul_name, _ = FMA_OPS[name]
        z ^= fmt.sign if neg_product != neg_addend else 0
        return (x, y, z) if mul_name == "vs2" else (x, z, y)
    if name == "OpFmul":
        return x, y, 0
    # Add forms use y as the second addend
    if name == "OpFadd":
        return z, x, 0
    if name == "OpFsub":
        return z ^ fmt.sign, x, 0
    return x, z ^ fmt.sign, 0


# Min, max, sign injection, class
def min_max(fmt, name, op1, vs2):
    f = fmt
    flags = 0x10 if f.is_snan(op1) or f.is_snan(vs2) else 0
    if f.is_nan(op1) and f.is_nan(vs2):
        return f.qnan, flags
    if f.is_nan(op1):
        return vs2, flags
    if f.is_nan(vs2):
        return op1, flags
    if op1 == vs2:
        return vs2, flags

    # Order the zeros by sign, everything else by value
    if (op1 | vs2) & ~f.sign & f.mask == 0:
        vs2_less = bool(vs2 & f.sign)
    else:
        vs2_less = f.fn("lt_quiet")(f.to_sf(vs2), f.to_sf(op1))
    return (vs2 if vs2_less == (name == "OpFmin") else op1), flags


def fclass(fmt, bits):
    f = fmt
    negative = bool(bits & f.sign)
    exp, man = f.exp_of(bits), f.man_of(bits)
    if exp == f.exp_max:
        if man:
            return 1 << (8 if f.is_snan(bits) else 9)
        return 1 << (0 if negative else 7)
    if exp == 0:
        if man == 0:
            return 1 << (3 if negative else 4)
        return 1 << (2 if negative else 5)
    return 1 << (1 if negative else 6)


def misc_expect(fmt, rm, name, op1, vs2):
    f = fmt
    if name in ("OpFmin", "OpFmax"):
        return min_max(f, name, op1, vs2)
    if name == "OpFsgnj":
        return (vs2 & ~f.sign & f.mask) | (op1 & f.sign), 0
    if name == "OpFsgnjn":
        return (vs2 & ~f.sign & f.mask) | (~op1 & f.sign), 0
    if name == "OpFsgnjx":
        return (vs2 ^ (op1 & f.sign)) & f.mask, 0
    if name == "OpFclass":
        return fclass(f, vs2), 0
    if name in ("OpFcvtXuF", "OpFcvtXF", "OpFcvtRtzXuF", "OpFcvtRtzXF"):
        signed = name in ("OpFcvtXF", "OpFcvtRtzXF")
        mode = RM_RTZ if "Rtz" in name else rm
        target = f.int_prefix if signed else f.uint_prefix
        value, flags = run(f, mode, getattr(f.to_sf(vs2), f"to_{target[0:-2]}{f.width}"),
                           sf.RoundingMode(mode), True)
        result = value.to_int() & f.mask
        # Saturate the RISC-V way on an invalid conversion
        if flags & 0x10:
            if f.is_nan(vs2) or not vs2 & f.sign:
                result = (1 << (f.width - 1)) - 1 if signed else f.mask
            else:
                result = 1 << (f.width - 1) if signed else 0
        return result, flags
    signed = name == "OpFcvtFX"
    source = vs2 & f.mask
    if signed and source >> (f.width - 1):
        source -= 1 << f.width
    int_cls = getattr(sf, ("Int" if signed else "UInt") + str(f.width))
    convert = getattr(sf, f"{f.int_prefix if signed else f.uint_prefix}_to_{f.prefix}")
    value, flags = run(f, rm, convert, int_cls.from_int(source))
    return from_sf(value), flags


def cvt_source(ops, name):
    f, rng = ops.fmt, ops.rng
    if name in ("OpFcvtFXu", "OpFcvtFX"):
        bits = rng.choice([8, 16, f.man_bits, f.man_bits + 1, f.man_bits + 2, f.width - 1, f.width])
        value = rng.getrandbits(bits)
        if rng.random() < 0.2:
            value = rng.choice([0, 1, f.mask, 1 << (f.width - 1), (1 << (f.width - 1)) - 1])
        if rng.random() < 0.3:
            value = -value & f.mask
        return value
    pick = rng.random()
    if pick < 0.2:
        return ops.special()
    if pick < 0.45:
        # Integers and halves for the rounding boundaries
        limit = f.width + rng.choice([-2, -1, 0, 1]) if rng.random() < 0.4 else rng.randint(1, 12)
        number = float(rng.getrandbits(limit))
        if limit < 20:
            number += rng.choice([0.0, 0.5, 0.25, 0.75])
        return from_sf(f.cls.from_float(-number if rng.getrandbits(1) else number))
    if pick < 0.6:
        return f.pack(rng.getrandbits(1), f.bias + rng.randint(-3, 0), ops.man())
    if pick < 0.8:
        return f.pack(rng.getrandbits(1), f.bias + rng.randint(f.width - 4, f.width + 1), ops.man())
    return f.pack(rng.getrandbits(1), f.bias + rng.randint(0, f.width), ops.man())


def hex_of(fmt, value):
    return f"{value & fmt.mask:x}"


def line(fmt, name, rm, op1, vs2, vs3, result, flags):
    sew64 = 1 if fmt.width == 64 else 0
    return (f"{name} {sew64} {rm} {hex_of(fmt, op1)} {hex_of(fmt, vs2)} {hex_of(fmt, vs3)} "
            f"{hex_of(fmt, result)} {flags:x}")


def fma_vectors(rng, per_case):
    kinds = ["random", "mixed", "mixed", "cancel", "overflow", "underflow"]
    lines = []
    for width in (64, 32):
        fmt = Fmt(width)
        ops = Operands(fmt, rng)
        for name in list(FMA_OPS) + ADD_OPS:
            for rm in range(NUM_RM):
                for index in range(per_case):
                    x, y, z = fma_shape(ops, kinds[index % len(kinds)], name in ADD_OPS[:3])
                    op1, vs2, vs3 = fma_operands(fmt, name, x, y, z)
                    result, flags = fma_expect(fmt, rm, name, op1, vs2, vs3)
                    lines.append(line(fmt, name, rm, op1, vs2, vs3, result, flags))

    # Add FP64 multiply-adds that land on subnormal results
    fmt = Fmt(64)
    ops = Operands(fmt, rng)
    found = 0
    while found < 4 * NUM_RM:
        x = fmt.pack(rng.getrandbits(1), rng.randint(400, 560), ops.man())
        y = fmt.pack(rng.getrandbits(1), rng.randint(400, 560), ops.man())
        z = rng.choice([0, ops.subnormal(), fmt.pack(rng.getrandbits(1), 1, ops.man())])
        rm = found % NUM_RM
        name = rng.choice(list(FMA_OPS))
        op1, vs2, vs3 = fma_operands(fmt, name, x, y, z)
        result, flags = fma_expect(fmt, rm, name, op1, vs2, vs3)
        if fmt.exp_of(result) == 0 and fmt.man_of(result) != 0:
            lines.append(line(fmt, name, rm, op1, vs2, vs3, result, flags))
            found += 1

    # Add products just below the smallest normal, where tininess after rounding matters
    for width in (64, 32):
        fmt = Fmt(width)
        ops = Operands(fmt, rng)
        smallest = fmt.to_sf(fmt.pack(0, 1, 0))
        for rm in range(NUM_RM):
            found = 0
            while found < 4:
                x = fmt.pack(0, fmt.bias - rng.randint(1, 20), ops.man())
                y, _ = run(fmt, RM_RTZ, fmt.fn("div"), smallest, fmt.to_sf(x))
                _, exact_flags = run(fmt, RM_RTZ, fmt.fn("mul"), fmt.to_sf(x), y)
                if not exact_flags & 0x1:
                    continue
                name = "OpFmul" if found % 2 else "OpFmacc"
                sign = fmt.sign if rng.getrandbits(1) else 0
                op1, vs2, vs3 = fma_operands(fmt, name, x ^ sign, from_sf(y), sign)
                result, flags = fma_expect(fmt, rm, name, op1, vs2, vs3)
                lines.append(line(fmt, name, rm, op1, vs2, vs3, result, flags))
                found += 1
    return lines


def misc_vectors(rng, per_case):
    lines = []
    for width in (64, 32):
        fmt = Fmt(width)
        ops = Operands(fmt, rng)
        for name in SIMPLE_OPS + CVT_OPS:
            count = per_case * 2 if name in CVT_OPS else per_case
            for rm in range(NUM_RM):
                for index in range(count):
                    if name in CVT_OPS:
                        op1, vs2 = 0, cvt_source(ops, name)
                    elif index % 4 == 0:
                        # Pair equal magnitudes for signed zeros and ties
                        vs2 = ops.mixed()
                        op1 = vs2 ^ (fmt.sign if rng.getrandbits(1) else 0)
                    else:
                        op1, vs2 = ops.mixed(), ops.mixed()
                    result, flags = misc_expect(fmt, rm, name, op1, vs2)
                    lines.append(line(fmt, name, rm, op1, vs2, 0, result, flags))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/fpu")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fma-per-case", type=int, default=14)
    parser.add_argument("--misc-per-case", type=int, default=8)
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    header = (f"# Generated by dv/unit/fpu/gen_vectors.py --seed {args.seed}, do not edit.\n"
              "# op sew64 rm op1 vs2 vs3 result fflags\n")

    # Write one file per unit
    for file_name, lines in (("fma.vec", fma_vectors(rng, args.fma_per_case)),
                             ("fmisc.vec", misc_vectors(rng, args.misc_per_case))):
        path = out / file_name
        path.write_text(header + "\n".join(lines) + "\n")
        counts = {}
        for text in lines:
            counts[text.split()[0]] = counts.get(text.split()[0], 0) + 1
        print(f"gen_vectors: {path}: {len(lines)} vectors, {path.stat().st_size // 1024} KiB")
        for name, count in counts.items():
            print(f"  {name:14s} {count}")


if __name__ == "__main__":
    main()
