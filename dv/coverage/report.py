#!/usr/bin/env python3
"""Merge the coverage data of a test run and report it."""

import argparse
import os
import re
import shlex
import subprocess
import sys
from collections import defaultdict

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(HERE))
import run_tests  # noqa: E402

TARGET = 90.0
LABELS = {"line": "lines", "branch": "branches"}
EXCLUSIONS = os.path.join(HERE, "exclusions.txt")
COVER_POINTS = os.path.join(HERE, "cover_points.txt")
PASS_RULE = [r"^\S+: (PASS|\d+ checks, 0 errors)\s*$", r"%Error|Assertion failed|: FAIL\b"]

# Units by source file, first match wins
UNITS = [
    ("crc", r"/tbl_crc32_step\.v$"),
    ("ram", r"/tbl_ram_sp\.v$"),
    ("link_ctrl", r"/tbl_link_ctrl\.v$"),
    ("rx", r"/tbl_rx_(check|unpack)\.v$"),
    ("rxbuf", r"/tbl_rxbuf\w*\.v$"),
    ("credit", r"/tbl_credit_\w+\.v$"),
    ("tx_packer", r"/tbl_tx_\w+\.v$"),
    ("replay", r"/tbl_replay\.v$"),
    ("link", r"/tbl_link\.v$"),
    ("axi_in", r"/tbl_axi_in\w*\.v$"),
    ("axi_out", r"/tbl_axi_out\w*\.v$"),
    ("apb_regs", r"/tbl_apb_regs\.v$"),
    ("sw_egress", r"/tbl_sw_egress\.v$"),
    ("top", r"/tbl_(endpoint|switch_port)\.v$"),
]


def unit_of(path):
    for unit, pattern in UNITS:
        if re.search(pattern, path):
            return unit
    return "other"


