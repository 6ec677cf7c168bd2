#!/usr/bin/env python3
"""Draw one-line RTL faults into mutants.tsv.

Lines are picked with shuf from a seeded random source, and each line's fault
is picked the same way from the operators that apply to it. A unit's rows
alternate between control and data logic. A reset value is flipped only where
a unit has no other mutable line. Rows already in the table are kept as they
are, and a unit only gets rows up to --per-unit (of the --logic class).
"""

import argparse
import fnmatch
import hashlib
import os
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "logic", "operator", "old", "new", "test", "status", "note"]

# FUNCTIONAL UNITS: file name patterns and the test that should catch a fault in them
UNITS = {
    "sys_port": (["els_sys_*.v"], "sys_port_unit"),
    "xip_port": (["els_xip.v", "els_xip_port*.v"], "xip_unit"),
    "xip_buf": (["els_xip_buf*.v"], "xip_unit"),
    "addr_dec": (["els_addr_dec*.v"], "addr_dec_unit"),
    "regs": (["els_regs*.v"], "regs_unit"),
    "tmpl": (["els_tmpl*.v"], "regs_unit"),
    "sched": (["els_sched*.v"], "sched_unit"),
    "split": (["els_split*.v"], "sched_unit"),
    "seq": (["els_seq*.v"], "chan_path_unit"),
    "rdp": (["els_rdp*.v"], "chan_path_unit"),
    "wrp": (["els_wrp*.v"], "chan_path_unit"),
    "wbuf": (["els_wbuf*.v"], "bufs_unit"),
    "rbuf": (["els_rbuf*.v"], "bufs_unit"),
    "fifo_ctrl": (["els_fifo_ctrl*.v"], "bufs_unit"),
    "chan": (["els_chan*.v"], "chan_unit"),
    "mnt_arb": (["els_mnt_arb*.v"], "train_unit"),
    "allow": (["els_mnt_allow.v"], "chan_allow_unit"),
    "train": (["els_train*.v"], "train_unit"),
    "trk": (["els_trk*.v"], "trk_unit"),
    "pred": (["els_pred*.v"], "pred_rtl_unit"),
    "pwr": (["els_pwr*.v"], "pwr_unit"),
    "tset": (["els_tset*.v"], "regs_unit"),
    "common": (["els_fifo.v", "els_rst_sync.v", "els_sync2.v"], "top_dev_order"),
}
DEFAULT_TEST = "top_dev_order"

# The clock gate and the RAM stand for library cells and macros, and the top is wiring only.
EXCLUDED = {"els_clk_gate.v", "els_ram_1r1w.v", "els_psramc.v"}

DECL = re.compile(r"^\s*(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter)\b")
NO_PICK = re.compile(r"^\s*(function|endfunction|task|endtask|localparam|parameter|genvar|integer|for)\b")
SKIP_ONLY = re.compile(
    r"^\s*(begin|end|else|end\s+else|endcase|endmodule|generate|endgenerate|default\s*:.*|"
    r"end\s+else\s+begin|else\s+begin|\);|\)|\(|always\s*@.*|initial.*|for\s*\(.*)\s*$")
IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"
LITERAL = r"(?:\d+)?'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+|\d+"

# What a statement computes decides its class: a payload, an address, a count or a
# code is data, and a state, a handshake or a condition is control. Flag vectors are
# control although they are wide.
FLAG_NAME = re.compile(
    r"valid|ready|rdy|state|_st\b|\bst_|busy|pend|hold|block|stop|full|empty|done|idle|grant|"
    r"req\b|ack\b|fire|hit|_ok\b|_go\b|drop|flush|leave|prio|match|alloc|armed|open|chain|wait|"
    r"stale|_en\b|_en_|\ben_|sel\b|_sel_|_last\b|last_q|_first\b|first_q|start|dep\b|dep_|older|"
    r"promo|head|onehot|stopped|_run|can_|has_|nochain|rdclass|offer|_v\b|_v_q\b|_req_q\b|_mt_q\b|"
    r"_write_q\b|_dwrap|rewound|failed|started|_wrap\b|clr|_set\b|irq|refuse|_acc|_inc\b|_dec\b|"
    r"_vec\b|_hs\b|bad|_err_q|error|lock|flag|mode|_tr_|fail|verif|werr|evict")
