#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/tests/tests.txt."""

import argparse
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.txt")
KNOWN_LIST = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
COVERAGE_CONFIG = os.path.join("dv", "coverage", "coverage.vlt")

# Size of the generated files, in statements
# The model of a testbench is split into many files and functions, so that the
# compile runs as many small jobs and no function grows past what gcc handles fast.
SPLIT_STATEMENTS = 20000

# Compiler optimization of the test programs
# A file that holds only the coroutines of initial blocks and their tasks runs
# little and is compiled at this level.
TEST_PROGRAM_OPT = "-O0"

# Compiler optimization of the design and models, by file list
# Most of a model is functions of up to 20,000 statements, and on one file of
# the endpoint model gcc spent half of its -Os compile in alias queries.
# Capping the queries halved that compile and kept the code the same size. At
# -O1 with the cap the endpoint model took about a third of the CPU time of -Os
# to compile and ran as fast. At -O0 the models ran 2 to 15 times slower.
ALIAS_LIMITS = ("--param=sccvn-max-alias-queries-per-access=50 "
                "--param=dse-max-alias-queries-per-store=16")
MODEL_OPT = {}
DEFAULT_MODEL_OPT = "-O1 " + ALIAS_LIMITS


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


def run(cmd, log, timeout, env=None):
    """Run a command into a log; return exit code, wall seconds and CPU seconds."""
    start = time.time()
    expired = threading.Event()
    with open(log, "w") as handle:
        handle.write("$ %s\n" % " ".join(cmd))
        handle.flush()
        try:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    env=env, start_new_session=True)
        except OSError as error:
            handle.write("%s\n" % error)
            return 127, 0.0, 0.0

        # Stop the whole process group at the wall limit
        def stop():
            expired.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        code = proc.returncode
        if expired.is_set():
            handle.write("\nwall-clock limit of %d s reached\n" % timeout)
            code = 124
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def scan(log, patterns):
    """Return the first match of each pattern in a log, read line by line."""
    found = [None] * len(patterns)
    with open(log, errors="replace") as handle:
        for line in handle:
            for index, pattern in enumerate(patterns):
                if found[index] is None:
                    found[index] = re.search(pattern, line)
    return found


def test_program_files(folder):
    """Return the model files whose functions are all coroutines."""
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".cpp") or "__Slow" in name:
            continue
        kinds = set()
        with open(os.path.join(folder, name), errors="replace") as handle:
            for line in handle:
                if line[:1].isalpha() and line.rstrip().endswith(") {"):
                    kinds.add(line.startswith("VlCoroutine "))
        if kinds == {True}:
            found.append(name)
    return found


def verilate(args, test):
    """Generate the C++ model of a Verilator testbench, with line and branch coverage."""
    out = build_dir(args, test)
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "build.log")
    cmd = [args.verilator, "--main", "--exe", "--timing", "--assert", "-Wno-fatal",
           "-Wno-lint", "-Wno-style", "-O2", "--x-assign", "unique",
           "--x-initial", "unique", "-j", str(args.build_jobs), "--output-groups", "0",
           "--output-split", str(SPLIT_STATEMENTS),
           "--output-split-cfuncs", str(SPLIT_STATEMENTS),
           "--coverage-line", "--coverage-user", COVERAGE_CONFIG,
           "--Mdir", out, "-o", "sim", "-f", test["flist"], "--top-module", test["top"]]
    code, seconds, cpu = run(cmd, log, 3600)
    return code, seconds, cpu, log


def model_opt(args, test):
    stem = build_key(test)[0]
    return getattr(args, "opt", {}).get(stem, MODEL_OPT.get(stem, DEFAULT_MODEL_OPT))