def read_points(path):
    """Return the records of a coverage data file as (fields, key, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, match.group(1), int(match.group(2))))
    return points


def read_exclusions(sources, partial):
    """Return the excluded line ranges of each file, and the list's problems."""
    ranges = defaultdict(list)
    problems = []
    for number, line in enumerate(open(EXCLUSIONS), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = shlex.split(line)
        if len(fields) < 4:
            problems.append("exclusions.txt:%d: needs a file, two texts and a reason" % number)
            continue
        path, first, last = fields[:3]
        lines = sources.get(path)
        if lines is None:
            if not partial:
                problems.append("exclusions.txt:%d: %s is not in the data" % (number, path))
            continue
        starts = [i for i, text in enumerate(lines, 1) if first in text]
        if not starts:
            problems.append("exclusions.txt:%d: %r not found in %s" % (number, first, path))
        for start in starts:
            end = next((i for i in range(start, len(lines) + 1) if last in lines[i - 1]), None)
            if end is None:
                problems.append("exclusions.txt:%d: %r not found after line %d" % (
                    number, last, start))
                continue
            ranges[path].append((start, end, number))
    return ranges, problems


def read_cover_counts(logs):
    """Sum each cover point of the test plan over the logs."""
    table = []
    for line in open(COVER_POINTS):
        if line.strip() and not line.lstrip().startswith("#"):
            name, pattern = shlex.split(line)[:2]
            table.append((name, None if pattern == "-" else re.compile(pattern)))
    counts = {name: None for name, _ in table}
    for log in logs:
        with open(log, errors="replace") as handle:
            for line in handle:
                for name, pattern in table:
                    match = pattern and pattern.search(line)
                    if match:
                        value = next(group for group in match.groups() if group is not None)
                        counts[name] = (counts[name] or 0) + int(value)
    return table, counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"),
                        help="folder of the test run, with its data files and logs")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--largest", type=int, default=20,
                        help="uncovered blocks to list, largest first")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failures = []

    # Find the data file and log of every Verilator test
    known = {row[0] for row in run_tests.read_table(run_tests.KNOWN_LIST)}
    tests = [t for t in run_tests.load_tests()
             if t["sim"] == "verilator" and re.search(args.only, t["name"])]
    data, logs = [], []
    for test in tests:
        dat = os.path.join(args.build, "cov_%s.dat" % test["name"])
        log = os.path.join(args.build, "%s_verilator.log" % test["name"])
        if os.path.exists(log):
            logs.append(log)
            closing, broken = run_tests.scan(log, PASS_RULE)
            if (closing is None or broken is not None) and test["name"] not in known:
                failures.append("%s failed" % test["name"])
        else:
            failures.append("no log from %s" % test["name"])
        if os.path.exists(dat):
            data.append(dat)
            model = os.path.join(run_tests.build_dir(args, test), "sim")
            if os.path.exists(model) and os.path.getmtime(dat) < os.path.getmtime(model):
                failures.append("data of %s is older than its build" % test["name"])
        elif test["name"] in known:
            print("coverage: no data from %s, a known failure" % test["name"])
        else:
            failures.append("no data file from %s" % test["name"])
    print("coverage: %d data files of %d tests" % (len(data), len(tests)), flush=True)
    if not data:
        print("coverage: FAIL, nothing to merge")
        return 1

    # Merge the runs
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT, check=True)

    # Keep the design's points, one per source position whatever the instance
    records = [p for p in read_points(merged) if p[0].get("f", "").startswith("rtl/")]
    sources = {}
    for fields, _, _ in records:
        if fields["f"] not in sources:
            with open(os.path.join(ROOT, fields["f"]), errors="replace") as handle:
                sources[fields["f"]] = handle.read().splitlines()
    ranges, problems = read_exclusions(sources, bool(args.only))
    failures += problems
    points = {}
    for fields, key, count in records:
        position = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                    fields.get("o", ""))
        point = points.setdefault(position, dict(count=0, span=fields.get("S", ""), keys=[]))
        point["count"] += count
        point["keys"].append((key, count))
    used = set()
    for (path, line, _, _, _), point in points.items():
        point["excluded"] = None
        for start, end, number in ranges.get(path, []):
            if start <= line <= end:
                point["excluded"] = number
                used.add(number)

    # Check that every exclusion still removes a point
    for path in ranges:
        for _, _, number in ranges[path]:
            if number not in used:
                failures.append("exclusions.txt:%d removes no coverage point" % number)

    # Count per unit
    table = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    excluded = 0
    for (path, _, _, kind, _), point in points.items():
        if point["excluded"]:
            excluded += 1
            continue
        if kind not in ("line", "branch"):
            continue
        for unit in (unit_of(path), "all"):
            table[unit][kind][0] += point["count"] > 0
            table[unit][kind][1] += 1
    print("coverage: %d points of the design, %d excluded" % (len(points), excluded))
    print("%-12s %20s %20s" % ("unit", "lines", "branches"))
    units = [u for u, _ in UNITS if u in table] + [u for u in table if u not in dict(UNITS)]
    for unit in units:
        cells = []
        for kind in ("line", "branch"):
            hit, total = table[unit][kind]
            cells.append("%5d/%-5d %6.1f%%" % (hit, total, percent(hit, total)))
        print("%-12s %20s %20s" % ((unit,) + tuple(cells)))
    for kind in ("line", "branch"):
        hit, total = table["all"][kind]
        figure = percent(hit, total)
        verdict = "ok" if figure >= TARGET else "MISS"
        print("coverage: %s %.1f%% against %.0f%%, %s" % (
            LABELS[kind], figure, TARGET, verdict))
        if figure < TARGET:
            failures.append("%s at %.1f%%, below %.0f%%" % (LABELS[kind], figure, TARGET))

    # Count every instance apart too, for comparison
    for kind in ("line", "branch"):
        keys = [(c > 0) for p in points.values() if not p["excluded"]
                for (key, c) in p["keys"] if "\x01t\x02%s\x01" % kind in key]
        print("coverage: %s counted per instance %d/%d, %.1f%%" % (
            LABELS[kind], sum(keys), len(keys), percent(sum(keys), len(keys))))

    # List the largest uncovered blocks
    def size(point):
        lines = 0
        for part in point["span"].split(","):
            low, _, high = part.partition("-")
            if low.isdigit():
                lines += int(high or low) - int(low) + 1
        return lines

    missed = sorted(((size(p), pos) for pos, p in points.items()
                     if not p["count"] and not p["excluded"]), key=lambda x: (-x[0], x[1]))
    print("coverage: largest uncovered blocks")
    for lines, (path, line, _, kind, what) in missed[:args.largest]:
        print("  %-36s %4s lines  %-6s %-9s %s" % ("%s:%d" % (path, line), lines or "-", kind, what,
                                                  sources[path][line - 1].strip()[:60]))

    # Write the annotated sources of each unit
    for unit in units:
        if unit == "all":
            continue
        unit_dat = os.path.join(args.out, "%s.dat" % unit)
        with open(unit_dat, "w") as handle:
            handle.write("# SystemC::Coverage-3\n")
            for (path, _, _, _, _), point in sorted(points.items()):
                if unit_of(path) == unit and not point["excluded"]:
                    for key, count in point["keys"]:
                        handle.write("C '%s' %d\n" % (key, count))
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, unit),
                        "--annotate-all", "--annotate-min", "1", unit_dat], cwd=ROOT,
                       check=True, stdout=subprocess.DEVNULL)
    print("coverage: annotated sources in %s" % os.path.relpath(args.out, ROOT))

    # Collect the test plan's cover points from the logs of the run
    cover_table, counts = read_cover_counts(logs)
    print("coverage: cover points of the test plan, summed over %d logs" % len(logs))
    for name, _ in cover_table:
        count = counts[name]
        print("  %-48s %s" % (name, "not counted" if count is None else count))
    for state, value in (("counted by no testbench", None), ("never reached", 0)):
        names = [name for name, _ in cover_table if counts[name] == value]
        if names:
            failures.append("%d cover points %s: %s" % (len(names), state, ", ".join(names)))

    for failure in failures:
        print("coverage: FAIL, %s" % failure)
    print("coverage: %s" % ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
