#!/usr/bin/env python3
"""Summarise the layout runs of `make pnr`, or the unit netlists of `make pnr-check`, and fail on any miss or missing report."""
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


def netlist_result(root, unit):
    """Cells, worst slack per corner and check, and worst slack per kind of path from sta.txt."""
    path = os.path.join(root, unit, "sta.txt")
    text = read_text(path)
    if "== kinds of path" not in text or "== summary" not in text:
        raise Missing(f"no kinds of path or summary in {path}")
    kinds_text = text.split("== kinds of path")[1].split("== summary")[0]
    summary = text.split("== summary")[1]
    slack = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            match = re.search(rf"^worst {check} slack {corner} (-?[0-9.]+)$", summary, re.MULTILINE)
            if not match:
                raise Missing(f"no {check} slack for {corner} in {path}")
            slack[(corner, check)] = float(match.group(1))
    cells = re.search(r"^cells ([0-9]+)$", summary, re.MULTILINE)
    if not cells:
        raise Missing(f"no cell count in {path}")
    kinds = []
    for line in kinds_text.splitlines():
        if line.strip():
            match = re.fullmatch(r"(setup|hold) (WC|BC) (\S+ to \S+) +(-?[0-9.]+)", line)
            if not match:
                raise Missing(f"unparsed line in {path}: {line!r}")
            check, corner, kind, value = match.groups()
            kinds.append((float(value), kind, check, corner))

    # The kinds walk every endpoint, so their worst must be the worst slack
    for corner in CORNERS:
        for check in ("setup", "hold"):
            values = [value for value, _, kind_check, kind_corner in kinds
                      if (kind_check, kind_corner) == (check, corner)]
            if not values or abs(min(values) - slack[(corner, check)]) > 0.1:
                raise Missing(f"kinds of path disagree with the {check} slack for {corner} in {path}")
    value, kind, check, corner = min(kinds)
    return {"cells": int(cells.group(1)), "slack": slack, "worst": f"{kind}, {check} {corner}"}


def layout_table(root, units):
    columns = ["unit", "cells", "macros", "area um2", "nets", "unrouted", "DRC"]
    columns += [f"{corner} {check}" for corner in CORNERS for check in ("setup", "hold")]
    columns.append("result")
    print("  ".join(f"{name:>10}" for name in columns))
    failures = 0
    for unit in units:
        try:
            result = unit_result(root, unit)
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
    print(f"{len(units) - failures} of {len(units)} units pass"
          " (slack in ps, setup and hold checked at WC and BC)")
    return failures


def netlist_table(root, units):
    checks = [(corner, "setup") for corner in CORNERS] + [(corner, "hold") for corner in CORNERS]
    row = "{:<16} {:>7} {:>9} {:>9} {:>8} {:>8}  {:<28} {}"
    print(row.format("unit", "cells", *[f"{check} {corner}" for corner, check in checks],
                     "worst kind of path", "result"))
    failures = 0
    for unit in units:
        try:
            result = netlist_result(root, unit)
        except Missing as error:
            print(f"{unit:<16} FAIL: {error}")
            failures += 1
            continue
        verdict = "pass" if all(value >= 0 for value in result["slack"].values()) else "FAIL"
        failures += verdict != "pass"
        print(row.format(unit, result["cells"], *[f"{result['slack'][key]:.1f}" for key in checks],
                         result["worst"], verdict))
    print(f"{len(units) - failures} of {len(units)} units pass before placement"
          " (slack in ps, setup and hold checked at WC and BC)")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", help="folder that holds one subfolder per unit")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--before-placement", action="store_true",
                        help="summarise the synthesized unit netlists instead of the layouts")
    args = parser.parse_args()
    table = netlist_table if args.before_placement else layout_table
    return 1 if table(args.root, args.units) else 0


if __name__ == "__main__":
    sys.exit(main())