DATA_NAME = re.compile(
    r"addr|ptr|count|cnt|len|pos|rem\b|rem_|room|words|bytes|data|code|strobe|deskew|tag|idx|"
    r"size|mask|_lo\b|_lo_|_hi\b|_hi_|end\b|_off\b|_off_|age\b|age_|next|sum|delay|lat\b|"
    r"per\b|ovh|_n_q\b|_n\b|err\b|err_q|strb|_cs\b|_cs_q|tmpl|kind|dest|wlg|rsv|free|reserved|"
    r"_sub\b|_add\b|used|span|min_|value|taps|edge|drift|coef|crc|beat|tick|merge|word|byte|"
    r"shift|lane|line_w|diff|timer|rail|index|prod|_t_s|_u_s|_v_s|_y_s|_d_s|_c0|_c1|_c2")


# SOURCE SCANNING
def code_lines(text):
    """(line number, full line, code part) of each line outside block comments."""
    out = []
    in_block = False
    for number, line in enumerate(text.splitlines(), 1):
        code = ""
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    i = len(line)
                else:
                    in_block = False
                    i = end + 2
                continue
            if line.startswith("/*", i):
                in_block = True
                i += 2
                continue
            if line.startswith("//", i):
                break
            code += line[i]
            i += 1
        out.append((number, line, code))
    return out


def matching(code, start, open_ch="(", close_ch=")"):
    """Index of the bracket closing the one at ``start``, or -1."""
    depth = 0
    for i in range(start, len(code)):
        if code[i] == open_ch:
            depth += 1
        elif code[i] == close_ch:
            depth -= 1
            if depth == 0:
                return i
    return -1


def operand_end(code, i):
    """End index (exclusive) of the operand starting at or after ``i``."""
    while i < len(code) and code[i] == " ":
        i += 1
    while i < len(code) and code[i] in "!~":
        i += 1
    if i >= len(code):
        return -1
    if code[i] in "({":
        close = matching(code, i, code[i], ")" if code[i] == "(" else "}")
        return -1 if close < 0 else close + 1
    m = re.match(rf"(?:{LITERAL}|{IDENT})", code[i:])
    if not m:
        return -1
    j = i + m.end()
    while j < len(code) and code[j] == "[":
        close = matching(code, j, "[", "]")
        if close < 0:
            return -1
        j = close + 1
    return j


# EXPRESSIONS
# An operator acts only on the expression of an assignment or on an if condition,
# never on a declaration, a range, a bit select, a replication count or a cast width.

ASSIGN_OP = re.compile(r"(?<![=!<>])(<=|=)(?!=)")
KEYWORDS = {"assign", "wire", "reg", "logic", "integer", "signed", "input", "output", "inout", "if"}


def assignment_op(code, start):
    """(start, end) of the first assignment operator outside brackets, or None."""
    depth = 0
    for i in range(start, len(code)):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0:
            m = ASSIGN_OP.match(code, i)
            if m:
                return m.start(), m.end()
    return None


def mutable_mask(code, spans):
    mask = [False] * len(code)
    for start, end in spans:
        for i in range(start, end):
            mask[i] = True
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        if depth:
            mask[i] = False
        if ch == "]" and depth:
            depth -= 1
    for i, ch in enumerate(code):
        if ch == "{":
            m = re.match(r"\{\s*(\([^{}]*\)|[A-Za-z0-9_$']+)\s*\{", code[i:])
            if m:
                for k in range(i, i + m.end()):
                    mask[k] = False
    for m in re.finditer(rf"(?:{IDENT}|\d+)'\(", code):
        for k in range(m.start(), m.end()):
            mask[k] = False
    return mask


