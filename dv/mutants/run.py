#!/usr/bin/env python3
"""Mutant campaign."""

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.txt")
KNOWN_LIST = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
PROVE = os.path.join(ROOT, "dv", "mutants", "prove.py")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")

# A killed mutant is a pass, and a survivor proved equivalent or waived is neither.
# A mutant whose test is a listed known failure is not run. Every other outcome fails.
PASSING = ("killed",)
EXCUSED = ("proved equivalent", "waived", "test known to fail")
MEANING = {
    "killed": "the test failed with the fault in place (a check, an assertion or the "
              "cycle watchdog)",
    "survived": "the test passed with the fault in place",
    "proved equivalent": "survived, and a formal proof shows the fault changes no output",
    "waived": "survived, and waivers.tsv gives the reason",
    "test known to fail": "not run, because its test is a listed known failure",
    "timed out": "undecided: the simulation passed the wall-clock limit before the test "
                 "ended, which is never a kill",
    "does not build": "undecided: the mutated copy does not compile, which is never a kill",
    "crashed": "undecided: the simulator ended on a signal or an unknown exit status, "
               "which is never a kill",
    "baseline fails": "not judged, because the test fails without the fault",
    "line gone": "not run, because the mutant's line is not in its file",
    "no test": "not run, because its test is not in the test list",
}

# Wall-clock limit of a mutant, in multiples of its test's own limit
# A fault can keep a unit busy until the testbench's cycle watchdog ends the run,
# at up to 31 times the cycles of a passing run, and mutants share the CPUs. The
# limit only stops a simulation that no longer advances.
WALL_FACTOR = 4


def read_rows(path):
    rows = []
    columns = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if columns is None:
                columns = fields
                continue
            if len(fields) != len(columns):
                sys.exit("mutants: malformed row in %s: %s" % (path, line))
            rows.append(dict(zip(columns, fields)))
    return rows


def read_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t", 1)
            if len(fields) != 2 or not fields[1].strip():
                sys.exit("mutants: a waiver needs an id and a reason: %s" % line)
            waivers[fields[0]] = fields[1].strip()
    if len(waivers) > 2:
        sys.exit("mutants: at most two survivors may be waived, %d are listed" % len(waivers))
    return waivers


def house_tests():
    tests = {}
    with open(TEST_LIST) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 5 and fields[1] == "house":
                tests[fields[0]] = dict(name=fields[0], sim="house", flist=fields[2],
                                        top=fields[3], timeout=int(fields[4]),
                                        plusargs=fields[5:])
    return tests


def tree_files():
    if os.path.isdir(os.path.join(ROOT, ".git")):
        out = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                             check=True, capture_output=True, text=True).stdout
        return [name for name in out.splitlines()
                if os.path.isfile(os.path.join(ROOT, name))]
    files = []
    for folder, dirs, names in os.walk(ROOT):
        dirs[:] = [d for d in dirs if d not in ("build", ".git")]
        files += [os.path.relpath(os.path.join(folder, n), ROOT) for n in names]
    return files


def snapshot(target):
    """Copy the working tree, so that later edits do not reach the runs."""
    if os.path.exists(target):
        shutil.rmtree(target)
    for name in tree_files():
        if name.startswith("build/"):
            continue
        path = os.path.join(target, name)
        os.makedirs(os.path.dirname(path), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), path)


