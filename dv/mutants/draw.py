"""usage: python3 dv/mutants/draw.py COUNT [--seed WORD] [--block engine|sch] [--units UNIT,...]
                                  [--test UNIT=TEST ...] [--table PATH]

The shuffle is fed by a stream derived from the seed, so a draw over the same
RTL repeats exactly. A block's units are the modules that its top instantiates
(rtl/slb_top.v for the engine, rtl/slb_sch_top.v for the scheduler), and the
scheduler's are named sch_port, sch_queue and so on. --table appends to
another copy of the table, for a trial draw.
"""
import argparse
import hashlib
import os
import re
import subprocess
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
TOPS = {"engine": Path("rtl/slb_top.v"), "sch": Path("rtl/slb_sch_top.v")}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "note"]
TITLE = ("# deliberate test bugs, each applied to a copy of rtl/ by dv/mutants/run.sh; "
         "rows are appended by dv/mutants/draw.py, or by hand for a fault found outside a draw, "
         "and never rewritten")

CONTROL_NAMES = re.compile(
    r"(valid|_en\b|_en_|enable|state|busy|xoff|xon|owed|pend|ready|_sel|clr|hit|take|fire|"
    r"expire|active|flag|req|grant|commit|drop|admit|stall|load)", re.I)
DATA_NAMES = re.compile(r"(thr|limit|cells|data|count|depth|room|credit|level|sum|time)", re.I)
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|wire\s*(\[[^\]]*\]\s*)?\w+\s*;|reg\b|integer|genvar|localparam|"
    r"parameter|module|endmodule|function|endfunction|task|initial|for\s*\(|`|\$|assert|assume|cover)")

BINARY = [
    # operator, replacement, kind
    ("==", "!=", "control"),
    ("!=", "==", "control"),
    ("<", "<=", "control"),
    ("<=", "<", "control"),
    (">", ">=", "control"),
    (">=", ">", "control"),
    ("&&", "||", "control"),
    ("||", "&&", "control"),
    ("+", "-", "datapath"),
    ("-", "+", "datapath"),
    ("&", "|", "datapath"),
    ("|", "&", "datapath"),
]
REPLICATION = re.compile(r"\{\s*(\([^{}]*\)|\w+)\s*\{")
LITERAL = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")