def analyse(code, state):
    """Expression spans, if-condition spans and the assigned name of one line.

    ``state`` carries an assignment that continues on the next line.
    """
    spans, conds = [], []
    pos = 0
    m = re.search(r"\bif\s*\(", code)
    if m:
        close = matching(code, m.end() - 1)
        if close > 0:
            conds.append((m.end(), close))
            spans.append((m.end(), close))
            pos = close + 1
    label = CASE_LABEL.match(code)
    if state.get("case") and label and label.group(2) != "default":
        pos = max(pos, label.end())
    op = assignment_op(code, pos)
    target = None
    if op:
        raw = code[pos:op[0]]
        lhs = re.sub(r"\[[^\]]*\]", "", raw)
        names = [n for n in re.findall(IDENT, lhs) if n not in KEYWORDS]
        target = names[-1] if names else None
        if target and not re.match(r"^\s*(wire|reg|logic)\b", code):
            selects = re.findall(r"\[([^\]]*)\]", raw.split(target)[-1])
            if selects:
                target = (target, tuple(selects))
        semi = code.find(";", op[1])
        spans.append((op[1], semi if semi >= 0 else len(code)))
        state["open"] = semi < 0
        state["target"] = target
    elif state.get("open") and not conds:
        spans.append((0, len(code)))
        target = state.get("target")
        if ";" in code:
            state["open"] = False
    return spans, conds, target


def ternary_conditions(code):
    """Spans of the conditions of every ``?`` on a line."""
    depths = []
    depth = 0
    for ch in code:
        if ch in ")]}":
            depth -= 1
        depths.append(depth)
        if ch in "([{":
            depth += 1
    spans = []
    for q, ch in enumerate(code):
        if ch != "?":
            continue
        level = depths[q]
        start = q - 1
        while start >= 0:
            if depths[start] < level or (depths[start] == level and code[start] in "?:,=;"):
                break
            start -= 1
        spans.append((start + 1, q))
    return spans


def in_ternary_condition(code, index):
    return any(a <= index < b for a, b in ternary_conditions(code))


def declared_widths(lines):
    """Declared names: True when wide (a range or an integer), "array" for an array of words."""
    wide = {}
    for _n, _line, code in lines:
        m = re.match(r"^\s*(?:(?:input|output|inout)\s+)?(?:(wire|reg|logic|integer|function)\s+)?"
                     r"(?:signed\s+)?(\[[^\]]*\])?\s*(.*)$", code)
        if not m or not re.match(r"^\s*(input|output|inout|wire|reg|logic|integer|function)\b", code):
            continue
        rest = re.split(r"[=;]", m.group(3))[0]
        for part in rest.split(","):
            name = re.match(rf"\s*({IDENT})\s*(\[)?", part)
            if name:
                is_wide = bool(m.group(2)) or m.group(1) == "integer"
                wide[name.group(1)] = ("array" if is_wide else "bits") if name.group(2) else is_wide
    return wide


def name_class(target, wide):
    """A one-bit result is a flag or a condition. A wide one is data when its name
    says it holds a payload, an address, a count or a code."""
    if target is None:
        return "control"
    name, selects = target if isinstance(target, tuple) else (target, ())
    kind = wide.get(name, False)
    if kind in ("array", "bits"):
        selects = selects[1:]
        kind = kind == "array"
    if selects and ":" not in selects[-1]:
        kind = False
    if not kind or FLAG_NAME.search(name):
        return "control"
    return "data" if DATA_NAME.search(name) else "control"


def classify(code, new, operator, conds, target, wide):
    """'data' or 'control' for the fault that turns ``code`` into ``new``."""
    if operator in ("invert_condition", "swap_case_items"):
        return "control"
    index = next((i for i, (a, b) in enumerate(zip(code, new)) if a != b), min(len(code), len(new)))
    if any(a <= index < b for a, b in conds) or in_ternary_condition(code, index):
        return "control"
    return name_class(target, wide)


