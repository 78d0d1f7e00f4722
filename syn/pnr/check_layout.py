#!/usr/bin/env python3
"""Layout report check."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack\s+\((MET|VIOLATED)\)")


def read_sections(path):
    sections = {}
    title = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
            sections[title] = []
        elif title is not None:
            sections[title].append(line)
    return sections


def worst_slack(lines):
    slacks = [float(m.group(1)) for m in map(SLACK_LINE.match, lines) if m]
    return min(slacks) if slacks else None


def drc_count(path):
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def check_unit(unit, folder):
    """Return the figures of one unit and the list of its misses."""
    base = folder / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    figures = {"unit": unit}
    misses = []

    # Read the sign-off sections
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        return figures, [f"no sign-off report {signoff}"]
    sections = read_sections(signoff)
    for corner in CORNERS:
        for delay, label in (("max", "setup"), ("min", "hold")):
            title = f"paths {corner} {delay}"
            if title not in sections:
                misses.append(f"no section '{title}'")
                continue
            slack = worst_slack(sections[title])
            if slack is None:
                misses.append(f"no slack in section '{title}'")
                continue
            figures[f"{corner} {label}"] = slack
            if slack < 0:
                misses.append(f"{corner} {label} slack {slack:.1f} ps")

    # Check the constraints for gaps
    if "constraint gaps" not in sections:
        misses.append("no section 'constraint gaps'")
    else:
        gaps = [line.strip() for line in sections["constraint gaps"] if line.strip()]
        if gaps:
            misses.append(f"constraint gaps: {gaps[0]}")

    # Check the wiring
    routed = " ".join(sections.get("routed", [])).split()
    if routed != ["routed", "1"]:
        misses.append(f"not every net is routed ({' '.join(routed) or 'no section'})")
    figures["routed"] = routed == ["routed", "1"]

    # Count the router's DRC violations
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        misses.append(f"no DRC report {drc}")
    else:
        figures["drc"] = drc_count(drc)
        if figures["drc"]:
            misses.append(f"{figures['drc']} router DRC violations")
    return figures, misses


def show(figures):
    slacks = " ".join(
        f"{key} {figures[key]:.1f}" for key in (f"{c} {d}" for c in CORNERS for d in ("setup", "hold"))
        if key in figures)
    return f"{figures['unit']}: {slacks} ps, DRC {figures.get('drc', '-')}, routed {figures.get('routed', '-')}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="unit:folder pairs")
    parser.add_argument("--summary", action="store_true", help="one line per unit")
    args = parser.parse_args()

    failed = 0
    for item in args.units:
        unit, _, folder = item.partition(":")
        figures, misses = check_unit(unit, Path(folder))
        print(f"layout: {show(figures)}, {'pass' if not misses else 'MISS'}")
        if not args.summary:
            for miss in misses:
                print(f"layout: {unit}: {miss}")
        failed += bool(misses)
    print(f"layout: {len(args.units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