def compile_model(args, test):
    """Compile a generated model, with the test programs at a lower optimization."""
    out = build_dir(args, test)

    # The precompiled header is built at the default level, and gcc refuses it in
    # a compile at another level, so those files include the headers directly. The
    # private keyword keeps the header's own rule out of the override.
    prefix = "V" + test["top"]
    with open(os.path.join(out, "build.mk"), "w") as handle:
        handle.write("# Written by dv/run_tests.py\ninclude %s.mk\n" % prefix)
        handle.write("OPT_FAST = %s\n" % model_opt(args, test))
        for name in test_program_files(out):
            handle.write("%s.o: private OPT_FAST = %s\n" % (name[:-4], TEST_PROGRAM_OPT))
            handle.write("%s.o: private VK_PCH_I_FAST =\n" % name[:-4])
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    log = os.path.join(out, "make.log")
    code, seconds, cpu = run(["make", "-C", out, "-f", "build.mk", "-j", str(args.build_jobs)],
                             log, 3600, env)
    return code, seconds, cpu, log


def coverage_file(args, test):
    return os.path.join(args.build, "cov_%s.dat" % test["name"])


def simulate(args, test):
    out = build_dir(args, test)
    log = os.path.join(args.build, "%s_%s.log" % (test["name"], test["sim"]))
    seed = [p for p in test["plusargs"] if p.startswith("+seed=")]
    seed_value = seed[0].split("=", 1)[1] if seed else "1"
    if test["sim"] == "verilator":
        cmd = [os.path.join(out, "sim"), "+verilator+seed+%s" % seed_value,
               "+verilator+rand+reset+2", "+verilator+error+limit+1000"] + [
                   p for p in test["plusargs"] if p.startswith("+")]
        cmd.append("+verilator+coverage+file+%s" % coverage_file(args, test))
    else:
        cmd = shlex.split(args.house_run) + [
            "-f", test["flist"], "--top", test["top"], "--seed", seed_value,
            "--two-state=random:%s" % seed_value] + test["plusargs"]
    code, seconds, cpu = run(cmd, log, test["timeout"])
    # A figure printed against its target that misses it fails the test, as a
    # failed check does
    closing, broken, missed = scan(log, [r"^\S+: (PASS|\d+ checks, 0 errors)\s*$",
                                         r"%Error|Assertion failed|: FAIL\b",
                                         r"^FIGURE .*:\s*MISS\b"])
    passed = code == 0 and closing is not None and broken is None and missed is None
    test["cpu"] = cpu
    test["code"] = code
    return passed, seconds, log


class Task:
    def __init__(self, label, slots, estimate, action, after=None):
        self.label = label
        self.slots = slots
        self.estimate = estimate
        self.action = action
        self.after = after
        self.rank = estimate
        self.start = 0.0
        self.result = None


def schedule(tasks, slots, start):
    """Start the task of highest rank that fits the free slots, until all are done."""
    # Rank each task by the longest chain of estimates that it starts
    for task in reversed(tasks):
        if task.after:
            task.after.rank = max(task.after.rank, task.after.estimate + task.rank)
    pending = sorted(tasks, key=lambda task: -task.rank)
    done = threading.Condition()
    finished = set()
    running = []
    free = slots

    def work(task):
        try:
            task.result = task.action()
        except Exception as error:
            task.result = error
        with done:
            finished.add(task)
            done.notify()

    with done:
        while pending or running:
            # Start ready tasks, highest rank first, while a slot is free
            # A compile may take more slots than are left, so that it never waits
            # behind a stream of short runs.
            for task in list(pending):
                if free <= 0:
                    break
                if task.after and task.after not in finished:
                    continue
                pending.remove(task)
                running.append(task)
                free -= task.slots
                task.start = time.time() - start
                threading.Thread(target=work, args=(task,), daemon=True).start()
            while not any(task in finished for task in running):
                done.wait()
            for task in [task for task in running if task in finished]:
                running.remove(task)
                free += task.slots
                yield task


