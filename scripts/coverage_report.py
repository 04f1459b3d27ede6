#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge run coverage, report per RTL unit
# =============================================================================

import argparse
import collections
import math
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
UNITS = ("hb_bist", "hb_cmp", "hb_fc", "hb_ra", "hb_rep", "hb_fuse", "hb_csr")
TAN_UNITS = ("hb_tan_link", "hb_tan_leaf", "hb_tan_hub", "hb_tan_root")
METRICS = ("lines", "branches")

# Point kinds of Verilator line coverage (the o field). A block is the body
# of a process. Every other kind is one arm of a decision: an if or else arm
# (an empty else included), an arm of an else-if chain, a case item, or one
# side of a ?: operator.
BLOCK_KINDS = {"block"}
ARM_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
CODE_TYPES = {"line", "branch"}
USER_TYPES = {"user", "covergroup"}


class CoverageError(Exception):
    pass


# ------------------------------------------------------------------ runs
def read_runs(path):
    """Run, binary, data file and, where the bench keeps its own, the file
    of known failures."""
    runs = collections.OrderedDict()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split()
            if not fields:
                continue
            if len(fields) not in (3, 4):
                raise CoverageError("%s:%d: expected run, binary, data file and an optional "
                                    "known failure file" % (path, number))
            runs.setdefault(fields[0], (fields[1], fields[2], fields[3] if len(fields) == 4 else None))
    if not runs:
        raise CoverageError("%s lists no runs" % path)
    return runs


def read_known(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            known[fields[0]] = fields[1] if len(fields) > 1 else "no reason given"
    return known


def known_reason(known, label):
    """Same keys as run_tests.sh: test, test:seed, build/test, build/test:seed."""
    build, run = label.split("/", 1)
    name, seed = run.split(":")[0], run.split(":")[1]
    for key in (name, "%s:%s" % (name, seed), "%s/%s" % (build, name),
                "%s/%s:%s" % (build, name, seed)):
        if key in known:
            return known[key]
    return None


def check_runs(runs, known, since):
    """Data files that are current, the runs left out with their reasons, and
    the problems that fail the report."""
    current = []
    left_out = []
    problems = []
    reused = 0
    bench_known = {}
    for label, (binary, data, known_path) in runs.items():
        reason = None
        if not os.path.exists(binary):
            reason = "binary %s is missing" % binary
        elif not os.path.exists(data):
            reason = "no data file %s" % data
        elif os.path.getmtime(data) < os.path.getmtime(binary):
            reason = "data file %s is older than %s" % (data, binary)
        elif os.path.getsize(data) == 0:
            reason = "data file %s is empty" % data
        if reason is None:
            current.append(data)
            if os.path.getmtime(data) < since:
                reused += 1
            continue
        if known_path is not None:
            if known_path not in bench_known:
                if not os.path.exists(known_path):
                    raise CoverageError("known failure file %s is missing" % known_path)
                bench_known[known_path] = read_known(known_path)
            known_failure = known_reason(bench_known[known_path], label)
        elif label.startswith("unit_"):
            known_failure = None
        else:
            known_failure = known_reason(known, label)
        if known_failure is not None:
            left_out.append("%s: %s (known failure: %s)" % (label, reason, known_failure))
        else:
            problems.append("%s: %s" % (label, reason))
    return current, left_out, problems, reused


# ------------------------------------------------------------------ data
def merge(files, merged):
    # verilator_coverage takes many files at once; batches keep the command
    # line short.
    batch = 200
    parts = []
    for start in range(0, len(files), batch):
        part = "%s.part%d" % (merged, len(parts))
        subprocess.run(["verilator_coverage", "--write", part] + files[start:start + batch],
                       check=True, stdout=subprocess.DEVNULL)
        parts.append(part)
    if len(parts) == 1:
        os.replace(parts[0], merged)
    else:
        subprocess.run(["verilator_coverage", "--write", merged] + parts,
                       check=True, stdout=subprocess.DEVNULL)
        for part in parts:
            os.remove(part)


POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            if not match:
                raise CoverageError("%s:%d: unparsed line" % (path, number))
            fields = {}
            for item in match.group(1).split("\001"):
                if not item:
                    continue
                if "\002" not in item:
                    raise CoverageError("%s:%d: unparsed field %r" % (path, number, item))
                key, value = item.split("\002", 1)
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise CoverageError("%s:%d: point without %s" % (path, number, key))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


class Point:
    """One coverage point summed over instances, parameter sets and builds."""

    def __init__(self, fields):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.type = fields["t"]
        self.kind = fields.get("o", "")
        self.name = fields.get("h", "") if self.type == "covergroup" else ""
        self.page = fields.get("page", "")
        self.lines = line_set(fields.get("S", ""))
        self.count = 0
        self.excluded_by = None


def aggregate(raw):
    points = collections.OrderedDict()
    for fields in raw:
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
               fields.get("o", ""), fields.get("h", "") if fields["t"] == "covergroup" else "")
        point = points.get(key)
        if point is None:
            point = points[key] = Point(fields)
        point.lines |= line_set(fields.get("S", ""))
        point.count += fields["count"]
    return list(points.values())


