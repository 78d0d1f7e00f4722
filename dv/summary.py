#!/usr/bin/env python3
"""Add up the pass and fail counts that each test step left in a folder."""

import pathlib
import sys


def main():
    folder = pathlib.Path(sys.argv[1])
    files = sorted(folder.glob("*.txt")) if folder.exists() else []
    if not files:
        print("no test results found")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    for path in files:
        fields = path.read_text().split()
        if len(fields) != 2:
            print(f"{path}: unreadable result line")
            failed += 1
            continue
        print(f"{path.stem}: {fields[0]} passed, {fields[1]} failed")
        passed += int(fields[0])
        failed += int(fields[1])
    print(f"{passed} passed, {failed} failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
