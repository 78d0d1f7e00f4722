#!/usr/bin/env python3
"""Worst setup slack per unit of sph_vpu from the synthesis timing reports."""

import argparse
import re
import sys
from pathlib import Path

UNITS = {
    "sph_issue": "u_issue",
    "sph_rs_bank": "gen_lg[*].u_rs_bank",
    "sph_lane_group": "gen_lg[*].u_lane_group",
    "sph_xlu": "u_xlu",
    "sph_isc": "u_isc",
    "sph_lsq": "u_lsq",
    "sph_ctu": "u_ctu",
    "sph_cfg": "u_cfg",
}
PORTS = "(ports)"

# Boundary registers that sph_vpu places at a unit's inputs count as part of that unit
STAGES = {
    "u_issue_flush_stage": "u_issue",
    "u_issue_commit_stage": "u_issue",
    "u_rs_flush_stage": "u_rs_bank",
    "u_lg_flush_stage": "u_lane_group",
    "u_xlu_flush_stage": "u_xlu",
    "u_isc_flush_stage": "u_isc",
    "u_lsq_flush_stage": "u_lsq",
    "u_lsq_commit_stage": "u_lsq",
}

ENDPOINT_LINE = re.compile(r"^Endpoint ([^,\s]+), slack ([^,\s]+)(?:, from ([^,\s]+))?")
START_LINE = re.compile(r"^Startpoint ([^,\s]+)")
BIT_INDEX = re.compile(r"\[\d+\]")
CELL_LINE = re.compile(r"\((\w+)\) \S+$")


def unit_of(name, module):
    """Return the sph_vpu unit that holds a pin, or PORTS for a top port."""
    if module != "sph_vpu":
        return UNITS.get(module, module)
    if "." not in name and "/" not in name:
        return PORTS
    first = name.split(".")[0].split("/")[0]
    if first.startswith("gen_lg["):
        second = name.split(".")[1].split("/")[0]
        return f"gen_lg[*].{STAGES.get(second, second)}"
    return STAGES.get(first, first)


def read_endpoints(path, module):
    """Yield (unit, slack, endpoint, startpoint) for every timed endpoint."""
    for line in path.read_text().splitlines():
        match = ENDPOINT_LINE.match(line)
        if not match:
            continue
        end, slack, start = match.groups()
        try:
            value = float(slack)
        except ValueError:
            continue
        unit = unit_of(end, module)
        # Charge a path that ends at a top port to the unit that launches it
        if unit == PORTS and start:
            unit = unit_of(start, module)
        yield unit, value, end, start or ""


def read_paths(path, module):
    """Yield (slack, startpoint, endpoint, cells) for each full path."""
    path_entry = None
    for line in path.read_text().splitlines():
        match = ENDPOINT_LINE.match(line)
        if match:
            if path_entry:
                yield path_entry
            path_entry = [float(match.group(2)), "", match.group(1), []]
            continue
        if path_entry is None:
            continue
        match = START_LINE.match(line)
        if match:
            path_entry[1] = match.group(1)
            continue
        match = CELL_LINE.search(line.rstrip())
        if match and "->" in line:
            path_entry[3].append(match.group(1))
    if path_entry:
        yield path_entry


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument(
        "runs",
        nargs="+",
        metavar="MODULE:DIR",
        help="top module of a run and its output folder",
    )
    parser.add_argument("--paths", type=int, default=10, help="worst paths to list")
    parser.add_argument("--out", type=Path, help="also write the summary here")
    args = parser.parse_args()

    worst = {}
    paths = []
    for run in args.runs:
        module, _, folder = run.partition(":")
        folder = Path(folder)
        endpoints = folder / "endpoints.rpt"
        if not endpoints.is_file():
            sys.exit(f"report_slack: {endpoints} is missing")
        print(f"report_slack: reading {folder} ({module})", file=sys.stderr)

        # Collect the worst endpoint of each unit
        for unit, slack, end, start in read_endpoints(endpoints, module):
            entry = worst.setdefault(unit, [slack, end, start, 0, 0])
            if slack < entry[0]:
                entry[:3] = [slack, end, start]
            entry[3] += 1
            entry[4] += slack < 0

        # Collect the full paths
        full = folder / "paths.rpt"
        if full.is_file():
            for slack, start, end, cells in read_paths(full, module):
                paths.append((slack, module, start, end, cells))

    order = list(UNITS.values()) + [PORTS]
    units = sorted(worst, key=lambda u: (order.index(u) if u in order else len(order), u))

    lines = []
    lines.append(f"{'unit':24} {'worst ps':>9} {'failing':>8} {'endpoints':>9}  worst endpoint")
    for unit in units:
        slack, end, start, count, failing = worst[unit]
        lines.append(f"{unit:24} {slack:9.1f} {failing:8d} {count:9d}  {end} from {start}")

    lines.append("")
    lines.append(f"{args.paths} worst paths")
    # List one path per pair of start and end registers, bits aside
    paths.sort(key=lambda p: p[0])
    seen = set()
    listed = []
    for path_entry in paths:
        key = (path_entry[1], BIT_INDEX.sub("[*]", path_entry[2]), BIT_INDEX.sub("[*]", path_entry[3]))
        if key not in seen:
            seen.add(key)
            listed.append(path_entry)
    for slack, module, start, end, cells in listed[: args.paths]:
        adders = sum(cell.startswith(("FA", "HA", "MAJ")) for cell in cells)
        lines.append(
            f"{slack:9.1f}  {module}: {start} -> {end} "
            f"({len(cells)} cells, {adders} adder cells)"
        )

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.out:
        args.out.write_text(text)


if __name__ == "__main__":
    main()
