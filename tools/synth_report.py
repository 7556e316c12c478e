"""usage: python3 tools/synth_report.py [SYNTH_DIR]"""
import re
import sys
from collections import defaultdict
from pathlib import Path

PATHS_PER_UNIT = 8


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text()


def figures(folder):
    text = read(folder, "results.txt")
    values = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key}\s+(\S+)", text, re.M)
        if not match:
            fail(f"no '{key}' in results.txt")
        values[key] = match.group(1)
    return values


def cells_by_module(folder):
    text = read(folder, "cells.txt")
    own = {}
    registers = defaultdict(int)
    children = defaultdict(list)
    module = None
    in_subs = False
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line.strip())
        if header:
            module = header.group(1)
            in_subs = False
            continue
        if module is None or module == "design hierarchy":
            continue
        count = re.match(r"^\s*(\d+)\s+(\S+)\s+cells$", line)
        if count:
            own[module] = (int(count.group(1)), float(count.group(2)) if count.group(2) != "-" else 0.0)
            continue
        flop = re.match(r"^\s*(\d+)\s+\S+\s+(DFF|SDF)\w*$", line)
        if flop and not in_subs:
            registers[module] += int(flop.group(1))
            continue
        if re.match(r"^\s*\d+\s+-\s+submodules$", line):
            in_subs = True
            continue
        sub = re.match(r"^\s*(\d+)\s+-\s+(\S+)$", line)
        if in_subs and sub:
            children[module].append((int(sub.group(1)), sub.group(2)))
    if not own:
        fail("no module sections in cells.txt")
    own = {name: (cells, area, registers[name]) for name, (cells, area) in own.items()}
    return own, children


def total(module, own, children):
    cells, area, flops = own.get(module, (0, 0.0, 0))
    for count, sub in children.get(module, []):
        sub_cells, sub_area, sub_flops = total(sub, own, children)
        cells += count * sub_cells
        area += count * sub_area
        flops += count * sub_flops
    return cells, area, flops


def base(name):
    # register bit u_adm/room_a2[3][5]$_DFF_PN0_/D -> u_adm/room_a2
    name = re.sub(r"/[A-Za-z0-9_]+$", "", name) if "$" in name else name
    name = re.sub(r"\$.*$", "", name)
    return re.sub(r"\[[^\]]*\]", "", name)


def stage_of(name):
    match = re.search(r"_([a-z]{1,2}\d)$", name.rsplit("/", 1)[-1].rsplit(".", 1)[-1])
    return match.group(1) if match else "-"


def unit_of(name):
    # the instances of a generate loop form one unit, g_queue[5].u_queue -> g_queue.u_queue
    return re.sub(r"\[[^\]]*\]", "", name.split("/", 1)[0]) if "/" in name else "(ports)"


def module_of(name):
    # copies of one module with other parameters, slb_sch_queue__1a2b3c4d or slb_sch_shaper$12
    return re.sub(r"(__[0-9a-f]{8})?(\$\d+)?$", "", name)


def main():
    folder = Path(sys.argv[1] if len(sys.argv) > 1 else "build/synth")
    values = figures(folder)
    log = read(folder, "synth.log")
    summary = re.search(r"\[FLOW-040\]\s*(.*)", log)
    if not summary:
        fail("no timing summary in synth.log")

    print(f"cells {values['cells']}, registers {values['registers']}, area {values['area']} um2")
    print(f"worst slack {values['worst slack']} ps, total negative slack "
          f"{values['total negative slack']} ps (ideal clock, wires by fan-out)")
    print(f"layout estimate: {summary.group(1)}")
    if "is met" not in summary.group(1) and "is missed" not in summary.group(1):
        fail("cannot read the timing verdict in synth.log")
    missed = "is missed" in summary.group(1)

    estimate = re.findall(r"^Path from (\S+) to (\S+): .*slack (\S+)$", read(folder, "estimate.txt"), re.M)
    print("latest paths by the layout estimate:")
    for start, end, slack in estimate:
        print(f"  {float(slack):9.1f}  {base(start)}  ->  {base(end)}")

    own, children = cells_by_module(folder)
    tops = [m for m in own if not any(m == s for subs in children.values() for _, s in subs)]
    print("\ncells by unit")
    print(f"  {'module':<28} {'cells':>9} {'registers':>10} {'area um2':>10}")
    for top in tops:
        print(f"  {top + ' (own)':<28} {own[top][0]:>9} {own[top][2]:>10} {own[top][1]:>10.1f}")
        units = defaultdict(lambda: [0, 0, 0.0, 0])
        for count, sub in children.get(top, []):
            cells, area, flops = total(sub, own, children)
            unit = units[module_of(sub)]
            unit[0] += count
            unit[1] += count * cells
            unit[2] += count * area
            unit[3] += count * flops
        for name, (count, cells, area, flops) in sorted(units.items()):
            print(f"  {name + (f' x{count}' if count > 1 else ''):<28} {cells:>9} {flops:>10} {area:>10.1f}")

    groups = defaultdict(dict)
    failing = defaultdict(int)
    endpoints = defaultdict(int)
    pattern = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)")
    text = read(folder, "endpoints.txt")
    for line in text.splitlines():
        if not line.startswith("Endpoint"):
            continue
        match = pattern.match(line)
        if not match:
            fail(f"cannot parse endpoint line: {line}")
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        unit = unit_of(end)
        endpoints[unit] += 1
        if slack < 0:
            failing[unit] += 1
        key = (base(start), base(end))
        if key not in groups[unit] or slack < groups[unit][key]:
            groups[unit][key] = slack
    if not groups:
        fail("no endpoints in endpoints.txt")

    print("\nworst paths by unit of the endpoint, ideal clock and no repair of fan-out"
          " (register groups, bit indexes dropped)")
    for unit in sorted(groups, key=lambda u: min(groups[u].values())):
        ranked = sorted(groups[unit].items(), key=lambda item: item[1])
        print(f"\n{unit}: {endpoints[unit]} endpoints, {failing[unit]} with negative slack")
        for (start, end), slack in ranked[:PATHS_PER_UNIT]:
            print(f"  {slack:9.1f}  {start}  ->  {end}")
        stages = {}
        for (start, end), slack in ranked:
            key = (stage_of(start), stage_of(end))
            if key not in stages:
                stages[key] = (slack, start, end)
        print("  by stage of start and end register:")
        for (first, last), (slack, start, end) in sorted(stages.items(), key=lambda item: item[1][0]):
            print(f"    {first:>3} -> {last:<3} {slack:9.1f}  {start}  ->  {end}")

    # each endpoint's worst path from an input port
    inputs = []
    for line in read(folder, "inputs.txt").splitlines():
        if not line.startswith("Endpoint"):
            continue
        match = pattern.match(line)
        if not match:
            fail(f"cannot parse input path line: {line}")
        inputs.append((float(match.group(2)), match.group(3), match.group(1)))
    if not inputs:
        fail("no paths from input ports in inputs.txt")
    inputs.sort()
    worst_start = {}
    for slack, start, end in inputs:
        worst_start.setdefault(base(start), (slack, end))
    print(f"\nfrom input ports: {len(inputs)} endpoints, "
          f"{sum(1 for slack, _, _ in inputs if slack < 0)} with negative slack")
    for start, (slack, end) in sorted(worst_start.items(), key=lambda item: item[1][0])[:PATHS_PER_UNIT]:
        print(f"  {slack:9.1f}  {start}  ->  {base(end)}")

    if missed:
        print("\nthe clock is not met by the layout estimate")
        sys.exit(1)


if __name__ == "__main__":
    main()
