"""usage: python3 pnr/check.py REPORTS_DIR"""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIDES = ("input", "output")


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
    worst = {}
    paths = []
    ports = {}
    driver = []
    load = []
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
            (r"^worst (\S+) (setup|hold) (-?[\d.]+) (\S+) (\S+)$",
             lambda m: worst.__setitem__((m[1], m[2]), (float(m[3]), m[4], m[5]))),
            (r"^path (\S+) (setup|hold) (-?[\d.]+) (\S+) (\S+)$",
             lambda m: paths.append((m[1], m[2], float(m[3]), m[4], m[5]))),
        ],
        "ports": [
            (r"^port (\S+) (setup|hold) (input|output) (-?[\d.]+) (\S+) (\S+)$",
             lambda m: ports.__setitem__((m[1], m[2], m[3]), (float(m[4]), m[5], m[6]))),
            (r"^driver (\S+) (\S+) slew ([\d.]+) loads (\d+)$",
             lambda m: driver.append((m[1], m[2], float(m[3]), int(m[4])))),
            (r"^load (\S+) (\S+) port ([\d.]+) total ([\d.]+)$",
             lambda m: load.append((m[1], m[2], float(m[3]), float(m[4])))),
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
            if (corner, check) not in timing or (corner, check) not in worst:
                fail(f"6_signoff.rpt: no {check} figures at corner {corner}")
            for side in SIDES:
                if (corner, check, side) not in ports:
                    fail(f"6_signoff.rpt: no {check} path at an {side} port at corner {corner}")
    if not driver or not load:
        fail("6_signoff.rpt: no driver or load figures of the ports")
    return routing, timing, worst, paths, ports, driver[0], load[0]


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
    routing, timing, worst, paths, ports, driver, load = signoff(folder)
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
            slack, failing = timing[(corner, check)]
            print(f"{corner} {check}: worst slack {slack:.1f} ps, {failing} endpoints failing")
            if slack < 0 or failing:
                passed = False

    print("\nworst paths (corner, check, paths, slack ps, start, end)")
    for corner in CORNERS:
        for check in CHECKS:
            rows = [("all", *worst[(corner, check)])]
            rows += [(f"{side} port", *ports[(corner, check, side)]) for side in SIDES]
            for paths_from, slack, start, end in rows:
                print(f"  {corner} {check:5} {paths_from:11} {slack:8.1f}  {start}  ->  {end}")
                if slack < 0:
                    passed = False

    # an ideal driver gives a slew of zero and an unloaded port no capacitance
    corner, port, slew, loads = driver
    print(f"\n{corner} input {port}: slew {slew:.1f} ps, {loads} loads")
    corner, port, port_load, total = load
    print(f"{corner} output {port}: port load {port_load:.2f} fF, net total {total:.2f} fF")
    if slew <= 0 or port_load <= 0:
        print("the driving cell or the load of the constraints is missing")
        passed = False

    if paths:
        print("\nfailing paths (corner, check, slack ps, unit of the end, start, end)")
        for corner, check, slack, start, end in paths:
            print(f"  {corner} {check:5} {slack:8.1f}  {unit_of(end):10} {start}  ->  {end}")

    print("\nlayout " + ("passes" if passed else "fails"))
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
