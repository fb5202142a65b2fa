#!/usr/bin/env python3
import csv
import glob
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile

# shuf reads its random bytes from SHA-256 of SEED, so a draw repeats exactly
# for the same files. A later draw takes a new SEED and FIRST_ID, and its rows
# go below the earlier ones.
SEED = "martigny-tf mutants draw 1"
FIRST_ID = 1
PER_CLASS = 15  # control lines, and as many datapath lines
FILES = "rtl/mtf_*.v"
BUILD = None
ELABORATED = False
TABLE = "dv/mutants/table.rst"

# LATER DRAWS
# "draw.py SEED FIRST_ID PER_CLASS GLOB" draws the rows of units added later
# from their own files only. "draw.py SEED FIRST_ID PER_CLASS GLOB MACRO"
# draws only from the lines that the builds defining MACRO compile and the
# same builds without it do not. With --elaborated first, the draw also takes
# the lines that slang elaborates only in the builds defining MACRO, such as
# generate branches chosen by its parameters, and leaves out every line that
# an earlier row of the table holds. "--class control" or "--class data"
# draws PER_CLASS lines of that class only, for a build whose earlier draws
# left one class short.
ARGS = sys.argv[1:]
CLASSES = ("control", "data")
USAGE = "usage: draw.py [[--elaborated] [--class CLASS] SEED FIRST_ID PER_CLASS GLOB [MACRO]]"
while ARGS[:1] in (["--elaborated"], ["--class"]):
    if ARGS[0] == "--elaborated":
        ELABORATED = True
        ARGS = ARGS[1:]
    elif len(ARGS) > 1 and ARGS[1] in ("control", "data"):
        CLASSES = (ARGS[1],)
        ARGS = ARGS[2:]
    else:
        sys.exit(USAGE)
if len(ARGS) in (4, 5):
    SEED, FIRST_ID, PER_CLASS, FILES = ARGS[0], int(ARGS[1]), int(ARGS[2]), ARGS[3]
    BUILD = ARGS[4] if len(ARGS) == 5 else None
elif ARGS or ELABORATED or len(CLASSES) == 1:
    sys.exit(USAGE)
if ELABORATED and not BUILD:
    sys.exit("--elaborated needs a MACRO")

UNIT = [("mtf_crc16_64", "link_rx"), ("mtf_link_", "link_rx"), ("mtf_ht", "ht"),
        ("mtf_kf", "kf"), ("mtf_rz_", "rz_filter"), ("mtf_stub_collect", "stub_collect"),
        ("mtf_track_sel", "track_sel"), ("mtf_regs", "regs"), ("mtf_stub_fmt", "stub_fmt"),
        ("mtf_stub_buf", "stub_buf"), ("mtf_out", "out"), ("mtf_z0_hist", "z0_hist"),
        ("mtf_defs", "defs")]
TEST = {"kf": "unit/kf", "ht": "unit/ht", "link_rx": "top/lane_id_mismatch",
        "stub_fmt": "top/geo_banks", "stub_buf": "top/full_rate",
        "stub_collect": "top/multi_muon", "rz_filter": "top/multi_muon",
        "track_sel": "top/equal_qpt_pair", "out": "top/record_fifo_stall", "regs": "top/apb_regs",
        "z0_hist": "unit/z0_hist"}
WIDE_TEST = {"ht": "unit/ht_wide", "kf": "unit/kf_wide", "regs": "unit/regs_wide",
             "stub_fmt": "unit/stub_fmt_wide", "defs": "top_wide/single_muon"}
CONTROL = re.compile(r"state|valid|ready|count|cnt|ptr|pointer|addr|busy|done|start|first|last"
                     r"|full|empty|req|ack|grant|pend|enable|_en$|^en_|^we$|^re$|stall|lock|phase"
                     r"|round|slot|pop|push|release|miss|level|wait|launch|open|close|sel|step"
                     r"|timer|head|tail|fill|active|free|avail|(^|_)(rd|wr)(_reg|_next|_en)?$")
SKIP = re.compile(r"(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam"
                  r"|parameter|function|endfunction|task|endtask|always|initial|generate|endgenerate|for"
                  r"|begin|end|endcase|default\s*:\s*begin|`)\b")
