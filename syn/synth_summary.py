#!/usr/bin/env python3
"""Cells, area, macros and worst slack of the chain, the engine and the whole block, failing on negative slack."""

import argparse
import os
import re
import sys

ENDPOINT = re.compile(r"\s(-?[0-9.]+) \((MET|VIOLATED)\)\s*$")
CHECKS = (("setup", "WC", "slow"), ("setup", "BC", "fast"), ("hold", "WC", "slow"), ("hold", "BC", "fast"))


def fail(message):
    sys.exit(f"synth summary: {message}")


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path) as report:
        return report.read()


def section(text, title, path):
    """Lines from a '== title' line up to the next '== ' line."""
    lines = text.splitlines()
    marker = "== " + title
    if marker not in lines:
        fail(f"{path}: no section '{title}'")
    start = lines.index(marker) + 1
    end = start
    while end < len(lines) and not lines[end].startswith("== "):
        end += 1
    return lines[start:end]


def worst_slack(text, title, path):
    slacks = [float(match.group(1)) for match in map(ENDPOINT.search, section(text, title, path)) if match]
    if not slacks:
        fail(f"{path}: no endpoints in section '{title}'")
    return min(slacks)


def checked_slacks(text, name, path):
    """Worst slack of each check from its endpoint section, matched against the summary line."""
    summary = "\n".join(section(text, "summary", path))
    slacks = []
    for check, corner, speed in CHECKS:
        slack = worst_slack(text, f"{check}, {speed} corner", path)
        label = f"worst {check} slack {corner}"
        reported = float(value(summary, r"^" + label + r" (-?[0-9.]+)$", path))
        if abs(reported - slack) > 0.01:
            fail(f"{name}: {label} {reported} but {slack} in the endpoint report")
        slacks.append(slack)
    return slacks


def value(text, pattern, path):
    matches = re.findall(pattern, text, re.MULTILINE)
    if not matches:
        fail(f"{path}: no match for '{pattern}'")
    return matches[-1]


def yosys_stat(path, top, macros):
    """Cells, area and macros of a hierarchical Yosys stat report."""
    text = read(path)
    if "=== design hierarchy ===" not in text:
        fail(f"{path}: no design hierarchy section")
    totals = text.split("=== design hierarchy ===")[-1]
    cells = int(value(totals, r"^\s*(\d+)\s+\S+\s+cells\s*$", path))
    area = float(value(totals, r"Chip area for top module '\\" + re.escape(top) + r"':\s*([0-9.]+)", path))
    macro_count = 0
    for count, kind in re.findall(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", totals, re.MULTILINE):
        if kind in macros:
            macro_count += int(count)
    return cells, area, macro_count


def join_counts(path):
    counts = {}
    for line in section(read(path), "counts", path):
        match = re.match(r"^(\S+) cells (\d+) area ([0-9.]+) macros (\d+)$", line)
        if match:
            name, cells, area, macros = match.groups()
            counts[name] = (int(cells), float(area), int(macros))
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--syn-dir", required=True)
    parser.add_argument("--full-dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--macros", required=True)
    args = parser.parse_args()
    macros = set(args.macros.split())
    units = args.units.split()

    join_path = os.path.join(args.full_dir, "join.txt")
    joined = join_counts(join_path)
    rows = []

    # Units from their own synthesis and timing
    for unit in units:
        base = os.path.join(args.syn_dir, unit)
        stat_path = os.path.join(base, "reports", "asap7", unit, "base", "synth_stat.txt")
        sta_path = os.path.join(base, "sta.txt")
        cells, area, macro_count = yosys_stat(stat_path, unit, macros)
        slacks = checked_slacks(read(sta_path), unit, sta_path)
        rows.append((unit, cells, area, macro_count, slacks))

        # The joined netlist must hold the unit as synthesized
        if unit not in joined:
            fail(f"{join_path}: no counts for {unit}")
        joined_cells, joined_area, joined_macros = joined[unit]
        if (joined_cells, joined_macros) != (cells, macro_count) or abs(joined_area - area) > 1e-4 * area:
            fail(f"{unit}: joined netlist has {joined[unit]}, synthesis reports {(cells, area, macro_count)}")

    # Whole block from the joined netlist
    sta_path = os.path.join(args.full_dir, "sta.txt")
    sta = read(sta_path)
    slacks = checked_slacks(sta, args.top, sta_path)
    summary = "\n".join(section(sta, "summary", sta_path))
    leaf_cells = int(value(summary, r"^leaf cells (\d+)$", sta_path))
    if args.top not in joined:
        fail(f"{join_path}: no counts for {args.top}")
    cells, area, macro_count = joined[args.top]
    if leaf_cells != cells:
        fail(f"{args.top}: OpenSTA links {leaf_cells} cells, the joined netlist has {cells}")
    rows.append((args.top, cells, area, macro_count, slacks))

    usage = read(os.path.join(args.full_dir, "sta_usage.txt"))
    memory = int(value(usage, r"Maximum resident set size \(kbytes\): (\d+)", "sta_usage.txt"))
    elapsed = value(usage, r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", "sta_usage.txt")

    header = f"{'Block':<12}{'Cells':>12}{'Area (um2)':>14}{'Macros':>8}"
    header += "".join(f"{check.capitalize() + ' ' + corner:>12}" for check, corner, _ in CHECKS)
    print(header + "  Result")
    failures = 0
    for name, cells, area, macro_count, slacks in rows:
        verdict = "pass" if min(slacks) >= 0 else "FAIL"
        failures += verdict != "pass"
        line = f"{name:<12}{cells:>12,}{area:>14,.1f}{macro_count:>8}"
        line += "".join(f"{slack:>+12.1f}" for slack in slacks)
        print(line + "  " + verdict)
    for line in read(join_path).splitlines():
        if line.startswith(("dropped", "deduplicated", "renamed", "module name clashes", "instances")):
            print(line)
    print(f"whole-block timing: {memory / 1048576:.1f} GiB peak, {elapsed} wall time")
    print(f"{len(rows) - failures} of {len(rows)} pass (slack in ps, setup and hold at WC and BC)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
