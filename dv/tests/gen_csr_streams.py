#!/usr/bin/env python3
"""Write banded CSR column streams, as byte offsets into x, for the coalescing measurement."""

import argparse
import random

# Rows, band half-width and nonzeros per row of each stream
STREAMS = [(1024, 8, (4, 12)), (1024, 32, (8, 20)), (512, 128, (12, 28))]


def stream(rng, rows, band, nnz_range, off_band):
    cols = []
    for row in range(rows):
        row_cols = set()
        for _ in range(rng.randint(*nnz_range)):
            if rng.random() < off_band:
                row_cols.add(rng.randrange(rows))
            else:
                row_cols.add(min(rows - 1, max(0, row + rng.randint(-band, band))))
        cols.extend(sorted(row_cols))

    # Pad to whole groups of 16 with the last column, which adds no line
    while len(cols) % 16:
        cols.append(cols[-1])
    return cols


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--off-band", type=float, default=0.30)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    offsets = []
    for rows, band, nnz_range in STREAMS:
        cols = stream(rng, rows, band, nnz_range, args.off_band)
        print(f"stream: {rows} rows, band {band}, {len(cols)} indices")
        offsets.extend(8 * col for col in cols)

    with open(args.out, "w") as out:
        out.writelines(f"{offset:x}\n" for offset in offsets)
    print(f"wrote {len(offsets)} indices, {args.off_band:.0%} off band, to {args.out}")


if __name__ == "__main__":
    main()
