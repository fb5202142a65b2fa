#!/usr/bin/env python3
"""Word-level size of one unit from a coarse Yosys pass, in bits per cell kind."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

CELL = re.compile(r"^\s+(\d+)\s+\$(\w+)$")
WIDE_CELL = re.compile(r"^(\w+?)_(\d+)$")


def fail(unit, reason):
    print(f"FAIL area {unit} ({reason})")
    sys.exit(1)


def read_stat(unit, path):
    """Cell counts and bits by kind from a "stat -width" report. A line
    of the cell list that is not "<count> $<kind>[_<width>]" fails."""
    text = path.read_text(encoding="utf-8") if path.exists() else ""
    if "===" not in text:
        fail(unit, f"no statistics in {path}")
    cells = collections.Counter()
    bits = collections.Counter()
    unwidth = collections.Counter()
    in_list = False
    for line in text.splitlines():
        if re.match(r"^\s+\d+\s+cells$", line):
            in_list = True
            continue
        if not in_list:
            continue
        if not line.strip():
            break
        match = CELL.match(line)
        if not match:
            fail(unit, f"unparsed line in {path}: {line.strip()}")
        count, name = int(match.group(1)), match.group(2)
        wide = WIDE_CELL.match(name)
        if wide:
            cells[wide.group(1)] += count
            bits[wide.group(1)] += count * int(wide.group(2))
        else:
            unwidth[name] += count
    if not in_list:
        fail(unit, f"no cell list in {path}")
    return cells, bits, unwidth


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("file_list")
    parser.add_argument("--build", default="build/area")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    unit = args.unit
    work = pathlib.Path(args.build) / unit
    work.mkdir(parents=True, exist_ok=True)
    cells_report = work / "cells.txt"
    cells_report.unlink(missing_ok=True)

    script = "; ".join([
        f"read_slang -Irtl -f {args.file_list} --top {unit}",
        f"hierarchy -check -top {unit}",
        "proc",
        "opt_clean",
        "wreduce",
        "alumacc",
        "opt_clean",
        f"tee -q -o {cells_report} stat -width",
    ])
    log = work / "yosys.log"
    result = subprocess.run([args.yosys, "-q", "-l", str(log), "-p", script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        fail(unit, f"yosys exit {result.returncode}, see {log}")

    cells, bits, unwidth = read_stat(unit, cells_report)

    print(f"area {unit}: word-level cells after proc, wreduce and alumacc")
    print(f"  {'kind':<12} {'cells':>8} {'bits':>9}")
    for kind in sorted(bits, key=lambda name: (-bits[name], name)):
        print(f"  {kind:<12} {cells[kind]:>8} {bits[kind]:>9}")
    for kind in sorted(unwidth):
        print(f"  {kind:<12} {unwidth[kind]:>8} {'-':>9}")


if __name__ == "__main__":
    main()
