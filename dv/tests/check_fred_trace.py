#!/usr/bin/env python3
"""Check the reference model's unordered FP reductions against SoftFloat.

Run a test with +fred_trace (and +dry_run to reach every reduction), then pass
its log. Each fred_trace line holds funct6, SEW, frm, rows, elements per row,
the scalar, the model's result and flags, and every element as active:value.
"""

import sys

import softfloatpy as sf

FREDUSUM, FREDMIN, FREDMAX = 0x1, 0x5, 0x7


class Fmt:
    def __init__(self, sew):
        self.sew = sew
        self.cls = sf.Float64 if sew == 64 else sf.Float32
        self.add = sf.f64_add if sew == 64 else sf.f32_add
        self.man = 52 if sew == 64 else 23
        self.emax = 0x7FF if sew == 64 else 0xFF
        self.qnan = 0x7FF8000000000000 if sew == 64 else 0x7FC00000

    def is_nan(self, x):
        return (x >> self.man) & self.emax == self.emax and x & ((1 << self.man) - 1) != 0

    def is_snan(self, x):
        return self.is_nan(x) and not (x >> (self.man - 1)) & 1

    def order_key(self, x):
        top = 1 << (self.sew - 1)
        return (~x) & ((1 << self.sew) - 1) if x & top else x | top


class Reduction:
    def __init__(self, fmt, funct6, rm):
        self.fmt = fmt
        self.funct6 = funct6
        self.rm = rm
        self.flags = 0

    def op(self, x, y):
        fmt = self.fmt
        if self.funct6 == FREDUSUM:
            sf.set_rounding_mode(sf.RoundingMode(self.rm))
            sf.set_exception_flags(0)
            width = fmt.sew // 8
            total = fmt.add(fmt.cls.from_bytes(x.to_bytes(width, "big")),
                            fmt.cls.from_bytes(y.to_bytes(width, "big")))
            self.flags |= int(sf.get_exception_flags())
            value = int.from_bytes(total.to_bytes(), "big")
            return fmt.qnan if fmt.is_nan(value) else value
        if fmt.is_snan(x) or fmt.is_snan(y):
            self.flags |= 0x10
        if fmt.is_nan(x) and fmt.is_nan(y):
            return fmt.qnan
        if fmt.is_nan(x):
            return y
        if fmt.is_nan(y):
            return x
        x_below = fmt.order_key(x) < fmt.order_key(y)
        return x if x_below != (self.funct6 == FREDMAX) else y

    def join(self, x, y):
        if x is None:
            return y
        if y is None:
            return x
        return self.op(x, y)

    def tree(self, leaves):
        while len(leaves) > 1:
            leaves = [self.join(leaves[k], leaves[k + 1]) for k in range(0, len(leaves), 2)]
        return leaves[0]


def recompute(fields):
    funct6, sew, rm = int(fields[1], 16), int(fields[2]), int(fields[3])
    rows, row_elems, scalar = int(fields[4]), int(fields[5]), int(fields[6], 16)
    leaves = []
    for item in fields[9:]:
        active, value = item.split(":")
        leaves.append(int(value, 16) if active == "1" else None)
    red = Reduction(Fmt(sew), funct6, rm)

    # Rows through the tree into eight partial values, then the final chain
    partial = [scalar] + [None] * 7
    for q in range(rows):
        row = leaves[q * row_elems:(q + 1) * row_elems]
        if sew == 64:
            value = red.tree(row)
        else:
            value = red.join(red.tree(row[0::2]), red.tree(row[1::2]))
        partial[q % 8] = red.join(partial[q % 8], value)
    result = partial[0]
    for value in partial[1:]:
        result = red.join(result, value)
    return result, red.flags


def main():
    checked = differ = 0
    for line in open(sys.argv[1]):
        if not line.startswith("fred_trace"):
            continue
        fields = line.split()
        result, flags = recompute(fields)
        checked += 1
        if (result, flags) != (int(fields[7], 16), int(fields[8], 16)):
            differ += 1
            if differ <= 5:
                print(f"funct6 {fields[1]} SEW {fields[2]} frm {fields[3]}: model "
                      f"{fields[7]} flags {fields[8]}, SoftFloat {result:x} flags {flags:x}")
    print(f"{checked} reductions checked, {differ} differ")
    return 1 if differ or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
