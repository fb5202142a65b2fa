#!/usr/bin/env python3
import argparse
import re
import sys

# Yosys writes one connection a line, a cell as "  <cell> <name> (" and its
# end as "  );". A net is a simple name with an optional bit select or an
# escaped name, which ends at the next blank.
MODULE = re.compile(r"^module (\S+?)\s*\(")
PORT = re.compile(r"^  (input|output|inout)\b.*?(\\\S+|[A-Za-z_][\w$]*)\s*;$")
WIRE = re.compile(r"^  wire (\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?)\s*;$")
BUFFER = re.compile(r"^  sg13g2_buf_\d+ \S+ \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
NET = re.compile(r"(?<![\w.$\\'])(\\\S+|[A-Za-z_][\w$]*(?:\s*\[\d+\])?)")


def fail(message):
    print(f"FAIL unbuffer: {message}")
    sys.exit(1)


def base_name(net):
    return re.sub(r"\s*\[\d+\]$", "", net.lstrip("\\").strip())


def spaced(net):
    return net + " " if net.startswith("\\") else net


def read_modules(path):
    modules = []
    with open(path) as handle:
        lines = []
        for line in handle:
            lines.append(line.rstrip("\n"))
            if line.startswith("endmodule"):
                modules.append(lines)
                lines = []
    if any(line.strip() for line in lines):
        fail(f"{path}: text after the last endmodule")
    return modules


def unbuffer(lines):
    # BUFFERS
    # Output net to input net for every buffer that does not drive a port. An
    # output net that is not one name token stays assigned, so that no read of
    # it can be missed below.
    ports = set()
    for line in lines:
        match = PORT.match(line)
        if match:
            ports.add(base_name(match.group(2)))
    source = {}
    kept = 0
    index = 0
    while index < len(lines):
        if BUFFER.match(lines[index]):
            pins = dict(PIN.match(lines[index + k]).groups() for k in (1, 2)
                        if PIN.match(lines[index + k]))
            if set(pins) != {"A", "X"} or lines[index + 3] != "  );":
                fail(f"buffer not in the expected form: {lines[index]}")
            output = pins["X"].strip()
            if base_name(output) in ports or not NET.fullmatch(output) or " " in output:
                kept += 1
            else:
                source[output] = pins["A"].strip()
            index += 4
        else:
            index += 1

    def resolve(net):
        seen = 0
        while net in source:
            net = source[net]
            seen += 1
            if seen > len(source):
                fail(f"buffer loop through {net}")
        return net

    def substitute(match):
        net = match.group(1)
        key = net.strip()
        if key not in source:
            return net
        return spaced(resolve(key))

    # REWRITE
    # Buffers driving a port become assignments, the others disappear and
    # their output nets are read from their input nets.
    result = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if BUFFER.match(line):
            output = PIN.match(lines[index + 2]).group(2).strip()
            if output not in source:
                value = resolve(PIN.match(lines[index + 1]).group(2).strip())
                result.append(f"  assign {spaced(output)} = {spaced(value)};")
            index += 4
            continue
        wire = WIRE.match(line)
        if wire and wire.group(1).strip() in source:
            index += 1
            continue
        if PORT.match(line) or line.startswith("module ") or line.startswith("  wire "):
            result.append(line)
        else:
            pin = PIN.match(line)
            if pin:
                result.append(f"    .{pin.group(1)}({NET.sub(substitute, pin.group(2))})" +
                              ("," if line.endswith(",") else ""))
            else:
                result.append(NET.sub(substitute, line) if line.startswith("  assign ") else line)
        index += 1
    return result, len(source), kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    removed = 0
    kept = 0
    with open(args.out, "w") as handle:
        for lines in read_modules(args.netlist):
            if not any(MODULE.match(line) for line in lines):
                fail(f"{args.netlist}: module without a header")
            result, module_removed, module_kept = unbuffer(lines)
            removed += module_removed
            kept += module_kept
            handle.write("\n".join(result) + "\n")
    print(f"{removed} buffers removed, {kept} kept as assignments to ports")


if __name__ == "__main__":
    main()
