#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
# Survivors still waiting for a test, each with its reason. They are counted
# on their own line as known failures, like the listed test failures.
OPEN = os.path.join(ROOT, "dv", "mutants_open.txt")
WORK = os.path.join(ROOT, "build", "mutants")

UNITS = ("bist", "cmp", "fc", "ra", "rep", "fuse", "csr")
DRAW_SOURCE = "yes hamlet"
DRAW_COUNT = {"control": 15, "datapath": 15}
WAIVER_LIMIT = 2

# Access network units, drawn apart from the controller with a source of
# their own, so that the controller draw is left as it was.
NETWORK_UNITS = ("tan_link", "tan_leaf", "tan_hub", "tan_root")
NETWORK_SOURCE = "yes hamlet network"
NETWORK_COUNT = {"control": 7, "datapath": 7}

TITLE = ("# Deliberate test bugs: each row is a one-line RTL fault applied to a "
         "copy under build/mutants by scripts/mutants.py, never to the product.")
COLUMNS = ("id", "unit", "file", "line", "class", "old", "new", "test",
           "status", "waiver")

# ------------------------------------------------------------------ operators
# The first operator that matches a line is applied at its leftmost match.
# Matches inside bit selects and on the nonblocking assignment are skipped.
OPERATORS = (
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<= )&(?= )", "|"),
    (r"(?<= )\|(?= )", "&"),
    (r"(?<![<])<(?![<=])", "<="),
    (r"(?<![<>=!])<=", "<"),
    (r"(?<![>=-])>(?![>=])", ">="),
    (r"(?<![>])>=", ">"),
    (r"\+ 1(?![\d'.])", "+ 2"),
    (r"- 1(?![\d'.])", "- 2"),
    (r"(?<![\d'])1'b1(?![01xXzZ_])", "1'b0"),
    (r"(?<![\d'])1'b0(?![01xXzZ_])", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
)

# ------------------------------------------------------------------ tests
# Top-level run expected to catch a mutant, by unit and class, on the small
# build. A line that mentions an abort goes to the unit's abort test.
TESTS = {
    ("bist", "control"): "small/stuck_at:1",
    ("bist", "datapath"): "small/coupling:1",
    ("cmp", "control"): "small/col_fail:1",
    ("cmp", "datapath"): "small/random:11",
    ("fc", "control"): "small/random:12",
    ("fc", "datapath"): "small/random:13",
    ("ra", "control"): "small/random:14",
    ("ra", "datapath"): "small/largest:1",
    ("rep", "control"): "small/spares_used:1",
    ("rep", "datapath"): "small/fuse_reload:1",
    ("fuse", "control"): "small/fuse_reload:1",
    ("fuse", "datapath"): "small/fuse_reload:1",
    ("csr", "control"): "small/reset_busy:1",
    ("csr", "datapath"): "small/registers:1",
}
ABORT_TESTS = {"csr": "small/abort:1", "fuse": "small/fuse_abort:1"}

# Network runs of the stress bench, by unit and class
NETWORK_TESTS = {
    ("tan_link", "control"): "tan/random:14",
    ("tan_link", "datapath"): "tan/random:15",
    ("tan_leaf", "control"): "tan/first_cycle:1",
    ("tan_leaf", "datapath"): "tan/random:16",
    ("tan_hub", "control"): "tan/broadcast:1",
    ("tan_hub", "datapath"): "tan/random:17",
    ("tan_root", "control"): "tan/random:18",
    ("tan_root", "datapath"): "tan/registers:1",
}
TESTS.update(NETWORK_TESTS)

# ------------------------------------------------------------------ line scan
SKIP_HEAD = re.compile(r"(module|endmodule|input|output|inout|reg|integer|genvar|"
                       r"localparam|parameter|function|endfunction|task|for|"
                       r"initial|generate|endgenerate|`)\b")
CONTROL_NAME = re.compile(r"state|valid|ready|busy|done|start|abort|pending|active|"
                          r"running|idle|last|stall|enable|flush|phase|advance|"
                          r"accept|hold|issue|finish|stop|req|ack|grant|\bgo\b|fire")
