#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/table.rst"
ROOT = "build/mutants"
CASE_DIR = "build/tb/cases"
KF_VECTORS = f"{ROOT}/kf_vectors.txt"

# Every bench is built without module inlining and without the DFG pass, so
# that a mutant changes only the C++ of its own module and ccache compiles
# nothing else. DFG numbers its temporaries across the whole design, and the
# false loops it removes from the layer sums only cost speed (UNOPTFLAT).
VERILATE = ["--main", "--exe", "--timing", "--assert", "--x-assign", "unique", "--x-initial",
            "unique", "-Irtl", "syn/lint.vlt", "-fno-inline", "-fno-dfg", "-Wno-UNOPTFLAT"]
SIM_ARGS = ["+verilator+rand+reset+2", "+verilator+seed+1"]
BENCH = {
    "top": ["-Idv/tb", "--top-module", "tb_top", "-o", "Vtb_top", "-f", "dv/tb/tb_top.f"],
    "kf": ["-Idv/unit/kf", "--top-module", "tb_kf", "-o", "Vtb_kf", "-f", "dv/unit/kf/kf.f"],
    "ht": ["-Idv/unit/ht", "--top-module", "tb_ht", "-o", "Vtb_ht", "-f", "dv/unit/ht/ht.f"],
}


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


# BUILD AND RUN
def tree(name, rows):
    """build/mutants/<name>/ holds a copy of rtl/ with the mutant applied, so
    the generated C++ names the same source paths as the unchanged build."""
    work = os.path.join(ROOT, name)
    shutil.rmtree(os.path.join(work, "rtl"), ignore_errors=True)
    os.makedirs(work, exist_ok=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    for link in ("dv", "syn"):
        path = os.path.join(work, link)
        if not os.path.islink(path):
            os.symlink(os.path.join("..", "..", "..", link), path)
    for row in rows:
        path = os.path.join(work, row["file"])
        with open(path, encoding="utf-8") as source:
            lines = source.read().split("\n")
        index = place(row, lines)
        if index is None:
            return work, f"line gone: {row['old']} not found once near line {row['line']}"
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w", encoding="utf-8") as source:
            source.write("\n".join(lines))
        row["placed"] = index + 1
    return work, None


def build(work, bench, jobs, opt):
    obj = os.path.join(work, "obj_" + bench)
    log = os.path.join(work, f"build_{bench}.log")
    with open(log, "w", encoding="utf-8") as out:
        rc = subprocess.run(["verilator", *VERILATE, "-Mdir", "obj_" + bench, *BENCH[bench]],
                            cwd=work, stdout=out, stderr=subprocess.STDOUT).returncode
        if rc == 0:
            out.flush()
            make = ["make", "-C", obj, "-f", f"Vtb_{bench}.mk", f"-j{jobs}", f"OPT_FAST={opt}",
                    "OPT_SLOW=-O0", f"Vtb_{bench}"]
            rc = subprocess.run(make, stdout=out, stderr=subprocess.STDOUT,
                                env=dict(os.environ, OBJCACHE="ccache")).returncode
    return rc == 0, log


def command(work, bench, test):
    binary = os.path.join(work, "obj_" + bench, "Vtb_" + bench)
    if bench == "kf":
        return [binary, *SIM_ARGS, f"+vectors={KF_VECTORS}"]
    if bench == "ht":
        return [binary, *SIM_ARGS]
    case = test.split("/")[1]
    return [binary, *SIM_ARGS, f"+case={case}", f"+stim={CASE_DIR}/{case}/stim.hex",
            f"+out={work}/{case}_tracks.out"]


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


def run_test(work, bench, test, limit):
    log = os.path.join(work, "run_" + test.replace("/", "_") + ".log")
    start = time.time()
    with open(log, "w", encoding="utf-8") as out:
        try:
            rc = subprocess.run(command(work, bench, test), stdout=out, stderr=subprocess.STDOUT,
                                timeout=limit).returncode
            timed_out = False
        except subprocess.TimeoutExpired:
            rc, timed_out = None, True
    failed, reason = verdict(log, rc, timed_out)
    return failed, reason, log, time.time() - start


def bench_of(test):
    return "top" if test.startswith("top/") else test.split("/")[1]


def mutant(row, args):
    start = time.time()
    work, gone = tree(row["id"], [row])
    if gone:
        return row, "left", gone, time.time() - start
    ok, log = build(work, bench_of(row["test"]), args.build_jobs, args.opt)
    if not ok:
        return row, "left", f"does not build (see {log})", time.time() - start
    failed, reason, log, _ = run_test(work, bench_of(row["test"]), row["test"], args.timeout)
    if failed is None:
        return row, "undecided", f"{reason} (see {log})", time.time() - start
    if failed:
        return row, "killed", f"killed by {row['test']}: {reason}", time.time() - start
    return row, "survived", f"survived {row['test']} (see {log})", time.time() - start


# PREPARATION
def prepare(rows, args):
    """Stimulus of every named case, kf vectors, and an unchanged build of each
    bench whose named tests must pass, so that a kill means something."""
    cases = sorted({row["test"] for row in rows if row["test"].startswith("top/")})
    targets = [f"{CASE_DIR}/{test.split('/')[1]}/gen.ok" for test in cases]
    if targets and subprocess.run(["make", f"-j{args.jobs}", *targets]).returncode != 0:
        sys.exit("FAIL mutants (stimulus generation)")
    if any(bench_of(row["test"]) == "kf" for row in rows) and not os.path.exists(KF_VECTORS):
        if subprocess.run([sys.executable, "dv/unit/kf/gen_vectors.py", "--out",
                           KF_VECTORS]).returncode != 0:
            sys.exit("FAIL mutants (kf vectors)")
    benches = sorted({bench_of(row["test"]) for row in rows})
    tests = sorted({row["test"] for row in rows})
    print(f"unchanged builds of {', '.join(benches)}", flush=True)
    work = tree("base", [])[0]
    with concurrent.futures.ThreadPoolExecutor(len(benches)) as pool:
        built = dict(zip(benches, pool.map(
            lambda bench: build(work, bench, args.base_jobs, args.opt), benches)))
    for bench, (ok, log) in built.items():
        if not ok:
            sys.exit(f"FAIL mutants (unchanged {bench} bench does not build, see {log})")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda test: (test, run_test(f"{ROOT}/base", bench_of(test), test,
                                                        args.timeout)), tests)
        for test, (failed, reason, log, seconds) in results:
            if failed is not False:
                sys.exit(f"FAIL mutants ({test} fails without a mutant: {reason}, see {log})")
            print(f"PASS {test} unchanged ({seconds:.0f} s)", flush=True)


