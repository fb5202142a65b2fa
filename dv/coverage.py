#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

LINE_TYPES = ("line", "branch")


def parse_dat(path):
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ValueError(f"{path}:{number}: point without '{key}'")
            # Clones of one module (parameters, instances) count as one point.
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                   fields.get("o", ""), fields.get("S", fields["l"]))
            points[key] += int(match.group(2))
    return points


def line_set(spans):
    numbers = set()
    for span in spans.split(","):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def relative(path, root):
    try:
        return str(Path(path).resolve().relative_to(root))
    except ValueError:
        return path


def exclusions(vlt):
    rows = []
    reason = []
    for text in Path(vlt).read_text().splitlines():
        text = text.strip()
        if text.startswith("//"):
            reason.append(text[2:].strip())
        elif text.startswith("coverage_off"):
            rows.append((text, " ".join(reason)))
        elif not text:
            reason = []
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    return f"{hit:>9} /{total:>6}" + (f"{percent(hit, total):>8.1f} %" if total else f"{'-':>10}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dat", help="merged coverage data")
    parser.add_argument("--rtl", default="rtl", help="directory of the design files")
    parser.add_argument("--checkers", default="dv/checkers")
    parser.add_argument("--waivers", help="Verilator configuration with the exclusions")
    parser.add_argument("--min", type=float, default=90.0, help="lowest passing percentage")
    parser.add_argument("--known-zero", nargs="*", default=[],
                        help="cover points never hit, listed as known failures")
    parser.add_argument("--missed", action="store_true",
                        help="also list the design lines and branches never hit")
    args = parser.parse_args()

    root = Path.cwd().resolve()
    try:
        points = parse_dat(args.dat)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage (data file: {error})")
        return 1

    lines = collections.defaultdict(dict)     # file -> line -> count
    branches = collections.defaultdict(dict)  # file -> point -> count
    covers = {}
    for (name, line, column, kind, comment, spans), count in points.items():
        path = relative(name, root)
        if kind in LINE_TYPES and path.startswith(args.rtl + "/"):
            # A point counts for every source line of its block.
            for number in line_set(spans):
                lines[path][number] = max(lines[path].get(number, 0), count)
            if kind == "branch":
                branches[path][(line, column, comment)] = count
        elif kind == "user" and path.startswith(args.checkers + "/"):
            covers[(path, line, comment)] = covers.get((path, line, comment), 0) + count

    # A file without procedural code has no points. Any other file must have.
    design = sorted(str(path) for path in Path(args.rtl).glob("*.v"))
    procedural = re.compile(r"^\s*(always|initial)\b", re.MULTILINE)
    missing = [path for path in design
               if path not in lines and procedural.search(Path(path).read_text())]
    failed = 0

    # PER UNIT
    print(f"{'Unit':<28}{'Lines':>18}{'':>9}{'Branches':>18}{'':>9}")
    line_hit = line_total = branch_hit = branch_total = 0
    for path in sorted(set(design) | set(lines)):
        if path not in lines:
            text = "no points in the data" if path in missing else "no procedural code"
            print(f"{Path(path).stem:<28}{text:>36}")
            continue
        l_hit = sum(1 for count in lines[path].values() if count)
        l_total = len(lines[path])
        b_hit = sum(1 for count in branches[path].values() if count)
        b_total = len(branches[path])
        line_hit += l_hit
        line_total += l_total
        branch_hit += b_hit
        branch_total += b_total
        print(f"{Path(path).stem:<28}{cell(l_hit, l_total)}{cell(b_hit, b_total)}")
    print(f"{'total':<28}{cell(line_hit, line_total)}{cell(branch_hit, branch_total)}")

    if args.missed:
        print("Missed:")
        for path in sorted(lines):
            missed_lines = sorted(number for number, count in lines[path].items() if not count)
            missed_branches = sorted({line for (line, _, _), count in branches[path].items()
                                      if not count})
            if missed_lines:
                print(f"  {path} lines {', '.join(map(str, missed_lines))}")
            if missed_branches:
                print(f"  {path} branches on lines {', '.join(map(str, missed_branches))}")

    if args.waivers:
        print("Exclusions:")
        for rule, reason in exclusions(args.waivers):
            print(f"  {rule}  ({reason or 'no reason given'})")
            if not reason:
                failed += 1
                print(f"FAIL coverage/exclusions ({rule} has no reason)")
            match = re.search(r'-file "\*([^"]+)" -lines (\d+)', rule)
            if match and match.group(1).startswith(args.rtl + "/"):
                text = Path(match.group(1)).read_text().splitlines()
                first = int(match.group(2))
                if first > len(text) or not text[first - 1].strip().startswith("default"):
                    failed += 1
                    print(f"FAIL coverage/exclusions ({rule} is not on a default item)")

    # FIGURES
    if missing:
        failed += 1
        print(f"FAIL coverage/design (no points for {', '.join(missing)})")
    for name, hit, total in (("lines", line_hit, line_total),
                             ("branches", branch_hit, branch_total)):
        figure = percent(hit, total)
        if total == 0:
            failed += 1
            print(f"FAIL coverage/{name} (no {name} in the data)")
        elif figure < args.min:
            failed += 1
            print(f"FAIL coverage/{name} ({figure:.1f} %, {hit} of {total}, below {args.min:.0f} %)")
        else:
            print(f"PASS coverage/{name} ({figure:.1f} %, {hit} of {total})")

    # COVER POINTS
    print("Cover points:")
    zero = []
    for (path, line, name), count in sorted(covers.items()):
        print(f"  {name:<28}{count:>12}  {path}:{line}")
        if count == 0 and name in args.known_zero:
            print(f"KNOWN-FAIL coverage/{name} (never hit, listed in README.md)")
        elif count == 0:
            zero.append(name)
    if not covers:
        failed += 1
        print("FAIL coverage/cover_points (no cover point in the data)")
    elif zero:
        failed += 1
        print(f"FAIL coverage/cover_points ({len(zero)} never hit: {', '.join(zero)})")
    else:
        hit = sum(1 for count in covers.values() if count)
        print(f"PASS coverage/cover_points ({hit} of {len(covers)} hit)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
