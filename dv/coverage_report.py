#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from merged coverage data."""

import argparse
import collections
import pathlib
import re
import sys

POINT = re.compile(r"^C '(?P<keys>.*)' (?P<count>\d+)$")
EXCLUSION = re.compile(r"^(?P<file>rtl/[\w/]+\.sv):(?P<first>\d+)(?:-(?P<last>\d+))?\s+(?P<reason>\S.*)$")
PLANNED = re.compile(r"``((?:c|cg)_\w+)``")


class ParseError(Exception):
    pass


def read_points(path):
    """Every coverage point as a dictionary of its keys, with its count."""
    points = []
    lines = pathlib.Path(path).read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ParseError(f"{path}:1: not a coverage data file")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise ParseError(f"{path}:{number}: cannot parse: {line[:80]}")
        keys = {}
        for field in match.group("keys").split("\x01")[1:]:
            name, sep, value = field.partition("\x02")
            if not sep:
                raise ParseError(f"{path}:{number}: field without a value: {field[:40]}")
            keys[name] = value
        for required in ("t", "f", "l"):
            if required not in keys:
                raise ParseError(f"{path}:{number}: no '{required}' field")
        points.append((keys, int(match.group("count"))))
    return points


def line_span(spec, first):
    """Source lines of a point from its S field, such as 12-14,17."""
    if not spec:
        return [first]
    result = []
    for part in spec.split(","):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise ParseError(f"cannot parse line list '{spec}'")
        result.extend(range(int(low), int(high or low) + 1))
    return result


def rtl_file(name):
    """The design file a point belongs to, or None for the testbench, checkers and models."""
    index = name.find("rtl/")
    if index < 0:
        return None
    rel = name[index:]
    if rel.startswith(("rtl/check/", "rtl/models/")):
        return None
    return rel