# RESULT
def expected(row):
    """What the table records for the row: killed, equivalent, waived,
    survived or left."""
    result = row["result"]
    for word in ("killed", "equivalent", "waived", "survived", "left"):
        if result.startswith(word):
            return word
    return "not run"


def try_tests(rows, args):
    """Runs other tests of one bench on the selected rows, to find a test that
    kills a survivor. The unchanged bench must pass them first."""
    bench = bench_of(args.tries[0])
    if any(bench_of(test) != bench for test in args.tries):
        sys.exit("FAIL mutants (--try takes tests of one bench)")
    trial = [dict(row, test=test) for row in rows[:1] for test in args.tries]
    prepare(trial, args)
    for row in rows:
        work, gone = tree(row["id"], [row])
        if gone:
            sys.exit(f"{row['id']}: {gone}")
        ok, log = build(work, bench, args.build_jobs, args.opt)
        if not ok:
            sys.exit(f"{row['id']}: does not build (see {log})")
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            for test, (failed, reason, log, seconds) in zip(args.tries, pool.map(
                    lambda test: run_test(work, bench, test, args.timeout), args.tries)):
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
    parser.add_argument("--jobs", type=int, default=3, help="mutants at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="make jobs per mutant")
    parser.add_argument("--base-jobs", type=int, default=3, help="make jobs per unchanged bench")
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the evaluation code")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test run")
    parser.add_argument("--results", default=f"{ROOT}/results.csv")
    parser.add_argument("--plant-only", action="store_true",
                        help="only write build/mutants/<id>/rtl/ with the mutant planted")
    parser.add_argument("--try", dest="tries", nargs="+", metavar="TEST",
                        help="run these tests of one bench on each selected row, without a verdict")
    parser.add_argument("--record", action="store_true",
                        help="write the outcomes into the table's result column")
    args = parser.parse_args()

    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("FAIL mutants (no row selected)")
    if args.plant_only:
        for row in rows:
            gone = tree(row["id"], [row])[1]
            if gone:
                sys.exit(f"{row['id']}: {gone}")
            print(f"{row['id']}: planted in {row['file']} line {row['placed']}")
        return
    if args.tries:
        try_tests(rows, args)
        return
    start = time.time()
    prepare(rows, args)
    print(f"prepared in {time.time() - start:.0f} s", flush=True)

    failures = 0
    outcomes = {}
    with open(args.results, "w", encoding="utf-8", newline="") as results, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        writer = csv.writer(results, lineterminator="\n")
        writer.writerow(["id", "test", "line", "outcome", "detail", "seconds"])
        for row, outcome, detail, seconds in pool.map(lambda row: mutant(row, args), rows):
            writer.writerow([row["id"], row["test"], row.get("placed", ""), outcome, detail,
                             f"{seconds:.0f}"])
            results.flush()
            recorded = expected(row)
            agrees = outcome == recorded or (outcome == "survived"
                                             and recorded in ("equivalent", "waived"))
            good = agrees and outcome in ("killed", "left") or \
                outcome == "survived" and recorded in ("equivalent", "waived")
            failures += not good
            outcomes[row["id"]] = (outcome, detail)
            status = "PASS" if good else "FAIL"
            note = "" if agrees else f"; table says: {row['result']}"
            print(f"{status} mutants/{row['id']} ({detail}, {seconds:.0f} s{note})", flush=True)
    print(f"mutants: {len(rows)} rows in {time.time() - start:.0f} s, {failures} not as required",
          flush=True)
    if args.record:
        record(outcomes)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
