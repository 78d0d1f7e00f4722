#!/usr/bin/env python3
"""Check the reference model's FP reductions against SoftFloat.

Reads the cases that sph_ref_fred_tb writes and recomputes each one: vfredosum
in element order, and vfredusum, vfredmin and vfredmax in the tree order of the
cross-lane unit.
"""

import argparse
import sys

import softfloatpy as sf

FREDUSUM, FREDOSUM, FREDMIN, FREDMAX = 0b000001, 0b000011, 0b000101, 0b000111
NAMES = {FREDUSUM: "vfredusum", FREDOSUM: "vfredosum", FREDMIN: "vfredmin", FREDMAX: "vfredmax"}
INVALID = 0x10


class Format:
    def __init__(self, sew):
        self.sew = sew
        self.man_bits = 52 if sew == 64 else 23
        self.exp_ones = (1 << (sew - 1 - self.man_bits)) - 1
        self.canonical = (self.exp_ones << self.man_bits) | (1 << (self.man_bits - 1))
        self.kind = sf.Float64 if sew == 64 else sf.Float32
        self.add_op = sf.f64_add if sew == 64 else sf.f32_add

    def is_nan(self, bits):
        return (bits >> self.man_bits) & self.exp_ones == self.exp_ones and bits & (
            (1 << self.man_bits) - 1) != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.man_bits - 1)) & 1

    def add(self, x, y, rm):
        sf.set_rounding_mode(sf.RoundingMode(rm))
        sf.set_exception_flags(0)
        width = self.sew // 8
        total = self.add_op(self.kind.from_bytes(x.to_bytes(width, "big")),
                            self.kind.from_bytes(y.to_bytes(width, "big")))
        flags = int(sf.get_exception_flags())
        bits = int.from_bytes(total.to_bytes(), "big")
        return (self.canonical if self.is_nan(bits) else bits), flags

    def signed_value(self, bits):
        """Order key in which -0 is below +0."""
        magnitude = bits & ((1 << (self.sew - 1)) - 1)
        return -magnitude - 1 if bits >> (self.sew - 1) else magnitude

    def min_max(self, x, y, want_max):
        flags = INVALID if self.is_snan(x) or self.is_snan(y) else 0
        if self.is_nan(x) and self.is_nan(y):
            return self.canonical, flags
        if self.is_nan(x):
            return y, flags
        if self.is_nan(y):
            return x, flags
        x_low = self.signed_value(x) < self.signed_value(y)
        return (y if x_low == want_max else x), flags


class Reduction:
    def __init__(self, fmt, funct6, rm):
        self.fmt = fmt
        self.funct6 = funct6
        self.rm = rm
        self.flags = 0

    def op(self, x, y):
        if self.funct6 in (FREDUSUM, FREDOSUM):
            value, flags = self.fmt.add(x, y, self.rm)
        else:
            value, flags = self.fmt.min_max(x, y, self.funct6 == FREDMAX)
        self.flags |= flags
        return value

    def join(self, x, y):
        """None is an empty value, which leaves the other side as it is."""
        if x is None:
            return y
        if y is None:
            return x
        return self.op(x, y)

    def tree(self, leaves):
        while len(leaves) > 1:
            leaves = [self.join(leaves[k], leaves[k + 1]) for k in range(0, len(leaves), 2)]
        return leaves[0]


def expected(lanes, case, leaves):
    """Result and flags of one case. leaves holds the value of each active element, else None."""
    funct6, sew, lmul, rm, scalar = case
    fmt = Format(sew)
    red = Reduction(fmt, funct6, rm)

    # Ordered sum, one rounding per active element
    if funct6 == FREDOSUM:
        total = scalar
        for leaf in leaves:
            if leaf is not None:
                total = red.op(total, leaf)
        return total, red.flags

    # Rows of the register group, each through its tree, into eight partial values
    row_elems = lanes if sew == 64 else 2 * lanes
    partial = [scalar] + [None] * 7
    for row in range(4 * lmul):
        positions = leaves[row * row_elems:(row + 1) * row_elems]
        if sew == 64:
            value = red.tree(positions)
        else:
            value = red.join(red.tree(positions[0::2]), red.tree(positions[1::2]))
        partial[row % 8] = red.join(partial[row % 8], value)

    # Final chain
    total = partial[0]
    for value in partial[1:]:
        total = red.join(total, value)
    return total, red.flags


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", help="case file written by sph_ref_fred_tb")
    args = parser.parse_args()

    with open(args.cases) as handle:
        lines = handle.read().split("\n")
    header = lines[0].split()
    if len(header) != 4 or header[0] != "lanes":
        print(f"{args.cases}: no build line")
        return 1
    lanes = int(header[1])

    checked = wrong = empty = 0
    counts = {}
    body = [line for line in lines[1:] if line]
    if len(body) % 2 != 0:
        print(f"{args.cases}: a case without its elements")
        return 1
    for index in range(0, len(body), 2):
        fields = body[index].split()
        elems = body[index + 1].split()
        if fields[0] != "case" or elems[0] != "elems" or len(fields) != 11:
            print(f"{args.cases}: unreadable lines {index + 2} and {index + 3}")
            return 1
        funct6, sew, lmul, rm, vm, vl = (int(f) for f in fields[1:7])
        scalar, result, flags = (int(f, 16) for f in fields[7:10])
        flags_known = int(fields[10])

        # Active elements
        leaves = []
        for i, item in enumerate(elems[1:]):
            mask_bit, value = item.split(":")
            active = i < vl and (vm == 1 or mask_bit == "1")
            leaves.append(int(value, 16) if active else None)
        if len(leaves) != 4 * lmul * (lanes if sew == 64 else 2 * lanes):
            print(f"{args.cases}: case {index // 2} has {len(leaves)} elements")
            return 1

        # vl = 0 leaves vd alone, which the checker cannot see
        if vl == 0:
            continue
        if all(leaf is None for leaf in leaves):
            empty += 1
        want, want_flags = expected(lanes, (funct6, sew, lmul, rm, scalar), leaves)

        # An ordered sum of a lone NaN scalar may or may not be made canonical
        lone_nan = funct6 == FREDOSUM and all(leaf is None for leaf in leaves) and Format(
            sew).is_nan(scalar)
        checked += 1
        key = (NAMES[funct6], sew)
        counts[key] = counts.get(key, 0) + 1
        if (not lone_nan and result != want) or (flags_known and flags != want_flags):
            wrong += 1
            if wrong <= 10:
                print(f"case {index // 2}: {NAMES[funct6]} SEW {sew} LMUL {lmul} frm {rm} vm {vm} "
                      f"vl {vl}: model {result:x} flags {flags:02x}, "
                      f"SoftFloat {want:x} flags {want_flags:02x}")
        if not flags_known and not lone_nan:
            print(f"case {index // 2}: flags not predicted by the model")
            wrong += 1

    for key in sorted(counts):
        print(f"{key[0]} SEW {key[1]}: {counts[key]} cases")
    print(f"{checked} reductions checked ({empty} without an active element), {wrong} differ")
    return 1 if wrong or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