def read_exclusions(path):
    excluded = collections.defaultdict(dict)
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            raise ParseError(f"{path}:{number}: an exclusion needs file:line and a reason")
        first = int(match.group("first"))
        last = int(match.group("last") or first)
        for source_line in range(first, last + 1):
            excluded[match.group("file")][source_line] = number
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data of every run")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--exclude", default="dv/coverage_exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--top", type=int, default=15, help="files listed by uncovered lines")
    parser.add_argument("--uncovered", default="", help="file that receives every uncovered line")
    parser.add_argument("--known", default="", help="known issues; coverage_lines, coverage_branches "
                        "and coverage_points name a goal that is missed and listed")
    parser.add_argument("--summary", default="", help="file that receives 'passed failed'")
    args = parser.parse_args()
    known = set()
    if args.known and pathlib.Path(args.known).exists():
        for entry in pathlib.Path(args.known).read_text().splitlines():
            if entry.strip() and not entry.startswith("#"):
                known.add(entry.split()[0])

    try:
        points = read_points(args.data)
        excluded = read_exclusions(args.exclude)
        lines = collections.defaultdict(dict)
        branches = collections.defaultdict(dict)
        covers = {}
        for keys, count in points:
            kind = keys["t"]
            if kind in ("user", "covergroup"):
                if kind == "user":
                    name = keys.get("o", "")
                else:
                    name = keys.get("h", "")
                if not name:
                    raise ParseError(f"cover point without a name at {keys['f']}:{keys['l']}")
                covers[name] = covers.get(name, 0) + count
                continue
            if kind not in ("line", "branch", "toggle", "expr"):
                raise ParseError(f"unknown point type '{kind}' at {keys['f']}:{keys['l']}")
            name = rtl_file(keys["f"])
            if name is None or kind in ("toggle", "expr"):
                continue
            first = int(keys["l"])
            for source_line in line_span(keys.get("S", ""), first):
                lines[name][source_line] = lines[name].get(source_line, 0) + count
            # Every arm of an if, case or conditional operator is a branch
            if kind == "branch" or keys.get("o", "block") != "block":
                key = (first, keys.get("n", ""), keys.get("o", ""))
                branches[name][key] = branches[name].get(key, 0) + count
        planned = []
        if pathlib.Path(args.plan).exists():
            planned = sorted(set(PLANNED.findall(pathlib.Path(args.plan).read_text())))
    except (OSError, ParseError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        print("0 passed, 1 failed")
        return 1

    missing = [name for name, found in (("lines", lines), ("branches", branches),
                                        ("cover points", covers)) if not found]
    if not planned:
        missing.append("cover points of the test plan")
    if missing:
        for section in missing:
            print(f"coverage: no {section} in {args.data}")
        print("0 passed, 1 failed")
        return 1

    # Drop excluded lines, and the branches that start on them
    used = set()
    for name, table in excluded.items():
        for source_line, entry in table.items():
            if source_line in lines.get(name, {}):
                del lines[name][source_line]
                used.add(entry)
            for key in [k for k in branches.get(name, {}) if k[0] == source_line]:
                del branches[name][key]
                used.add(entry)
    entries = set(e for table in excluded.values() for e in table.values())
    stale = sorted(entries - used)

    # Lines and branches per file
    rows = []
    total = collections.Counter()
    uncovered = []
    for name in sorted(set(lines) | set(branches)):
        line_hits = sum(1 for v in lines[name].values() if v)
        branch_hits = sum(1 for v in branches[name].values() if v)
        rows.append((len(lines[name]) - line_hits, name, line_hits, len(lines[name]),
                     branch_hits, len(branches[name])))
        total.update(lines=len(lines[name]), line_hits=line_hits,
                     branches=len(branches[name]), branch_hits=branch_hits)
        uncovered.extend(f"{name}:{n}" for n in sorted(lines[name]) if not lines[name][n])

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    print(f"{'file':30s} {'lines':>17s} {'branches':>17s}")
    for missed, name, lh, lc, bh, bc in sorted(rows, reverse=True)[:args.top]:
        print(f"{name:30s} {lh:5d}/{lc:5d} {percent(lh, lc):5.1f}% "
              f"{bh:5d}/{bc:5d} {percent(bh, bc):5.1f}%")
    if len(rows) > args.top:
        print(f"({len(rows) - args.top} more files with fewer uncovered lines)")
    line_pct = percent(total["line_hits"], total["lines"])
    branch_pct = percent(total["branch_hits"], total["branches"])
    print(f"lines: {total['line_hits']} of {total['lines']} hit, {line_pct:.1f}%")
    print(f"branches: {total['branch_hits']} of {total['branches']} hit, {branch_pct:.1f}%")
    if args.uncovered:
        pathlib.Path(args.uncovered).write_text("\n".join(uncovered) + "\n")

    # Cover points named by the test plan
    missed_covers = []
    for name in planned:
        found = {k: v for k, v in covers.items() if k == name or k.startswith(name + ".")}
        if not found:
            print(f"cover point {name}: not in the data")
            missed_covers.append(name)
            continue
        bins_hit = sum(1 for v in found.values() if v)
        if len(found) == 1:
            print(f"cover point {name}: {'hit' if bins_hit else 'missed'} "
                  f"({sum(found.values())} times)")
        else:
            print(f"cover group {name}: {bins_hit} of {len(found)} bins hit")
            for bin_name, count in sorted(found.items()):
                if not count:
                    print(f"  missed bin {bin_name}")
        if bins_hit < len(found):
            missed_covers.append(name)
    print(f"cover points: {len(planned) - len(missed_covers)} of {len(planned)} hit")
    for entry in stale:
        print(f"exclusion on line {entry} of {args.exclude} matches no line")

    checks = [("coverage_lines", line_pct >= args.goal),
              ("coverage_branches", branch_pct >= args.goal),
              ("coverage_points", not missed_covers),
              ("coverage_exclusions", not stale)]
    print(f"goal {args.goal:.0f}%: lines {'met' if checks[0][1] else 'missed'}, "
          f"branches {'met' if checks[1][1] else 'missed'}")
    passed = sum(1 for _, ok in checks if ok)
    unlisted = [name for name, ok in checks if not ok and name not in known]
    for name, ok in checks:
        if not ok and name in known:
            print(f"KNOWN MISS {name}: listed in {args.known}")
        elif ok and name in known:
            print(f"{name}: listed as a known issue, now met")
    print(f"{passed} passed, {len(checks) - passed} failed")
    if args.summary:
        pathlib.Path(args.summary).write_text(f"{passed} {len(checks) - passed}\n")
    return 1 if unlisted else 0


if __name__ == "__main__":
    sys.exit(main())
