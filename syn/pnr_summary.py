#!/usr/bin/env python3
"""Summarise the layout runs of `make pnr` and fail on any miss or missing report."""
import argparse
import json
import os
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise Missing(f"missing {path}")
    with open(path) as handle:
        return handle.read()


def metric(path, key):
    try:
        values = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"unreadable {path}: {error}")
    if key not in values:
        raise Missing(f"no {key} in {path}")
    return float(values[key])


def final_checks(path):
    """Slack per corner and check, and the net counts, from the final checks report."""
    slack = {}
    counts = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"slack (\w+) (setup|hold) (-?[0-9.]+)", line)
        if match:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = re.fullmatch(r"(nets|unrouted) ([0-9]+)", line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        raise Missing(f"unparsed line in {path}: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise Missing(f"no {check} slack for {corner} in {path}")
    for name in ("nets", "unrouted"):
        if name not in counts:
            raise Missing(f"no {name} count in {path}")
    return slack, counts


def unit_result(root, unit):
    folder = os.path.join(root, unit)
    top = read_text(os.path.join(folder, "unit.txt")).split()[0]
    status = read_text(os.path.join(folder, "flow.status")).strip()
    if status != "0":
        raise Missing(f"flow exited with status {status}, see {folder}/flow.txt")
    logs = os.path.join(folder, "logs", PLATFORM, top, VARIANT)
    reports = os.path.join(folder, "reports", PLATFORM, top, VARIANT)
    finish = os.path.join(logs, "6_report.json")
    result = {
        "cells": int(metric(finish, "finish__design__instance__count__stdcell")),
        "macros": int(metric(finish, "finish__design__instance__count__macros")),
        "area": metric(finish, "finish__design__instance__area"),
        "drc": int(metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors")),
    }
    result["slack"], counts = final_checks(os.path.join(reports, "6_final_checks.rpt"))
    result["nets"] = counts["nets"]
    result["unrouted"] = counts["unrouted"]
    return result


def passed(result):
    return (result["unrouted"] == 0 and result["drc"] == 0
            and all(result["slack"][(corner, check)] >= 0
                    for corner in CORNERS for check in ("setup", "hold")))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", help="folder that holds one subfolder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    columns = ["unit", "cells", "macros", "area um2", "nets", "unrouted", "DRC"]
    columns += [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    columns.append("result")
    print("  ".join(f"{name:>10}" for name in columns))
    failures = 0
    for unit in args.units:
        try:
            result = unit_result(args.root, unit)
        except Missing as error:
            print(f"{unit:>10}  FAIL: {error}")
            failures += 1
            continue
        verdict = "pass" if passed(result) else "FAIL"
        failures += verdict != "pass"
        fields = [unit, result["cells"], result["macros"], f"{result['area']:.0f}",
                  result["nets"], result["unrouted"], result["drc"]]
        fields += [f"{result['slack'][(corner, check)]:.1f}" for corner in CORNERS
                   for check in ("setup", "hold")]
        fields.append(verdict)
        print("  ".join(f"{str(field):>10}" for field in fields))
    print(f"{len(args.units) - failures} of {len(args.units)} units pass"
          " (slack in ps, setup and hold checked at WC and BC)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
