#!/usr/bin/env python3
"""Run one target measurement and print its figure."""

import argparse
import pathlib
import re
import subprocess
import sys

PROGRESS = re.compile(r"phase:|window|idle|warming|unloaded|loaded:|alone|beside|TEST ")


def run(command, log_path, label):
    figures = []
    budget = []
    failure = ""
    with open(log_path, "w") as log:
        proc = subprocess.Popen(command, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace")
        for line in proc.stdout:
            log.write(line)
            if line.startswith("FIGURE "):
                figures.append(line[len("FIGURE "):].strip())
            elif line.startswith("BUDGET "):
                budget.append(line[len("BUDGET "):].strip().split("|"))
            elif "TEST FAILED" in line and not failure:
                failure = line.split(": ", 2)[-1].strip()
            if PROGRESS.search(line):
                print(f"[{label}] {line.rstrip()}", flush=True)
        proc.wait()
    passed = proc.returncode == 0 and not failure
    return passed, figures, budget, failure


def print_budget(rows):
    """Print the budget table; return False if a row was not measured."""
    complete = True
    window = [row for row in rows if row[0] == "window"]
    if window:
        print(f"budget: {window[0][1]}-cycle window, FMA pipes idle for {window[0][2]} cycles")
    print(f"budget: {'resource':<20} {'held':>8} {'limit':>6} {'cycles full':>12} "
          f"{'FMA idle while full':>20}")
    for row in rows:
        if row[0] == "window":
            continue
        if len(row) != 5:
            print(f"budget: {row[0]:<20} not measured")
            complete = False
            continue
        name, held, limit, full, idle = row
        print(f"budget: {name:<20} {held:>8} {limit:>6} {full:>12} {idle:>20}")
    return complete and bool(window)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="command that builds and runs a test")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--log-dir", required=True)
    parser.add_argument("--report-only", action="store_true",
                        help="print the figure but never fail")
    parser.add_argument("plusargs", nargs="*")
    args = parser.parse_args()

    log_dir = pathlib.Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    suffix = "".join("." + p.replace("=", "-") for p in args.plusargs)
    log_path = log_dir / f"{args.test}{suffix}.seed{args.seed}.log"
    extra = " ".join(f"+{p}" for p in args.plusargs)
    command = f"{args.run} +test={args.test} +seed={args.seed} {extra}"
    print(f"[{args.test}] running, log in {log_path}", flush=True)
    passed, figures, budget, failure = run(command, log_path, args.test)

    for figure in figures:
        print(figure)
    if budget and not print_budget(budget):
        print(f"{args.test}: the budget table is incomplete")
        passed = False
    if not figures:
        print(f"{args.test}: not measured: {failure or 'no figure reported'}")
    elif not passed:
        print(f"{args.test}: {failure or 'the run did not pass'}")
    if args.report_only:
        return 0
    return 0 if passed and figures else 1


if __name__ == "__main__":
    sys.exit(main())