# OPERATORS, each maps a code part and its mask to a changed code part or None

def mutable_matches(pattern, code, mask, group=1):
    for m in re.finditer(pattern, code):
        if all(mask[k] for k in range(m.start(group), m.end(group))):
            yield m


def op_invert_condition(code, mask, conds):
    if not conds:
        return None
    start, end = conds[0]
    return code[:start] + "!(" + code[start:end] + ")" + code[end:]


def op_eq_ne(code, mask, conds):
    for m in mutable_matches(r"(?<![=!<>])(==|!=)(?!=)", code, mask):
        swap = "!=" if m.group(1) == "==" else "=="
        return code[:m.start(1)] + swap + code[m.end(1):]
    return None


def op_lt_le(code, mask, conds):
    for m in mutable_matches(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code, mask):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group(1)]
        return code[:m.start(1)] + swap + code[m.end(1):]
    return None


def op_and_or(code, mask, conds):
    for m in mutable_matches(r"(&&|\|\|)", code, mask):
        swap = "||" if m.group(1) == "&&" else "&&"
        return code[:m.start(1)] + swap + code[m.end(1):]
    for m in mutable_matches(r"(?<![&|~^])([&|])(?![&|=])", code, mask):
        swap = "|" if m.group(1) == "&" else "&"
        return code[:m.start(1)] + swap + code[m.end(1):]
    return None


def op_step(code, mask, conds):
    for m in mutable_matches(rf"([+-])\s*(?:(?:\d+)?'[dDbBhH]0*1|1)\b(?!')", code, mask):
        swap = "-" if m.group(1) == "+" else "+"
        return code[:m.start(1)] + swap + code[m.end(1):]
    return None


def op_drop_or_term(code, mask, conds):
    for pattern in (r"(\|\|)", r"(?<![|~^])(\|)(?![|=])"):
        for m in mutable_matches(pattern, code, mask):
            before = code[:m.start(1)].rstrip()
            if not before or not re.search(r"[A-Za-z0-9_$)\]}]$", before):
                continue
            end = operand_end(code, m.end(1))
            if end < 0 or not all(mask[k] for k in range(m.end(1), end) if code[k] not in "[]"):
                continue
            return before + code[end:]
    return None


def flip_literal(value):
    m = re.fullmatch(r"\{(.+)\{1'b([01])\}\}", value)
    if m:
        return "{%s{1'b%s}}" % (m.group(1), "1" if m.group(2) == "0" else "0")
    m = re.fullmatch(r"(\d*)'([bBdDhH])([0-9a-fA-F_]+)", value)
    if m:
        digits = m.group(3).replace("_", "")
        new = "1" if int(digits, {"b": 2, "d": 10, "h": 16}[m.group(2).lower()]) == 0 else "0"
        return f"{m.group(1)}'{m.group(2)}{new}"
    if value in ("0", "1"):
        return "1" if value == "0" else "0"
    if value in ("'0", "'1"):
        return "'1" if value == "'0" else "'0"
    return None


def op_stick_reset(code, in_reset):
    if not in_reset:
        return None
    m = re.match(rf"^(\s*{IDENT}(?:\[[^\]]*\])?\s*<=\s*)([^;]+?)(\s*;.*)$", code)
    if not m:
        return None
    new = flip_literal(m.group(2).strip())
    if new is None:
        return None
    return m.group(1) + new + m.group(3)


CASE_LABEL = re.compile(rf"^(\s*)({LITERAL}|{IDENT})(\s*:)(?!:)")

# The fixed operator list. swap_case_items needs the whole case statement and
# stick_reset the reset branch, so both are applied in candidates().
OPERATORS = {
    "invert_condition": op_invert_condition,
    "eq_ne": op_eq_ne,
    "lt_le": op_lt_le,
    "and_or": op_and_or,
    "counter_step": op_step,
    "drop_or_term": op_drop_or_term,
}