TOKEN = re.compile(r"(\d+)'([sS]?[bBdDhHoO])([0-9a-fA-F_xzXZ?]+)|\$?[A-Za-z_]\w*|\d+"
                   r"|&&|\|\||===|!==|==|!=|<<<|>>>|<<|>>|<=|>=|[-+<>&|?()\[\]{}]|\S")
LVALUE = r"(\{[^}]*\}|[A-Za-z_]\w*(\s*\[[^\]]*\])*)"
SWAP = {"&&": "||", "||": "&&", "==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=",
        ">=": ">", "+": "-", "-": "+"}
OPERAND_END = re.compile(r"[\w)\]}']")


def unit_of(name):
    return next(unit for prefix, unit in UNIT if name.startswith(prefix))


def shuffle(items, label):
    """Order items with shuf, reading its random bytes from SEED and label."""
    stream = b"".join(hashlib.sha256(f"{SEED}/{label}/{n}".encode()).digest() for n in range(8192))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        out = subprocess.run(["shuf", f"--random-source={source.name}"], check=True, text=True,
                             input="".join(f"{item}\n" for item in items), capture_output=True)
    return out.stdout.split("\n")[:-1]


def masked(text, start, end):
    """Spans of start..end that are selects or replication counts."""
    spans = []
    pos = start
    while pos < end:
        last = closing(text, pos) if text[pos] in "[(" else None
        if last and (text[pos] == "[" or text[last:].lstrip().startswith("{")):
            spans.append((pos, last))
            pos = last
        else:
            pos += 1
    for match in re.finditer(r"\{(?=([^{},]*)\{)", text[start:end]):
        spans.append((start + match.start(1), start + match.end(1)))
    return spans


def operand_end(text, pos):
    """End of a simple operand starting at pos (after blanks), or None."""
    match = re.match(r"\s*[~!]?\s*", text[pos:])
    pos += match.end()
    match = re.match(r"[A-Za-z_]\w*|\d+'[sS]?[bBdDhHoO][0-9a-fA-F_]+|\d+", text[pos:])
    if match:
        pos += match.end()
        while pos < len(text) and text[pos] == "[":
            pos = closing(text, pos)
            if pos is None:
                return None
        return pos
    if pos < len(text) and text[pos] in "({":
        return closing(text, pos)
    return None


def closing(text, pos):
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for index in range(pos, len(text)):
        if text[index] in pairs:
            depth += 1
        elif text[index] in pairs.values():
            depth -= 1
            if depth == 0:
                return index + 1
    return None


# FIXED OPERATORS
# Swap && and ||, == and !=, < and <=, > and >=, binary + and -. Invert an if
# or ?: condition. Add one to a constant (a named constant N becomes
# (N + 1'b1) to keep its width). Swap 1'b1 and 1'b0. Drop the right term of a
# binary & or |. Add one to a shift amount. Nothing inside a select or a
# replication count is changed, because a change there mostly alters a width
# or leaves the range, so it does not build.
def mutations(code, start, end, kind):
    """Every (operator, new code) of one region of a line."""
    spans = masked(code, start, end)
    inside = lambda pos: any(first <= pos < last for first, last in spans)
    found = []
    tokens = [(m.start(), m.group(), m) for m in TOKEN.finditer(code, start, end)]
    for index, (pos, token, match) in enumerate(tokens):
        if inside(pos):
            continue
        before = code[start:pos].rstrip()
        after = tokens[index + 1][1] if index + 1 < len(tokens) else ""
        binary = bool(before) and OPERAND_END.match(before[-1]) is not None
        cut = lambda new, length=len(token): code[:pos] + new + code[pos + length:]
        if token in ("&&", "||", "==", "!=", "<", "<=", ">", ">="):
            found.append(("swap " + token, cut(SWAP[token])))
        elif token in "+-" and binary and after != ":":
            found.append(("swap " + token, cut(SWAP[token])))
        elif token in "&|" and binary and after not in "&|":
            last = operand_end(code, pos + 1)
            if last is not None and last <= end:
                found.append(("drop term of " + token, code[:start] + before + code[last:]))
        elif token in ("<<", ">>", "<<<", ">>>"):
            last = operand_end(code, pos + len(token))
            if last is not None and last <= end:
                amount = code[pos + len(token):last].strip()
                new = str(int(amount) + 1) if amount.isdigit() else f"({amount} + 1)"
                shifted = code[:pos + len(token)] + " " + new + code[last:]
                found.append(("shift amount + 1", shifted))
        elif match.group(1) and match.group(2)[-1] in "dD" and match.group(3).isdigit():
            value, width = int(match.group(3)), int(match.group(1))
            if value + 1 < 2**width:
                found.append(("constant + 1", cut(f"{width}'{match.group(2)}{value + 1}")))
        elif token in ("1'b0", "1'b1"):
            found.append(("swap " + token, cut("1'b1" if token == "1'b0" else "1'b0")))
        elif token.isdigit() and not code[pos + len(token):].startswith("'"):
            found.append(("constant + 1", cut(str(int(token) + 1))))
        elif re.fullmatch(r"[A-Z][A-Z0-9_]*", token) and after not in "[({" \
                and code[pos - 1] not in "`'.":
            found.append(("constant + 1", cut(f"({token} + 1'b1)")))
    if kind == "cond":
        found.append(("invert condition", code[:start] + "!(" + code[start:end] + ")" + code[end:]))
    elif kind in ("assign", "port"):
        depth = 0
        for pos in range(start, end):
            depth += code[pos] in "([{"
            depth -= code[pos] in ")]}"
            if depth == 0 and code[pos] == "?" and code[start:pos].strip():
                lead = start + len(code[start:pos]) - len(code[start:pos].lstrip())
                found.append(("invert condition",
                              code[:lead] + "!(" + code[lead:pos].rstrip() + ") " + code[pos:]))
                break
    unique = {}
    for operator, new in found:
        unique.setdefault(new, operator)
    return [(operator, new) for new, operator in unique.items()]


