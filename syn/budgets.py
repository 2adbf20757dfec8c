#!/usr/bin/env python3
"""Port budgets of the layout units from a netlist that keeps them as modules."""

import argparse
import collections
import math
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BIT = re.compile(r"^(.*)\[(\d+)\]$")


def unit_modules():
    with open(os.path.join(ROOT, "Makefile")) as handle:
        text = handle.read()
    return sorted({words.split()[0] for words in re.findall(r"^PNR_UNIT\.\w+\s*=\s*(.*)$", text, re.M)})


def clock_period():
    with open(os.path.join(ROOT, "syn", "constraint.sdc")) as handle:
        return int(re.search(r"^set clk_period (\d+)", handle.read(), re.M).group(1))


def moved_units(path, units):
    moved = set()
    with open(path) as handle:
        for line in handle:
            name = line.split("#")[0].strip()
            if not name:
                continue
            if name not in units:
                sys.exit(f"{path}: {name} is not the top module of a layout unit")
            moved.add(name)
    return moved


def run_sta(args, units, points):
    environment = dict(os.environ, SBD_TOP=args.top, SBD_NETLIST=args.netlist, SBD_STAGE="synth",
                       SBD_SDC=os.path.join(ROOT, "syn", "constraint.sdc"), SBD_WC_LIBS=args.libs,
                       SBD_UNIT_MODULES=" ".join(units), SBD_BUDGET_POINTS=points)
    subprocess.run(["sta", "-no_init", "-exit", os.path.join(ROOT, "syn", "budgets.tcl")],
                   env=environment, check=True)


def read_points(path):
    nets = {}
    pins = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "net":
                _, name, arrival, required, _driver = fields
                nets[name] = (None if arrival == "-" else float(arrival),
                              None if required == "-" else float(required))
            elif fields[0] == "pin":
                pins.append(fields[1:])
    if not pins:
        sys.exit(f"{path}: no unit pins, so the netlist keeps no layout unit")
    return nets, pins


def split_bit(name):
    match = BIT.match(name)
    if match:
        return match.group(1), int(match.group(2))
    return name, None


def merged_rows(delays):
    """Runs of consecutive bits of one port with one delay."""
    rows = []
    for (module, port, direction), bits in sorted(delays.items()):
        run = None
        for bit in sorted(bits, key=lambda bit: -1 if bit is None else bit):
            delay = bits[bit]
            if run and bit is not None and run[1] is not None and bit == run[1] + 1 and delay == run[2]:
                run[1] = bit
                continue
            if run:
                rows.append((module, port, *run, direction))
            run = [bit, bit, delay]
        if run:
            rows.append((module, port, *run, direction))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", help="synthesized netlist of --top with the units kept")
    parser.add_argument("--libs", help="slow-corner libraries")
    parser.add_argument("--moved", default=os.path.join(ROOT, "syn", "budget_units.txt"))
    parser.add_argument("--output", default=os.path.join(ROOT, "syn", "budgets.txt"))
    parser.add_argument("--report", help="spread and squeeze per module")
    parser.add_argument("--points", help="keep the timing of every boundary net here")
    parser.add_argument("--reuse", action="store_true", help="read --points instead of running STA")
    args = parser.parse_args()

    units = unit_modules()
    period = clock_period()
    half = period // 2
    moved = moved_units(args.moved, units)

    if args.reuse:
        if not args.points:
            sys.exit("--reuse needs --points")
        nets, pins = read_points(args.points)
    else:
        if not args.netlist or not args.libs:
            sys.exit("--netlist and --libs are needed unless --reuse is given")
        with tempfile.TemporaryDirectory() as work:
            points = args.points or os.path.join(work, "points.txt")
            run_sta(args, units, points)
            nets, pins = read_points(points)

    # Shared point of every net
    # A net next to a moved unit splits its slack evenly between the two
    # sides, so a path through several moved units keeps at least its own
    # delay between the points at its ports. Every other net stays at the
    # half cycle, and so do nets without a timed path on both sides.
    touching = collections.defaultdict(set)
    for net, module, _instance, _port, _direction in pins:
        touching[net].add(module)
    point = {}
    for net, (arrival, required) in nets.items():
        if touching[net] & moved and arrival is not None and required is not None:
            point[net] = arrival + (required - arrival) / 2
        else:
            point[net] = half

    # Per module and port bit, over its instances. Unit pins driven from a
    # port of the netlist keep the half cycle as well, and pins on constant
    # or internal nets have no point.
    values = collections.defaultdict(list)
    instances = collections.defaultdict(set)
    for net, module, instance, name, direction in pins:
        if net in ("outside", "inside"):
            continue
        instances[module].add(instance)
        port, bit = split_bit(name)
        values[(module, port, direction)].append((bit, instance, point.get(net, half)))

    delays = {}
    spread = collections.defaultdict(lambda: (0.0, None))
    for (module, port, direction), entries in values.items():
        by_bit = collections.defaultdict(list)
        for bit, _instance, value in entries:
            by_bit[bit].append(value)
        bits = {}
        for bit, points in by_bit.items():
            if direction == "input":
                delay = math.ceil(max(points) - 1e-6)
            else:
                delay = math.ceil(period - min(points) - 1e-6)
            if delay != half:
                bits[bit] = delay
            cost = max(points) - min(points)
            if cost > spread[module][0]:
                label = port if bit is None else f"{port}[{bit}]"
                spread[module] = (cost, f"{label} {direction}")
        if bits:
            delays[(module, port, direction)] = bits

    rows = merged_rows(delays)
    command = (f"python3 syn/budgets.py --top {args.top} --netlist NETLIST --libs LIBS"
               if args.top != "sbd_dpd" else "make budgets")
    with open(args.output, "w") as handle:
        handle.write(f"# Generated from the {args.top} netlist by {command}, do not edit\n")
        handle.write("# module port first_bit last_bit direction delay_ps\n")
        for module, port, first, last, delay, direction in rows:
            first = "-" if first is None else first
            last = "-" if last is None else last
            handle.write(f"{module} {port} {first} {last} {direction} {delay}\n")

    # Report
    failing = sum(1 for arrival, required in nets.values()
                  if arrival is not None and required is not None and required < arrival)
    lines = [f"netlist {args.top}, period {period} ps, moved units: {' '.join(sorted(moved)) or 'none'}",
             f"boundary nets {len(nets)}, of them moved {sum(1 for net in nets if point[net] != half)}, "
             f"with negative slack {failing}",
             f"rows {len(rows)}",
             "",
             f"{'module':28} {'instances':>9} {'moved bits':>10} {'spread ps':>9}  worst spread at"]
    moved_bits = collections.Counter()
    for (module, _port, _direction), bits in delays.items():
        moved_bits[module] += len(bits)
    for module in sorted(instances):
        cost, where = spread[module]
        lines.append(f"{module:28} {len(instances[module]):>9} {moved_bits[module]:>10} {cost:>9.1f}  {where or '-'}")
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
