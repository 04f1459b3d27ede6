#!/usr/bin/env python3
# =============================================================================
# cover_report.py : covergroup bins hit and holes per build
# =============================================================================

import argparse
import collections
import glob
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")

# One coverage point per line: C '<key>' <count>, the key being fields
# separated by \001, each a name and a value separated by \002.
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, totals, sources):
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit("cover_report: %s:%d: unparsed line" % (path, number))
            fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")
                          if "\x02" in field)
            if fields.get("t") != "covergroup":
                continue
            sources.add(os.path.basename(fields.get("f", "")))
            name = fields.get("h", "")
            name = re.sub(r"^__vlAnonCG_", "", name)
            totals[name] += int(match.group(2))


def build_of(path):
    match = re.search(r"tb_(\w+?)[/\\]", path)
    return match.group(1) if match else "all"


def read_exclusions():
    """Covergroup entries of the shared exclusion file, whose lines are
    file:kind:snippet and a reason; the snippet of a covergroup entry is the
    bin path."""
    rules = []
    if not os.path.exists(EXCLUSIONS):
        return rules
    for number, line in enumerate(open(EXCLUSIONS), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        parts = fields[0].split(":", 2)
        if len(parts) != 3 or len(fields) < 2:
            sys.exit("cover_report: %s:%d: file:kind:snippet and a reason expected"
                     % (EXCLUSIONS, number))
        if parts[1] == "covergroup":
            rules.append({"build": "*", "file": parts[0], "bin": parts[2], "reason": fields[1],
                          "used": False})
    return rules


def excluded(rules, build, name):
    for rule in rules:
        if rule["build"] in ("*", build) and rule["bin"] == name:
            rule["used"] = True
            return rule["reason"]
    return None


def main():
    parser = argparse.ArgumentParser(description="Covergroup bins and holes of coverage data.")
    parser.add_argument("paths", nargs="*", default=[os.path.join(ROOT, "build", "cover")],
                        help="coverage data files, or folders searched for tb_*/cov/*.dat; "
                             "build=path names the build of its files")
    parser.add_argument("--holes", action="store_true", help="print only the holes")
    args = parser.parse_args()

    files = []
    labels = {}
    for argument in args.paths:
        match = re.match(r"^(\w+)=(.+)$", argument)
        path = match.group(2) if match else argument
        if os.path.isdir(path):
            found = sorted(glob.glob(os.path.join(path, "**", "cov", "*.dat"), recursive=True))
            found = found or sorted(glob.glob(os.path.join(path, "*.dat")))
        elif os.path.isfile(path):
            found = [path]
        else:
            sys.exit("cover_report: %s not found" % path)
        for name in found:
            files.append(name)
            labels[name] = match.group(1) if match else build_of(name)
    if not files:
        sys.exit("cover_report: no coverage data files found")

    # An exclusion applies only to the covergroup files in the data, so the
    # network and the controller can be reported apart.
    builds = collections.OrderedDict()
    sources = set()
    for path in files:
        totals = builds.setdefault(labels[path], collections.Counter())
        read_points(path, totals, sources)
    if not any(builds.values()):
        sys.exit("cover_report: the data files hold no covergroup bins")

    rules = [rule for rule in read_exclusions() if rule["file"] in sources]
    bins = hit = waived = holes = 0
    failed_builds = set()
    for build, totals in builds.items():
        print("== %s build (%d files)" % (build, sum(labels[f] == build for f in files)))
        for name in sorted(totals):
            count = totals[name]
            bins += 1
            if count:
                hit += 1
                if not args.holes:
                    print("  %-64s %8d" % (name, count))
                continue
            reason = excluded(rules, build, name)
            if reason:
                waived += 1
                print("  %-64s excluded: %s" % (name, reason))
            else:
                holes += 1
                failed_builds.add(build)
                print("  %-64s HOLE" % name)
    unused = [rule["bin"] for rule in rules if not rule["used"]]
    for name in unused:
        print("cover_report: FAIL exclusion %s matches no hole" % name)
    print("covergroups: %d bins, %d hit, %d excluded, %d holes" % (bins, hit, waived, holes))
    failed = len(failed_builds) + (1 if unused else 0)
    print("%d passed, %d failed" % (len(builds) - len(failed_builds), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