# Only logic lines are drawn: assignments, conditions, case selectors and
# labels, and port connections. Declarations, parameter overrides, loop
# headers and conditions on constants or in generate blocks are left out. A
# draw limited to a build also takes a localparam with a value, because
# nearly every line that only such a build compiles is one.
def regions(code, lhs, continuing):
    """Regions of a code line as (start, end, kind) and the statement's target."""
    body = re.match(r"\s*(end\s+)?(else\s*)?", code).end()
    rest = code[body:]
    if re.match(r"if\s*\(", rest):
        open_at = code.index("(", body)
        close_at = closing(code, open_at)
        if close_at is None or not re.search(r"[a-z]", code[open_at:close_at]) \
                or re.match(r"\s*begin\s*:", code[close_at:]):
            return None, lhs
        return [(open_at + 1, close_at - 1, "cond")], lhs
    if re.match(r"case[zx]?\s*\(", rest):
        open_at = code.index("(", body)
        return [(open_at + 1, closing(code, open_at) - 1, "select")], lhs
    port = re.match(r"\s*\.(\w+)\s*\(", code)
    if port:
        if port.group(1).isupper() or closing(code, port.end() - 1) is None:
            return None, lhs
        return [(port.end(), closing(code, port.end() - 1) - 1, "port")], port.group(1)
    if continuing:
        return [(body, len(code), "continue")], lhs
    constant = re.match(r"\s*localparam\b[^=]*?(\w+)\s*=(?!=)", code)
    if constant and BUILD:
        return [(constant.end(), len(code), "assign")], constant.group(1)
    if SKIP.match(rest) and not re.match(r"wire\b.*[^=!<>]=[^=]", rest):
        return None, lhs
    found = []
    colon = label_end(code, body)
    if colon is not None:
        found.append((body, colon, "label"))
        body = colon + 1
    assign = re.compile(r"\s*(assign\s+|wire\s+(signed\s+)?(\[[^\]]*\]\s*)?)?" + LVALUE
                        + r"\s*(<=|=)(?!=)").match(code, body)
    if assign:
        lhs = assign.group(4)
        found.append((assign.end(), len(code), "assign"))
    return found, lhs


def label_end(code, body):
    """Position of the colon that ends a case label, or None."""
    if not re.match(r"\s*[\w']", code[body:]):
        return None
    depth = 0
    for pos in range(body, len(code)):
        depth += code[pos] in "([{"
        depth -= code[pos] in ")]}"
        if code[pos] in "?=<>":
            return None
        if depth == 0 and code[pos] == ":":
            return pos
    return None


