#!/usr/bin/env python3
# =============================================================================
# tan_report.py : network cells per unit and pre-placement slack
# =============================================================================

import re
import sys

TOP = "hb_tan_synth"
HUBS = 4
LEAVES = 16
CLOCK_PERIOD = 2222
BUDGET = {"root": 3000, "hub": 2500, "leaf": 1500}

GROUPS = [("register", "register to register"),
          ("input", "input to register"),
          ("output", "register to output"),
          ("through", "input to output")]

LIBRARY_CELL = re.compile(r"^\w+_ASAP7_75t_[RLS]$")
UNIT_MODULE = re.compile(rf"^hb_tan_(root|hub|leaf)\${TOP}\.(\S+)$")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg|assign|\.|\);|\(\*|//)")


def fail(message):
    print(f"synth-tan: FAIL {message}")
    sys.exit(1)


# ---------------------------------------------------------------- netlist
def expected_units():
    units = {"u_root": ("root", "root"), "u_upper": ("hub", "first-level hub")}
    for hub in range(HUBS):
        units[f"g_hub[{hub}].u_hub"] = ("hub", "second-level hub")
    for leaf in range(LEAVES):
        units[f"g_leaf[{leaf}].u_leaf"] = ("leaf", "leaf")
    return units


def read_netlist(path):
    """Maps each module to its library cell count and its child modules."""
    modules = {}
    current = None
    header = False
    for number, line in enumerate(open(path), 1):
        if not line.strip():
            continue
        head = re.match(r"^module\s+(\\\S+|[\w$]+)", line)
        if head:
            current = head.group(1).lstrip("\\")
            modules[current] = {"cells": 0, "children": []}
            header = not line.rstrip().endswith(";")
            continue
        if current is None:
            if line.startswith(("/*", "//", "(*")):
                continue
            fail(f"netlist line {number} outside a module: {line.strip()}")
        if header:
            header = not line.rstrip().endswith(";")
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        instance = INSTANCE.match(line)
        if instance:
            kind = instance.group(1).lstrip("\\")
            if LIBRARY_CELL.match(kind):
                modules[current]["cells"] += 1
            else:
                modules[current]["children"].append(kind)
            continue
        if DECLARATION.match(line):
            continue
        fail(f"netlist line {number} not parsed: {line.strip()}")
    return modules


def unit_cells(modules):
    units = expected_units()
    cells = {}
    for name, body in modules.items():
        if name == TOP:
            continue
        match = UNIT_MODULE.match(name)
        if not match or match.group(2) not in units:
            fail(f"unexpected module {name} in the netlist")
        if body["children"]:
            fail(f"module {name} instantiates {body['children'][0]}")
        cells[match.group(2)] = body["cells"]
    if TOP not in modules:
        fail(f"top module {TOP} missing from the netlist")
    missing = [unit for unit in units if unit not in cells]
    if missing:
        fail("units not kept as modules: " + ", ".join(missing))
    children = modules[TOP]["children"]
    for name in modules:
        if name != TOP and children.count(name) != 1:
            fail(f"module {name} instantiated {children.count(name)} times")
    return cells, modules[TOP]["cells"]


# ---------------------------------------------------------------- timing
def section(text, name):
    match = re.search(rf"^tan-{name}-begin$(.*?)^tan-{name}-end$", text,
                      re.S | re.M)
    if not match:
        fail(f"timing section {name} missing")
    return match.group(1)


def worst_path(text, name):
    """Start, end, slack and cell chain of the worst path, or None."""
    if re.search(r"^No paths found\.$", text, re.M):
        return None
    start = re.search(r"^Startpoint:\s*(\S+)", text, re.M)
    end = re.search(r"^Endpoint:\s*(\S+)", text, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", text, re.M)
    if not (start and end and slack):
        fail(f"timing section {name} could not be parsed")
    chain = []
    for pin, kind in re.findall(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+(\S+)\s+\((\S+)\)",
                                text, re.M):
        if kind in ("in", "out"):
            continue
        instance = pin.rsplit("/", 1)[0]
        if not chain or chain[-1][0] != instance:
            chain.append((instance, kind))
    if not chain:
        fail(f"timing section {name} lists no cell on its worst path")
    return start.group(1), end.group(1), float(slack.group(1)), chain


def owner(pin):
    """Unit instance that holds a pin, or the top level."""
    for unit in expected_units():
        if pin.startswith(unit + "/"):
            return unit
    return TOP


# ---------------------------------------------------------------- report
def main():
    if len(sys.argv) != 3:
        fail("usage: tan_report.py NETLIST TIMING_LOG")
    cells, glue = unit_cells(read_netlist(sys.argv[1]))
    text = open(sys.argv[2]).read()
    overall = section(text, "timing")
    wns = re.search(r"^wns\s+(?:max\s+)?(-?[\d.]+)", overall, re.M)
    tns = re.search(r"^tns\s+(?:max\s+)?(-?[\d.]+)", overall, re.M)
    if not (wns and tns):
        fail("WNS or TNS missing from the timing report")
    paths = {"all": worst_path(overall, "timing")}
    if paths["all"] is None:
        fail("no timed path in the design")
    for name, _ in GROUPS:
        paths[name] = worst_path(section(text, name), name)

    # ------------------------------------------------------------ cells
    units = expected_units()
    rows = []
    for label, names in [
            ("root", ["u_root"]),
            ("first-level hub", ["u_upper"]),
            ("second-level hub", [f"g_hub[{h}].u_hub" for h in range(HUBS)]),
            ("leaf", [f"g_leaf[{k}].u_leaf" for k in range(LEAVES)])]:
        worst = max(names, key=lambda name: cells[name])
        least = min(cells[name] for name in names)
        rows.append((label, worst, cells[worst], least, len(names),
                     BUDGET[units[worst][0]]))
    total = sum(cells.values()) + glue

    print("Cells after synthesis, per unit type (largest instance):")
    print()
    print("| Unit | Instances | Cells | Smallest instance | Budget | Status |")
    print("|---|---|---|---|---|---|")
    misses = []
    for label, worst, count, least, instances, budget in rows:
        status = "within" if count <= budget else "over"
        if count > budget:
            misses.append(f"{label} {worst} has {count:,} cells, budget {budget:,}")
        print(f"| {label} | {instances} | {count:,} ({worst}) | {least:,} | "
              f"{budget:,} | {status} |")
    print(f"| top-level glue | 1 | {glue:,} | {glue:,} | none | |")
    print(f"| total | {len(cells) + 1} | {total:,} | | none | |")
    print()

    # ------------------------------------------------------------ timing
    print(f"Worst setup slack at {CLOCK_PERIOD} ps, slow corner, before placement:")
    print()
    print("| Path group | Slack (ps) | Cells on path | Start | End |")
    print("|---|---|---|---|---|")
    for name, label in [("all", "all paths")] + GROUPS:
        path = paths[name]
        if path is None:
            print(f"| {label} | no path | | | |")
            continue
        start, end, slack, chain = path
        print(f"| {label} | {slack:+.1f} | {len(chain)} | {start} | {end} |")
    print(f"| WNS / TNS | {float(wns.group(1)):.1f} / {float(tns.group(1)):.1f} | | | |")
    print()

    for name, label in GROUPS:
        path = paths[name]
        if path is None or path[2] >= 0:
            continue
        start, end, slack, chain = path
        misses.append(f"{label} slack {slack:+.1f} ps from {start} ({owner(start)}) "
                      f"to {end} ({owner(end)}), logic: "
                      + " ".join(kind.split("_ASAP7")[0] for _, kind in chain))

    for miss in misses:
        print(f"synth-tan: MISS {miss}")
    if not misses:
        print("synth-tan: every unit within budget, no negative slack")


if __name__ == "__main__":
    main()