def unit_of(path):
    """hb_<folder> for RTL under rtl/<folder>/, hb_tan_<folder> under
    rtl/tan/<folder>/, and the unit a checker or covergroup file names for
    the rest (hb_fuse_checker.sv: hb_fuse)."""
    parts = os.path.normpath(path).split(os.sep)
    if "rtl" in parts:
        index = parts.index("rtl")
        if parts[index + 1:index + 2] == ["tan"] and index + 3 < len(parts):
            return "hb_tan_" + parts[index + 2]
        if index + 2 < len(parts):
            return "hb_" + parts[index + 1]
    base = os.path.basename(path)
    for unit in TAN_UNITS + UNITS:
        if base.startswith(unit + "_") or base.startswith(unit + "."):
            return unit
    return "other"


# ------------------------------------------------------------ exclusions
class Source:
    def __init__(self):
        self.files = {}

    def lines(self, path):
        if path not in self.files:
            full = path if os.path.isabs(path) else os.path.join(ROOT, path)
            try:
                with open(full, errors="replace") as handle:
                    self.files[path] = handle.read().split("\n")
            except OSError:
                raise CoverageError("source %s of a coverage point cannot be read" % path)
        return self.files[path]

    def text(self, point):
        """Source of the point's first line and of every line it lists, with
        all white space removed."""
        lines = self.lines(point.file)
        numbers = sorted({point.line} | point.lines)
        return "".join(re.sub(r"\s+", "", lines[n - 1]) for n in numbers if 0 < n <= len(lines))

    def function_span(self, path, name):
        """First and last line of function name, or None."""
        lines = self.lines(path)
        start = None
        for number, text in enumerate(lines, 1):
            if start is None and re.match(r"\s*function\b.*\b%s\b" % re.escape(name), text):
                start = number
            elif start is not None and re.match(r"\s*endfunction\b", text):
                return start, number
        return None


def read_exclusions(path):
    entries = []
    if not os.path.exists(path):
        raise CoverageError("exclusion file %s is missing" % path)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            parts = fields[0].split(":", 2)
            if len(parts) != 3 or not all(parts):
                raise CoverageError("%s:%d: name must be file:kind:snippet" % (path, number))
            if len(fields) < 2:
                raise CoverageError("%s:%d: %s has no reason" % (path, number, fields[0]))
            entries.append({"name": fields[0], "file": parts[0], "kind": parts[1],
                            "snippet": parts[2], "reason": fields[1], "points": []})
    return entries


def file_matches(point_file, name):
    return point_file == name or point_file.endswith("/" + name)


def entry_matches(entry, point, source):
    if entry["kind"] == "function":
        if point.type not in CODE_TYPES:
            return False
        span = source.function_span(point.file, entry["snippet"])
        return span is not None and span[0] <= point.line <= span[1]
    if entry["kind"] not in (point.kind, point.type):
        return False
    if point.type == "covergroup":
        return entry["snippet"] in point.name
    return entry["snippet"] in source.text(point)


def apply_exclusions(entries, points, source):
    for entry in entries:
        for point in points:
            if not file_matches(point.file, entry["file"]):
                continue
            if entry_matches(entry, point, source):
                entry["points"].append(point)
                if point.excluded_by is None:
                    point.excluded_by = entry["name"]


# ---------------------------------------------------------------- metrics
def unit_metrics(points):
    """Hit and total lines and branch arms per unit, after exclusions.

    A line is any source line that a line or branch point lists; it is hit
    when one of the points that list it was hit."""
    line_hits = collections.defaultdict(dict)
    arms = collections.defaultdict(lambda: [0, 0])
    for point in points:
        if point.type not in CODE_TYPES or point.excluded_by is not None:
            continue
        unit = unit_of(point.file)
        for number in point.lines:
            key = (point.file, number)
            line_hits[unit][key] = line_hits[unit].get(key, False) or point.count > 0
        if point.kind in ARM_KINDS:
            arms[unit][1] += 1
            arms[unit][0] += point.count > 0
        elif point.kind not in BLOCK_KINDS:
            raise CoverageError("%s:%d: unknown point kind %r" % (point.file, point.line, point.kind))
    result = {}
    for unit in set(line_hits) | set(arms):
        lines = line_hits[unit]
        result[unit] = {"lines": (sum(lines.values()), len(lines)),
                        "branches": tuple(arms[unit])}
    return result


# Shown rounded down, so a figure that misses the target never reads as it.
def percent(hit, total):
    return math.floor(1000.0 * hit / total) / 10.0 if total else 0.0


def write_holes(points, source, path):
    """Every missed line and arm, by file and line, for finding tests."""
    with open(path, "w") as handle:
        for point in sorted(points, key=lambda p: (p.file, p.line, p.kind)):
            if point.type not in CODE_TYPES or point.count > 0:
                continue
            lines = source.lines(point.file)
            text = lines[point.line - 1].strip() if 0 < point.line <= len(lines) else ""
            mark = "excluded" if point.excluded_by else "missed"
            handle.write("%s %s:%d %s %s lines=%s | %s\n" % (
                mark, point.file, point.line, point.type, point.kind,
                ",".join(str(n) for n in sorted(point.lines)), text))