# BUILD-ONLY LINES
# A line belongs to the build when a file list that defines the macro keeps
# it and the same list without the macro drops it, for every file list of
# rtl/ that defines it (default and small size).
def kept_lines(text, defined):
    """Numbers of the lines that the preprocessor keeps with these macros."""
    kept = set()
    stack = []  # [taking, taken before] per open `ifdef
    for number, line in enumerate(text.split("\n"), 1):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", line)
        if not directive:
            if all(taking for taking, _ in stack):
                kept.add(number)
            continue
        word, name = directive.groups()
        if word in ("ifdef", "ifndef"):
            taking = (name in defined) == (word == "ifdef")
            stack.append([taking, taking])
        elif word == "elsif":
            stack[-1][0] = not stack[-1][1] and name in defined
            stack[-1][1] |= stack[-1][0]
        elif word == "else":
            stack[-1][0] = not stack[-1][1]
            stack[-1][1] = True
        else:
            stack.pop()
    if stack:
        sys.exit("unbalanced `ifdef")
    return kept


def defines(path):
    """Macros that a file list defines, through the lists it reads with -f."""
    found = set()
    with open(path, encoding="utf-8") as listing:
        for word in listing.read().split():
            if word.startswith("+define+"):
                found.update(name.split("=")[0] for name in word.split("+")[2:] if name)
            elif word.endswith(".f") and word != path:
                found |= defines(word)
    return found


def build_only(path, macro):
    with open(path, encoding="utf-8") as source:
        text = source.read()
    variants = [names for names in map(defines, sorted(glob.glob("rtl/*.f"))) if macro in names]
    if not variants:
        sys.exit(f"no file list of rtl/ defines {macro}")
    lines = set()
    for names in variants:
        lines |= kept_lines(text, names) - kept_lines(text, names - {macro})
    return lines


# ELABORATED LINES
# slang elaborates each file list with its top, and its AST in JSON gives the
# source range of every elaborated symbol, statement and expression. A cached
# instance body is written once and then named by address, which is enough
# for a set of lines. A generate branch that is not taken is left out of the
# AST, and one marked uninstantiated is dropped here.
def elaborated(listing):
    """(file, line) pairs that slang elaborates for a file list."""
    with open(listing, encoding="utf-8") as text:
        top = re.search(r"^//\s*top:\s*(\w+)\s*$", text.read(), re.M)
    if not top:
        sys.exit(f"{listing} names no top")
    with tempfile.TemporaryDirectory() as work:
        dump = os.path.join(work, "ast.json")
        run = subprocess.run(["slang", "-q", "-f", listing, "--top", top.group(1),
                              "--ast-json", dump, "--ast-json-source-info"],
                             capture_output=True, text=True)
        if run.returncode != 0 or not os.path.exists(dump):
            sys.exit(f"slang does not elaborate {listing}:\n{run.stdout}{run.stderr}")
        with open(dump, encoding="utf-8") as source:
            return json.load(source, object_hook=node_lines)


class Lines(set):
    pass


def node_lines(node):
    """The lines of one JSON node and of the nodes below it, merged into the
    largest set below so that each line is copied few times."""
    if node.get("isUninstantiated") is True:
        return Lines()
    below = []
    for value in node.values():
        if isinstance(value, Lines):
            below.append(value)
        elif isinstance(value, list):
            below += [item for item in value if isinstance(item, Lines)]
    lines = max(below, key=len) if below else Lines()
    for other in below:
        if other is not lines:
            lines |= other
    if "source_line" in node:
        lines.add((node["source_file"], node["source_line"]))
    if "source_line_start" in node and node["source_file_start"] == node["source_file_end"]:
        lines.update((node["source_file_start"], number)
                     for number in range(node["source_line_start"], node["source_line_end"] + 1))
    return lines


def top_lists(macro):
    """Pairs of file lists of rtl/ that define the macro and the list with the
    same top and the same macros but that one."""
    lists = {}
    for path in sorted(glob.glob("rtl/*.f")):
        with open(path, encoding="utf-8") as text:
            top = re.search(r"^//\s*top:\s*(.*?)\s*$", text.read(), re.M)
        lists[path] = (top.group(1) if top else "", frozenset(defines(path)))
    pairs = []
    for path, (top, names) in lists.items():
        if macro in names:
            base = [other for other, key in lists.items() if key == (top, names - {macro})]
            if not base:
                sys.exit(f"no file list of rtl/ is {path} without {macro}")
            pairs.append((path, base[0]))
    if not pairs:
        sys.exit(f"no file list of rtl/ defines {macro}")
    return pairs


