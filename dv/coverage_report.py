#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged lcov file."""

import argparse
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info", help="lcov file written by the coverage tool")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--exclude", default="dv/coverage_exclusions.txt",
                        help="file:line exclusions, each with its reason")
    args = parser.parse_args()

    excluded = set()
    path = pathlib.Path(args.exclude)
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                excluded.add(line.split()[0])

    # Gather hits per RTL file
    files = {}
    current = None
    for line in pathlib.Path(args.info).read_text().splitlines():
        if line.startswith("SF:"):
            name = line[3:]
            rel = name[name.find("rtl/"):] if "rtl/" in name else None
            keep = (rel is not None and "/check/" not in rel and "/models/" not in rel)
            current = files.setdefault(rel, {"lines": {}, "branches": {}}) if keep else None
        elif current is None:
            continue
        elif line.startswith("DA:"):
            number, hits = line[3:].split(",")[:2]
            key = int(number)
            current["lines"][key] = current["lines"].get(key, 0) + int(hits)
        elif line.startswith("BRDA:"):
            number, block, branch, hits = line[5:].split(",")
            key = (int(number), block, branch)
            count = 0 if hits == "-" else int(hits)
            current["branches"][key] = current["branches"].get(key, 0) + count

    if not files:
        print("no RTL file in the coverage data")
        print("0 passed, 1 failed")
        return 1

    total_lines = hit_lines = total_branches = hit_branches = 0
    for name in sorted(files):
        data = files[name]
        lines = {k: v for k, v in data["lines"].items() if f"{name}:{k}" not in excluded}
        branches = {k: v for k, v in data["branches"].items()
                    if f"{name}:{k[0]}" not in excluded}
        lh = sum(1 for v in lines.values() if v)
        bh = sum(1 for v in branches.values() if v)
        total_lines += len(lines)
        hit_lines += lh
        total_branches += len(branches)
        hit_branches += bh
        line_pct = 100.0 * lh / len(lines) if lines else 100.0
        branch_pct = 100.0 * bh / len(branches) if branches else 100.0
        print(f"{name:32s} lines {lh:5d}/{len(lines):5d} {line_pct:5.1f}%  "
              f"branches {bh:5d}/{len(branches):5d} {branch_pct:5.1f}%")

    line_pct = 100.0 * hit_lines / total_lines if total_lines else 0.0
    branch_pct = 100.0 * hit_branches / total_branches if total_branches else 0.0
    print(f"{'total':32s} lines {hit_lines:5d}/{total_lines:5d} {line_pct:5.1f}%  "
          f"branches {hit_branches:5d}/{total_branches:5d} {branch_pct:5.1f}%")
    ok_lines = line_pct >= args.goal
    ok_branches = branch_pct >= args.goal
    print(f"goal {args.goal:.0f}%: lines {'met' if ok_lines else 'missed'}, "
          f"branches {'met' if ok_branches else 'missed'}")
    print(f"{int(ok_lines) + int(ok_branches)} passed, "
          f"{2 - int(ok_lines) - int(ok_branches)} failed")
    return 0 if ok_lines and ok_branches else 1


if __name__ == "__main__":
    sys.exit(main())
