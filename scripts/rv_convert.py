#!/usr/bin/env python3
"""Converts a RISC-V program for the testbench.

image: objcopy -O verilog dump -> "<text start> <text end>" then "<address> <doubleword>" lines
trace: spike --log-commits log -> "<pc> <rd> <value>" per retired instruction, rd 0 for none
"""
import re
import sys


def image(dump, start, end, out):
    mem = {}
    addr = 0
    for line in open(dump):
        line = line.strip()
        if not line:
            continue
        if line.startswith("@"):
            addr = int(line[1:], 16)
            continue
        for byte in line.split():
            mem[addr] = int(byte, 16)
            addr += 1
    words = {}
    for a, b in mem.items():
        words.setdefault(a & ~7, 0)
        words[a & ~7] |= b << (8 * (a & 7))
    with open(out, "w") as f:
        f.write(f"{start:x} {end:x}\n")
        for a in sorted(words):
            f.write(f"{a:x} {words[a]:016x}\n")


def trace(log, start, end, out):
    commit = re.compile(r"core\s+\d+: \d+ 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)")
    xreg = re.compile(r"\bx(\d+)\s+0x([0-9a-f]+)")
    count = 0
    with open(out, "w") as f:
        for line in open(log):
            m = commit.match(line)
            if not m:
                continue
            pc = int(m.group(1), 16)
            if not start <= pc < end:
                continue
            # the exit ecall ends the program for the testbench
            if int(m.group(2), 16) == 0x73:
                break
            w = xreg.search(m.group(3))
            rd, value = (int(w.group(1)), int(w.group(2), 16)) if w else (0, 0)
            f.write(f"{pc:x} {rd:x} {value:016x}\n")
            count += 1
    if count == 0:
        sys.exit(f"no retired instruction in {log}")


if __name__ == "__main__":
    kind, src, start, end, dst = sys.argv[1:6]
    {"image": image, "trace": trace}[kind](src, int(start, 16), int(end, 16), dst)