def candidates(path):
    """Every mutable line of a file: (line number, old line, {operator: (new line, logic)}, reset only)."""
    lines = code_lines(path.read_text())
    wide = declared_widths(lines)
    out = []
    in_header = False
    in_reset = False
    label_of = {}        # line number -> (labels of its case statement)
    case_lines = set()
    stack = []

    # case statements first, so swap_case_items knows every label of its block
    for number, _line, code in lines:
        if re.search(r"\bcase[zx]?\s*\(", code):
            stack.append([])
        elif re.search(r"\bendcase\b", code) and stack:
            block = stack.pop()
            labels = [label for _n, label in block]
            for n, label in block:
                label_of[n] = labels
        elif stack:
            case_lines.add(number)
            m = CASE_LABEL.match(code)
            if m and m.group(2) != "default":
                stack[-1].append((number, m.group(2)))

    state = {}
    for number, line, code in lines:
        stripped = code.strip()
        if re.match(r"^\s*module\b", code):
            in_header = ";" not in code
            continue
        if in_header:
            if ");" in code:
                in_header = False
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
            # inverting the reset itself only tells that the unit resets
            in_reset = True
            continue
        elif re.search(r"\belse\b|\balways\b", code):
            in_reset = False
        if not stripped or stripped.startswith("`") or stripped.startswith("."):
            continue
        if NO_PICK.match(code) or SKIP_ONLY.match(code):
            state["open"] = False
            continue
        state["case"] = number in case_lines
        spans, conds, target = analyse(code, state)
        if DECL.match(code) and not assignment_op(code, 0):
            continue
        mask = mutable_mask(code, spans)

        news = {}
        for name, operator in OPERATORS.items():
            new = operator(code, mask, conds)
            if new is not None and new != code:
                news[name] = (new, classify(code, new, name, conds, target, wide))
        reset_new = op_stick_reset(code, in_reset)
        if reset_new is not None and reset_new != code:
            news["stick_reset"] = (reset_new, name_class(target, wide))
        if number in label_of:
            labels = label_of[number]
            m = CASE_LABEL.match(code)
            others = [label for label in labels if label != m.group(2)]
            if others:
                position = labels.index(m.group(2))
                other = labels[(position + 1) % len(labels)]
                if other == m.group(2):
                    other = others[0]
                news["swap_case_items"] = (code[:m.start(2)] + other + code[m.end(2):], "control")
        if not news:
            continue

        # the comment tail of the line is kept as it was
        tail = line[len(code):] if line.startswith(code) else ""
        news = {name: ((new + tail).rstrip(), logic) for name, (new, logic) in news.items()}
        out.append((number, line.rstrip(), news, set(news) == {"stick_reset"}))
    return out


def logic_of(path, number, old, new):
    """The class the draw gives a row's fault, or None when the draw would not make it."""
    for n, line, news, _reset_only in candidates(path):
        if n == number and line.strip() == old.strip():
            for made, logic in news.values():
                if made.strip() == new.strip():
                    return logic
            return None
    return None


# SEEDED SHUF

def random_source(seed, salt, folder):
    """A file of pseudo-random bytes that depends only on the seed and the salt."""
    path = pathlib.Path(folder) / hashlib.sha256(f"{seed}:{salt}".encode()).hexdigest()[:16]
    if not path.exists():
        with open(path, "wb") as stream:
            for block in range(2048):
                stream.write(hashlib.sha256(f"{seed}:{salt}:{block}".encode()).digest())
    return path