def elaborated_only(macro):
    """(file, line) pairs that a build with the macro elaborates and the same
    build without it does not."""
    found = set()
    for listing, base in top_lists(macro):
        lines = elaborated(listing) - elaborated(base)
        print(f"{listing}: {len(lines)} lines that {base} does not elaborate", file=sys.stderr)
        found |= lines
    return found


def earlier_rows():
    """(file, old text without blanks) of every row of the table before
    FIRST_ID."""
    held = set()
    with open(TABLE, encoding="utf-8") as table:
        for line in table:
            match = re.match(r"\s*M(\d+),", line)
            if match and int(match.group(1)) < FIRST_ID:
                row = next(csv.reader([line.strip()]))
                held.add((row[2], re.sub(r"\s", "", row[6].strip("`"))))
    return held


def candidates(path):
    with open(path, encoding="utf-8") as source:
        text = source.read()
    lhs = ""
    continuing = False
    skipping = False
    for number, line in enumerate(text.split("\n"), 1):
        code = line.split("//")[0].rstrip()
        if not code.strip():
            continue
        spans, lhs = (None, lhs) if continuing and skipping else regions(code, lhs, continuing)
        continuing = re.search(r"[-+*/&|^~!?:(,{=<>]$", code) is not None
        skipping = spans is None
        spans = spans or []
        target = re.sub(r"[\[{].*", "", lhs).strip().lower()
        found = []
        control = CONTROL.search(target) is not None
        for start, end, kind in spans:
            found += mutations(code, start, end, kind)
            control |= kind in ("cond", "select", "label")
            control |= re.search(r"==|!=|<|>", re.sub(r"<<|>>", "", code[start:end])) is not None
        found = [(operator, new + line[len(code):]) for operator, new in found]
        if found:
            yield number, line, found, "control" if control else "data"


def main():
    files = sorted(glob.glob(FILES))
    files = [f for f in files if not re.search(r"mtf_(ram_|reset_sync|top\.v)", f)]
    pool = {"control": {}, "data": {}}
    elaborated_lines = elaborated_only(BUILD) if ELABORATED else set()
    held = earlier_rows() if ELABORATED else set()
    for path in files:
        only = build_only(path, BUILD) if BUILD else None
        for number, line, found, cls in candidates(path):
            if (path, re.sub(r"\s", "", line)) in held:
                continue
            if only is None or number in only or (path, number) in elaborated_lines:
                pool[cls][f"{path}:{number}"] = (line, found)
    # Each class takes its first lines in shuf order, at most one from a file,
    # so the rows spread across the units.
    rows = []
    for cls in CLASSES:
        taken = set()
        for key in shuffle(sorted(pool[cls]), cls):
            path = key.split(":")[0]
            if path in taken:
                continue
            taken.add(path)
            line, found = pool[cls][key]
            choice = int(shuffle([str(i) for i in range(len(found))], key)[0])
            rows.append((path, int(key.split(":")[1]), cls, line, found[choice]))
            if len(taken) == PER_CLASS:
                break
        if len(taken) < PER_CLASS:
            sys.exit(f"only {len(taken)} {cls} lines could be drawn")
    print(f"seed '{SEED}', drawn from "
          f"{len(pool['control'])} control and {len(pool['data'])} data lines", file=sys.stderr)
    writer = csv.writer(sys.stdout, lineterminator="\n")
    for number, row in enumerate(sorted(rows), FIRST_ID):
        path, line_number, cls, line, (operator, new) = row
        unit = unit_of(path.split("/")[-1])
        result = "not run: no run yet"
        writer.writerow([f"M{number:02d}", unit, path, line_number, cls, operator,
                         f"``{line.strip()}``", f"``{new.strip()}``",
                         WIDE_TEST[unit] if BUILD == "MTF_WIDE" else TEST[unit], result])


if __name__ == "__main__":
    main()
