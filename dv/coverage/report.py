#!/usr/bin/env python3
"""Merge the Verilator coverage of every run in the test list and report the design's
line and branch figures and the test plan's cover points."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

DESIGN_FOLDER = "rtl/"
CODE_TYPES = ("line", "branch")
POINT_TYPES = ("covergroup", "user")
LOWEST_SHOWN = 10
FULL_SIZE = "16x8"
MAX_PORTS = 16
MAX_PRIOS = 8


class CoverageError(Exception):
    pass


def size_ok(text):
    match = re.fullmatch(r"([0-9]+)x([0-9]+)", text)
    return bool(match) and 1 <= int(match[1]) <= MAX_PORTS and 1 <= int(match[2]) <= MAX_PRIOS


# rows are name, seed, an optional size PORTSxPRIOS and an optional xfail
def read_list(path):
    runs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        rest = fields[2:]
        size = FULL_SIZE
        if rest and rest[0] != "xfail":
            size = rest.pop(0)
        if len(fields) < 2 or not fields[1].isdigit() or not size_ok(size) or rest not in ([], ["xfail"]):
            raise CoverageError(f"{path}:{number}: cannot parse '{line}'")
        runs.append((fields[0], int(fields[1]), size))
    return runs


# full-size runs keep the plain file names
def run_name(name, seed, size):
    return f"{name}_{seed}" if size == FULL_SIZE else f"{name}_{seed}_{size}"


def read_exclusions(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise CoverageError(f"{path}:{number}: needs file, line text and reason, separated by tabs")
        rows.append({"where": f"{path}:{number}", "file": fields[0].strip(), "text": fields[1].strip(),
                     "reason": fields[2].strip()})
    return rows


def parse_point(key):
    # the key holds fields as \001 name \002 value
    fields = {}
    for item in key.split("\001"):
        if "\002" in item:
            name, value = item.split("\002", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        if not line.startswith("C '") or "' " not in line:
            raise CoverageError(f"{path}:{number}: cannot parse a coverage record")
        key, count = line[3:].rsplit("' ", 1)
        points.append((parse_point(key), int(count)))
    return points


def verilator_coverage(*arguments):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage not found")
    result = subprocess.run([tool, *arguments], capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage {arguments[0]} exited {result.returncode}: {result.stderr.strip()}")
    return result.stdout


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", type=Path, default=Path("dv/tests.list"))
    parser.add_argument("--runs", type=Path, required=True, help="folder of the test runs")
    parser.add_argument("--exclude", type=Path, default=Path("dv/coverage/exclude.txt"))
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged data and annotation")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    args = parser.parse_args()
    status = 0

    try:
        # one data file for every run of the list
        runs = read_list(args.list)
        if not runs:
            raise CoverageError(f"{args.list} lists no test")
        files = [args.runs / f"{run_name(*run)}.verilator.coverage.dat" for run in runs]
        missing = [str(path) for path in files if not path.is_file()]
        if missing:
            for path in missing:
                print(f"coverage: missing {path}")
            raise CoverageError(f"{len(missing)} of {len(files)} runs wrote no coverage data")

        args.out.mkdir(parents=True, exist_ok=True)
        merged = args.out / "merged.dat"
        verilator_coverage("--write", str(merged), *map(str, files))
        points = read_points(merged)

        # design lines and branches, every instance of a source point counted once
        code = defaultdict(int)
        for fields, count in points:
            if fields.get("t") in CODE_TYPES and fields.get("f", "").startswith(DESIGN_FOLDER):
                where = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
                code[where] += count
        if not code:
            raise CoverageError(f"no line or branch point of {DESIGN_FOLDER} in the data; was the model built with coverage?")

        # exclusions by the exact text of the point's line
        exclusions = read_exclusions(args.exclude) if args.exclude.is_file() else []
        sources = {}
        excluded = defaultdict(list)
        for row in exclusions:
            path = Path(row["file"])
            if path not in sources:
                if not path.is_file():
                    raise CoverageError(f"{row['where']}: {path} is missing")
                sources[path] = [text.strip() for text in path.read_text().splitlines()]
            lines = [number for number, text in enumerate(sources[path], 1) if text == row["text"]]
            if len(lines) != 1:
                raise CoverageError(f"{row['where']}: the text is on {len(lines)} lines of {path}, not on exactly one")
            targets = [where for where in code if where[0] == row["file"] and where[1] == lines[0]]
            if not targets:
                raise CoverageError(f"{row['where']}: {path}:{lines[0]} holds no coverage point")
            for where in targets:
                excluded[where].append(row)

        # figures per file and in total
        per_file = defaultdict(lambda: {kind: [0, 0] for kind in CODE_TYPES})
        for where, count in code.items():
            if where in excluded:
                continue
            figure = per_file[where[0]][where[3]]
            figure[1] += 1
            if count > 0:
                figure[0] += 1
        totals = {kind: [sum(per_file[name][kind][index] for name in per_file) for index in (0, 1)]
                  for kind in CODE_TYPES}

        # the design's points alone, annotated for reading the misses
        design = args.out / "design.dat"
        with merged.open(errors="replace") as source, design.open("w") as target:
            for line in source:
                if line.startswith("#"):
                    target.write(line)
                    continue
                fields = parse_point(line[3:].rsplit("' ", 1)[0])
                if fields.get("t") in CODE_TYPES and fields.get("f", "").startswith(DESIGN_FOLDER):
                    target.write(line)
        verilator_coverage("--annotate", str(args.out / "annotated"), "--annotate-min", "1", str(design))

        # cover points of the test plan
        plan = defaultdict(int)
        for fields, count in points:
            if fields.get("t") in POINT_TYPES:
                name = fields.get("h", fields.get("o", "?")).split(".", 1)[-1]
                plan[name] += count
        if not plan:
            raise CoverageError("no cover point in the data")
    except CoverageError as error:
        print(f"coverage: FAIL {error}")
        return 2

    print(f"coverage: {len(files)} runs of {args.list} merged into {merged}")
    print(f"{'file':32} {'lines':>16} {'branches':>16}")

    def row(name, figures):
        line_hit, line_total = figures["line"]
        branch_hit, branch_total = figures["branch"]
        return (f"{name:32} {percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<4}"
                f" {percent(branch_hit, branch_total):6.1f}% {branch_hit:4}/{branch_total:<4}")

    def lowest(name):
        return min(percent(*per_file[name]["line"]), percent(*per_file[name]["branch"]))

    for name in sorted(per_file, key=lambda name: (lowest(name), name)):
        print(row(name, per_file[name]))
    print(row("total", totals))
    print(f"the {LOWEST_SHOWN} lowest: " + ", ".join(Path(name).name for name in
                                                     sorted(per_file, key=lambda name: (lowest(name), name))[:LOWEST_SHOWN]))

    for where, rows in sorted(excluded.items()):
        print(f"excluded {where[0]}:{where[1]} {where[3]} {where[4]}: {rows[0]['reason']}")
    for where, count in sorted(code.items()):
        if count == 0 and where not in excluded:
            print(f"uncovered {where[0]}:{where[1]} column {where[2]} {where[3]} {where[4]}")
    print(f"uncovered points annotated in {args.out / 'annotated'}")

    print("cover points of the test plan:")
    missed = [name for name in plan if plan[name] == 0]
    for name in sorted(plan):
        state = f"hit {plan[name]}" if plan[name] else "MISSED"
        print(f"  {name:64} {state}")

    for kind in CODE_TYPES:
        if percent(*totals[kind]) < args.target:
            print(f"coverage: FAIL {kind} coverage {percent(*totals[kind]):.1f}% is below {args.target:.0f}%")
            status = 1
    if missed:
        print(f"coverage: FAIL {len(missed)} of {len(plan)} cover points missed")
        status = 1
    if status == 0:
        print(f"coverage: PASS lines {percent(*totals['line']):.1f}%, branches {percent(*totals['branch']):.1f}%, "
              f"{len(plan)} cover points hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
