#!/usr/bin/env python3
"""Build the testbench once, run every listed test and summarize."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time


def read_lists(paths, default_seeds):
    """Each line names a test, optionally followed by seeds=N,N,..."""
    runs = []
    for path in paths:
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            seeds = default_seeds
            for field in fields[1:]:
                if field.startswith("seeds="):
                    seeds = [int(s) for s in field[len("seeds="):].split(",")]
            runs.extend((fields[0], seed) for seed in seeds)
    return runs


KNOWN_FIELDS = ("build", "check")
KNOWN_BUILDS = ("large", "small", "both")

# Lines that report an error, other than the test's own verdict
ERROR_WORDS = re.compile(r"error|fatal|assert", re.IGNORECASE)
VERDICT_SOURCE = "sph_tb_pkg.sv"


def read_known(path):
    """Each line names a test or row id, then optional build= and check= fields, then the reason"""
    known = {}
    if path and pathlib.Path(path).exists():
        for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            entry = {"build": "", "check": ""}
            rest = fields[1:]
            while rest and rest[0].partition("=")[0] in KNOWN_FIELDS and "=" in rest[0]:
                key, _, value = rest.pop(0).partition("=")
                entry[key] = value
            if entry["build"] not in ("",) + KNOWN_BUILDS or not rest:
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            entry["reason"] = " ".join(rest)
            known.setdefault(fields[0], []).append(entry)
    return known


def listed(known, test, variant):
    """Entries of a test that apply to this build. An entry without a build excuses no test."""
    return [e for e in known.get(test, []) if e["build"] in (variant, "both")]


def excused(entries, test, code, text):
    """The entry that makes this failure a known one, or None.

    An entry with a check excuses only a run that ended on the test's own verdict, in which every
    failure line names that check and nothing else reported an error.
    """
    lines = [l.strip() for l in text.splitlines()]
    failures = [l for l in lines if l.startswith("TEST FAILED")]
    errors = [l for l in lines if not l.startswith("TEST FAILED") and ERROR_WORDS.search(l)
              and VERDICT_SOURCE not in l]
    for entry in entries:
        if not entry["check"]:
            return entry
        prefix = f"TEST FAILED: {test}: check {entry['check']}: "
        if isinstance(code, str) or code == 0 or errors or not failures:
            continue
        if all(l.startswith(prefix) for l in failures):
            return entry
    return None


def run_one(run_cmd, test, seed, log_dir, timeout):
    log = log_dir / f"{test}.seed{seed}.log"
    cmd = run_cmd.format(test=test, seed=seed)
    start = time.time()
    try:
        with open(log, "w") as out:
            proc = subprocess.run(cmd, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = "wall-clock time-out"
    text = log.read_text(errors="replace")
    passed = code == 0 and f"TEST PASSED: {test}" in text and "TEST FAILED" not in text
    reason = ""
    if not passed:
        lines = [l for l in text.splitlines() if "TEST FAILED" in l or ERROR_WORDS.search(l)]
        reason = lines[0].strip() if lines else f"exit {code}, no pass line"
    return test, seed, passed, reason, time.time() - start, log, code, text


def write_summary(path, passed, failed):
    if path:
        pathlib.Path(path).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(path).write_text(f"{passed} {failed}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", required=True)
    parser.add_argument("--variant", required=True, choices=("large", "small"),
                        help="build of the design under test, to match known issues")
    parser.add_argument("--build", required=True, help="command that builds the testbench")
    parser.add_argument("--run", required=True, help="command with {test} and {seed}")
    parser.add_argument("--list", required=True, nargs="+")
    parser.add_argument("--known", default="")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--log-dir", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--summary", default="", help="file that receives 'passed failed'")
    args = parser.parse_args()

    log_dir = pathlib.Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    known = read_known(args.known)
    runs = read_lists(args.list, [int(s) for s in args.seeds.split(",")])

    # Build once
    print(f"[{args.label}] building", flush=True)
    build_log = log_dir / "build.log"
    with open(build_log, "w") as out:
        code = subprocess.run(args.build, shell=True, stdout=out, stderr=subprocess.STDOUT).returncode
    if code != 0:
        print(build_log.read_text(errors="replace")[-4000:])
        print(f"[{args.label}] build failed, see {build_log}")
        print(f"0 passed, {len(runs)} failed")
        write_summary(args.summary, 0, len(runs))
        return 1

    # Run every test and seed
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.run, t, s, log_dir, args.timeout)
                   for t, s in runs]
        for fut in concurrent.futures.as_completed(futures):
            test, seed, ok, reason, secs, log, code, text = fut.result()
            entries = listed(known, test, args.variant)
            entry = None if ok else excused(entries, test, code, text)
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if entries else ""
                print(f"[{args.label}] PASS {test} seed {seed} {secs:.0f}s{note}", flush=True)
            elif entry:
                known_failed += 1
                print(f"[{args.label}] KNOWN FAIL {test} seed {seed}: {entry['reason']} ({log})",
                      flush=True)
            else:
                failed += 1
                checks = ", ".join(e["check"] for e in entries)
                note = f" (listed as a known issue of check {checks} only)" if entries else ""
                print(f"[{args.label}] FAIL {test} seed {seed}: {reason}{note} ({log})", flush=True)

    if passed + failed + known_failed == 0:
        print(f"[{args.label}] no test ran")
        return 1
    print(f"[{args.label}] {known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    write_summary(args.summary, passed, failed + known_failed)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
