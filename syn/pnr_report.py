#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : sign-off table from the routed design
# =============================================================================
"""Reads the sign-off log of pnr_report.tcl and the detailed-route log, prints
the figures and exits non-zero when a section is missing or sign-off fails."""

import re
import sys

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr: FAIL {message}")
    sys.exit(1)


def section(text, name):
    match = re.search(rf"^hb-{name}-begin$(.*?)^hb-{name}-end$", text,
                      re.S | re.M)
    if not match:
        fail(f"section {name} missing")
    return match.group(1)


def number(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"{what} not found")
    return float(match.group(1))


def main():
    log = open(sys.argv[1]).read()
    route = open(sys.argv[2]).read()

    cells = int(number(r"^hb-cells (\d+)$", log, "cell count"))
    physical = int(number(r"^hb-physical-cells (\d+)$", log, "physical cells"))
    area_text = section(log, "area")
    area = number(r"Design area ([\d.]+) um?\^2", area_text, "design area")
    utilization = number(r"([\d.]+)% utilization", area_text, "utilization")
    unrouted = int(number(r"^hb-unrouted (\d+)$", log, "unrouted nets"))
    counts = re.findall(r"Number of violations = (\d+)", route)
    if not counts:
        fail("router violation count missing from the detailed-route log")
    violations = int(counts[-1])

    # ------------------------------------------------------------ corners
    parts = re.split(r"^hb-corner (\w+)$", log, flags=re.M)
    corner_text = dict(zip(parts[1::2], parts[2::2]))
    timing = {}
    for corner in CORNERS:
        if corner not in corner_text:
            fail(f"corner {corner} missing")
        text = corner_text[corner]
        setup = section(text, "setup")
        hold = section(text, "hold")
        power = section(text, "power")
        timing[corner] = (
            number(r"worst slack (-?[\d.]+)", setup, f"{corner} setup WNS"),
            number(r"tns (-?[\d.]+)", setup, f"{corner} setup TNS"),
            number(r"worst slack (-?[\d.]+)", hold, f"{corner} hold WNS"),
            number(r"tns (-?[\d.]+)", hold, f"{corner} hold TNS"),
            number(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", power, f"{corner} power"),
        )

    # ------------------------------------------------------------ table
    print("| Figure | Value |")
    print("|---|---|")
    print(f"| Cells (without fill and tap cells) | {cells:,} |")
    print(f"| Fill and tap cells | {physical:,} |")
    print(f"| Design area | {area:,.1f} um^2 |")
    print(f"| Utilization | {utilization:.1f} % |")
    print(f"| Unrouted nets | {unrouted} |")
    print(f"| Router DRC violations | {violations} |")
    for corner in CORNERS:
        setup_wns, setup_tns, hold_wns, hold_tns, power = timing[corner]
        print(f"| {corner} setup WNS / TNS | {setup_wns:+.1f} ps / {setup_tns:.1f} ps |")
        print(f"| {corner} hold WNS / TNS | {hold_wns:+.1f} ps / {hold_tns:.1f} ps |")
        print(f"| {corner} total power | {float(power) * 1e3:.3f} mW |")

    # ------------------------------------------------------------ sign-off
    misses = []
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if violations:
        misses.append(f"{violations} router DRC violations")
    for corner in CORNERS:
        setup_wns, _, hold_wns, _, _ = timing[corner]
        if setup_wns < 0:
            misses.append(f"negative setup slack at {corner}")
        if hold_wns < 0:
            misses.append(f"negative hold slack at {corner}")
    if misses:
        fail("sign-off: " + ", ".join(misses))
    print("pnr: sign-off met")


if __name__ == "__main__":
    main()
