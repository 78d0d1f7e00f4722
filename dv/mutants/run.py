#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys


def read_table(path):
    lines = pathlib.Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def make_copy(row, work):
    """Copy rtl/ and apply the row's one-line fault; None if the line is gone."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree("rtl", work / "rtl")
    path = work / row["file"]
    text = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        # Follow a line that moved, as long as its text is still unique in the file
        matches = [i for i, t in enumerate(text) if t.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return work


def run_test(cmd, work, test, timeout):
    files = {}
    for name in ("sph_vpu_large.f", "sph_vpu_small.f", "sph_check.f", "sph_models.f"):
        original = pathlib.Path("rtl") / name
        copy = work / "rtl" / name
        copy.write_text("".join(
            (str(work / line.strip()) + "\n") if line.strip().startswith("rtl/") else line
            for line in original.read_text().splitlines(keepends=True)))
        files[name.replace(".f", "").replace("sph_", "")] = copy
    line = cmd.format(test=test, rtl=files["vpu_large"], check=files["check"],
                      models=files["models"], cache=work / "cache")
    log = work / f"{test}.log"
    try:
        with open(log, "w") as out:
            code = subprocess.run(line, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "time-out", log
    text = log.read_text(errors="replace")
    if "reset released" not in text:
        return "build error", log
    if code == 0 and f"TEST PASSED: {test}" in text:
        return "survived", log
    return "killed", log


def prove_equivalent(row, work, timeout):
    """Run the row's equivalence proof of the original file against the mutated copy."""
    template = pathlib.Path(row["test"][len("eqy:"):])
    config = work / "proof.eqy"
    config.write_text(template.read_text().format(
        rtl=pathlib.Path("rtl").resolve(), gold=pathlib.Path(row["file"]).resolve(),
        gate=(work / row["file"]).resolve()))
    log = work / "proof.log"
    print(f"{row['id']}: proving equivalence with {template}", flush=True)
    try:
        with open(log, "w") as out:
            code = subprocess.run(["eqy", "-f", str(config), "-d", str(work / "proof"), "-j", "2"],
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "time-out", log
    except FileNotFoundError:
        return "no equivalence checker", log
    # The checker leaves an empty file named after its verdict in its folder
    if code == 0 and (work / "proof" / "PASS").exists():
        return "proved equivalent", log
    return "not proved", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--run", required=True,
                        help="simulator command with {test}, {rtl}, {check}, {models}, {cache}")
    parser.add_argument("--units", default="", help="comma-separated units, all if empty")
    parser.add_argument("--tests", default="dv/tests/list.txt",
                        help="tests tried in order for rows that name none")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--proof-timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--summary", default="", help="file that receives 'killed failed'")
    parser.add_argument("--known", default="dv/tests/known_issues.txt",
                        help="known issues; a row id listed there may survive without failing")
    args = parser.parse_args()
    known = {}
    if pathlib.Path(args.known).exists():
        for entry in pathlib.Path(args.known).read_text().splitlines():
            if entry.strip() and not entry.startswith("#"):
                name, _, reason = entry.partition(" ")
                known[name] = reason.strip()

    units = {u for u in args.units.split(",") if u}
    rows = [r for r in read_table(args.table) if not units or r["unit"] in units]
    all_tests = [t.split()[0] for t in pathlib.Path(args.tests).read_text().splitlines()
                 if t.strip() and not t.startswith("#")]
    def judge(row):
        if row.get("waiver"):
            return row, "waived", None, None
        work = make_copy(row, pathlib.Path(args.work) / row["id"])
        if work is None:
            return row, "line gone", None, None
        if row.get("test", "").startswith("eqy:"):
            verdict, log = prove_equivalent(row, work, args.proof_timeout)
            return row, verdict, row["test"], log
        tests = [row["test"]] if row.get("test") else all_tests
        verdict, log, test = "survived", None, None
        for test in tests:
            verdict, log = run_test(args.run, work, test, args.timeout)
            if verdict != "survived":
                break
        return row, verdict, test, log

    killed = failed = waived = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, test, log in pool.map(judge, rows):
            if verdict == "waived":
                waived += 1
                print(f"{row['id']} {row['unit']}: waived: {row['waiver']}", flush=True)
            elif verdict == "killed":
                killed += 1
                print(f"{row['id']} {row['unit']}: killed by {test}", flush=True)
            elif verdict == "proved equivalent":
                killed += 1
                print(f"{row['id']} {row['unit']}: proved equivalent by {test}", flush=True)
            elif verdict == "survived" and row["id"] in known:
                known_failed += 1
                print(f"{row['id']} {row['unit']}: KNOWN SURVIVOR: {known[row['id']]} ({log})",
                      flush=True)
            else:
                failed += 1
                print(f"{row['id']} {row['unit']}: {verdict} ({log})", flush=True)
    if waived > 2:
        print(f"{waived} rows are waived, more than the two allowed")
        failed += waived - 2
    print(f"{known_failed} survivors listed as known issues")
    print(f"{killed} passed, {failed + known_failed} failed")
    if args.summary:
        pathlib.Path(args.summary).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.summary).write_text(f"{killed} {failed + known_failed}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
