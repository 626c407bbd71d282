#!/usr/bin/env python3
"""Run the formal proofs and covers."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "formal")

# Proof file and task, in the order they are started
JOBS = [
    ("credit_loop", "bmc"),
    ("credit_loop", "cover"),
    ("rxbuf_free", "prove"),
    ("rxbuf_free", "cover"),
    ("replay", "prove"),
    ("replay", "cover"),
]


def options(path, task):
    """Read the mode, depth and time limit that apply to one task."""
    found = {}
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section != "[options]" or not line:
                continue
            if ":" in line.split()[0]:
                label, line = line.split(":", 1)
                if label.strip() != task:
                    continue
            key, value = line.split(None, 1)
            found[key] = value.strip()
    return found


def run(args, name, task):
    """Run one task and return its closing line and whether it passed."""
    label = "%s_%s" % (name, task)
    sby = os.path.join(HERE, name + ".sby")
    opts = options(sby, task)
    limit = int(opts.get("timeout", "0"))
    work = os.path.join(args.build, label)
    log = os.path.join(args.build, label + ".log")
    print("formal: %s started, %s to depth %s, limit %d s" %
          (label, opts.get("mode"), opts.get("depth"), limit), flush=True)

    # Let the proof tool enforce the limit, and stop it ourselves a minute later
    start = time.time()
    try:
        with open(log, "w") as out:
            code = subprocess.run([args.sby, "-f", "-d", work, sby, task], cwd=HERE,
                                  stdout=out, stderr=subprocess.STDOUT,
                                  timeout=limit + 60 if limit else None).returncode
    except (OSError, subprocess.TimeoutExpired) as error:
        code = None
        with open(log, "a") as out:
            out.write("\n%s\n" % error)
    seconds = time.time() - start

    # Take the verdict from the closing line only
    with open(log) as handle:
        text = handle.read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "ERROR"
    if code != 0 or status != "PASS":
        return "formal: %s %s after %.0f s, see %s" % (label, status, seconds, log), False
    if opts.get("mode") == "prove":
        return ("formal: %s PASS, unbounded, k-induction over %s step(s), %.0f s" %
                (label, opts.get("depth"), seconds)), True
    if opts.get("mode") == "bmc":
        return ("formal: %s PASS, bounded, no failure in %s steps from reset, %.0f s" %
                (label, opts.get("depth"), seconds)), True
    reached = [int(step) for step in re.findall(r"reached cover statement .* step (\d+)", text)]
    return ("formal: %s PASS, %d cover(s) reached, deepest at step %s of %s, %.0f s" %
            (label, len(reached), max(reached) if reached else "-", opts.get("depth"),
             seconds)), True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--sby", default=os.environ.get("SBY", "sby"))
    parser.add_argument("--jobs", type=int, default=2, help="tasks run at once")
    parser.add_argument("--only", default="", help="regular expression on NAME_TASK")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    chosen = [(name, task) for name, task in JOBS
              if not args.only or re.search(args.only, "%s_%s" % (name, task))]
    if not chosen:
        print("formal: no proof matched")
        return 1

    # Print each verdict as it comes, then the count
    failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for line, passed in pool.map(lambda job: run(args, *job), chosen):
            print(line, flush=True)
            failed += 0 if passed else 1
    print("formal: %d passed, %d failed" % (len(chosen) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
