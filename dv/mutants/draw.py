#!/usr/bin/env python3
"""Draw one-line RTL faults into mutants.tsv.

Lines are picked with shuf from a seeded random source, and each line's fault
is picked the same way from the operators that apply to it. Rows already in
the table are kept as they are: a unit only gets rows up to --per-unit.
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
COLUMNS = ["id", "unit", "file", "line", "logic", "operator", "old", "new", "test", "status"]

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
    "chan": (["els_chan*.v"], "chan_unit"),
    "common": (["els_fifo.v", "els_rst_sync.v", "els_sync2.v"], "top_dev_order"),
}
DEFAULT_TEST = "top_dev_order"

# The clock gate and the RAM stand for library cells and macros, and the top is wiring only.
EXCLUDED = {"els_clk_gate.v", "els_ram_1r1w.v", "els_psramc.v"}

CONTROL_WORDS = re.compile(
    r"valid|ready|state|_st\b|\bst_|count|cnt|ptr|busy|pend|hold|full|empty|last|first|"
    r"done|idle|grant|req\b|ack\b|sel\b|_en\b|\ben_|credit|free|age|dep|older|stale|err|"
    r"chain|cut|timeout|close|inv|hit|rsv")
DECL = re.compile(r"^\s*(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter)\b")
SKIP_ONLY = re.compile(
    r"^\s*(begin|end|else|end\s+else|endcase|endmodule|generate|endgenerate|default\s*:.*|"
    r"end\s+else\s+begin|else\s+begin|\);|\)|\(|always\s*@.*|initial.*|for\s*\(.*)\s*$")
IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"
LITERAL = r"(?:\d+)?'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+|\d+"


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


def paren_depths(code):
    depths = []
    depth = 0
    for ch in code:
        if ch == "(":
            depth += 1
        depths.append(depth)
        if ch == ")":
            depth -= 1
    return depths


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


# OPERATORS, each maps a code part to a changed code part or None

def op_invert_condition(code):
    m = re.search(r"\bif\s*\(", code)
    if not m:
        return None
    open_at = m.end() - 1
    close = matching(code, open_at)
    if close < 0:
        return None
    cond = code[open_at + 1:close]
    return code[:open_at + 1] + "!(" + cond + ")" + code[close:]


def op_eq_ne(code):
    m = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not m:
        return None
    swap = "!=" if m.group(1) == "==" else "=="
    return code[:m.start()] + swap + code[m.end():]


def op_lt_le(code):
    depths = paren_depths(code)
    for m in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
        if depths[m.start()] < 1:
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group(1)]
        return code[:m.start()] + swap + code[m.end():]
    return None


def op_and_or(code):
    m = re.search(r"(&&|\|\|)", code)
    if m:
        swap = "||" if m.group(1) == "&&" else "&&"
        return code[:m.start()] + swap + code[m.end():]
    m = re.search(r"(?<![&|~^])([&|])(?![&|=])", code)
    if m:
        swap = "|" if m.group(1) == "&" else "&"
        return code[:m.start()] + swap + code[m.end():]
    return None


def op_step(code):
    m = re.search(rf"([+-])(\s*)((?:\d+)?'[dDbBhH]0*1|1)\b(?!')", code)
    if not m:
        return None
    swap = "-" if m.group(1) == "+" else "+"
    return code[:m.start()] + swap + code[m.start() + 1:]


def op_drop_or_term(code):
    for pattern in (r"\|\|", r"(?<![|~^])\|(?![|=])"):
        for m in re.finditer(pattern, code):
            end = operand_end(code, m.end())
            if end < 0:
                continue
            start = m.start()
            while start > 0 and code[start - 1] == " ":
                start -= 1
            return code[:start] + code[end:]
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

# The fixed operator list. swap_case_items needs the whole case statement and is applied below.
OPERATORS = {
    "invert_condition": lambda code, in_reset: op_invert_condition(code),
    "eq_ne": lambda code, in_reset: op_eq_ne(code),
    "lt_le": lambda code, in_reset: op_lt_le(code),
    "and_or": lambda code, in_reset: op_and_or(code),
    "counter_step": lambda code, in_reset: op_step(code),
    "drop_or_term": lambda code, in_reset: op_drop_or_term(code),
    "stick_reset": op_stick_reset,
    "swap_case_items": None,
}


def candidates(path):
    """Every mutable line of a file: (line number, old line, {operator: new line}, control)."""
    lines = code_lines(path.read_text())
    out = []
    in_header = False
    in_reset = False
    label_of = {}        # line number -> (labels of its case statement)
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
            m = CASE_LABEL.match(code)
            if m and m.group(2) != "default":
                stack[-1].append((number, m.group(2)))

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
        if DECL.match(code) and ("=" not in code or re.match(r"^\s*(localparam|parameter)\b", code)):
            continue
        if SKIP_ONLY.match(code):
            continue

        news = {}
        for name, operator in OPERATORS.items():
            new = operator(code, in_reset) if operator else None
            if new is not None and new != code:
                news[name] = new
        if number in label_of:
            labels = label_of[number]
            m = CASE_LABEL.match(code)
            others = [label for label in labels if label != m.group(2)]
            if others:
                position = labels.index(m.group(2))
                other = labels[(position + 1) % len(labels)]
                if other == m.group(2):
                    other = others[0]
                news["swap_case_items"] = code[:m.start(2)] + other + code[m.end(2):]
        if not news:
            continue

        # the comment tail of the line is kept as it was
        tail = line[len(code):] if line.startswith(code) else ""
        news = {name: (new + tail).rstrip() for name, new in news.items()}
        control = bool(re.search(r"\bif\b|\bcase\b|\?", code) or CONTROL_WORDS.search(code)
                       or "stick_reset" in news or number in label_of)
        out.append((number, line.rstrip(), news, control))
    return out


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
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("files", nargs="*", type=pathlib.Path, help="RTL files (default: the -f list)")
    parser.add_argument("-f", "--filelist", type=pathlib.Path, default=ROOT / "rtl" / "els_psramc.f")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--per-unit", type=int, default=2)
    parser.add_argument("--dry-run", action="store_true", help="print the new rows only")
    args = parser.parse_args()

    files = [p.resolve() for p in args.files] if args.files else read_filelist(args.filelist)
    files = [p for p in files if p.suffix == ".v" and p.name not in EXCLUDED]
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    by_unit = {}
    for path in files:
        unit, test = unit_of(path)
        by_unit.setdefault(unit, (test, []))[1].append(path)

    new_rows = []
    with tempfile.TemporaryDirectory(dir=os.environ.get("TMPDIR", "/tmp")) as folder:
        for unit in sorted(by_unit):
            test, paths = by_unit[unit]
            have = [row for row in rows if row["unit"] == unit]
            pool = []
            for path in paths:
                shown = display_path(path)
                for number, old, news, control in candidates(path):
                    if (shown, str(number)) not in taken:
                        pool.append((f"{shown}:{number}", shown, number, old, news, control))
            want = args.per_unit - len(have)
            has_control = any(row["logic"] == "control" for row in have)
            draw = 0
            while want > 0 and pool:
                control_first = draw == 0 and not has_control
                choices = [c for c in pool if c[5]] if control_first else pool
                if not choices:
                    choices = pool
                key = shuf_pick([c[0] for c in choices], args.seed, f"{unit}:{len(have) + draw}", folder)
                entry = next(c for c in choices if c[0] == key)
                pool.remove(entry)
                _key, shown, number, old, news, control = entry
                operator = shuf_pick(sorted(news), args.seed, f"{key}:op", folder)
                new_rows.append({
                    "id": f"M{next_id:02d}", "unit": unit, "file": shown, "line": number,
                    "logic": "control" if control else "data", "operator": operator, "old": old.strip(), "new": news[operator].strip(),
                    "test": test, "status": "drawn"})
                taken.add((shown, str(number)))
                next_id += 1
                want -= 1
                draw += 1
            if want > 0:
                print(f"unit {unit}: only {args.per_unit - want} mutable lines", file=sys.stderr)

    for row in new_rows:
        print("\t".join(str(row[c]) for c in COLUMNS))
    if not args.dry_run:
        write_table(args.table, rows + new_rows)
        print(f"{len(new_rows)} rows added to {display_path(args.table)}", file=sys.stderr)


if __name__ == "__main__":
    main()