def print_table(metrics, checked, unchecked, width):
    print("%-*s %17s %8s %17s %8s" % (width, "Unit", "Lines hit", "", "Branches hit", ""))
    for unit in checked + unchecked:
        if unit not in metrics:
            continue
        row = metrics[unit]
        cells = []
        for metric in METRICS:
            hit, total = row[metric]
            cells.append("%8d / %6d %7.1f%%" % (hit, total, percent(hit, total)))
        note = "" if unit in checked else "  (not checked)"
        print("%-*s %s %s%s" % (width, unit, cells[0], cells[1], note))


# ------------------------------------------------------------------ main
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--since", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--flags", default="")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    passed = 0
    failed = 0
    try:
        runs = read_runs(args.runs)
        current, left_out, problems, reused = check_runs(runs, read_known(args.known), args.since)
        print("coverage: flags %s" % args.flags)
        print("coverage: %d runs, %d data files current (%d reused, %d written by this target)"
              % (len(runs), len(current), reused, len(current) - reused))
        for text in left_out:
            print("coverage: left out %s" % text)
        for text in problems:
            print("coverage: FAIL %s" % text)
        if problems:
            raise CoverageError("%d runs have no current data" % len(problems))

        merged = os.path.join(args.out, "merged.dat")
        merge(current, merged)
        points = aggregate(parse_points(merged))
        source = Source()
        entries = read_exclusions(args.exclusions)
        apply_exclusions(entries, points, source)
        metrics = unit_metrics(points)
        write_holes(points, source, os.path.join(args.out, "holes.txt"))

        # -------------------------------------------------------- table
        print("coverage: a line is a source line listed by a line or branch point, hit when")
        print("coverage: one of its points was hit; a branch is an if or else arm (an empty")
        print("coverage: else included), an else-if arm, a case item or a side of ?:")
        print("")
        network = tuple(sorted(u for u in metrics if u.startswith("hb_tan_")))
        others = tuple(sorted(set(metrics) - set(UNITS) - set(network)))
        print_table(metrics, UNITS, others, 8)
        print("")
        print_table(metrics, TAN_UNITS, tuple(u for u in network if u not in TAN_UNITS), 12)
        print("")

        # ------------------------------------------------------- checks
        for unit in UNITS + TAN_UNITS:
            for metric in METRICS:
                hit, total = metrics.get(unit, {}).get(metric, (0, 0))
                if total == 0:
                    print("FAIL %s %s: no coverage points" % (unit, metric))
                    failed += 1
                    continue
                value = percent(hit, total)
                verdict = "PASS" if 100.0 * hit >= args.target * total else "FAIL"
                print("%s %s %s %.1f%% (target %g%%)" % (verdict, unit, metric, value, args.target))
                if verdict == "PASS":
                    passed += 1
                else:
                    failed += 1

        # --------------------------------------------------- exclusions
        print("")
        print("Exclusions (%s): %d" % (args.exclusions, len(entries)))
        for entry in entries:
            if not entry["points"]:
                print("FAIL exclusion %s matches no coverage point" % entry["name"])
                failed += 1
                continue
            # An exclusion names code that no run can reach, so a hit
            # contradicts its reason.
            hit = sum(1 for point in entry["points"] if point.count > 0)
            lines = sorted({p.line for p in entry["points"]})
            where = "%s:%s" % (os.path.basename(entry["points"][0].file),
                               ",".join(str(n) for n in lines))
            if hit:
                print("FAIL exclusion %s: %d of its %d points are hit" % (
                    entry["name"], hit, len(entry["points"])))
                failed += 1
            else:
                print("  %s: %d points at %s" % (entry["name"], len(entry["points"]), where))

        # --------------------------------------------------- user points
        user = [p for p in points if p.type in USER_TYPES]
        print("")
        if not user:
            print("Covergroups and cover properties: none in the data (no --coverage-user in the flags)")
        else:
            groups = collections.OrderedDict()
            for point in sorted(user, key=lambda p: (p.file, p.page, p.line, p.name)):
                groups.setdefault((point.file, point.page), []).append(point)
            print("Covergroups and cover properties (reported, no target):")
            for (path, page), members in groups.items():
                counted = [p for p in members if p.excluded_by is None]
                hit = sum(1 for p in counted if p.count > 0)
                print("  %s %s: %d of %d hit" % (os.path.basename(path), page, hit, len(counted)))
                for point in members:
                    label = point.name or "line %d" % point.line
                    state = "excluded" if point.excluded_by else str(point.count)
                    print("    %-40s %s" % (label, state))
        other = collections.Counter(p.type for p in points if p.type not in CODE_TYPES | USER_TYPES)
        for kind, count in sorted(other.items()):
            print("coverage: %d %s points in the data are not reported" % (count, kind))
    except (CoverageError, subprocess.CalledProcessError, OSError) as error:
        print("coverage: FAIL %s" % error)
        failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
