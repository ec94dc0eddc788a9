#!/usr/bin/env python3
# ============================================================================
# draw.py : draws mutant lines and faults for units
# ============================================================================
"""Usage: draw.py [--list] [--wires] UNIT...
       draw.py --files FILE... [--control N] [--datapath N] [--wires]
               [--match REGEX] UNIT

Appends the rows of each named unit to dv/mutants/mutants.tsv. Nothing is
applied to the design. A unit that already has rows gets none added.
--list prints the candidate lines of the units and their class instead.

With --files, rows are drawn for logic that a unit gained after its first
draw: N control and N datapath lines from the named files only, each file
of the unit's list, with a seed of its own. Lines that already have a row
are not drawn again.

--wires adds wire declarations with an initializer to the candidates and
stops a line holding only generate from hiding the statement after it.
Draws made without it keep the candidates and the rows they gave before.
--match keeps only the lines of statements whose first line matches REGEX."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "maybole-atcm-mutants"

# ----------------------------------------------------------------------------
# Shares: (control lines, datapath lines) per unit
# ----------------------------------------------------------------------------
# The units of release 1.0 share 15 and 15. ECG gating came later and takes
# three of each, more than the two or three rows its size would give.
SHARES = {
    "ing": (2, 1),
    "log": (1, 1),
    "red": (1, 1),
    "ang": (1, 2),
    "zrf": (1, 1),
    "fit": (1, 2),
    "mod": (1, 1),
    "lim": (1, 2),
    "chk": (2, 2),
    "glk": (2, 1),
    "reg": (2, 1),
    "ecg": (3, 3),
}

# ----------------------------------------------------------------------------
# Test per row: first rule whose file and line patterns match
# ----------------------------------------------------------------------------
# (file pattern, line pattern, class or None, test)
TEST_RULES = {
    "ing": [
        (r"mbt_ing_frame", r"crc", None, "ing_crc"),
        (r"mbt_ing_frame", r"seq", None, "ing_wrap"),
        (r"mbt_ing_frame", r"", None, "ing_framing"),
        (r"mbt_ing_corr", r"", None, "ing_table"),
        (r"mbt_ing_repl", r"", None, "ing_badch"),
        (r"mbt_ing\.v", r"gtab|tab_", None, "ing_table"),
        (r"", r"", None, "ing_reset"),
    ],
    "log": [
        (r"mbt_log_bhc", r"", None, "log_bhc"),
        (r"", r"", "control", "log_stream"),
        (r"", r"", None, "log_accuracy"),
    ],
    "red": [
        (r"", r"helical|lead", None, "red_helical"),
        (r"", r"", None, "red_random"),
    ],
    "ang": [
        (r"mbt_sincos", r"", None, "ang_sincos"),
        (r"", r"", None, "ang_unit"),
    ],
    "zrf": [(r"", r"", None, "zrf_unit")],
    "fit": [
        (r"mbt_fit_opp", r"", None, "fit_correct"),
        (r"", r"opp", None, "fit_opposite"),
        (r"mbt_fit_sums", r"", None, "fit_sums"),
        (r"", r"", None, "fit_lstsq"),
    ],
    "mod": [
        (r"mbt_mod_exp2", r"", None, "mod_exp2"),
        (r"", r"", None, "mod_unit"),
    ],
    "lim": [
        (r"mbt_lim_hist", r"", None, "lim_history"),
        (r"", r"", None, "lim_random"),
    ],
    "chk": [
        (r"mbt_chk_bound", r"", None, "chk_bound"),
        (r"", r"watchdog|timeout|period|angle", None, "chk_watchdog"),
        (r"", r"", None, "chk_safe"),
    ],
    "glk": [
        (r"mbt_glk_rbmon", r"", None, "glk_readback"),
        (r"mbt_glk_acktab", r"", None, "glk_deadline"),
        (r"", r"crc", None, "glk_crc"),
        (r"", r"", None, "glk_backpressure"),
    ],
    "reg": [
        (r"mbt_reg_stats", r"", None, "reg_stats"),
        (r"mbt_reg_evt", r"", None, "reg_events"),
        (r"mbt_reg_(valid|mul|div)", r"", None, "reg_valid"),
        (r"mbt_reg_ctl", r"", None, "reg_commit"),
        (r"", r"", None, "reg_apb"),
    ],
    "ecg": [
        (r"mbt_ecg_trig", r"", None, "ecg_trigger_high"),
        (r"mbt_ecg_rr", r"refract|ignore|seen", None, "ecg_refract"),
        (r"mbt_ecg_rr", r"loss", None, "ecg_loss"),
        (r"mbt_ecg_rr", r"", None, "ecg_states"),
        (r"mbt_ecg_hist", r"sum", None, "ecg_m1"),
        (r"mbt_ecg_hist", r"", None, "ecg_m8"),
        (r"mbt_ecg_set", r"", None, "ecg_phase"),
        (r"mbt_ecg_phase", r"act_|take|commit", None, "ecg_commit"),
        (r"mbt_ecg_phase", r"_pos|after|before|dist|inside|near|kc_|drop|floor|weight|win_",
         None, "ecg_weight"),
        (r"mbt_ecg_phase", r"ahead|elapsed|pp\d|_s3|prod|shifted|phase_s5|recip|lead", None,
         "ecg_phase"),
        (r"mbt_ecg_phase", r"", None, "ecg_weight"),
        (r"", r"", None, "ecg_queue"),
    ],
}

# ----------------------------------------------------------------------------
# Line classes
# ----------------------------------------------------------------------------
# A candidate line is a line of logic in a file of rtl/<unit>/files.f that at
# least one operator below can change. Comments, blank lines, preprocessor
# lines, declarations, module headers and port connections, loop headers,
# lines that only hold begin, end or else, reset conditions and files whose
# banner says they are generated are never candidates. A candidate is control
# when it is part of an if or case condition, when the statement it belongs
# to assigns a one-bit signal, a counter (a signal plus or minus a term) or a
# signal named for a valid, enable, state or count (CONTROL_WORDS). Every
# other candidate is datapath. Bit selects and replication counts are never
# mutated. With --wires a wire declaration with an initializer is read as a
# continuous assign of the declared wire, which is one bit wide when it has
# no range, and a line holding only generate or endgenerate no longer hides
# the statement below it. The condition of a named generate block selects a
# build and is then never a candidate.
DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|real|"
    r"function|endfunction|task|endtask|module|endmodule|generate|endgenerate|"
    r"always|initial|end|begin|else\s*$|else\s+begin|default\s*:\s*(begin)?\s*$|endcase)\b"
)
CONTROL_WORDS = {
    "valid", "vld", "ready", "en", "enable", "we", "req", "ack", "state", "ph",
    "phase", "cls", "cnt", "count", "run", "len", "ptr", "kind", "tag", "pend",
    "busy", "first", "last", "end", "done", "timeout",
    "err", "fail", "own", "sel", "skip", "accept", "match", "runt", "full",
    "empty", "close", "release", "ok", "safe", "commit", "start", "stall",
}
LVALUE = re.compile(
    r"^(?:assign\s+)?(?:[\w']+\s*:\s*)?"
    r"(\{[^}=]*\}|[A-Za-z_]\w*)(?:\s*\[[^\]]*\])*\s*(<=|=)(?!=)"
)
STATEMENT_ASSIGN = re.compile(
    r"(?:^\s*(?:[\w']+\s*:)?|\)|\belse\b|\bbegin\b)\s*[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*(<=)"
)
WIRE_INIT = re.compile(
    r"^wire\s+(?:signed\s+)?(\[[^\]]*\]\s*)?([A-Za-z_]\w*)\s*(=)(?!=)"
)
GENERATE = re.compile(r"^(generate|endgenerate)$")
GENERATE_BLOCK = re.compile(r"\bbegin\s*:")
IF_HEAD = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
CASE_HEAD = re.compile(r"^(?:unique\s+|priority\s+)?case[zx]?\s*\(")
SIZED = re.compile(r"(\d+)'([bdhoBDHO])([0-9a-fA-F_]+)")
DECIMAL = re.compile(r"(?<![\w'.])(\d+)(?![\w'])")

OPERATORS = (
    "cond_not",    # if (c) to if (!(c))
    "eq_ne",       # == and != swapped
    "lt_le",       # < and <=, > and >= swapped
    "add_sub",     # + and - swapped
    "and_or",      # && and ||, & and | swapped
    "const_inc",   # constant + 1
    "const_dec",   # constant - 1
    "reset_flip",  # reset value to its inverse
    "valid_zero",  # valid stuck at 0
)


def code_of(line, in_comment):
    """Returns the line with comments blanked out and the new comment state."""
    out = []
    i = 0
    while i < len(line):
        if in_comment:
            end = line.find("*/", i)
            if end < 0:
                out.append(" " * (len(line) - i))
                return "".join(out), True
            out.append(" " * (end + 2 - i))
            i = end + 2
            in_comment = False
        elif line.startswith("//", i):
            out.append(" " * (len(line) - i))
            break
        elif line.startswith("/*", i):
            in_comment = True
        else:
            out.append(line[i])
            i += 1
    return "".join(out), in_comment


def mask_of(code):
    """Marks bit selects and replication counts, which are never mutated."""
    mask = [False] * len(code)
    depth = 0
    for i, c in enumerate(code):
        if c == "[":
            depth += 1
        if depth:
            mask[i] = True
        if c == "]" and depth:
            depth -= 1
    for i, c in enumerate(code):
        if c != "{":
            continue
        j = i + 1
        level = 0
        while j < len(code):
            if code[j] == "(":
                level += 1
            elif code[j] == ")":
                level -= 1
            elif level == 0 and code[j] in ",}":
                break
            elif level == 0 and code[j] == "{":
                if code[i + 1:j].strip():
                    for k in range(i + 1, j):
                        mask[k] = True
                break
            j += 1
    return mask


def operand_before(code, i):
    j = i - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return j >= 0 and (code[j].isalnum() or code[j] in "_)]}'")


def faults_of(code, mask, info):
    """Lists (operator, start, end, replacement) for one line."""
    found = []
    assign_at = info["assign_at"]

    def free(i, n):
        return not any(mask[i:i + n])

    head = IF_HEAD.match(code.strip())
    if head:
        lead = len(code) - len(code.lstrip())
        open_at = lead + head.end() - 1
        level = 0
        for j in range(open_at, len(code)):
            level += {"(": 1, ")": -1}.get(code[j], 0)
            if level == 0:
                inner = code[open_at + 1:j]
                found.append(("cond_not", open_at, j + 1, "(!(" + inner + "))"))
                break

    for m in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        if free(m.start(), 2):
            swap = "!=" if m.group(1) == "==" else "=="
            found.append(("eq_ne", m.start(), m.end(), swap))

    assigns = {m.start(1) for m in STATEMENT_ASSIGN.finditer(code)}
    for m in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
        if m.start() == assign_at or m.start() in assigns or not free(m.start(), len(m.group(1))):
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group(1)]
        found.append(("lt_le", m.start(), m.end(), swap))

    for m in re.finditer(r"(?<![+\-])([+\-])(?![+\-:])", code):
        if free(m.start(), 1) and operand_before(code, m.start()):
            found.append(("add_sub", m.start(), m.end(), "-" if m.group(1) == "+" else "+"))

    for m in re.finditer(r"(&&|\|\||(?<![&|~])[&|](?![&|]))", code):
        if not free(m.start(), len(m.group(1))):
            continue
        if len(m.group(1)) == 1 and not operand_before(code, m.start()):
            continue
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[m.group(1)]
        found.append(("and_or", m.start(), m.end(), swap))

    for m in SIZED.finditer(code):
        if not free(m.start(), len(m.group(0))):
            continue
        size, base, digits = int(m.group(1)), m.group(2).lower(), m.group(3).replace("_", "")
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base]
        value = int(digits, radix)
        for op, step in (("const_inc", 1), ("const_dec", -1)):
            new = (value + step) % (1 << size)
            text = {2: format(new, "b"), 10: str(new), 16: format(new, "X"),
                    8: format(new, "o")}[radix]
            found.append((op, m.start(), m.end(), f"{size}'{m.group(2)}{text}"))
    for m in DECIMAL.finditer(code):
        if not free(m.start(), len(m.group(1))):
            continue
        value = int(m.group(1))
        found.append(("const_inc", m.start(), m.end(), str(value + 1)))
        if value > 0:
            found.append(("const_dec", m.start(), m.end(), str(value - 1)))

    single = info["starts"] and code.rstrip().endswith(";") and assign_at is not None
    if single:
        rhs_from = assign_at + (2 if code[assign_at] == "<" else 1)
        rhs = code[rhs_from:code.rstrip().rfind(";")].strip()
        start = code.index(rhs, rhs_from)
        if info["reset"]:
            found.append(("reset_flip", start, start + len(rhs), "~(" + rhs + ")"))
        elif info["valid"] and rhs not in ("1'b0", "0"):
            found.append(("valid_zero", start, start + len(rhs), "1'b0"))
    return found


def one_bit_names(lines, wires=False):
    names = set()
    for line in lines:
        m = re.match(r"^\s*(?:input|output|inout)?\s*(?:wire|reg)?\s*(?:signed\s+)?"
                     r"([A-Za-z_][\w\s,]*);", line)
        if m and re.match(r"^\s*(input|output|inout|wire|reg)\b", line):
            for name in m.group(1).split(","):
                name = name.strip().split()[-1] if name.strip() else ""
                if name and name not in ("wire", "reg", "signed"):
                    names.add(name)
        declared = WIRE_INIT.match(line.strip())
        if wires and declared and not declared.group(1):
            names.add(declared.group(2))
    return names


def scan(path, wires=False):
    """Yields (line number, text, class, faults, statement head) for every
    candidate line. The head is the first line of the statement."""
    lines = path.read_text().splitlines()
    if any("generated" in l for l in lines[:4]):
        return
    one_bit = one_bit_names(lines, wires)
    head = ""
    in_comment = False
    in_header = False
    statement = None   # kind and target of a statement spanning lines
    reset_depth = None
    depth = 0
    for number, line in enumerate(lines, 1):
        code, in_comment = code_of(line, in_comment)
        text = code.strip()
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        starts = statement is None

        if re.match(r"^module\b", text):
            in_header = True
        if in_header:
            if text.endswith(");"):
                in_header = False
            continue

        if starts and re.match(r"^if\s*\(\s*!\s*rst_n\s*\)", text):
            reset_depth = depth
            depth += opens - closes
            continue
        elif reset_depth is not None and depth == reset_depth + 1 and \
                re.match(r"^end\b", text) and closes:
            reset_depth = None
        in_reset = reset_depth is not None and depth > reset_depth
        depth += opens - closes

        if not text or text.startswith("`") or text.startswith("."):
            statement = None if text.endswith(";") else statement
            continue
        declared = WIRE_INIT.match(text) if wires and starts else None
        if wires and starts and (GENERATE.match(text) or
                                 IF_HEAD.match(text) and GENERATE_BLOCK.search(text)):
            continue
        if starts and not declared and (
                DECLARATION.match(text) and not re.match(r"^end\s+else\s+if\b", text)
                or re.match(r"^for\s*\(", text)):
            if not (text.endswith(";") or opens or text.endswith("end")
                    or re.match(r"^(end|else|endcase|default)", text)):
                statement = ("skip", None)
            continue
        if statement and statement[0] == "skip":
            if text.endswith(";"):
                statement = None
            continue

        assign_at = None
        if starts:
            head = text
        if declared:
            kind, target = "assign", declared.group(2)
            assign_at = len(code) - len(code.lstrip()) + declared.start(3)
        elif starts:
            if IF_HEAD.match(text) or CASE_HEAD.match(text):
                kind, target = "cond", None
            else:
                m = LVALUE.match(text)
                kind = "assign" if m else "other"
                target = m.group(1) if m else None
                if m:
                    assign_at = len(code) - len(code.lstrip()) + m.start(2)
        else:
            kind, target = statement

        names = re.findall(r"[A-Za-z_]\w*", target or "")
        words = {w for n in names for w in n.lower().split("_")}
        counter = len(names) == 1 and re.search(
            r"\b" + names[0] + r"\b\s*[+-]", code[(assign_at or 0) + 1:]) is not None
        control = (kind == "cond" or counter or bool(words & CONTROL_WORDS)
                   or any(n in one_bit for n in names))
        info = {"assign_at": assign_at, "starts": starts, "reset": in_reset,
                "valid": bool(words & {"valid", "vld"})}
        faults = faults_of(code, mask_of(code), info)

        balanced = code.count("(") == code.count(")")
        if text.endswith(";") or opens or (kind == "cond" and balanced):
            statement = None
        elif starts:
            statement = (kind, target)

        if faults and "\t" not in line:
            yield number, line, "control" if control else "datapath", faults, head


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def shuffled(items, seed):
    """Orders items with shuf and a fixed random source."""
    if not items:
        return []
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0")', seed],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def unit_files(unit):
    listing = ROOT / "rtl" / unit / "files.f"
    if not listing.exists():
        sys.exit(f"no file list for unit {unit}")
    return [l.strip() for l in listing.read_text().splitlines()
            if l.strip() and not l.startswith(("+", "-", "//"))]


def test_for(unit, file, line, cls):
    rules = (ROOT / "dv" / "unit" / unit / "tests.mk").read_text()
    for file_pat, line_pat, want, test in TEST_RULES[unit]:
        if re.search(file_pat, file) and re.search(line_pat, line) and want in (None, cls):
            if not re.search(r"\b" + test.split("_", 1)[1] + r"\b", rules):
                sys.exit(f"{unit}: test {test} is not defined in its tests.mk")
            return test
    sys.exit(f"{unit}: no test rule for {file}")


HEADER = """\
# Mutant table of Maybole-ATCM
#
# Every row is a deliberate test bug: a one-line fault in the RTL that a unit
# test must catch. run.py applies a row to a scratch copy of the repository
# only, and the design itself never holds one. Rows are drawn by draw.py and
# only appended. A row is removed only when its mutant does not build or its
# line is gone from the RTL.
#
id\tunit\tfile\tline\tclass\toperator\ttest\told\tnew
"""


def read_rows():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(line.split("\t"))
    return rows


def draw(unit, rows, files=None, shares=None, wires=False, match=None):
    if files is None and any(r[1] == unit for r in rows):
        print(f"{unit}: already drawn, nothing added")
        return []
    listed = unit_files(unit)
    for file in files or []:
        if file not in listed:
            sys.exit(f"{unit}: {file} is not in rtl/{unit}/files.f")
    taken = {(r[2], r[7]) for r in rows}
    pools = {"control": [], "datapath": []}
    details = {}
    for file in files or listed:
        for number, line, cls, faults, head in scan(ROOT / file, wires):
            if (file, line.strip()) in taken:
                continue
            if match and not re.search(match, head):
                continue
            key = f"{file}:{number}"
            pools[cls].append(key)
            details[key] = (line, faults)

    seed = f"{SEED}-{unit}" + ("".join(f"-{f}" for f in files) if files else "")
    picked = []
    for cls, count in zip(("control", "datapath"), shares or SHARES[unit]):
        order = shuffled(sorted(pools[cls]), f"{seed}-{cls}")
        if len(order) < count:
            sys.exit(f"{unit}: only {len(order)} {cls} lines")
        picked += [(key, cls) for key in order[:count]]

    new_rows = []
    next_id = 1 + max([int(r[0][1:]) for r in rows] + [0])
    for key, cls in picked:
        file, number = key.rsplit(":", 1)
        line, faults = details[key]
        labels = [f"{n}:{op}" for n, (op, _, _, _) in enumerate(faults)]
        choice = int(shuffled(labels, f"{SEED}-{key}")[0].split(":")[0])
        op, start, end, replacement = faults[choice]
        mutated = line[:start] + replacement + line[end:]
        test = test_for(unit, file, line, cls)
        new_rows.append([f"M{next_id:02d}", unit, file, number, cls, op, test,
                         line.strip(), mutated.strip()])
        next_id += 1
    return new_rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--files", nargs="+")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--datapath", type=int, default=0)
    parser.add_argument("--wires", action="store_true")
    parser.add_argument("--match")
    args = parser.parse_args()
    for unit in args.units:
        if unit not in SHARES:
            sys.exit(f"unknown unit {unit}")
    if args.files and len(args.units) != 1:
        sys.exit("--files takes exactly one unit")
    if args.match and not args.files:
        sys.exit("--match needs --files")

    if args.list:
        for unit in args.units:
            for file in unit_files(unit):
                for number, line, cls, faults, _ in scan(ROOT / file, args.wires):
                    ops = ",".join(sorted({f[0] for f in faults}))
                    print(f"{cls:8s} {file}:{number}: {line.strip()}  [{ops}]")
        return 0

    rows = read_rows()
    added = []
    if args.files:
        added = draw(args.units[0], rows, args.files, (args.control, args.datapath),
                     args.wires, args.match)
    for unit in [] if args.files else args.units:
        added += draw(unit, rows + added, wires=args.wires)
    if not added:
        return 0
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as table:
        for row in added:
            table.write("\t".join(str(v) for v in row) + "\n")
            print("\t".join(str(v) for v in row))
    return 0


if __name__ == "__main__":
    sys.exit(main())