def failed_step(task):
    """Return the label of the first failed build step before a task, if any."""
    failed = ""
    while task:
        if task.result is None or task.result[0] != 0:
            failed = task.label
        task = task.after
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--sim", default="", help="run only this simulator's tests")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="processes at once (default: the CPUs this run may use)")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of one model build (default: jobs, at most 4)")
    parser.add_argument("--opt", action="append", default=[], metavar="LIST=LEVEL",
                        help="compiler optimization of the models of one file list "
                             "(for example tb_switch=-Os)")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--house-build", default=os.environ.get("HOUSE_SIM_LINT", ""))
    parser.add_argument("--house-run", default=os.environ.get("HOUSE_SIM_RUN", ""))
    args = parser.parse_args()
    if not args.house_run:
        parser.error("HOUSE_SIM_RUN is not set; run the tests through make")
    args.build_jobs = args.build_jobs or min(4, args.jobs)
    args.opt = dict(item.split("=", 1) for item in args.opt)
    start = time.time()
    load_start = os.getloadavg()[0]

    tests = [t for t in load_tests()
             if re.search(args.only, t["name"]) and (not args.sim or t["sim"] == args.sim)]
    known = {row[0]: " ".join(row[1:]) for row in read_table(KNOWN_LIST)}
    os.makedirs(args.build, exist_ok=True)

    # Remove the coverage data of earlier runs, so that a test that fails leaves none
    for test in tests:
        data = coverage_file(args, test)
        if test["sim"] == "verilator" and os.path.exists(data):
            os.remove(data)

    # Take the estimates from the last run, or from the wall limits
    times_file = os.path.join(args.build, "times.json")
    try:
        with open(times_file) as handle:
            times = json.load(handle)
    except (OSError, ValueError):
        times = {}

    # Generate each Verilator testbench once on one CPU, then compile it on several
    # Verilator runs mostly on one thread, so the other CPUs run tests meanwhile.
    tasks = []
    builds = {}
    for test in tests:
        key = build_key(test)
        if test["sim"] == "verilator" and key not in builds:
            name = "_".join(key)
            generate = Task("verilate " + name, 1, times.get("verilate " + name, 300),
                            lambda test=test: verilate(args, test))
            builds[key] = Task(
                "compile " + name, args.build_jobs, times.get("compile " + name, 300),
                lambda test=test, generate=generate: None
                if generate.result[0] else compile_model(args, test), generate)
            tasks += [generate, builds[key]]

    # Run each test after its build
    for test in tests:
        label = test["name"] + "/" + test["sim"]
        after = builds.get(build_key(test))
        tasks.append(Task(label, 1, times.get(label, test["timeout"] / 3),
                          lambda test=test, after=after: None if failed_step(after)
                          else simulate(args, test), after))
    print("tests: %d tests and %d builds on %d CPUs, %d compile jobs a build" % (
        len(tests), len(builds), args.jobs, args.build_jobs), flush=True)

    results = {}
    cpu_build = cpu_run = 0.0
    for task in schedule(tasks, args.jobs, start):
        if isinstance(task.result, Exception):
            raise task.result
        if task.label.startswith(("verilate ", "compile ")):
            if task.result is None:
                print("%-44s FAIL  %s failed" % (task.label, failed_step(task.after)), flush=True)
                continue
            code, seconds, cpu, log = task.result
            cpu_build += cpu
            times[task.label] = round(seconds, 1)
            print("%-44s %-5s %6.1f s  %7.1f s CPU  from %4.0f s  %s" % (
                task.label, "ok" if code == 0 else "FAIL", seconds, cpu, task.start,
                "" if code == 0 else log), flush=True)
            continue
        test = next(t for t in tests if t["name"] + "/" + t["sim"] == task.label)
        if task.result is None:
            results[task.label] = (False, 0.0, "build failed")
            print("%-44s FAIL  %s failed" % (task.label, failed_step(task.after)), flush=True)
            continue
        passed, seconds, log = task.result
        cpu_run += test["cpu"]
        times[task.label] = round(seconds, 1)
        results[task.label] = (passed, seconds, log)
        print("%-44s %-5s %6.1f s  %7.1f s CPU  from %4.0f s  %s" % (
            task.label, "pass" if passed else "FAIL", seconds, test["cpu"], task.start,
            "" if passed else log), flush=True)
    with open(times_file, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)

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
    print("tests: %.0f s wall, %.0f s CPU (%.0f s building, %.0f s running) on %d CPUs, "
          "load average %.1f at the start and %.1f at the end" % (
              time.time() - start, cpu_build + cpu_run, cpu_build, cpu_run, args.jobs,
              load_start, os.getloadavg()[0]))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
