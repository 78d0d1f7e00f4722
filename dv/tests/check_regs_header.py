#!/usr/bin/env python3
"""Register header check against the register tables of the interface guide."""

import os
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
DOC = ROOT / "doc" / "interface.rst"
MICRO = ROOT / "doc" / "microarchitecture.rst"
HEADER = ROOT / "include" / "sph_vpu_regs.h"
PREFIX = "SPH_VPU_"
NOT_FIELDS = ("_SHIFT", "_RESET", "_VALUE", "_FLOOR")

# Header groups that share one reset value
RESET_GROUPS = {"ELEMOPS_LO": "COUNTER", "ELEMOPS_HI": "COUNTER", "DSTALL": "COUNTER",
                "MSTALL": "COUNTER"}


def list_tables(text):
    """Return (caption, rows) for every list-table, each row a list of cell strings."""
    tables = []
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        m = re.match(r"\.\. list-table::\s*(.*)", lines[i])
        if not m:
            i += 1
            continue
        caption = m.group(1).strip().strip("`")
        rows = []
        i += 1
        while i < len(lines) and (lines[i].startswith("   ") or not lines[i].strip()):
            line = lines[i]
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - "):
                rows[-1].append(line[7:].strip())
            elif line.strip() and rows and not line.strip().startswith(":"):
                rows[-1][-1] += " " + line.strip()
            i += 1
        tables.append((caption, rows))
    return tables


def bit_range(text):
    m = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    high = int(m.group(1))
    low = int(m.group(2)) if m.group(2) else high
    return ((1 << (high - low + 1)) - 1) << low


def doc_fields(description):
    """Field masks of a register, in the order the description lists them."""
    placed = re.search(r" in (\[\d+(?::\d+)?\])", description)
    if placed:
        return [bit_range(placed.group(1))]
    fields = re.findall(r"(?:^|, )(\[\d+(?::\d+)?\]) [A-Za-z]", description)
    return [bit_range(f) for f in fields]


def parse_int(text):
    return int(text.replace("_", ""), 0)


def shift_of(mask):
    return (mask & -mask).bit_length() - 1


def doc_resets(reset, fields, builds):
    """Reset value per build from the Reset column."""
    reset = reset.strip()
    if reset == "build":
        return builds
    if re.fullmatch(r"0x[0-9A-Fa-f_]+|\d+", reset):
        value = parse_int(reset)
        return {"LARGE": value, "SMALL": value}
    values = {}
    for part, build in re.findall(r"([^()]+?)\s*\((large|small)\)", reset):
        numbers = [int(n) for n in re.findall(r"\d+", part)]
        values[build.upper()] = sum(n << shift_of(f) for n, f in zip(numbers, fields))
    if set(values) != {"LARGE", "SMALL"}:
        raise ValueError(f"cannot read reset value '{reset}'")
    return values


def build_values(micro_text, build_fields):
    """BUILD register values from the microarchitecture guide's build table."""
    table = next(rows for _, rows in list_tables(micro_text) if rows[0][0] == "Parameter")
    rows = {row[0]: row[1:] for row in table}
    values = {}
    for column, build in enumerate(("LARGE", "SMALL"), start=0):
        contexts = int(rows["Contexts (``NumCtx``)"][column])
        groups, lanes = (int(n) for n in
                         re.findall(r"\d+", rows["Lane groups x lanes (``NumLg`` x ``LanesPerLg``)"]
                                    [column]))
        vlen = int(rows["VLEN"][column])
        ports = int(re.findall(r"\d+", rows["AXI ports, read and write trackers per port"]
                               [column])[0])
        parts = [contexts, groups, lanes, ports, vlen]
        values[build] = sum(v << shift_of(f) for v, f in zip(parts, build_fields))
    return values


def read_header(text):
    defines = {}
    for m in re.finditer(r"#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", text):
        defines[m.group(1)] = int(m.group(2), 0)
    return defines


def candidates(name):
    """Header prefixes that may carry a register's fields or reset value."""
    tokens = name.split("_")
    names = [name]
    if len(tokens) > 2:
        names.append("_".join(tokens[:1] + tokens[2:]))
    if len(tokens) > 1:
        names.append("_".join(tokens[:-1]))
        names.append(tokens[0])
    if name in RESET_GROUPS:
        names.append(RESET_GROUPS[name])
    return names


