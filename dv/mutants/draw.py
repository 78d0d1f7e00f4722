#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import pathlib
import re
import subprocess
import sys

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|else if|case|valid|ready|en\b|_en|state|grant|full|empty|flush|"
                     r"epoch|commit|head|tail|count|credit)\b|valid|ready|_en[_ ]|state")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"`|\.|assert|assume|cover|property|\$)")

UNITS = {
    "issue": "rtl/sph_issue*.sv",
    "rs_bank": "rtl/sph_rs_*.sv",
    "lane_group": "rtl/sph_l[ag]_*.sv",
    "xlu": "rtl/sph_xlu*.sv",
    "isc": "rtl/sph_isc*.sv",
    "lsq": "rtl/sph_lsq*.sv",
    "ctu": "rtl/sph_ctu*.sv",
    "cfg": "rtl/sph_cfg*.sv",
}


def nba_end(code):
    """Index past the first <= outside parentheses, or 0 if there is none."""
    depth = 0
    for index, char in enumerate(code):
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index) and not code.lstrip().startswith("assign"):
            return index + 2
    return 0


def candidates(root):
    rows = []
    for unit, pattern in UNITS.items():
        files = sorted(set(root.glob(pattern)) | set(root.glob(pattern.replace("_*", ""))))
        for path in files:
            if "<=" not in path.read_text() and "assign" not in path.read_text():
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
                    continue
                code = text.split("//", 1)[0]
                # Skip the assignment arrow of a nonblocking assignment
                skip = nba_end(code)
                for old, new in OPERATORS:
                    at = code.find(old, skip)
                    if at >= 0:
                        kind = "control" if CONTROL.search(text) else "data"
                        rows.append((unit, str(path.relative_to(root)), number, kind, text,
                                     text[:at] + new + text[at + len(old):]))
                        break
    return rows


def shuf(lines, seed, count):
    seed_file = pathlib.Path("build/mutant_seed")
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input="\n".join(lines), capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--unit", default="", help="draw from this unit only")
    parser.add_argument("--kinds", default="control,data",
                        help="kinds to draw, count split evenly between them")
    args = parser.parse_args()

    root = pathlib.Path(".")
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines()[1:] if table.exists() else []
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing}
    rows = [r for r in candidates(root) if (r[1], str(r[2])) not in taken
            and (not args.unit or r[0] == args.unit)]
    keys = [f"{r[1]}:{r[2]}" for r in rows]
    by_key = dict(zip(keys, rows))

    # Draw the count evenly over the kinds, half control and half data by default
    picked = []
    kinds = args.kinds.split(",")
    for kind in kinds:
        pool = [k for k in keys if by_key[k][3] == kind]
        picked += shuf(pool, args.seed, args.count // len(kinds))
    print(f"drew {len(picked)} lines from {len(keys)} candidates")

    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest\twaiver"
    start = max([int(r.split("\t")[0][1:]) for r in existing] or [0])
    out = [header] + existing
    for index, key in enumerate(picked, start + 1):
        unit, path, number, kind, old, new = by_key[key]
        out.append(f"M{index:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t\t")
    table.write_text("\n".join(out) + "\n")
    print(f"wrote {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
