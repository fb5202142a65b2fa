#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import io
import itertools
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/table.rst"
ROOT = "build/mutants"
SHARED = f"{ROOT}/shared"
CASE_DIR = "build/tb/cases"

# Every bench is built without module inlining and without the DFG pass, so
# that a change to one module changes only the C++ of that module and ccache
# compiles nothing else. DFG numbers its temporaries across the whole design,
# and the false loops it removes from the layer sums only cost speed
# (UNOPTFLAT).
VERILATE = ["--main", "--exe", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
            "unique", "-Irtl", "syn/lint.vlt", "-fno-inline", "-fno-dfg", "-Wno-UNOPTFLAT"]
SIM_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1"]
BENCH = {
    "top": ["-Idv/tb", "--top-module", "tb_top", "-o", "Vtb_top", "-f", "dv/tb/tb_top.f"],
    "kf": ["-Idv/unit/kf", "--top-module", "tb_kf", "-o", "Vtb_kf", "-f", "dv/unit/kf/kf.f"],
    "ht": ["-Idv/unit/ht", "--top-module", "tb_ht", "-o", "Vtb_ht", "-f", "dv/unit/ht/ht.f"],
    "z0_hist": ["-Idv/unit/z0_hist", "--top-module", "tb_z0_hist", "-o", "Vtb_z0_hist", "-f",
                "dv/unit/z0_hist/z0_hist.f"],
}
SELECT = "mutant_id"

# Unit benches whose vectors the run writes once, with the generator's
# environment. The others read committed vectors.
GENERATOR = {"kf": "dv/unit/kf/gen_vectors.py", "z0_hist": "dv/unit/z0_hist/gen_vectors.py",
             "stub_fmt": "dv/unit/stub_fmt/gen_vectors.py"}


def base_of(bench):
    return re.sub(r"(_wide)?(_small)?$", "", bench)


def sizes(bench):
    """Macros of a bench: MTF_WIDE and MTF_SMALL from the end of its name."""
    return [name for name, word in (("MTF_WIDE", "_wide"), ("MTF_SMALL", "_small"))
            if word in bench[len(base_of(bench)):]]


def bench_args(bench):
    """Verilator arguments of a bench. A wide or small unit bench is read from
    its own file list, as make reads it, and a wide top-level bench is the top
    bench with the wide macros."""
    if bench in BENCH:
        return BENCH[bench]
    if bench.startswith("top_"):
        return [f"-D{name}" for name in sizes(bench)] + BENCH["top"]
    top = f"tb_{base_of(bench)}"
    return [f"-Idv/unit/{bench}", "--top-module", top, "-o", f"V{top}", "-f",
            f"dv/unit/{bench}/{bench}.f"]


def binary_of(bench):
    args = bench_args(bench)
    return args[args.index("-o") + 1]


def vectors(bench):
    return f"{ROOT}/{bench}_vectors.txt" if base_of(bench) in GENERATOR else None


def rtl_list(test):
    """File list of the build that a test runs, for the front end."""
    bench = bench_of(test)
    return "rtl/mtf_top" + "".join("_" + name[4:].lower() for name in sizes(bench)) + ".f"


def constant(row):
    """A localparam cannot sit behind a select, so such a row gets a bench
    of its own."""
    return re.match(r"localparam\b", code(row["old"])) is not None


# The bench case of a wide case, as make passes it.
def wide_bench_case(case):
    with open("dv/cases.mk", encoding="utf-8") as cases:
        for line in cases:
            match = re.match(rf"WIDE_BENCH\.{case}\s*:=\s*(\w+)\s*$", line)
            if match:
                return match.group(1)
    return case


# The seed of a case with random tready stalls, as make passes it.
def stall_seed(case):
    with open("dv/cases.mk", encoding="utf-8") as cases:
        for line in cases:
            match = re.match(rf"STALL_SEED\.{case}\s*:=\s*(\d+)\s*$", line)
            if match:
                return [f"+stall_seed={match.group(1)}"]
    return []


