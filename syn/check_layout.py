#!/usr/bin/env python3
import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?)"
SECTIONS = {
    "size": re.compile(rf"size: (\d+) cells {NUMBER} um2, (\d+) macros {NUMBER} um2$"),
    "die": re.compile(rf"die: {NUMBER} x {NUMBER} um, core {NUMBER} x {NUMBER} um$"),
    "utilization": re.compile(rf"utilization: {NUMBER} %$"),
    "routing": re.compile(r"routing: (\d+) nets, (\d+) without wires$"),
    "routed check": re.compile(r"routed check: (routed|not routed)$"),
    "power VDD": re.compile(r"power VDD: (connected|disconnected)$"),
    "power VSS": re.compile(r"power VSS: (connected|disconnected)$"),
    "setup slow": re.compile(rf"setup slow: worst slack {NUMBER} ns, (\S+) -> (\S+)$"),
    "hold slow": re.compile(rf"hold slow: worst slack {NUMBER} ns, (\S+) -> (\S+)$"),
    "setup fast": re.compile(rf"setup fast: worst slack {NUMBER} ns, (\S+) -> (\S+)$"),
    "hold fast": re.compile(rf"hold fast: worst slack {NUMBER} ns, (\S+) -> (\S+)$"),
    "electrical": re.compile(r"electrical: (\d+) slew, (\d+) capacitance violations$"),
}
OPEN_NET = re.compile(r"open net: (\S+)$")


def read_layout(path, problems):
    found = {}
    if not path.is_file():
        problems.append(f"{path} missing")
        return found
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("LAYOUT "):
            continue
        text = line[len("LAYOUT "):]
        if OPEN_NET.match(text):
            continue
        for name, pattern in SECTIONS.items():
            match = pattern.match(text)
            if match:
                found[name] = match.groups()
                break
        else:
            problems.append(f"unparsed line in {path.name}: {line}")
    for name in SECTIONS:
        if name not in found:
            problems.append(f"section '{name}' missing from {path.name}")
    return found


def read_route(path, problems):
    # The router prints its count after every iteration; the last one is final.
    if not path.is_file():
        problems.append(f"{path} missing")
        return None
    text = path.read_text(errors="replace")
    counts = re.findall(r"Number of violations = (\d+)", text)
    if "Complete detail routing" not in text:
        problems.append(f"{path.name} has no end of detailed routing")
    if not counts:
        problems.append(f"{path.name} has no violation count")
        return None
    return int(counts[-1])


def read_antennas(path, problems):
    # The antenna report file stays empty when there is no violation, so the
    # count is the last one that the routing log prints.
    if not path.is_file():
        problems.append(f"{path} missing")
        return None
    counts = re.findall(r"ANT-0002\] Found (\d+) net violations", path.read_text(errors="replace"))
    if not counts:
        problems.append(f"{path.name} has no net violation count")
        return None
    return int(counts[-1])


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py <flow work dir> <design>")
        return 2
    work = Path(sys.argv[1])
    design = sys.argv[2]
    logs = work / "logs" / "ihp-sg13g2" / design / "base"
    name = f"pnr {design}"

    problems = []
    layout = read_layout(logs / "layout.log", problems)
    drc = read_route(logs / "5_2_route.log", problems)
    antennas = read_antennas(logs / "5_2_route.log", problems)
    if problems:
        print(f"FAIL {name} (reports incomplete)")
        for problem in problems:
            print(f"  {problem}")
        return 1

    cells, cell_area, macros, macro_area = layout["size"]
    die_x, die_y, core_x, core_y = layout["die"]
    nets, opens = (int(value) for value in layout["routing"])
    slew, cap = layout["electrical"]
    print(f"  {cells} cells ({float(cell_area):.0f} um2), {macros} macros ({float(macro_area):.0f} um2)")
    print(f"  die {die_x} x {die_y} um, core {core_x} x {core_y} um, "
          f"utilization {layout['utilization'][0]} %")
    print(f"  electrical violations: {slew} slew, {cap} capacitance")
    print(f"  antenna net violations after routing: {antennas}")

    # PASS CRITERIA
    failed = 0

    def verdict(ok, label, detail):
        nonlocal failed
        print(f"{'PASS' if ok else 'FAIL'} {name} {label} ({detail})")
        failed += not ok

    routed = layout["routed check"][0]
    verdict(opens == 0 and routed == "routed", "routed",
            f"{opens} of {nets} nets without wires, design {routed}")
    verdict(drc == 0, "drc", f"{drc} router violations")
    for net in ("VDD", "VSS"):
        state = layout[f"power {net}"][0]
        verdict(state == "connected", f"grid-{net}", f"power grid {state}")
    for check in ("setup slow", "hold slow", "setup fast", "hold fast"):
        slack, start, end = layout[check]
        verdict(float(slack) >= 0, check.replace(" ", "-"), f"worst slack {slack} ns, {start} -> {end}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