def shuffled(items, seed):
    """Shuffle with shuf, fed by a keyed stream so the order repeats."""
    with tempfile.NamedTemporaryFile(prefix="random_source") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        handle.flush()
        result = subprocess.run(["shuf", f"--random-source={handle.name}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def mask(text):
    """Blank out indexes, strings and comments so no operator is drawn inside them."""
    text = re.sub(r"//.*$", "", text)
    text = re.sub(r'"[^"]*"', lambda m: " " * len(m.group(0)), text)
    out = []
    depth = 0
    for char in text:
        if char == "[":
            depth += 1
        out.append(char if depth == 0 else " ")
        if char == "]" and depth > 0:
            depth -= 1
    text = "".join(out)
    return REPLICATION.sub(lambda m: "{" + " " * (len(m.group(0)) - 2) + "{", text)


def expression_start(masked):
    """Position after the assignment operator, so the left side and a nonblocking <= are left alone."""
    match = re.match(r"^\s*(assign\s+|wire\s+)?[\w.]+[\s\]]*(<=|=)\s", masked)
    return match.end() if match else 0


def target(masked):
    match = re.match(r"^\s*(assign\s+)?([\w.]+)", masked)
    return match.group(2) if match else ""


def candidates(text):
    """Every fault this line allows, as (kind, new line, description)."""
    if SKIP_LINE.match(text) or text.strip().startswith(("/*", "*")) or not text.strip():
        return []
    if re.match(r"^\s*if\s*\(\s*!\s*rst\w*\s*\)", text) or re.search(r"begin\s*:\s*\w+", text):
        return []
    masked = mask(text)
    start = expression_start(masked)
    name = target(masked)
    control_line = (CONTROL_NAMES.search(name) and not DATA_NAMES.search(name)) or re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(", masked)
    found = []

    # binary operators, written with a space either side
    for position in range(start, len(masked)):
        for op, new, kind in BINARY:
            token = f" {op} "
            if masked.startswith(token, position):
                if kind == "datapath" and control_line:
                    kind = "control"
                line = text[:position] + f" {new} " + text[position + len(token):]
                found.append((kind, line, f"{op} to {new}"))

    # unary not and invert dropped
    for match in re.finditer(r"(!|~)(?=[\w(])", masked[start:]):
        position = start + match.start()
        op = match.group(1)
        kind = "control" if op == "!" or control_line else "datapath"
        found.append((kind, text[:position] + text[position + 1:], f"{op} dropped"))

    # a condition replaced by a constant
    cond = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", masked)
    if cond:
        depth = 0
        for position in range(cond.end() - 1, len(masked)):
            depth += {"(": 1, ")": -1}.get(masked[position], 0)
            if depth == 0:
                head, tail = text[:cond.end() - 1], text[position + 1:]
                found.append(("control", f"{head}(1'b0){tail}", "condition to 0"))
                found.append(("control", f"{head}(1'b1){tail}", "condition to 1"))
                break

    # lowest bit of a sized constant flipped
    for match in LITERAL.finditer(masked, start):
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) ^ 1
        if base == "b":
            literal = f"{width}'b{value:0{len(digits.replace('_', ''))}b}"
        elif base == "h":
            literal = f"{width}'h{value:X}"
        else:
            literal = f"{width}'d{value}"
        kind = "control" if control_line else "datapath"
        line = text[:match.start()] + literal + text[match.end():]
        found.append((kind, line, f"{match.group(0)} to {literal}"))
    return found


def unit_files(block):
    top = TOPS[block].read_text()
    units = sorted(set(re.findall(r"^\s*(slb_\w+)\s*(?:#|u_)", top, re.M)), key=len, reverse=True)
    # the scheduler's generic cells stay with the engine, which draws from them
    if block == "sch":
        units = [unit for unit in units if unit.startswith("slb_sch_")]
    files = []
    for path in sorted(Path("rtl").glob("slb_*.v")):
        if path.name == TOPS[block].name:
            continue
        owner = next((u for u in units if path.stem == u or path.stem.startswith(u + "_")), None)
        if owner:
            files.append((owner[len("slb_"):], path))
    return files


def skipped_blocks(lines):
    """Lines of reset branches and of `ifndef SYNTHESIS blocks, which hold checks rather than logic."""
    skip = set()
    depth = 0
    inside = 0
    reset_indent = None
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        indent = len(text) - len(text.lstrip())
        if reset_indent is not None:
            if stripped and indent <= reset_indent:
                reset_indent = None
            else:
                skip.add(number)
        if re.match(r"^if\s*\(\s*!\s*rst\w*\s*\)", stripped):
            reset_indent = indent
        if stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
            if stripped.startswith("`ifndef SYNTHESIS") and not inside:
                inside = depth
        elif stripped.startswith("`endif"):
            if inside == depth:
                inside = 0
            depth -= 1
        if inside:
            skip.add(number)
    return skip


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                continue
            rows.append(text.split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", default="slothbear-pfc")
    parser.add_argument("--units", default="", help="draw only from these units, comma separated")
    parser.add_argument("--test", action="append", default=[], help="UNIT=TEST")
    parser.add_argument("--block", choices=sorted(TOPS), help="engine, or sch when every unit named is sch_*")
    parser.add_argument("--table", type=Path, help="append to this copy of the table instead")
    args = parser.parse_args()
    global TABLE
    TABLE = args.table.resolve() if args.table else TABLE
    os.chdir(Path(__file__).resolve().parents[2])
    tests = dict(item.split("=", 1) for item in args.test)

    rows = read_table()
    taken = {(row[2], row[3]) for row in rows}
    # rows that left the table keep their ids as comment lines
    left = [int(m) for m in re.findall(r"^# m(\d+) ", TABLE.read_text(), re.M)] if TABLE.exists() else []
    next_id = 1 + max([int(row[0][1:]) for row in rows] + left or [0])

    pool = {}
    only = set(filter(None, args.units.split(",")))
    block = args.block or ("sch" if only and all(unit.startswith("sch_") for unit in only) else "engine")
    for unit, path in unit_files(block):
        if only and unit not in only:
            continue
        lines = path.read_text().splitlines()
        skip = skipped_blocks(lines)
        for number, text in enumerate(lines, 1):
            key = (str(path), str(number))
            if number in skip or key in taken or "\t" in text:
                continue
            options = candidates(text)
            if options:
                pool[f"{path}:{number}"] = (unit, path, number, text, options)

    quota = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    added = []
    for name in shuffled(sorted(pool), args.seed):
        unit, path, number, text, options = pool[name]
        for kind in ("control", "datapath"):
            choices = [option for option in options if option[0] == kind]
            if quota[kind] and choices:
                _, new, what = choices[number % len(choices)]
                quota[kind] -= 1
                added.append([f"m{next_id:03d}", unit, str(path), str(number), text.strip(),
                              new.strip(), tests.get(unit, "-"), f"{kind}: {what}"])
                next_id += 1
                break
        if not any(quota.values()):
            break

    with open(TABLE, "a") as handle:
        if not rows and (not TABLE.exists() or TABLE.stat().st_size == 0):
            handle.write(TITLE + "\n" + "\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {TABLE}")
    if any(quota.values()):
        print(f"short of lines: {quota['control']} control and {quota['datapath']} datapath rows not drawn")


if __name__ == "__main__":
    main()
