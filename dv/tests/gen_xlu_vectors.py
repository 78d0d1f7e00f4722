#!/usr/bin/env python3
"""Ordered and tree-order FP sums from SoftFloat, one rounding per add."""

import argparse
import pathlib
import random

import softfloatpy as sf


class Fmt:
    def __init__(self, width):
        self.width = width
        self.exp_bits = 11 if width == 64 else 8
        self.man_bits = width - 1 - self.exp_bits
        self.bias = (1 << (self.exp_bits - 1)) - 1
        self.exp_max = (1 << self.exp_bits) - 1
        self.sign = 1 << (width - 1)
        self.qnan = (self.exp_max << self.man_bits) | (1 << (self.man_bits - 1))
        self.inf = self.exp_max << self.man_bits
        self.cls = sf.Float64 if width == 64 else sf.Float32
        self.add = sf.f64_add if width == 64 else sf.f32_add

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | man

    def is_nan(self, bits):
        return (bits >> self.man_bits) & self.exp_max == self.exp_max and bits & ((1 << self.man_bits) - 1)

    def to_sf(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def from_sf(self, value):
        return int.from_bytes(value.to_bytes(), "big")


def ordered_sum(fmt, rm, scalar, elements, mask):
    """Add the active elements to the scalar in element order.

    Every step's NaN is made canonical, as RISC-V does, so that no payload
    reaches the next step.
    """
    acc = scalar
    flags = 0
    for value, active in zip(elements, mask):
        if not active:
            continue
        sf.set_rounding_mode(sf.RoundingMode(rm))
        sf.set_exception_flags(0)
        acc = fmt.from_sf(fmt.add(fmt.to_sf(acc), fmt.to_sf(value)))
        flags |= int(sf.get_exception_flags())
        if fmt.is_nan(acc):
            acc = fmt.qnan
    return acc, flags


def tree_sum(fmt, rm, scalar, elements, mask, lanes):
    """Add the active elements to the scalar in the cross-lane unit's tree order.

    A row holds one element per lane at SEW 64 and two at SEW 32. Each row is
    reduced by a pairwise tree (the even and odd elements apart at SEW 32),
    folded into one of eight partial values, and the partial values are
    chained after the scalar. Empty operands pass the other one unchanged.
    """
    flags = 0

    def join(x, y):
        nonlocal flags
        if x is None:
            return y
        if y is None:
            return x
        sf.set_rounding_mode(sf.RoundingMode(rm))
        sf.set_exception_flags(0)
        out = fmt.from_sf(fmt.add(fmt.to_sf(x), fmt.to_sf(y)))
        flags |= int(sf.get_exception_flags())
        return fmt.qnan if fmt.is_nan(out) else out

    def pairwise(leaves):
        while len(leaves) > 1:
            leaves = [join(leaves[2 * k], leaves[2 * k + 1]) for k in range(len(leaves) // 2)]
        return leaves[0]

    per_row = lanes if fmt.width == 64 else 2 * lanes
    leaves = [value if active else None for value, active in zip(elements, mask)]
    rows = (len(leaves) + per_row - 1) // per_row
    leaves += [None] * (rows * per_row - len(leaves))
    partial = [scalar] + [None] * 7
    for q in range(rows):
        row = leaves[q * per_row:(q + 1) * per_row]
        if fmt.width == 64:
            value = pairwise(row)
        else:
            value = join(pairwise(row[0::2]), pairwise(row[1::2]))
        partial[q % 8] = join(partial[q % 8], value)
    result = partial[0]
    for k in range(1, 8):
        result = join(result, partial[k])
    return result, flags


def values(fmt, rng, kind, count):
    man = lambda: rng.getrandbits(fmt.man_bits)
    sign = lambda: rng.getrandbits(1)
    out = []
    for index in range(count):
        if kind == "spread":
            out.append(fmt.pack(sign(), fmt.bias + rng.randint(-40, 40), man()))
        elif kind == "cancel":
            # Large terms of alternating sign with small ones between them
            big = fmt.pack(index % 2, fmt.bias + 30 + rng.randint(0, 2), man())
            out.append(big if rng.random() < 0.5 else fmt.pack(sign(), fmt.bias + rng.randint(-5, 5), man()))
        elif kind == "tiny":
            exp = rng.choice([0, 0, 1, 2, 3])
            out.append(fmt.pack(sign(), exp, man() or 1))
        elif kind == "overflow":
            out.append(fmt.pack(0, fmt.exp_max - 1 - rng.randint(0, 1), man()))
        elif kind == "special":
            pick = rng.random()
            if pick < 0.04:
                out.append(rng.choice([fmt.inf, fmt.inf | fmt.sign]))
            elif pick < 0.06:
                out.append(fmt.qnan | rng.getrandbits(4))
            elif pick < 0.08:
                out.append(fmt.inf | (rng.getrandbits(fmt.man_bits - 2) | 1))
            elif pick < 0.15:
                out.append(rng.choice([0, fmt.sign]))
            else:
                out.append(fmt.pack(sign(), fmt.bias + rng.randint(-10, 10), man()))
        else:
            raise ValueError(kind)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="dv/tests/cases/xlu")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # The two long sums of each width fit the large build only
    plan = []
    for width in (64, 32):
        for kind in ("spread", "cancel", "tiny", "overflow", "special"):
            for count in (1, rng.randint(2, 31), rng.randint(32, 128)):
                plan.append((width, kind, count))
        plan.append((width, "cancel", 512 if width == 64 else 1024))
        plan.append((width, "spread", rng.randint(300, 512 if width == 64 else 1024)))

    lines = [
        f"# Generated by dv/tests/gen_xlu_vectors.py --seed {args.seed}, do not edit.",
        "# case sew rm count masked scalar result fflags, then the mask and one element a line",
    ]
    for width, kind, count in plan:
        fmt = Fmt(width)
        rm = rng.randint(0, 4)
        masked = rng.random() < 0.4
        mask = [rng.random() < 0.7 if masked else True for _ in range(count)]
        scalar = values(fmt, rng, "spread", 1)[0]
        elements = values(fmt, rng, kind, count)
        result, flags = ordered_sum(fmt, rm, scalar, elements, mask)
        mask_bits = sum(1 << i for i, active in enumerate(mask) if active)
        lines.append(f"case {width} {rm} {count} {int(masked)} {scalar:x} {result:x} {flags:x}")
        lines.append(f"mask {mask_bits:x}")
        lines.extend(f"elem {value:x}" for value in elements)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "fredosum.vec").write_text("\n".join(lines) + "\n")
    print(f"wrote {len(plan)} ordered sums to {out / 'fredosum.vec'}")

    # Tree-order sums for each build's lane count, from a stream of their own
    for build, lanes, vlmax64 in (("small", 4, 128), ("large", 16, 512)):
        rng = random.Random(args.seed * 100 + lanes)
        tree_plan = []
        for width in (64, 32):
            longest = vlmax64 if width == 64 else 2 * vlmax64
            for kind in ("spread", "cancel", "tiny", "overflow", "special"):
                for count in (1, rng.randint(2, 4 * lanes), rng.randint(4 * lanes, longest)):
                    tree_plan.append((width, kind, count))
            tree_plan.append((width, "cancel", longest))
        lines = [
            f"# Generated by dv/tests/gen_xlu_vectors.py --seed {args.seed}, do not edit.",
            f"# Tree order of the {build} build ({lanes} lanes)",
            "# case sew rm count masked scalar result fflags, then the mask and one element a line",
        ]
        for width, kind, count in tree_plan:
            fmt = Fmt(width)
            rm = rng.randint(0, 4)
            masked = rng.random() < 0.4
            mask = [rng.random() < 0.7 if masked else True for _ in range(count)]
            scalar = values(fmt, rng, "spread", 1)[0]
            elements = values(fmt, rng, kind, count)
            result, flags = tree_sum(fmt, rm, scalar, elements, mask, lanes)
            mask_bits = sum(1 << i for i, active in enumerate(mask) if active)
            lines.append(f"case {width} {rm} {count} {int(masked)} {scalar:x} {result:x} {flags:x}")
            lines.append(f"mask {mask_bits:x}")
            lines.extend(f"elem {value:x}" for value in elements)
        name = f"fredusum_{build}.vec"
        (out / name).write_text("\n".join(lines) + "\n")
        print(f"wrote {len(tree_plan)} tree-order sums to {out / name}")


if __name__ == "__main__":
    main()
