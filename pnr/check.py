"""usage: python3 pnr/check.py REPORTS_DIR"""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"layout check: {message}")
    sys.exit(1)


def read(folder, name):
    path = folder / name
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def signoff(folder):
    lines = read(folder, "6_signoff.rpt")
    if not lines or lines[-1] != "end":
        fail("6_signoff.rpt is cut short")
    routing = {}
    timing = {}
    paths = []
    section = None
    patterns = {
        "routing": [
            (r"^(nets|unrouted) (\d+)$", lambda m: routing.__setitem__(m[1], int(m[2]))),
            (r"^routed (yes|no)$", lambda m: routing.__setitem__("routed", m[1])),
            (r"^unrouted net (\S+)$", lambda m: None),
        ],
        "timing": [
            (r"^corner (\S+) (setup|hold) worst (-?[\d.]+|-?inf) failing (\d+)$",
             lambda m: timing.__setitem__((m[1], m[2]), (float(m[3]), int(m[4])))),
            (r"^path (\S+) (setup|hold) (-?[\d.]+) (\S+) (\S+)$",
             lambda m: paths.append((m[1], m[2], float(m[3]), m[4], m[5]))),
        ],
    }
    for line in lines[:-1]:
        if line in patterns:
            section = line
            continue
        if section is None:
            fail(f"6_signoff.rpt: line outside a section: {line}")
        for pattern, action in patterns[section]:
            match = re.match(pattern, line)
            if match:
                action(match)
                break
        else:
            fail(f"6_signoff.rpt: cannot parse: {line}")
    for key in ("nets", "unrouted", "routed"):
        if key not in routing:
            fail(f"6_signoff.rpt: no '{key}' in the routing section")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in timing:
                fail(f"6_signoff.rpt: no {check} figures at corner {corner}")
    return routing, timing, paths


def router_drc(folder):
    # every violation of the router's report begins with its type
    lines = read(folder, "5_route_drc.rpt")
    count = 0
    for line in lines:
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace() and not line.startswith(("srcs:", "bbox", "  ")):
            fail(f"5_route_drc.rpt: cannot parse: {line}")
    return count


def unit_of(name):
    return name.split("/", 1)[0] if "/" in name else "(port)"


def main():
    if len(sys.argv) != 2:
        fail("usage: python3 pnr/check.py REPORTS_DIR")
    folder = Path(sys.argv[1])
    routing, timing, paths = signoff(folder)
    violations = router_drc(folder)
    passed = True

    print(f"nets {routing['nets']}, unrouted {routing['unrouted']}, routed {routing['routed']}")
    if routing["unrouted"] or routing["routed"] != "yes":
        passed = False
    print(f"router DRC violations {violations}")
    if violations:
        passed = False

    for corner in CORNERS:
        for check in CHECKS:
            worst, failing = timing[(corner, check)]
            print(f"{corner} {check}: worst slack {worst:.1f} ps, {failing} endpoints failing")
            if worst < 0 or failing:
                passed = False

    if paths:
        print("\nfailing paths (corner, check, slack ps, unit of the end, start, end)")
        for corner, check, slack, start, end in paths:
            print(f"  {corner} {check:5} {slack:8.1f}  {unit_of(end):10} {start}  ->  {end}")

    print("\nlayout " + ("passes" if passed else "fails"))
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
