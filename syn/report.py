#!/usr/bin/env python3
# =============================================================================
# report.py : cell counts, storage check and worst setup slack
# =============================================================================
"""Reads the synthesized netlist and the timing log, prints the results
table and exits non-zero when a section is missing or a check fails."""

import json
import math
import re
import sys

UNITS = ["hb_bist", "hb_cmp", "hb_fc", "hb_ra", "hb_rep", "hb_fuse", "hb_csr"]
CELL_TARGET = 30000
SPARE_ROWS, SPARE_COLS, ROW_BITS, COL_BITS = 5, 5, 10, 10
STORAGE = ["slot_kind_reg", "slot_row_reg", "slot_col_reg",
           "rspill_valid_reg", "rspill_col_reg", "rspill_ptr_valid_reg",
           "rspill_ptr_reg", "cspill_valid_reg", "cspill_row_reg",
           "cspill_ptr_valid_reg", "cspill_ptr_reg"]


def fail(message):
    print(f"synth: FAIL {message}")
    sys.exit(1)


def modules(netlist):
    """Maps each module name to its list of (cell type, instance name)."""
    result = {}
    current = None
    cell = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
    for line in open(netlist):
        head = re.match(r"^\s*module\s+(\\\S+|[\w$]+)", line)
        if head:
            current = head.group(1).lstrip("\\")
            result[current] = []
            continue
        if line.strip().startswith("endmodule"):
            current = None
            continue
        match = cell.match(line)
        if current and match and match.group(1) not in ("module", "input",
                                                         "output", "wire",
                                                         "assign", "inout"):
            result[current].append((match.group(1), match.group(2)))
    return result


def unit_of(name):
    for unit in UNITS:
        if name == unit or name.endswith("\\" + unit) or \
                re.search(rf"(^|[$.\\]){unit}($|[$.])", name):
            return unit
    return None


def main():
    netlist, timing = sys.argv[1], sys.argv[2]
    table = modules(netlist)
    if not table:
        fail("no module in the netlist")

    # cells per unit
    counts = {}
    for name, cells in table.items():
        unit = unit_of(name)
        key = unit if unit else "top"
        sub = [c for c in cells if unit_of(c[0]) is None]
        counts[key] = counts.get(key, 0) + len(sub)
    missing = [u for u in UNITS if u not in counts]
    if missing:
        fail("units not kept as modules: " + ", ".join(missing))
    total = sum(counts.values())

    # collector storage, counted on the coarse netlist where every flop bit
    # still carries the names of its wire; a storage register that drives its
    # port directly keeps only the port name (slot_kind for slot_kind_reg)
    coarse = json.load(open(sys.argv[3]))["modules"]
    fc_names = [n for n in coarse if unit_of(n) == "hb_fc"]
    if len(fc_names) != 1:
        fail("collector module not found in the coarse netlist")
    fc = coarse[fc_names[0]]
    names = {}
    for net, value in fc["netnames"].items():
        for bit in value["bits"]:
            names.setdefault(bit, set()).add(net.split(".")[-1])
    wanted = set(STORAGE) | {r[:-len("_reg")] for r in STORAGE}
    named = []
    other = 0
    for cell in fc["cells"].values():
        if "dff" not in cell["type"]:
            continue
        for bit in cell["connections"]["Q"]:
            if names.get(bit, set()) & wanted:
                named.append(bit)
            else:
                other += 1
    slots = SPARE_ROWS + SPARE_COLS
    pointer = math.ceil(math.log2(slots))
    closed = slots * (2 * ROW_BITS + 2 * COL_BITS + 6 + 2 * pointer + 2)

    # timing
    text = open(timing).read()
    if "hb-timing-begin" not in text or "hb-timing-end" not in text:
        fail("timing report incomplete")
    wns = re.search(r"^wns\s+(?:max\s+)?(-?[\d.]+)", text, re.M)
    tns = re.search(r"^tns\s+(?:max\s+)?(-?[\d.]+)", text, re.M)
    start = re.search(r"^Startpoint:\s*(\S+)", text, re.M)
    end = re.search(r"^Endpoint:\s*(\S+)", text, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack", text, re.M)
    if not (wns and tns and start and end and slack):
        fail("timing report could not be parsed")
    inner = re.search(r"hb-register-begin(.*)hb-register-end", text, re.S)
    if not inner:
        fail("register-to-register report missing")
    inner = inner.group(1)
    reg_start = re.search(r"^Startpoint:\s*(\S+)", inner, re.M)
    reg_end = re.search(r"^Endpoint:\s*(\S+)", inner, re.M)
    reg_slack = re.search(r"^\s*(-?[\d.]+)\s+slack", inner, re.M)
    if not (reg_start and reg_end and reg_slack):
        fail("register-to-register report could not be parsed")

    print("| Figure | Value |")
    print("|---|---|")
    print(f"| total cells (target < {CELL_TARGET}) | {total} |")
    for unit in UNITS + ["top"]:
        print(f"| cells {unit} | {counts.get(unit, 0)} |")
    print(f"| collector storage flops (closed form {closed}) | {len(named)} |")
    print(f"| collector control flops | {other} |")
    print(f"| worst setup slack at 2222 ps (ps) | {slack.group(1)} |")
    print(f"| worst path | {start.group(1)} -> {end.group(1)} |")
    print(f"| worst register-to-register slack (ps) | {reg_slack.group(1)} |")
    print(f"| worst register path | {reg_start.group(1)} -> "
          f"{reg_end.group(1)} |")
    print(f"| total negative slack (ps) | {tns.group(1)} |")

    status = 0
    if len(named) != closed:
        print(f"synth: FAIL storage flops {len(named)} != closed form {closed}")
        status = 1
    if total >= CELL_TARGET:
        print(f"synth: MISS cell count {total} >= {CELL_TARGET}")
    if float(slack.group(1)) < 0:
        print(f"synth: MISS negative setup slack {slack.group(1)} ps")
    sys.exit(status)


if __name__ == "__main__":
    main()
