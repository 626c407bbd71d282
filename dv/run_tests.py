#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/tests/tests.txt."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.txt")
KNOWN_LIST = os.path.join(ROOT, "dv", "tests", "known_failures.txt")


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def load_tests():
    tests = []
    for fields in read_table(TEST_LIST):
        name, sim, flist, top, timeout = fields[:5]
        tests.append(
            dict(name=name, sim=sim, flist=flist, top=top,
                 timeout=int(timeout), plusargs=fields[5:]))
    return tests


def build_key(test):
    stem = os.path.splitext(os.path.basename(test["flist"]))[0]
    return (stem, test["top"], test["sim"])


def build_dir(args, test):
    return os.path.join(args.build, "_".join(build_key(test)))


def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as handle:
        handle.write("$ %s\n" % " ".join(cmd))
        handle.flush()
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock limit of %d s reached\n" % timeout)
            code = 124
    return code, time.time() - start


def build(args, test):
    out = build_dir(args, test)
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "build.log")
    if test["sim"] == "verilator":
        cmd = [args.verilator, "--binary", "--timing", "--assert", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "-O2", "--x-assign", "unique",
               "--x-initial", "unique", "-j", "4", "--Mdir", out,
               "-o", "sim", "-f", test["flist"], "--top-module", test["top"]]
        if args.coverage:
            cmd += ["--coverage-line", "--coverage-user"]
    else:
        cmd = shlex.split(args.house_build) + ["-f", test["flist"],
                                               "--top", test["top"],
                                               "--lint-only"]
    code, _ = run(cmd, log, 1200)
    return code, log


def simulate(args, test):
    out = build_dir(args, test)
    log = os.path.join(args.build, "%s_%s.log" % (test["name"], test["sim"]))
    seed = [p for p in test["plusargs"] if p.startswith("+seed=")]
    seed_value = seed[0].split("=", 1)[1] if seed else "1"
    if test["sim"] == "verilator":
        cmd = [os.path.join(out, "sim"), "+verilator+seed+%s" % seed_value,
               "+verilator+rand+reset+2", "+verilator+error+limit+1000"] + [
                   p for p in test["plusargs"] if p.startswith("+")]
        if args.coverage:
            cmd.append("+verilator+coverage+file+%s" % os.path.join(
                args.build, "cov_%s.dat" % test["name"]))
    else:
        cmd = shlex.split(args.house_run) + [
            "-f", test["flist"], "--top", test["top"], "--seed", seed_value,
            "--two-state=random:%s" % seed_value] + test["plusargs"]
    code, seconds = run(cmd, log, test["timeout"])
    text = open(log, errors="replace").read()
    closing = re.search(r"^\S+: (PASS|\d+ checks, 0 errors)\s*$", text, re.M)
    broken = re.search(r"%Error|Assertion failed|: FAIL\b", text)
    passed = code == 0 and closing is not None and broken is None
    return passed, seconds, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--sim", default="", help="run only this simulator's tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--house-build", default=os.environ.get("HOUSE_SIM_LINT", ""))
    parser.add_argument("--house-run", default=os.environ.get("HOUSE_SIM_RUN", ""))
    args = parser.parse_args()
    if not args.house_run:
        parser.error("HOUSE_SIM_RUN is not set; run the tests through make")

    tests = [t for t in load_tests()
             if re.search(args.only, t["name"]) and (not args.sim or t["sim"] == args.sim)]
    known = {row[0]: " ".join(row[1:]) for row in read_table(KNOWN_LIST)}
    os.makedirs(args.build, exist_ok=True)

    # Build each testbench once per simulator
    builds = {}
    for test in tests:
        if test["sim"] != "verilator":
            continue
        builds.setdefault(build_key(test), test)
    build_ok = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2)) as pool:
        futures = {pool.submit(build, args, test): key for key, test in builds.items()}
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            code, log = future.result()
            build_ok[key] = code == 0
            print("build %-24s %-10s %s" % (key[0], key[2], "ok" if code == 0 else
                                            "FAILED (see %s)" % log), flush=True)

    # Run the tests
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for test in tests:
            key = build_key(test)
            if test["sim"] == "verilator" and not build_ok.get(key, False):
                results[test["name"] + "/" + test["sim"]] = (False, 0.0, "build failed")
                continue
            futures[pool.submit(simulate, args, test)] = test
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            passed, seconds, log = future.result()
            label = test["name"] + "/" + test["sim"]
            results[label] = (passed, seconds, log)
            print("%-40s %-5s %6.1f s  %s" % (label, "pass" if passed else "FAIL",
                                              seconds, "" if passed else log), flush=True)

    # Summarize, keeping listed known failures apart
    passed = failed = expected = 0
    for label, (ok, _, _) in sorted(results.items()):
        name = label.split("/")[0]
        if ok:
            passed += 1
            if name in known:
                print("note: %s passes but is listed as a known failure" % label)
        elif name in known:
            expected += 1
            print("known failure: %s (%s)" % (label, known[name]))
        else:
            failed += 1
    print("%d known failures, listed in the README" % expected)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