CONTROL_HEAD = re.compile(r"(end\s+)?(else\s+)?(if|case[xz]?)\s*\(")
KEYWORDS = {"assign", "wire", "end", "else", "begin", "always", "posedge"}
SYSTEM_CALL = re.compile(r"\$(display|write|error|fatal|finish|stop|info|warning)")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def masked(code):
    """Blank out selects, replication counts and a nonblocking assignment."""
    out = list(code)
    depth = 0
    for k, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            out[k] = "\0"
        if char == "]" and depth:
            depth -= 1
    text = "".join(out)
    text = re.sub(r"\{[^{}]*\{", lambda m: "{" + "\0" * (len(m.group()) - 2) + "{", text)
    assign = re.match(r"\s*(end\s+else\s+)?[\w.\0]+\s*<=", text)
    if assign:
        text = text[:assign.end() - 2] + "\0\0" + text[assign.end():]
    return text


def mutate(text):
    code = code_part(text)
    search = masked(code)
    for pattern, replacement in OPERATORS:
        hit = re.search(pattern, search)
        if hit:
            return text[:hit.start()] + replacement + text[hit.end():]
    return None


def scan(path):
    """Yield (line number, old, new, class) for every mutable logic line."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    head = None
    reset_level = 0
    in_block = False
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block:
            if "*/" not in text:
                continue
            text = " " * (text.index("*/") + 2) + text[text.index("*/") + 2:]
            in_block = False
        text = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group()), text)
        if "/*" in text:
            text = text[:text.index("/*")]
            in_block = True
        code = code_part(text).strip()
        if not code:
            continue

        # Reset values are left out, because most are overwritten before use
        # and each survivor would need its own equivalence proof.
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin", code):
            reset_level = 1
            continue
        if reset_level:
            for word in re.findall(r"\b(begin|end)\b", code):
                reset_level += 1 if word == "begin" else -1
                if not reset_level:
                    break
            if reset_level:
                continue

        if head is None:
            head = code

        logic = (not SKIP_HEAD.match(head) or (head.startswith("wire") and "=" in head))
        if logic and "\t" not in raw and not SYSTEM_CALL.search(code) and "rst_n" not in code:
            new = mutate(raw)
            if new is not None:
                name = next((word for word in re.findall(r"[A-Za-z_]\w*", head)
                             if word not in KEYWORDS), "")
                control = (CONTROL_HEAD.match(head) or CONTROL_NAME.search(name)
                           or "state_reg" in code)
                yield number, raw.strip(), new.strip(), "control" if control else "datapath"

        if re.search(r"(;|\bbegin|\bend|\bendcase|\belse)$", code) or code.endswith(":"):
            head = None


def unit_folder(unit):
    if unit in NETWORK_UNITS:
        return os.path.join("rtl", "tan", unit[len("tan_"):])
    return os.path.join("rtl", unit)


def candidates(units=UNITS):
    pool = {"control": [], "datapath": []}
    for unit in units:
        folder = os.path.join(ROOT, unit_folder(unit))
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(unit_folder(unit), name)
            for number, old, new, kind in scan(os.path.join(ROOT, path)):
                pool[kind].append((unit, path, number, old, new))
    return pool


def shuffled(items, source=DRAW_SOURCE):
    keys = ["%s:%d" % (item[1], item[2]) for item in items]
    order = subprocess.run(["bash", "-c", "shuf --random-source=<(%s)" % source],
                           input="\n".join(keys) + "\n", capture_output=True,
                           text=True, check=True).stdout.split()
    lookup = dict(zip(keys, items))
    return [lookup[key] for key in order]


# ------------------------------------------------------------------ table
def read_table(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if line and not line.startswith("#")]
    if not body or tuple(body[0].split("\t")) != COLUMNS:
        sys.exit("mutants: %s has no header row" % path)
    rows = []
    for line in body[1:]:
        fields = line.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return comments, rows


def write_table(path, comments, rows):
    with open(path, "w") as handle:
        for line in comments:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS).rstrip("\t") + "\n")


# ------------------------------------------------------------------ draw
def shares(items, total):
    """Split a class's rows over the units by their line counts."""
    sizes = {}
    for item in items:
        sizes[item[0]] = sizes.get(item[0], 0) + 1
    exact = {unit: total * size / len(items) for unit, size in sizes.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    spare = total - sum(share.values())
    for unit in sorted(exact, key=lambda unit: (share[unit] - exact[unit], unit))[:spare]:
        share[unit] += 1
    return share


def draw(args):
    if os.path.exists(TABLE) and not args.add and not args.network:
        sys.exit("mutants: %s exists, later draws only add rows (--add N)" % TABLE)
    comments, rows = read_table(TABLE) if os.path.exists(TABLE) else ([TITLE], [])

    # The network draws from its own units with its own source.
    units, source, counts = UNITS, DRAW_SOURCE, dict(DRAW_COUNT)
    network = args.network or bool(set(args.units or ()) & set(NETWORK_UNITS))
    if network:
        if set(args.units or NETWORK_UNITS) - set(NETWORK_UNITS):
            sys.exit("mutants: network and controller units are drawn apart")
        units, source, counts = NETWORK_UNITS, NETWORK_SOURCE, dict(NETWORK_COUNT)
        if args.network and any(row["unit"] in NETWORK_UNITS for row in rows):
            sys.exit("mutants: network rows exist, later draws only add rows (--add N)")
    if args.add:
        counts = {kind: (args.add if kind == args.kind else 0) for kind in counts}
    taken = {(row["file"], row["old"]) for row in rows}
    serial = max([int(row["id"][1:]) for row in rows] + [0])
    pool = candidates(units)

    # A first draw gives each unit its share, a later one takes lines as they come.
    for kind in ("control", "datapath"):
        drawn = 0
        share = shares(pool[kind], counts[kind])
        if args.add:
            share = {unit: counts[kind] for unit in (args.units or units)}
        for unit, path, number, text, new in shuffled(pool[kind], source):
            if drawn == counts[kind]:
                break
            if (path, text) in taken or not share.get(unit):
                continue
            taken.add((path, text))
            share[unit] -= 1
            serial += 1
            drawn += 1
            test = TESTS[(unit, kind)]
            if unit in ABORT_TESTS and "abort" in code_part(text):
                test = ABORT_TESTS[unit]
            rows.append({"id": "m%02d" % serial, "unit": unit, "file": path,
                         "line": str(number), "class": kind, "old": text,
                         "new": new, "test": test, "status": "", "waiver": ""})
            print("m%02d %-8s %s:%d %s" % (serial, kind, path, number, text))
        if drawn < counts[kind]:
            sys.exit("mutants: only %d %s lines left to draw" % (drawn, kind))
    write_table(TABLE, comments, rows)


# ------------------------------------------------------------------ run
def locate(lines, row):
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    same = [k + 1 for k, line in enumerate(lines) if line.strip() == row["old"]]
    return same[0] if len(same) == 1 else None


def copy_tree(place):
    shutil.rmtree(place, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(place, folder))


def bench(build):
    """Makefile fragment, jobs variable and binary of a build name: tb_small
    style names are the top-level testbench, unit_small the unit bench and
    tan the access network stress bench."""
    if build.startswith("unit_"):
        return "dv/unit.mk", "UNIT_JOBS", "build/%s/Vtb_fc_ra" % build
    if build == "tan":
        return "dv/tan/tan_tests.mk", "TAN_JOBS", "build/tan/stress/Vtb_tan_stress"
    return "dv/tests.mk", "TB_JOBS", "build/tb_%s/Vtb_%s" % (build, build)


def build_tb(place, build, build_jobs):
    fragment, jobs, binary = bench(build)
    with open(os.path.join(place, "build_%s.log" % build), "w") as log:
        made = subprocess.run(["make", "--no-print-directory", "-f", fragment,
                               "%s=%d" % (jobs, build_jobs), binary],
                              cwd=place, stdout=log, stderr=subprocess.STDOUT)
    return made.returncode == 0 and os.path.exists(os.path.join(place, binary))


def run_test(place, test, timeout):
    build, run = test.split("/", 1)
    fields = run.split(":")
    name, seed = fields[0], fields[1]
    log_path = os.path.join(place, "%s_%s_%s.log" % (build, name, seed))
    command = [bench(build)[2], "+TEST=" + name, "+SEED=" + seed,
               "+verilator+seed+" + seed, "+verilator+rand+reset+2"]
    if len(fields) > 2:
        command.append("+PATTERNS=" + fields[2])
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, cwd=place, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    with open(log_path, errors="replace") as log:
        text = log.read()

    # A FAIL line covers the scoreboard, the hang check and the cycle watchdog.
    if re.search(r"^FAIL", text, re.M) or "Assertion failed" in text:
        return "killed"
    if code == 0 and re.search(r"^PASS ", text, re.M):
        return "survived"
    if re.search(r"%(Fatal|Error)", text):
        return "killed"
    return "error"


EQY_SCRIPT = """[gold]
read_slang -I{root}/rtl/include {gold} --top {top}
prep -top {top}
memory_map

[gate]
read_slang -I{root}/rtl/include {gate} --top {top}
prep -top {top}
memory_map
{match}
[strategy simple]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def file_list(name):
    """Verilog files of a file list, nested lists included."""
    files = []
    for line in open(os.path.join(ROOT, name)):
        line = line.strip()
        if line.startswith("-f "):
            files += file_list(line[3:].strip())
        elif line.endswith(".v"):
            files.append(line)
    return files


def prove(place, row, timeout):
    """Equivalence of the unit with and without the change, by eqy, at the
    default (large build) parameters. A network unit is proved inside the
    sixteen-leaf synthesis tree."""
    unit = "hb_" + row["unit"]
    if row["unit"] in NETWORK_UNITS:
        unit = "hb_tan_synth"
        files = file_list("rtl/hb_tan.f")
    else:
        files = file_list(os.path.join("rtl", unit + ".f"))
    # eqy:nomatch=a,b leaves the named internal nets unmatched, so that a net
    # whose value differs only where nothing reads it is proved through the
    # logic behind it
    match = ""
    if row["test"].startswith("eqy:nomatch="):
        nets = row["test"].split("=", 1)[1].split(",")
        match = "\n[match %s]\n" % unit + "".join(
            "gold-nomatch %s\ngate-nomatch %s\n" % (net, net) for net in nets)
    config = os.path.join(place, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(EQY_SCRIPT.format(
            root=ROOT, top=unit, match=match,
            gold=" ".join(os.path.join(ROOT, name) for name in files),
            gate=" ".join(os.path.join(place, name) for name in files)))
    with open(os.path.join(place, "proof.log"), "w") as log:
        try:
            code = subprocess.run(["eqy", "-f", "proof.eqy", "-d", "proof"], cwd=place,
                                  stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    return "proved" if code == 0 else "not proved"


def run_baseline(tests, build_jobs, timeout):
    """Run every named test on the unchanged design, which must pass."""
    place = os.path.join(WORK, "base")
    copy_tree(place)
    builds = {test.split("/")[0] for test in tests}
    built = {build: build_tb(place, build, build_jobs) for build in sorted(builds)}
    return {test: built[test.split("/")[0]] and run_test(place, test, timeout) == "survived"
            for test in tests}


def run_mutant(row, build_jobs, timeout):
    started = time.time()
    place = os.path.join(WORK, row["id"])
    copy_tree(place)

    # plant the fault in the copy
    target = os.path.join(place, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, row)
    if number is None:
        return "line gone", row["line"], started
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    if row["test"].startswith("eqy"):
        return prove(place, row, timeout), str(number), started
    if not build_tb(place, row["test"].split("/")[0], build_jobs):
        return "no-build", str(number), started
    return run_test(place, row["test"], timeout), str(number), started


def committed(rows):
    """Ids of rows that differ from, or are missing in, the committed table."""
    shown = subprocess.run(["git", "-C", ROOT, "show", "HEAD:dv/mutants.tsv"],
                           capture_output=True, text=True)
    lines = [line for line in shown.stdout.splitlines() if line and not line.startswith("#")]
    if shown.returncode or not lines:
        return [row["id"] for row in rows]
    fixed = ("id", "file", "old", "new", "test")
    known = {tuple(line.split("\t")[COLUMNS.index(column)] for column in fixed)
             for line in lines[1:]}
    return [row["id"] for row in rows if tuple(row[column] for column in fixed) not in known]


def open_survivors():
    found = {}
    if os.path.exists(OPEN):
        for line in open(OPEN):
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                found[key] = reason.strip()
    return found


def run(args):
    comments, rows = read_table(TABLE)
    known = open_survivors()
    waived = [row for row in rows if row["waiver"]]
    picked = [row for row in rows
              if not args.select or row["unit"] in args.select or row["id"] in args.select]
    unknown = set(args.select) - {row["unit"] for row in rows} - {row["id"] for row in rows}
    if unknown:
        sys.exit("mutants: no rows for %s" % " ".join(sorted(unknown)))
    loose = [] if args.trial else committed(picked)
    if loose:
        sys.exit("mutants: rows %s are not in the committed table" % " ".join(loose))
    os.makedirs(WORK, exist_ok=True)
    build_jobs = args.build_jobs or max(1, (os.cpu_count() or 2) // args.jobs)

    # The baseline goes first in the queue and every verdict waits for it.
    passed = failed = waived_count = open_count = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        baseline = pool.submit(run_baseline,
                               sorted({row["test"] for row in picked
                                       if not row["test"].startswith("eqy")}),
                               build_jobs, args.timeout)
        futures = {pool.submit(run_mutant, row, build_jobs, args.timeout): row
                   for row in picked}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, line, started = future.result()
            if status == "killed" and not baseline.result()[row["test"]]:
                status = "bad test"
            row["status"], row["line"] = status, line
            note = ""
            if status == "survived" and row["waiver"]:
                note = " (waived: %s)" % row["waiver"]
            elif status == "survived" and row["id"] in known:
                note = " (open: %s)" % known[row["id"]]
            print("%-9s %s %-4s %s:%s %s %ds%s" % (status.upper(), row["id"], row["unit"],
                  row["file"], line, row["test"], time.time() - started, note), flush=True)
            if status in ("killed", "proved"):
                passed += 1
            elif status == "survived" and row["waiver"]:
                waived_count += 1
            elif status == "survived" and row["id"] in known:
                open_count += 1
            else:
                failed += 1

    if not args.trial:
        write_table(TABLE, comments, rows)
    if len(waived) > WAIVER_LIMIT:
        print("mutants: %d waivers, at most %d allowed" % (len(waived), WAIVER_LIMIT))
        failed += 1
    print("%d waived" % waived_count)
    print("%d known failures" % open_count)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="draw lines into the table")
    drawing.add_argument("--add", type=int, default=0, help="rows to add to a table")
    drawing.add_argument("--kind", choices=DRAW_COUNT, default="control")
    drawing.add_argument("--units", nargs="*", choices=UNITS + NETWORK_UNITS)
    drawing.add_argument("--network", action="store_true",
                         help="first draw of the access network units")
    running = commands.add_parser("run", help="run mutants by unit or id")
    running.add_argument("select", nargs="*")
    running.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    running.add_argument("--timeout", type=int, default=900, help="seconds per test")
    running.add_argument("--build-jobs", type=int, default=0,
                         help="compiler jobs per build, the cores over --jobs if 0")
    running.add_argument("--trial", action="store_true",
                         help="run rows not yet committed and record nothing")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