def header_fields(defines, name, register_names):
    """Field masks under the first prefix that has any, skipping longer register names."""
    for prefix in candidates(name)[:2]:
        longer = [r for r in register_names if r != name and r.startswith(prefix + "_")]
        fields = {}
        for key, value in defines.items():
            if not key.startswith(PREFIX + prefix + "_") or key.endswith(NOT_FIELDS):
                continue
            if key[len(PREFIX):] in register_names:
                continue
            if any(key.startswith(PREFIX + r + "_") for r in longer):
                continue
            rest = key[len(PREFIX + prefix) + 1:]
            if rest == "MASK" or rest.endswith("_MASK") or bin(value).count("1") == 1:
                fields[rest] = value
        if fields:
            return prefix, fields
    return None, {}


def header_resets(defines, name):
    for prefix in candidates(name):
        if PREFIX + prefix + "_LARGE_RESET" in defines:
            return {"LARGE": defines[PREFIX + prefix + "_LARGE_RESET"],
                    "SMALL": defines[PREFIX + prefix + "_SMALL_RESET"]}
        for suffix in ("_RESET", "_VALUE"):
            if PREFIX + prefix + suffix in defines:
                value = defines[PREFIX + prefix + suffix]
                return {"LARGE": value, "SMALL": value}
        if PREFIX + prefix + "_LARGE_VALUE" in defines:
            return {"LARGE": defines[PREFIX + prefix + "_LARGE_VALUE"],
                    "SMALL": defines[PREFIX + prefix + "_SMALL_VALUE"]}
    return None


def check_register(defines, row, builds, extra, register_names):
    """Return a list of differences for one register."""
    offset, name, _access, reset, description = row[:5]
    problems = []
    fields = doc_fields(description)

    # Offset
    if PREFIX + name not in defines:
        return [f"no {PREFIX}{name} in the header"]
    if defines[PREFIX + name] != parse_int(offset):
        problems.append(f"offset 0x{defines[PREFIX + name]:03X}, guide says {offset}")

    # Field masks and shifts
    prefix, masks = header_fields(defines, name, register_names)
    if sorted(masks.values()) != sorted(fields):
        have = ", ".join(f"0x{m:08X}" for m in sorted(masks.values())) or "none"
        want = ", ".join(f"0x{m:08X}" for m in sorted(fields)) or "none"
        problems.append(f"field masks {have}, guide says {want}")
    for field, mask in masks.items():
        shift = PREFIX + prefix + "_" + field.removesuffix("MASK").rstrip("_") + "_SHIFT"
        if shift in defines and defines[shift] != shift_of(mask):
            problems.append(f"{shift} is {defines[shift]}, mask starts at bit {shift_of(mask)}")

    # Reset values of both builds
    expected = doc_resets(reset, fields, builds)
    have = header_resets(defines, name)
    if have is None:
        problems.append("no reset value in the header")
    else:
        for build in ("LARGE", "SMALL"):
            if have[build] != expected[build]:
                problems.append(f"{build.lower()} reset 0x{have[build]:08X}, "
                                f"guide says 0x{expected[build]:08X}")

    # Context layout and write floors that belong to this register
    for key, value in extra.get(name, []):
        if defines.get(PREFIX + key) != value:
            problems.append(f"{PREFIX}{key} is {defines.get(PREFIX + key)}, guide says {value}")
    return problems


def main():
    doc_text = DOC.read_text()
    tables = dict(list_tables(doc_text))
    defines = read_header(HEADER.read_text())
    global_rows = tables["Global registers"][1:]
    context_rows = tables["Context registers, offset within the context's block"][1:]
    print(f"read {len(global_rows)} global and {len(context_rows)} context registers "
          f"from {os.path.relpath(DOC, ROOT)}, {len(defines)} defines from {os.path.relpath(HEADER, ROOT)}")

    # Facts stated in the text around the tables
    prose = " ".join(doc_text.split())
    base, stride = (parse_int(n) for n in
                    re.search(r"``(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) \* c``", prose).groups())
    floors = re.search(r"read-tracker minimum below (\d+) or a store-slot minimum below (\d+)",
                       prose)
    extra = {row[1]: [("CTX_BASE", base), ("CTX_STRIDE", stride)] for row in context_rows}
    extra["RDTRK"].append(("RDTRK_MIN_FLOOR", int(floors.group(1))))
    extra["SDB"].append(("SDB_MIN_FLOOR", int(floors.group(2))))

    build_row = next(row for row in global_rows if row[1] == "BUILD")
    builds = build_values(MICRO.read_text(), doc_fields(build_row[4]))

    register_names = [row[1] for row in global_rows + context_rows]
    passed = failed = 0
    for row in global_rows + context_rows:
        try:
            problems = check_register(defines, row, builds, extra, register_names)
        except (ValueError, KeyError) as err:
            problems = [f"cannot check: {err}"]
        if problems:
            failed += 1
            print(f"FAIL {row[1]}: " + "; ".join(problems))
        else:
            passed += 1
            print(f"ok   {row[1]}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