def shuf_pick(items, seed, salt, folder):
    if not items:
        return None
    source = random_source(seed, salt, folder)
    text = "".join(f"{item}\n" for item in items)
    picked = subprocess.run(["shuf", "-n", "1", f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True).stdout.strip()
    return picked


# FILE LISTS AND TABLE

def read_filelist(path, seen=None):
    """Design files of a .f list, following -F and -f, skipping options."""
    seen = set() if seen is None else seen
    files = []
    base = path.parent
    for raw in path.read_text().splitlines():
        item = raw.split("//")[0].strip()
        if not item or item.startswith("+"):
            continue
        if item.startswith(("-F", "-f")):
            nested = (base / item[2:].strip()).resolve()
            if nested not in seen:
                seen.add(nested)
                files += read_filelist(nested, seen)
            continue
        if item.startswith("-"):
            continue
        files.append((base / item).resolve())
    return files


def read_table(path):
    rows = []
    if path.exists():
        lines = path.read_text().splitlines()
        for line in lines[1:]:
            if line.strip():
                row = dict(zip(COLUMNS, line.split("\t")))
                rows.append({c: row.get(c, "") for c in COLUMNS})
    return rows


def write_table(path, rows):
    with open(path, "w") as stream:
        stream.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            stream.write("\t".join(str(row[c]).replace("\t", " ") for c in COLUMNS) + "\n")


def unit_of(path):
    for unit, (patterns, test) in UNITS.items():
        if any(fnmatch.fnmatch(path.name, pattern) for pattern in patterns):
            return unit, test
    return re.sub(r"^els_|\.s?v$", "", path.name), DEFAULT_TEST


def display_path(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def follow(rows, files):
    """Move each row whose line no longer holds its old text to the one design line that does.

    Returns the rows moved. A row whose text is found nowhere, or in more than
    one place, stays where it is, and the run marks it gone.
    """
    texts = {}
    for path in files:
        for number, line in enumerate(path.read_text().split("\n"), 1):
            texts.setdefault(line.strip(), []).append((display_path(path), number))
    moved = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().split("\n") if path.exists() else []
        index = int(row["line"]) - 1
        if 0 <= index < len(lines) and lines[index].strip() == row["old"].strip():
            continue
        places = texts.get(row["old"].strip(), [])
        if len(places) != 1:
            continue
        shown, number = places[0]
        note = f"moved from {row['file']}:{row['line']}"
        row["note"] = f"{row['note']}; {note}" if row["note"] else note
        row["file"], row["line"] = shown, str(number)
        moved.append(row)
    return moved


def aimed(row, first, last, pattern):
    """True when a row lies in the line range and matches the pattern of an aimed draw."""
    number = int(row["line"])
    if number < first or (last is not None and number > last):
        return False
    return not pattern or bool(pattern.search(row["old"].split("//")[0]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("files", nargs="*", type=pathlib.Path, help="RTL files (default: the -f list)")
    parser.add_argument("-f", "--filelist", type=pathlib.Path, default=ROOT / "rtl" / "els_psramc.f")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--per-unit", type=int, default=2)
    parser.add_argument("--per-file", type=int, default=0,
                        help="draw up to this many rows for each file instead of each unit")
    parser.add_argument("--logic", choices=("any", "data", "control"), default="any",
                        help="draw rows of this class only, counting only them against --per-unit")
    parser.add_argument("--units", nargs="*", help="draw for these units only")
    parser.add_argument("--lines", metavar="FIRST-LAST",
                        help="draw only from lines in this range of each file")
    parser.add_argument("--match", metavar="REGEX",
                        help="draw only from lines whose code matches this pattern")
    parser.add_argument("--note", default="", help="text for the note column of every new row")
    parser.add_argument("--follow", action="store_true", help="only move rows whose lines moved")
    parser.add_argument("--dry-run", action="store_true", help="print the new rows only")
    args = parser.parse_args()

    first, last = 1, None
    if args.lines:
        bounds = re.fullmatch(r"(\d+)-(\d+)", args.lines)
        if not bounds:
            parser.error("--lines takes FIRST-LAST")
        first, last = int(bounds.group(1)), int(bounds.group(2))
    pattern = re.compile(args.match) if args.match else None

    files = [p.resolve() for p in args.files] if args.files else read_filelist(args.filelist)
    files = [p for p in files if p.suffix == ".v" and p.name not in EXCLUDED]
    rows = read_table(args.table)

    if args.follow:
        for row in follow(rows, files):
            print(f"{row['id']} -> {row['file']}:{row['line']}")
        if not args.dry_run:
            write_table(args.table, rows)
        return

    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    by_unit = {}
    for path in files:
        unit, test = unit_of(path)
        if args.units and unit not in args.units:
            continue
        by_unit.setdefault(unit, (test, []))[1].append(path)

    # a group is a unit, or with --per-file one file of a unit
    groups = []
    for unit in sorted(by_unit):
        test, paths = by_unit[unit]
        if args.per_file:
            groups += [(unit, test, [path], display_path(path)) for path in sorted(paths)]
        else:
            groups.append((unit, test, paths, unit))

    new_rows = []
    with tempfile.TemporaryDirectory(dir=os.environ.get("TMPDIR", "/tmp")) as folder:
        for unit, test, paths, group in groups:
            if args.per_file:
                have = [row for row in rows if row["file"] == group]
            else:
                have = [row for row in rows if row["unit"] == unit]
            # an aimed draw counts only the rows already in the part it aims at
            have = [row for row in have if aimed(row, first, last, pattern)]
            # a class draw counts only the rows of that class that the draw would make today
            counted = have if args.logic == "any" else [
                r for r in have if r["logic"] == args.logic and r["operator"] != "stick_reset"
                and logic_of(ROOT / r["file"], int(r["line"]), r["old"], r["new"]) == args.logic]
            pool = []
            for path in paths:
                shown = display_path(path)
                for number, old, news, reset_only in candidates(path):
                    if number < first or (last is not None and number > last):
                        continue
                    if pattern and not pattern.search(old.split("//")[0]):
                        continue
                    if (shown, str(number)) not in taken:
                        pool.append((f"{shown}:{number}", shown, number, old, news, reset_only))
            # a reset value is flipped only where nothing else can be drawn
            if any(not c[5] for c in pool):
                pool = [c for c in pool if not c[5]]
            want = (args.per_file or args.per_unit) - len(counted)
            # the classes alternate within the unit, also when its files are drawn one by one
            classes = [r["logic"] for r in rows + new_rows if r["unit"] == unit]
            draw = 0
            while want > 0 and pool:
                if args.logic != "any":
                    logic = args.logic
                else:
                    logic = "control" if classes.count("control") <= classes.count("data") else "data"
                choices = [c for c in pool if any(lg == logic for _new, lg in c[4].values())]
                if not choices:
                    if args.logic != "any":
                        break
                    choices = pool
                key = shuf_pick([c[0] for c in choices], args.seed, f"{group}:{len(have) + draw}", folder)
                entry = next(c for c in choices if c[0] == key)
                pool.remove(entry)
                _key, shown, number, old, news, _reset_only = entry
                fitting = sorted(name for name, (_new, lg) in news.items() if lg == logic) or sorted(news)
                operator = shuf_pick(fitting, args.seed, f"{key}:op", folder)
                new, made = news[operator]
                new_rows.append({
                    "id": f"M{next_id:02d}", "unit": unit, "file": shown, "line": number,
                    "logic": made, "operator": operator, "old": old.strip(), "new": new.strip(),
                    "test": test, "status": "drawn", "note": args.note})
                classes.append(made)
                taken.add((shown, str(number)))
                next_id += 1
                want -= 1
                draw += 1
            if want > 0:
                print(f"{group}: {want} {args.logic} rows short", file=sys.stderr)

    for row in new_rows:
        print("\t".join(str(row[c]) for c in COLUMNS))
    if not args.dry_run:
        write_table(args.table, rows + new_rows)
        print(f"{len(new_rows)} rows added to {display_path(args.table)}", file=sys.stderr)


if __name__ == "__main__":
    main()
