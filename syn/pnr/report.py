#!/usr/bin/env python3
"""Layout results of every unit, one row each."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        raise Missing("%s: %s" % (path, error))


def metric(data, key, path):
    if key not in data:
        raise Missing("%s has no %s" % (path, key))
    return data[key]


def read_lines(path):
    try:
        with open(path) as handle:
            return [line.strip() for line in handle if line.strip()]
    except OSError as error:
        raise Missing("%s: %s" % (path, error))


def unit_row(folder, unit, module, words):
    logs = os.path.join(folder, unit, "flow", "logs", "asap7", module, "base")
    finish_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    finish = read_json(finish_path)
    route = read_json(route_path)
    row = {
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "macros": int(metric(finish, "finish__design__instance__count__macros", finish_path)),
        "area": float(metric(finish, "finish__design__instance__area", finish_path)),
        "utilization": 100.0 * float(
            metric(finish, "finish__design__instance__utilization", finish_path)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
    }

    # Slack per corner and unrouted nets
    corners_path = os.path.join(folder, unit, "corners.log")
    for line in read_lines(corners_path):
        found = re.fullmatch(r"corner (\S+) setup (-?[0-9.]+) hold (-?[0-9.]+)", line)
        if found:
            row["setup " + found.group(1)] = float(found.group(2))
            row["hold " + found.group(1)] = float(found.group(3))
            continue
        found = re.fullmatch(r"unrouted nets (\d+)", line)
        if found:
            row["unrouted"] = int(found.group(1))
    for key in ["setup " + c for c in CORNERS] + ["hold " + c for c in CORNERS] + ["unrouted"]:
        if key not in row:
            raise Missing("%s has no figure for %s" % (corners_path, key))

    # Layout of the row as it stands
    row_path = os.path.join(folder, unit, "row.txt")
    laid = read_lines(row_path)
    if not laid or laid[0].split() != words:
        raise Missing("%s is of another row: %s" % (row_path, laid[0] if laid else "empty"))

    # Equivalence of the routed netlist
    equivalence_path = os.path.join(folder, unit, "equivalence.txt")
    lines = read_lines(equivalence_path)
    if not lines or not lines[0].startswith("equivalence "):
        raise Missing("%s has no verdict" % equivalence_path)
    row["proved"] = lines[0] == "equivalence proved"
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder of the unit layouts")
    parser.add_argument("--units", required=True, help="list of units, builds and modules")
    parser.add_argument("names", nargs="*", help="report these units alone")
    args = parser.parse_args()

    rows = [line.split() for line in read_lines(args.units) if not line.startswith("#")]
    modules = {row[0]: row[2] for row in rows}
    words = {row[0]: row for row in rows}
    units = args.names or [row[0] for row in rows]
    for unit in units:
        if unit not in modules:
            print("report: %s is not in %s" % (unit, args.units))
            return 1
    header = "%-24s %8s %6s %10s %6s %8s %8s %8s %8s %5s %8s %6s  %s" % (
        "unit", "cells", "macros", "area um2", "util%", "setup WC", "hold WC", "setup BC",
        "hold BC", "DRC", "unrouted", "equiv", "result")
    print(header)
    failed = 0
    for unit in units:
        try:
            row = unit_row(args.dir, unit, modules[unit], words[unit])
        except Missing as error:
            print("%-24s FAIL  %s" % (unit, error))
            failed += 1
            continue
        misses = []
        if any(row["setup " + c] < 0 for c in CORNERS):
            misses.append("setup")
        if any(row["hold " + c] < 0 for c in CORNERS):
            misses.append("hold")
        if row["drc"]:
            misses.append("DRC")
        if row["unrouted"]:
            misses.append("unrouted")
        if not row["proved"]:
            misses.append("equivalence")
        failed += bool(misses)
        print("%-24s %8d %6d %10.1f %6.1f %8.1f %8.1f %8.1f %8.1f %5d %8d %6s  %s" % (
            unit, row["cells"], row["macros"], row["area"], row["utilization"],
            row["setup WC"], row["hold WC"], row["setup BC"], row["hold BC"], row["drc"],
            row["unrouted"], "yes" if row["proved"] else "no",
            "pass" if not misses else "FAIL (" + ", ".join(misses) + ")"))
    for unit in units:
        settings = [w for w in words[unit][4:] if re.match(r"(flow\.|cts=|effort=)", w)]
        if settings:
            print("settings of %s: %s" % (unit, " ".join(settings)))
    print("pnr: %d of %d units pass" % (len(units) - failed, len(units)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