# TABLE
def read_table():
    rows = []
    with open(TABLE, encoding="utf-8") as table:
        for line in table:
            if re.match(r"\s+M\d+,", line):
                fields = next(csv.reader([line.strip()]))
                row = dict(zip(["id", "unit", "file", "line", "class", "operator", "old", "new",
                                "test", "result"], fields))
                row["old"] = row["old"].strip("`")
                row["new"] = row["new"].strip("`")
                rows.append(row)
    return rows


def squeeze(text):
    return re.sub(r"\s+", " ", text.strip())


def place(row, lines):
    """Index of the row's line in lines: the drawn number if it still holds the
    old text, else the nearest line that does. None when it is gone or two
    lines are equally near."""
    drawn = int(row["line"]) - 1
    old = squeeze(row["old"])
    found = [index for index, line in enumerate(lines) if squeeze(line) == old]
    if not found:
        return None
    found.sort(key=lambda index: abs(index - drawn))
    if len(found) > 1 and abs(found[0] - drawn) == abs(found[1] - drawn):
        return None
    return found[0]


def number(row):
    return int(row["id"][1:])


# COPIES OF RTL
def copy_tree(name, root=ROOT):
    """<root>/<name>/ holds a fresh copy of rtl/, so that the generated C++
    names the same source paths in every copy."""
    work = os.path.join(root, name)
    shutil.rmtree(os.path.join(work, "rtl"), ignore_errors=True)
    os.makedirs(work, exist_ok=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    for link in ("dv", "syn", "formal"):
        path = os.path.join(work, link)
        if not os.path.islink(path):
            os.symlink(os.path.relpath(link, work), path)
    return work


def read_lines(path):
    with open(path, encoding="utf-8") as source:
        return source.read().split("\n")


def write_lines(path, lines):
    with open(path, "w", encoding="utf-8") as source:
        source.write("\n".join(lines))


def plant(row, root=ROOT):
    """The row alone in its own copy, as drawn. Returns the copy and the reason
    when the line is gone."""
    work = copy_tree(row["id"], root)
    path = os.path.join(work, row["file"])
    lines = read_lines(path)
    index = place(row, lines)
    if index is None:
        return work, f"line gone: {row['old']} not found once near line {row['line']}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    write_lines(path, lines)
    row["placed"] = index + 1
    return work, None


def includers(header, root="rtl"):
    """Module files of <root> that include the header, by name."""
    name = os.path.basename(header)
    found = []
    for entry in sorted(os.listdir(root)):
        path = os.path.join(root, entry)
        if entry.endswith(".v") and re.search(rf'^\s*`include\s+"{re.escape(name)}"',
                                               "\n".join(read_lines(path)), re.M):
            found.append(os.path.join("rtl", entry))
    return found


def module_files(row, root="rtl"):
    """The row's file, or for a header the module files that include it."""
    if row["file"].endswith(".vh"):
        return includers(row["file"], root)
    return [row["file"]]


def gate_module(work, row):
    """<copy>/gate/<module>_gate.v: the mutated file with its module renamed, so
    that a formal miter can hold the product module and the mutant at once. A
    header row gives every module that includes it, and the mutated header
    beside them."""
    os.makedirs(os.path.join(work, "gate"), exist_ok=True)
    if row["file"].endswith(".vh"):
        shutil.copy(os.path.join(work, row["file"]), os.path.join(work, "gate"))
    for name in module_files(row, os.path.join(work, "rtl")):
        module = os.path.splitext(os.path.basename(name))[0]
        lines = read_lines(os.path.join(work, name))
        lines = [re.sub(rf"^module {module}\b", f"module {module}_gate", line) for line in lines]
        write_lines(os.path.join(work, "gate", f"{module}_gate.v"), lines)


def code(line):
    return re.sub(r"//.*", "", line).strip()


IF_HEADER = re.compile(r"^((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin)?$")
ASSIGNMENT = re.compile(r"(?<![<>=!])=(?!=)")


def selected(row, lines, index):
    """Start, end and replacement text of the statement that holds the row's
    line, with the old and the new text behind the row's select, and for a
    continuous assignment its indent, left side and both right sides."""
    select = f"{SELECT} == {number(row)}"
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    old = code(line)
    new = code(row["new"])

    # Condition of an if
    old_if, new_if = IF_HEADER.match(old), IF_HEADER.match(new)
    if old_if and new_if and old_if.group(1) == new_if.group(1):
        text = f"{old_if.group(1)}(({select}) ? ({new_if.group(2)}) : ({old_if.group(2)})){old_if.group(3) or ''}"
        return index, index, indent + text, None

    # Continuous assignment or net declaration, over one or more lines
    start = index
    while start > 0 and not re.match(r"(assign|wire)\b", code(lines[start])) and \
            index - start < 4 and not code(lines[start - 1]).endswith((";", "begin", "end")):
        start -= 1
    if re.match(r"(assign|wire)\b", code(lines[start])):
        end = index
        while not code(lines[end]).endswith(";"):
            end += 1
            if end - index > 8 or end == len(lines):
                raise ValueError("no end of statement")
        old_text = " ".join(code(text) for text in lines[start:end + 1])
        new_text = " ".join(code(text) if at != index else new
                            for at, text in enumerate(lines[start:end + 1], start))
        parts = []
        for text in (old_text, new_text):
            split = ASSIGNMENT.search(text)
            if not split:
                raise ValueError("no assignment")
            parts.append((text[:split.start()].rstrip(), text[split.end():].strip()[:-1].strip()))
        if parts[0][0] != parts[1][0]:
            raise ValueError("the left side changes")
        head = lines[start][:len(lines[start]) - len(lines[start].lstrip())]
        text = f"{parts[0][0]} = ({select}) ? ({parts[1][1]}) : ({parts[0][1]});"
        return start, end, head + text, (head, parts[0][0], parts[1][1], parts[0][1])

    # One procedural statement
    before = code(lines[index - 1]) if index > 0 else ""
    single = re.compile(r"^[^;]+;$")
    if single.match(old) and single.match(new) and (not before or before.endswith(
            (";", "begin", "end"))):
        return index, index, f"{indent}if ({select}) begin {new} end else begin {old} end", None
    raise ValueError("unknown statement form")


def merged(edits):
    """Rows on the lines of one continuous assignment become one chain of
    selects on its right side, so that each keeps its own choice."""
    groups = {}
    for edit in edits:
        start, end, _, choice, _ = edit
        key = (start, end, choice[:2] + choice[3:]) if choice else id(edit)
        groups.setdefault(key, []).append(edit)
    result = []
    for group in groups.values():
        if len(group) == 1:
            result.append(group[0])
            continue
        start, end, _, (head, left, _, old), _ = group[0]
        chain = "".join(f"({SELECT} == {number(row)}) ? ({choice[2]}) : "
                        for _, _, _, choice, row in group)
        result.append((start, end, f"{head}{left} = {chain}({old});", None, group[0][4]))
    return result


def plant_shared(rows):
    """One copy of rtl/ with every row planted behind its own select, which the
    bench sets with +mutant=<number>. Without it the copy is the product RTL.
    Returns the rows that could not be placed, with the reason."""
    work = os.path.join(ROOT, "shared")
    refused = {}
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    texts = {}
    for name in os.listdir("rtl"):
        path = os.path.join("rtl", name)
        if os.path.isfile(path):
            with open(path, encoding="utf-8") as source:
                texts[path] = source.read()
    selects = set()
    for name, file_rows in by_file.items():
        lines = texts[name].split("\n")
        edits = []
        for row in file_rows:
            index = place(row, lines)
            try:
                if index is None:
                    raise ValueError("line gone")
                edits.append((*selected(row, lines, index), row))
            except ValueError as error:
                refused[row["id"]] = str(error)
        edits = merged(edits)
        edits.sort(key=lambda edit: edit[0], reverse=True)
        for (start, end, text, _, row), below in zip(edits, edits[1:] + [None]):
            if below and below[1] >= start:
                refused[row["id"]] = f"statement shared with {below[4]['id']}"
                continue
            lines[start:end + 1] = [text]
        texts[name] = "\n".join(lines)
        selects.update(module_files(file_rows[0]))

    # The select is declared in every module that holds a planted row, for a
    # header in every module that includes it.
    for name in selects:
        lines = texts[name].split("\n")
        module = next(at for at, line in enumerate(lines) if line.startswith("module "))
        ports = next(at for at in range(module, len(lines)) if lines[at].strip() == ");")
        lines[ports + 1:ports + 1] = [
            f"  integer {SELECT};",
            f"  initial if (!$value$plusargs(\"mutant=%d\", {SELECT})) {SELECT} = 0;"]
        texts[name] = "\n".join(lines)

    # Files are written only when they change, so that Verilator can skip an
    # unchanged bench.
    os.makedirs(os.path.join(work, "rtl"), exist_ok=True)
    for name in set(os.listdir(os.path.join(work, "rtl"))) - {
            os.path.basename(path) for path in texts}:
        os.remove(os.path.join(work, "rtl", name))
    for path, text in texts.items():
        target = os.path.join(work, path)
        if not os.path.exists(target) or read_lines(target) != text.split("\n"):
            with open(target, "w", encoding="utf-8") as source:
                source.write(text)
    for link in ("dv", "syn", "formal"):
        if not os.path.islink(os.path.join(work, link)):
            os.symlink(os.path.relpath(link, work), os.path.join(work, link))
    return work, refused


# BUILD AND RUN
def front_end(row):
    """Verilator's front end on the row's own copy, with the module of its file
    as top, or each module that includes a header. A mutant that it refuses
    does not build."""
    work, gone = plant(row)
    if gone:
        return gone
    names = module_files(row)
    if not names:
        return "does not build (no module includes the header)"
    log = os.path.join(work, "front_end.log")
    rc = 0
    with open(log, "w", encoding="utf-8") as out:
        for name in names:
            module = os.path.splitext(os.path.basename(name))[0]
            rc = subprocess.run(["verilator", "--lint-only", *VERILATE[2:], "--top-module",
                                 module, "-f", rtl_list(row["test"])], cwd=work, stdout=out,
                                stderr=subprocess.STDOUT).returncode
            if rc != 0:
                break
    if rc == 0:
        return None
    with open(log, encoding="utf-8", errors="replace") as text:
        first = re.search(r"^%(Error|Warning)-?(\w*)", text.read(), re.M)
    return f"does not build ({first.group(2) or first.group(1) if first else f'exit {rc}'})"


def verilate(work, bench):
    log = os.path.join(work, f"build_{bench}.log")
    with open(log, "w", encoding="utf-8") as out:
        rc = subprocess.run(["verilator", *VERILATE, "--skip-identical", "-Mdir", "obj_" + bench,
                             *bench_args(bench)],
                            cwd=work, stdout=out, stderr=subprocess.STDOUT).returncode
    return rc == 0, log


def compile_bench(work, bench, jobs, opt):
    obj = os.path.join(work, "obj_" + bench)
    log = os.path.join(work, f"build_{bench}.log")
    with open(log, "a", encoding="utf-8") as out:
        args = bench_args(bench)
        prefix = "V" + args[args.index("--top-module") + 1]
        make = ["make", "-C", obj, "-f", f"{prefix}.mk", f"-j{jobs}", f"OPT_FAST={opt}",
                "OPT_SLOW=-O0", binary_of(bench)]
        if bench == "top" or bench.startswith("top_"):
            make.append(f"--file={os.path.abspath('dv/tb/tb_top.mk')}")
        cache = {"OBJCACHE": "ccache"} if shutil.which("ccache") else {}
        rc = subprocess.run(make, stdout=out, stderr=subprocess.STDOUT,
                            env=dict(os.environ, **cache)).returncode
    return rc == 0, log


def command(bench, test, row, work=SHARED):
    """A row of the shared copy is chosen by its select, and a row with a
    bench of its own runs that bench as it is."""
    binary = os.path.join(work, "obj_" + bench, binary_of(bench))
    select = [f"+mutant={number(row)}"] if row and work == SHARED else []
    name = row["id"] if row else "base"
    if not test.startswith("top"):
        path = vectors(bench)
        return [binary, *SIM_ARGS, *select, *([f"+vectors={path}"] if path else [])]
    case = test.split("/")[1]
    if bench.startswith("top_wide"):
        return [binary, *SIM_ARGS, *select, f"+case={wide_bench_case(case)}",
                f"+stim={CASE_DIR}/wide_{case}/stim.hex",
                f"+out={ROOT}/runs/{name}_{bench}_{case}_tracks.out"]
    if bench != "top":
        return [binary, *SIM_ARGS, *select, f"+case={case}", f"+stim={CASE_DIR}/{case}/stim.hex",
                f"+out={ROOT}/runs/{name}_{bench}_{case}_tracks.out"]
    return [binary, *SIM_ARGS, *select, f"+case={case}", f"+stim={CASE_DIR}/{case}/stim.hex",
            f"+out={ROOT}/runs/{name}_{case}_tracks.out", *stall_seed(case)]


def verdict(log_path, rc, timed_out):
    """(failed, reason) of one run, by the rules of the Makefile's run_bench.
    A wall-clock time-out is returned as None: it decides nothing."""
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    if timed_out:
        return None, "wall-clock time-out"
    first = re.search(r"^(FAIL|.*%(Error|Fatal)).*$", text, re.M)
    if first:
        return True, first.group(0)[:160]
    if rc != 0:
        return True, f"exit {rc}"
    if not re.search(r"^PASS", text, re.M):
        return True, "no verdict"
    return False, "passed"


def run_test(test, row, limit, work=SHARED):
    name = row["id"] if row else "base"
    log = os.path.join(ROOT, "runs", f"{name}_{test.replace('/', '_')}.log")
    start = time.time()
    with open(log, "w", encoding="utf-8") as out:
        try:
            rc = subprocess.run(command(bench_of(test), test, row, work), stdout=out,
                                stderr=subprocess.STDOUT, timeout=limit).returncode
            timed_out = False
        except subprocess.TimeoutExpired:
            rc, timed_out = None, True
    failed, reason = verdict(log, rc, timed_out)
    return failed, reason, log, time.time() - start


def bench_of(test):
    return test.split("/")[0] if test.startswith("top") else test.split("/")[1]


def mutant(row, args, own=None):
    failed, reason, log, seconds = run_test(row["test"], row, args.timeout,
                                            (own or {}).get(row["id"], SHARED))
    if failed is None:
        return "undecided", f"{reason} (see {log})", seconds
    if failed:
        return "killed", f"killed by {row['test']}: {reason}", seconds
    return "survived", f"survived {row['test']} (see {log})", seconds


# PREPARATION
def step(text, start):
    print(f"{text} in {time.time() - start:.0f} s", flush=True)
    return time.time()


def inputs(tests, jobs):
    """Stimulus of every named case and the unit vectors, or the reason they
    failed."""
    cases = sorted({test.split("/")[1] for test in tests
                    if test.startswith("top") and not test.startswith("top_wide")})
    wide = sorted({test.split("/")[1] for test in tests if test.startswith("top_wide")})
    targets = [f"{CASE_DIR}/{case}/gen.ok" for case in cases] + \
        [f"{CASE_DIR}/wide_{case}/gen.ok" for case in wide]
    if targets and subprocess.run(["make", f"-j{jobs}", *targets]).returncode != 0:
        return "stimulus generation"
    # Written once here, because the bench would write its default file from
    # every run at once.
    for bench in sorted({bench_of(test) for test in tests}):
        path = vectors(bench)
        if path and not os.path.exists(path):
            environment = dict(os.environ, **{name: "1" for name in sizes(bench)})
            if subprocess.run([sys.executable, GENERATOR[base_of(bench)], "--out", path],
                              env=environment).returncode != 0:
                return f"{bench} vectors"
    return None


def build_own(row, benches, args):
    """The benches of a constant row from its own copy, planted by the front
    end. Returns None, or the reason and whether the row has left because
    Verilator refuses the mutant."""
    work = os.path.join(ROOT, row["id"])
    for bench in benches:
        made, log = verilate(work, bench)
        if not made:
            with open(log, encoding="utf-8", errors="replace") as text:
                first = re.search(r"^%(Error|Warning)-?(\w*)", text.read(), re.M)
            return f"does not build ({first.group(2) or first.group(1) if first else bench})", True
        made, log = compile_bench(work, bench, args.build_jobs, args.opt)
        if not made:
            return f"own {bench} bench does not compile, see {log}", False
    return None


def prepare(rows, tests, args, own_benches=None):
    """Every row of the table in its own copy through Verilator's front end,
    the shared copy with every row that builds, the benches of the tests, and
    the tests on that copy without a select, which must pass so that a kill
    means something. The stimulus and vectors are written meanwhile. A
    constant row stays out of the shared copy, and the benches named for it
    in own_benches are built from its own copy. Returns the rows that left,
    those that could not be planted and the copies of the constant rows."""
    start = time.time()
    os.makedirs(os.path.join(ROOT, "runs"), exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(1) as side:
        written = side.submit(inputs, tests, max(1, args.jobs // 2))
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            left = {row["id"]: reason for row, reason in zip(rows, pool.map(front_end, rows))
                    if reason}
        start = step(f"front end of {len(rows)} rows, {len(left)} refused", start)

        work, refused = plant_shared([row for row in rows
                                      if row["id"] not in left and not constant(row)])
        for name, reason in refused.items():
            print(f"FAIL mutants/{name} (cannot be planted behind its select: {reason})",
                  flush=True)
        benches = sorted({bench_of(test) for test in tests})
        with concurrent.futures.ThreadPoolExecutor(len(benches)) as pool:
            made = dict(zip(benches, pool.map(lambda bench: verilate(work, bench), benches)))
        for bench in sorted(benches, key=lambda bench: bench != "top"):
            if made[bench][0]:
                made[bench] = compile_bench(work, bench, args.build_jobs, args.opt)
            if not made[bench][0]:
                sys.exit(f"FAIL mutants (shared {bench} bench does not build, see "
                         f"{made[bench][1]})")
        start = step(f"shared build of {', '.join(benches)}", start)

        own = {}
        built = [row for row in rows
                 if row["id"] not in left and (own_benches or {}).get(row["id"])]
        for row in built:
            failed = build_own(row, own_benches[row["id"]], args)
            if failed and failed[1]:
                left[row["id"]] = failed[0]
            elif failed:
                refused[row["id"]] = failed[0]
                print(f"FAIL mutants/{row['id']} ({failed[0]})", flush=True)
            else:
                own[row["id"]] = os.path.join(ROOT, row["id"])
        if built:
            start = step(f"own builds of {len(built)} constant rows", start)
        failed = written.result()
        if failed:
            sys.exit(f"FAIL mutants ({failed})")
        start = step("stimulus and vectors", start)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda test: (test, run_test(test, None, args.timeout)), sorted(tests))
        for test, (failed, reason, log, seconds) in results:
            if failed is not False:
                sys.exit(f"FAIL mutants ({test} fails without a mutant: {reason}, see {log})")
            print(f"unchanged {test} passes ({seconds:.0f} s)", flush=True)
    step("unchanged tests", start)
    return left, refused, own


# RESULT
def expected(row):
    """What the table records for the row: killed, equivalent, waived,
    survived or left."""
    result = row["result"]
    for word in ("killed", "equivalent", "waived", "survived", "left"):
        if result.startswith(word):
            return word
    return "not run"


def try_tests(table, rows, args):
    """Runs other tests of one bench on the selected rows, to find a test that
    kills a survivor or a shorter one that kills a row. The shared bench must
    pass them without a mutant first."""
    bench = bench_of(args.tries[0])
    if any(bench_of(test) != bench for test in args.tries):
        sys.exit("FAIL mutants (--try takes tests of one bench)")
    own_benches = {row["id"]: [bench] for row in rows if constant(row)}
    left, refused, own = prepare(table, set(args.tries), args, own_benches)
    live = [row for row in rows if row["id"] not in left and row["id"] not in refused]
    jobs = [(row, test) for row in live for test in args.tries]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for (row, test), (failed, reason, log, seconds) in zip(jobs, pool.map(
                lambda job: run_test(job[1], job[0], args.timeout,
                                     own.get(job[0]["id"], SHARED)), jobs)):
            outcome = {True: "killed", False: "survived", None: "undecided"}[failed]
            print(f"{row['id']} {test}: {outcome} ({reason}, {seconds:.0f} s)", flush=True)


def record(outcomes):
    """Writes each outcome into the table. A survivor keeps a recorded proof
    or waiver, and a killed row keeps only the test and the first error."""
    with open(TABLE, encoding="utf-8") as table:
        lines = table.read().split("\n")
    for index, line in enumerate(lines):
        match = re.match(r"(\s+)(M\d+),", line)
        if not match or match.group(2) not in outcomes:
            continue
        fields = next(csv.reader([line.strip()]))
        outcome, detail = outcomes[match.group(2)]
        if outcome == "survived" and expected(dict(result=fields[9])) in ("equivalent", "waived"):
            continue
        if outcome == "killed":
            fields[9] = detail.split(":")[0]
        elif outcome == "survived":
            fields[9] = "survived"
        else:
            fields[9] = f"{outcome}: {re.sub(r' [(]see .*', '', detail)}"
        text = io.StringIO()
        csv.writer(text, lineterminator="").writerow(fields)
        lines[index] = match.group(1) + text.getvalue()
    with open(TABLE, "w", encoding="utf-8") as table:
        table.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description="Runs the deliberate test bugs of the table.")
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("--jobs", type=int, default=3, help="test runs at once")
    parser.add_argument("--build-jobs", type=int, default=3, help="make jobs of a shared build")
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the evaluation code")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test run")
    parser.add_argument("--results", default=f"{ROOT}/results.csv")
    parser.add_argument("--known-fail", nargs="*", default=[], metavar="CHECK",
                        help="checks (mutants/<id>) that print KNOWN-FAIL instead of FAIL")
    parser.add_argument("--plant-only", action="store_true",
                        help="only write <copies>/<id>/rtl/ with the mutant planted")
    parser.add_argument("--copies", default=ROOT, help="directory of the copies of --plant-only")
    parser.add_argument("--try", dest="tries", nargs="+", metavar="TEST",
                        help="run these tests of one bench on each selected row, without a verdict")
    parser.add_argument("--record", action="store_true",
                        help="write the outcomes into the table's result column")
    args = parser.parse_args()

    table = read_table()
    rows = [row for row in table if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("FAIL mutants (no row selected)")
    if args.plant_only:
        for row in rows:
            work, gone = plant(row, args.copies)
            if gone:
                sys.exit(f"{row['id']}: {gone}")
            gate_module(work, row)
            print(f"{row['id']}: planted in {row['file']} line {row['placed']}")
        return
    if args.tries:
        try_tests(table, rows, args)
        return
    start = time.time()
    own_benches = {row["id"]: [bench_of(row["test"])] for row in rows if constant(row)}
    left, refused, own = prepare(table, {row["test"] for row in rows}, args, own_benches)
    live = [row for row in rows if row["id"] not in left and row["id"] not in refused]

    failures = 0
    outcomes = {}
    with open(args.results, "w", encoding="utf-8", newline="") as results, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        writer = csv.writer(results, lineterminator="\n")
        writer.writerow(["id", "test", "line", "outcome", "detail", "seconds"])
        runs = [pool.submit(lambda row: (row, *mutant(row, args, own)), row) for row in live]
        done = [(row, "left", left[row["id"]], 0.0) for row in rows if row["id"] in left]
        finished = (run.result() for run in concurrent.futures.as_completed(runs))
        for row, outcome, detail, seconds in itertools.chain(done, finished):
            writer.writerow([row["id"], row["test"], row.get("placed", ""), outcome, detail,
                             f"{seconds:.0f}"])
            results.flush()
            recorded = expected(row)
            agrees = outcome == recorded or (outcome == "survived"
                                             and recorded in ("equivalent", "waived"))
            good = agrees and outcome in ("killed", "left") or \
                outcome == "survived" and recorded in ("equivalent", "waived")
            outcomes[row["id"]] = (outcome, detail)
            status = "PASS" if good else "FAIL"
            if not good and f"mutants/{row['id']}" in args.known_fail:
                status = "KNOWN-FAIL"
            failures += status == "FAIL"
            note = "" if agrees else f"; table says: {row['result']}"
            print(f"{status} mutants/{row['id']} ({detail}, {seconds:.0f} s{note})", flush=True)
    failures += len(refused)
    print(f"mutants: {len(rows)} rows in {time.time() - start:.0f} s, {failures} failed",
          flush=True)
    if args.record:
        record(outcomes)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
