#!/usr/bin/env python3
"""Build the RVV programs, run them through Spike with --log-commits, and write the traces
that the core models replay."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

PROGRAMS = ["spmv_csr", "spmv_ell", "sptrsv", "histogram"]
SLOT_BASE = 0x8000_0000
SLOT_SIZE = 0x10_0000
VLENS = [4096, 1024]
CFLAGS = ["-O2", "-fno-tree-vectorize", "-march=rv64gcv", "-mabi=lp64d", "-mcmodel=medany", "-nostdlib",
          "-nostartfiles", "-Wl,--no-warn-rwx-segments"]
LINE = re.compile(r"core\s+\d+: \d+ 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)")
VECTOR_WIDTHS = {0, 5, 6, 7}


def is_vector(insn):
    opcode = insn & 0x7F
    if opcode == 0x57:
        return True
    return opcode in (0x07, 0x27) and ((insn >> 12) & 7) in VECTOR_WIDTHS


def run(cmd, **kwargs):
    print("  " + " ".join(str(c) for c in cmd), flush=True)
    return subprocess.run(cmd, check=True, **kwargs)


def symbol(elf, name):
    out = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True,
                         text=True).stdout
    for line in out.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    sys.exit(f"{elf}: no symbol {name}")


def writes(rest):
    """Split the written state of one commit line into (name, value) pairs."""
    tokens = rest.split()
    pairs = []
    i = 0
    while i < len(tokens):
        token = tokens[i]
        if token == "mem":
            addr = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                pairs.append(("store", (addr, tokens[i + 2][2:])))
                i += 3
            else:
                i += 2
        elif re.fullmatch(r"e\d+", token):
            # e64 m1 l64 v1 0x...: the whole register after the write
            pairs.append(("vreg", (tokens[i + 3], tokens[i + 4])))
            i += 5
        elif i + 1 < len(tokens) and tokens[i + 1].startswith("0x"):
            pairs.append((token, int(tokens[i + 1], 16)))
            i += 2
        else:
            i += 1
    return pairs


def trace(name, slot, vlen, src, out_dir, work):
    base = SLOT_BASE + slot * SLOT_SIZE
    elf = work / f"{name}.elf"
    print(f"{name}: building at 0x{base:x}", flush=True)
    run(["riscv64-unknown-elf-gcc", *CFLAGS, f"-Wl,--defsym=PROGRAM_BASE=0x{base:x}",
         "-T", src / "link.ld", src / "crt.S", src / f"{name}.c", "-o", elf])
    data_start = symbol(elf, "data_start")
    data_end = symbol(elf, "data_end")
    image = bytearray(data_end - data_start)
    data_bin = work / f"{name}.data.bin"
    run(["riscv64-unknown-elf-objcopy", "-O", "binary", "-j", ".data", elf, data_bin])
    data = data_bin.read_bytes()
    image[:len(data)] = data

    print(f"{name}: running at VLEN {vlen}", flush=True)
    log = work / f"{name}.{vlen}.log"
    with open(log, "w") as out:
        run(["spike", f"--isa=rv64gcv_zvl{vlen}b", "--log-commits", "--instructions=2000000", elf],
            stderr=out)

    xreg = [0] * 32
    freg = [0] * 32
    frm = 0
    started = False
    insns = []
    expect_bytes = {}
    for line in log.read_text().splitlines():
        match = LINE.match(line)
        if not match:
            continue
        insn = int(match.group(2), 16)
        pairs = writes(match.group(3))
        vector = is_vector(insn)
        if vector:
            # Scalar stores count as preloaded data until the first vector memory access
            started = started or (insn & 0x7F) != 0x57
            record = {"insn": insn, "rs1": xreg[(insn >> 15) & 31], "rs2": xreg[(insn >> 20) & 31],
                      "fscalar": freg[(insn >> 15) & 31], "frm": frm, "expect": []}
            insns.append(record)
        for key, value in pairs:
            if key == "store":
                addr, hexval = value
                size = len(hexval) // 2
                number = int(hexval, 16)
                for k in range(size):
                    byte = (number >> (8 * k)) & 0xFF
                    if vector:
                        expect_bytes[addr + k] = byte
                    elif not started:
                        if data_start <= addr + k < data_end:
                            image[addr + k - data_start] = byte
                    elif data_start <= addr + k < data_end:
                        sys.exit(f"{name}: scalar store to 0x{addr + k:x} after the first vector "
                                 "memory access, which the core models cannot replay")
            elif key.startswith("x") and key[1:].isdigit():
                xreg[int(key[1:])] = value
                if vector and key != "x0":
                    record["expect"].append(("x", value))
            elif key.startswith("f") and key[1:].isdigit():
                freg[int(key[1:])] = value
                if vector:
                    record["expect"].append(("f", value))
            elif key == "c3104_vl" and vector and (insn & 0x707F) == 0x7057:
                record["expect"].append(("vl", value))
            elif key in ("c2_frm", "c3_fcsr"):
                frm = value & 7 if key == "c2_frm" else (value >> 5) & 7

    lines = [f"# Generated by dv/programs/make_traces.py from {name}.c through Spike's commit log "
             f"at VLEN {vlen}",
             f"# ({len(insns)} vector instructions); do not edit",
             f"window {data_start:x} {data_end:x}"]
    for offset in range(0, len(image), 8):
        value = int.from_bytes(image[offset:offset + 8], "little")
        lines.append(f"mem {data_start + offset:x} {value:x}")
    for record in insns:
        lines.append(f"insn {record['insn']:08x} {record['rs1']:x} {record['rs2']:x} "
                     f"{record['fscalar']:x} {record['frm']}")
        for kind, value in record["expect"]:
            lines.append(f"{kind} {value:x}")
    for addr in sorted(expect_bytes):
        lines.append(f"check {addr:x} {expect_bytes[addr]:x}")
    lines.append("end")
    path = out_dir / f"{name}.vlen{vlen}.trace"
    path.write_text("\n".join(lines) + "\n")
    print(f"{name}: {len(insns)} vector instructions, {len(expect_bytes)} stored bytes -> {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--src", default="dv/tests/cases/rvv")
    parser.add_argument("--out", default="dv/tests/cases/rvv")
    args = parser.parse_args()
    for tool in ("riscv64-unknown-elf-gcc", "riscv64-unknown-elf-objcopy", "spike"):
        if shutil.which(tool) is None:
            sys.exit(f"missing tool: {tool}")
    with tempfile.TemporaryDirectory() as tmp:
        for vlen in VLENS:
            for slot, name in enumerate(PROGRAMS):
                trace(name, slot, vlen, pathlib.Path(args.src), pathlib.Path(args.out),
                      pathlib.Path(tmp))


if __name__ == "__main__":
    main()