def locate(tree, row):
    """Return the line index of a mutant in the tree, following a moved line by its text."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None, "file gone"
    with open(path) as handle:
        lines = handle.read().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1, ""
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], "moved to line %d" % (matches[0] + 1)
    if matches:
        return None, "line moved and its text is not unique"
    return None, "line gone"


def load_runner(tree, name):
    """Load the test runner of one copy, so each run uses its own command and root."""
    spec = importlib.util.spec_from_file_location(
        "run_tests_" + name, os.path.join(tree, "dv", "run_tests.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def run_test(tree, out, test, wall, args, name):
    """Build and run one test in one copy; return (outcome, seconds, note)."""
    runner = load_runner(tree, name)
    os.makedirs(out, exist_ok=True)

    # Elaborate first, so a build error is never taken for a kill
    lint_log = os.path.join(out, "build.log")
    cmd = shlex.split(args.house_lint) + ["-f", test["flist"], "--top", test["top"]]
    code = runner.run(cmd, lint_log, wall)[0]
    if code != 0:
        return "does not build", 0.0, lint_log

    # Run the test with the runner's own command, under the short wall limit
    options = argparse.Namespace(build=out, house_run=args.house_run, coverage=False)
    limited = dict(test, timeout=wall)
    passed, seconds, log = runner.simulate(options, limited)
    limit, closing = runner.scan(
        log, ["wall-clock limit of", r"^%s: \d+ checks, \d+ errors$" % re.escape(test["top"])])
    if limit:
        return "timed out", seconds, log
    note = closing.group(0) if closing else "stopped before its closing line, see %s" % log

    # Take a signal or an unknown exit status for a crash, not for a failed check
    code = limited.get("code", 1)
    if not passed and code not in (0, 1):
        return "crashed", seconds, "exit status %d, see %s" % (code, log)
    return ("passed" if passed else "failed"), seconds, note


def run_mutant(row, index, args, test, wall, waivers, proofs):
    out = os.path.join(args.build, row["id"])
    tree = os.path.join(out, "tree")
    if os.path.exists(out):
        shutil.rmtree(out)
    shutil.copytree(os.path.join(args.build, "tree"), tree, symlinks=True)

    # Apply the fault to the copy only
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    outcome, seconds, note = run_test(tree, out, test, wall, args, row["id"])
    if outcome == "failed":
        outcome = "killed"
    elif outcome == "passed" and row["id"] in proofs:
        # Prove a survivor equal to the design where a proof is set up
        log = os.path.join(out, "prove.log")
        with open(log, "w") as handle:
            code = subprocess.run([sys.executable, PROVE, row["id"], "--build",
                                   os.path.join(out, "proof")], cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT).returncode
        outcome = "proved equivalent" if code == 0 else "survived"
        note = "proof passed" if code == 0 else "proof failed, see %s" % log
    elif outcome == "passed":
        outcome = "waived" if row["id"] in waivers else "survived"
    if not args.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return outcome, seconds, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--waivers", default=WAIVERS)
    parser.add_argument("--only", default="", help="run only this unit's mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--wall", type=int, default=0,
                        help="wall limit of one mutant in seconds (default: %d times the "
                        "test's own limit)" % WALL_FACTOR)
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    parser.add_argument("--house-lint", default=os.environ.get("HOUSE_SIM_LINT", ""))
    parser.add_argument("--house-run", default=os.environ.get("HOUSE_SIM_RUN", ""))
    args = parser.parse_args()
    if not args.house_run or not args.house_lint:
        parser.error("HOUSE_SIM_RUN and HOUSE_SIM_LINT are not set; run through make")
    args.build = os.path.abspath(args.build)
    start = time.time()

    rows = read_rows(args.table)
    waivers = read_waivers(args.waivers)
    proofs = {row["id"] for row in read_rows(PROOFS)}
    known = set()
    if os.path.exists(KNOWN_LIST):
        with open(KNOWN_LIST) as handle:
            known = {line.split()[0] for line in handle
                     if line.split("#", 1)[0].strip()}
    if args.only:
        rows = [row for row in rows if row["unit"] == args.only]
    if not rows:
        print("mutants: no mutant selected")
        print("0 passed, 1 failed")
        return 1
    tests = house_tests()
    os.makedirs(args.build, exist_ok=True)

    # Copy the tree once and find every mutant in it
    tree = os.path.join(args.build, "tree")
    snapshot(tree)
    results = {}
    runnable = []
    for row in rows:
        if row["test"] not in tests:
            results[row["id"]] = ("no test", 0.0, "test %s is not listed" % row["test"])
            continue
        index, note = locate(tree, row)
        if index is None:
            results[row["id"]] = ("line gone", 0.0, note)
            continue
        if note:
            print("%s: %s" % (row["id"], note), flush=True)
        runnable.append((row, index))

    # Run each needed test on the unmutated copy
    baseline = {}
    names = sorted({row["test"] for row, _ in runnable})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(run_test, tree, os.path.join(args.build, "baseline", name),
                               tests[name], tests[name]["timeout"], args, "base_" + name): name
                   for name in names}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            outcome, seconds, note = future.result()
            baseline[name] = (outcome == "passed", seconds)
            print("baseline %-16s %-14s %6.1f s  %s" % (name, outcome, seconds, note), flush=True)

    # Run the mutants in parallel
    print("mutants: %d to run on %d CPUs, each with %s" % (
        len(runnable), args.jobs, "a wall limit of %d s" % args.wall if args.wall else
        "%d times its test's wall limit" % WALL_FACTOR), flush=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for row, index in runnable:
            ok, seconds = baseline[row["test"]]
            if not ok and row["test"] in known:
                results[row["id"]] = ("test known to fail", 0.0,
                                      "test %s is a listed known failure" % row["test"])
                continue
            if not ok:
                results[row["id"]] = ("baseline fails", 0.0,
                                      "test %s fails without the fault" % row["test"])
                continue
            wall = args.wall or WALL_FACTOR * tests[row["test"]]["timeout"]
            futures[pool.submit(run_mutant, row, index, args, tests[row["test"]], wall,
                                waivers, proofs)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            outcome, seconds, note = results[row["id"]]
            print("%s %-9s %-32s %-7s %-14s %5.1f s  %s" % (
                row["id"], row["unit"], "%s:%s" % (os.path.basename(row["file"]), row["line"]),
                row["kind"], outcome, seconds, note), flush=True)

    # Summarize
    report = os.path.join(args.build, "results.tsv")
    counts = {}
    with open(report, "w") as handle:
        handle.write("id\tunit\tkind\toperator\ttest\toutcome\tseconds\tnote\n")
        for row in rows:
            outcome, seconds, note = results[row["id"]]
            counts[outcome] = counts.get(outcome, 0) + 1
            handle.write("\t".join([row["id"], row["unit"], row["kind"], row["operator"],
                                    row["test"], outcome, "%.1f" % seconds, note]) + "\n")
    for row in rows:
        outcome, _, note = results[row["id"]]
        if outcome == "waived":
            print("waived: %s (%s)" % (row["id"], waivers[row["id"]]))
        elif outcome in EXCUSED:
            print("%s: %s (%s)" % (outcome, row["id"], note))
        elif outcome not in PASSING:
            print("not killed: %s %s:%s %s (%s)" % (row["id"], row["file"], row["line"],
                                                    outcome, note))
        elif row["id"] in waivers:
            print("note: %s is killed but listed in the waivers" % row["id"])
    for outcome, number in sorted(counts.items()):
        verdict = ("passes" if outcome in PASSING else
                   "excused" if outcome in EXCUSED else "fails")
        print("mutants: %d %s, %s: %s" % (number, outcome, verdict, MEANING[outcome]))
    print("mutants: results in %s, %.0f s wall" % (report, time.time() - start))
    passed = sum(n for k, n in counts.items() if k in PASSING)
    failed = len(rows) - passed - sum(n for k, n in counts.items() if k in EXCUSED)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
