#!/usr/bin/env python3
"""Checks that the port budgets of the layout units compose across the block."""

import argparse
import collections
import itertools
import json
import os
import re
import subprocess
import sys

PERIOD = 3052
BLOCK_BUDGET = (900, 50)
RESET_BUDGET = (1400, 50)
EDGES = ("rise", "fall")
SHOWN = 20

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def run(command, **options):
    result = subprocess.run(command, **options)
    if result.returncode != 0:
        sys.exit("budget check: %s failed with status %d" % (command[0], result.returncode))


def yosys(script, lines):
    with open(script, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    run(["yosys", "-q", "-l", script + ".log", "-s", script])


def read_slang(sources, top, params=(), keep=False):
    options = "".join(" -G %s=%s" % pair for pair in params)
    if keep:
        options += " --keep-hierarchy"
    return ["read_slang --std 1364-2005 -I %s%s --top %s %s"
            % (os.path.join(ROOT, "rtl"), options, top, " ".join(sources)),
            "hierarchy -top %s" % top]


def bit_names(port):
    """HDL name of every bit of a Yosys JSON port, LSB first."""
    width = len(port["bits"])
    offset = port.get("offset", 0)
    if width == 1 and offset == 0:
        return [None]
    if port.get("upto"):
        return [offset + width - 1 - position for position in range(width)]
    return [offset + position for position in range(width)]


def full_name(port, index):
    return port if index is None else "%s[%d]" % (port, index)


# Port-only stubs of the layout units
def make_stubs(units, sources, work):
    lines = []
    for module, params in units:
        stub = os.path.join(work, module)
        lines += ["design -reset"] + read_slang(sources, module, params)
        lines += ["blackbox %s" % module,
                  "setattr -mod -unset blackbox =%s" % module,
                  "write_verilog -noattr %s.v" % stub,
                  "write_json %s.json" % stub]
    yosys(os.path.join(work, "stubs.ys"), lines)

    ports = {}
    for module, _params in units:
        with open(os.path.join(work, module + ".json")) as handle:
            stub = json.load(handle)["modules"][module]
        ports[module] = {name: (port["direction"], bit_names(port))
                         for name, port in stub["ports"].items()}
    return ports


def write_stub_sdcs(units, libs, sdc, work, jobs):
    groups = [units[start::jobs] for start in range(jobs)]
    processes = []
    for number, group in enumerate(groups):
        listing = os.path.join(work, "stubs%d.txt" % number)
        with open(listing, "w") as handle:
            for module, _params in group:
                stub = os.path.join(work, module)
                handle.write("%s %s.v %s.sdc\n" % (module, stub, stub))
        environment = dict(os.environ, SBD_WC_LIBS=" ".join(libs), SBD_SDC=sdc,
                           SBD_STUB_LIST=listing)
        log = open(os.path.join(work, "sta%d.log" % number), "w")
        processes.append((subprocess.Popen(
            ["sta", "-no_init", "-exit", os.path.join(ROOT, "syn", "check_budgets.tcl")],
            env=environment, stdout=log, stderr=subprocess.STDOUT), log))
    for process, log in processes:
        process.wait()
        log.close()
        if process.returncode != 0:
            sys.exit("budget check: sta failed, see %s" % log.name)


# Delays as write_sdc gives them back
DELAY = re.compile(r"(set_input_delay|set_output_delay) (-?\d+(?:\.\d+)?)"
                   r" -clock \[get_clocks \{clk\}\](?: -(rise|fall))?(?: -(min|max))?"
                   r" -add_delay \[get_ports \{([^{}\s]+)\}\]$")
CLOCK = re.compile(r"create_clock -name clk -period (\d+(?:\.\d+)?)(?: \[get_ports \{clk\}\])?$")
ENVIRONMENT = re.compile(r"(set_load|set_driving_cell) .*\[get_ports \{[^{}\s]+\}\]$")


def read_delays(module, path):
    delays = {}
    errors = []
    with open(path) as handle:
        text = handle.read().replace("\\\n", " ")
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#") or line == "current_design " + module \
           or ENVIRONMENT.match(line):
            continue
        clock = CLOCK.match(line)
        if clock:
            if float(clock.group(1)) != PERIOD:
                errors.append("%s: clock period %s, not %d" % (path, clock.group(1), PERIOD))
            continue
        delay = DELAY.match(line)
        if not delay:
            errors.append("%s:%d: cannot parse: %s" % (path, number, line[:100]))
            continue
        # write_sdc leaves out -rise/-fall and -min/-max where the values agree
        command, value, edge, min_max, port = delay.groups()
        direction = "input" if command == "set_input_delay" else "output"
        for each_edge in [edge] if edge else EDGES:
            for each in [min_max] if min_max else ("max", "min"):
                key = (direction, port, each_edge, each)
                if key in delays:
                    errors.append("%s:%d: second %s delay on %s" % (path, number, each, port))
                delays[key] = float(value)
    return delays, errors


class Budgets:
    """Max and min delay of every unit port bit, by module, port and LSB position."""

    def __init__(self, ports, delays):
        self.ports = ports
        self.delays = delays

    def name(self, module, port, position):
        return full_name(port, self.ports[module][port][1][position])

    def exists(self, end):
        indices = self.ports[end.module].get(end.port, (None, []))[1]
        return end.position < len(indices)

    def get(self, end, edge, min_max):
        direction = self.ports[end.module][end.port][0]
        return self.delays[end.module].get(
            (direction, self.name(end.module, end.port, end.position), edge, min_max))


def check_stub_delays(ports, delays):
    failures = []
    for module, module_ports in sorted(ports.items()):
        known = set()
        for port, (direction, indices) in sorted(module_ports.items()):
            if port == "clk":
                continue
            if direction not in ("input", "output"):
                failures.append(("port", "%s %s is %s" % (module, port, direction)))
                continue
            for index in indices:
                name = full_name(port, index)
                for edge in EDGES:
                    for min_max in ("max", "min"):
                        key = (direction, name, edge, min_max)
                        known.add(key)
                        if key not in delays[module]:
                            failures.append(("port", "%s %s has no %s %s %s delay"
                                             % (module, name, edge, min_max, direction)))
        for direction, name, edge, min_max in sorted(set(delays[module]) - known):
            failures.append(("port", "%s %s %s delay on %s, which is not a %s port"
                             % (module, min_max, direction, name, direction)))
    return failures


# Connectivity of the block with the containers flattened
End = collections.namedtuple("End", "kind path module port position direction")


def connections(top, units, sources, work):
    read = read_slang(sources, top, keep=True)
    listing = os.path.join(work, "modules.txt")
    yosys(os.path.join(work, "modules.ys"), read + ["tee -q -o %s ls" % listing])
    with open(listing) as handle:
        kept = [name for name in handle.read().split() if name.split("$")[0] in units]

    netlist = os.path.join(work, "connections.json")
    yosys(os.path.join(work, "connections.ys"),
          read + ["setattr -mod -set keep_hierarchy 1 %s" % " ".join(kept),
                  "flatten %s" % top, "write_json -selected %s" % netlist])
    with open(netlist) as handle:
        module = json.load(handle)["modules"][top]

    # The assigns of the containers remain as buffers, whose two sides are one net
    alias = {}

    def find(bit):
        while bit in alias:
            bit = alias[bit]
        return bit

    for cell in module["cells"].values():
        if cell["type"] in ("$buf", "$pos"):
            for a, y in zip(cell["connections"]["A"], cell["connections"]["Y"]):
                source = find(a) if isinstance(a, int) else a
                if isinstance(y, int) and isinstance(find(y), int) and find(y) != source:
                    alias[find(y)] = source

    nets = {}
    for name, port in module["ports"].items():
        for position, bit in enumerate(port["bits"]):
            nets.setdefault(find(bit), []).append(
                End("block", None, None, name, position, port["direction"]))

    # Logic left in a container after flattening lies outside every unit
    instances = {}
    others = {}
    for path, cell in module["cells"].items():
        if cell["type"] in ("$buf", "$pos", "$scopeinfo"):
            continue
        base = cell["type"].split("$")[0]
        if base in units:
            kind = "unit"
            instances[path] = base
        else:
            kind = "other"
            scopes = re.sub(r"^\$flatten\\", "", path).split(".")
            path = ".".join(itertools.takewhile(lambda scope: not scope.startswith("$"), scopes))
            others.setdefault(path, set()).add(cell["type"])
        for name, bits in cell["connections"].items():
            for position, bit in enumerate(bits):
                nets.setdefault(find(bit), []).append(
                    End(kind, path, base, name, position, cell["port_directions"][name]))

    # A unit inside another unit meets no boundary of the block
    nested = {}
    for name in kept:
        base, path = name.split("$", 1)
        path = path[len(top) + 1:]
        if path not in instances:
            nested.setdefault(base, []).append(path)

    # Constant bits are strings
    return instances, nested, others, [ends for bit, ends in nets.items() if isinstance(bit, int)]


# Composition, net bit by net bit
def check_nets(nets, budgets):
    failures = []
    missing = {}
    facing = {}
    counts = {"unit": 0, "block": 0, "reset": 0}

    def end_name(end):
        if end.kind == "block":
            return "%s (block port)" % end.port
        if end.kind == "other":
            return "%s.%s" % (end.path, end.port)
        return "%s/%s" % (end.path, budgets.name(end.module, end.port, end.position))

    def exact(end, wanted, kind):
        for edge in EDGES:
            found = (budgets.get(end, edge, "max"), budgets.get(end, edge, "min"))
            if found != wanted:
                failures.append((kind, "%s: %s max/min %s/%s, not %d/%d"
                                 % (end_name(end), edge, found[0], found[1], *wanted)))

    for ends in nets:
        present = []
        for end in ends:
            if end.kind == "unit" and not budgets.exists(end):
                missing.setdefault((end.module, end.port), set()).add(end.position)
            else:
                present.append(end)
        units = [end for end in present if end.kind == "unit"]
        if not units:
            continue
        drivers = [end for end in present if (end.kind == "block") == (end.direction == "input")]
        receivers = [end for end in present if end not in drivers]
        unit_receivers = [end for end in receivers if end.kind == "unit"]
        if len(drivers) > 1:
            names = ", ".join(end_name(end) for end in drivers)
            failures.append(("net", "net driven by %s" % names))
            continue
        if not drivers:
            continue
        driver = drivers[0]

        # Clock
        if driver.kind == "block" and driver.port == "clk":
            for end in unit_receivers:
                if end.port != "clk":
                    failures.append(("clock", "%s is on the clock" % end_name(end)))
            continue
        for end in units:
            if end.port == "clk":
                failures.append(("clock", "%s does not come from the block clock" % end_name(end)))

        # Block ports and reset
        if driver.kind == "block":
            kind = "reset" if driver.port == "rst_n" else "block"
            for end in unit_receivers:
                counts[kind] += 1
                exact(end, RESET_BUDGET if kind == "reset" else BLOCK_BUDGET, kind)
            continue
        if driver.kind == "other":
            for end in unit_receivers:
                facing.setdefault(driver.path, set()).add((end.module, end.port))
            continue
        for end in receivers:
            if end.kind == "other":
                facing.setdefault(end.path, set()).add((driver.module, driver.port))
        if any(end.kind == "block" for end in receivers):
            counts["block"] += 1
            exact(driver, BLOCK_BUDGET, "block")

        # Unit to unit
        for end in unit_receivers:
            counts["unit"] += 1
            for edge in EDGES:
                out_max = budgets.get(driver, edge, "max")
                out_min = budgets.get(driver, edge, "min")
                in_max = budgets.get(end, edge, "max")
                in_min = budgets.get(end, edge, "min")
                link = "%s -> %s: %s" % (end_name(driver), end_name(end), edge)
                if None in (out_max, out_min, in_max, in_min):
                    failures.append(("setup", "%s delay missing" % link))
                    continue
                if out_max + in_max < PERIOD:
                    failures.append(("setup", "%s %g + %g < %d" % (link, out_max, in_max, PERIOD)))
                if in_min > -out_min:
                    failures.append(("hold", "%s %g > -(%g)" % (link, in_min, out_min)))
    return counts, failures, missing, facing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="sbd_dpd")
    parser.add_argument("--sdc", default=os.path.join(ROOT, "syn", "constraint.sdc"))
    parser.add_argument("--libs", required=True, help="slow-corner Liberty files")
    parser.add_argument("--sources", required=True, help="RTL files")
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("units", nargs="+", help="top module and parameter overrides of a unit")
    args = parser.parse_args()

    units = []
    for unit in args.units:
        words = unit.split()
        if len(words) % 2 != 1:
            sys.exit("budget check: parameters of %s come in pairs" % words[0])
        units.append((words[0], list(zip(words[1::2], words[2::2]))))
    modules = [module for module, _params in units]
    if len(set(modules)) != len(modules):
        sys.exit("budget check: a module is laid out as two units")
    sources = args.sources.split()
    libs = args.libs.split()
    sdc = os.path.abspath(args.sdc)
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)

    ports = make_stubs(units, sources, work)
    write_stub_sdcs(units, libs, sdc, work, max(1, args.jobs))
    delays = {}
    failures = []
    for module in modules:
        delays[module], errors = read_delays(module, os.path.join(work, module + ".sdc"))
        failures += [("sdc", error) for error in errors]
    failures += check_stub_delays(ports, delays)

    instances, nested, others, nets = connections(args.top, set(modules), sources, work)
    for module in modules:
        if module not in instances.values() and module not in nested:
            failures.append(("unit", "%s has no instance in %s" % (module, args.top)))
    counts, net_failures, missing, facing = check_nets(nets, Budgets(ports, delays))
    failures += net_failures
    if counts["unit"] == 0:
        failures.append(("net", "no net joins two units"))

    # Summary
    print("budget check of %s against %s" % (args.top, args.sdc))
    print("%d units, %d instances, clock period %d ps"
          % (len(units), len(instances), PERIOD))
    print("%d unit-to-unit net bits, %d block port bits, %d reset bits"
          % (counts["unit"], counts["block"], counts["reset"]))
    for module in sorted(set(module for module, _port in missing)):
        ranges = []
        for (each, port), positions in sorted(missing.items()):
            if each != module:
                continue
            low, high = min(positions), max(positions)
            if len(positions) == high - low + 1:
                ranges.append("%s[%d:%d]" % (port, high, low))
            else:
                ranges.append("%s (%d bits)" % (port, len(positions)))
        print("in the block but not in the laid-out %s: %s" % (module, " ".join(ranges)))
    for module, paths in sorted(nested.items()):
        print("inside another unit, not checked: %s (%s)" % (module, ", ".join(sorted(paths))))
    for path, types in sorted(others.items()):
        print("outside the units: %s (%s), not checked against %s"
              % (path, " ".join(sorted(types)),
                 ", ".join("%s %s" % pair for pair in sorted(facing.get(path, ())))))
    report = os.path.join(work, "failures.txt")
    with open(report, "w") as handle:
        for kind, text in failures:
            handle.write("%s %s\n" % (kind, text))
    kinds = sorted(set(kind for kind, _text in failures))
    for kind in kinds:
        listed = [text for each, text in failures if each == kind]
        print("%d %s failures" % (len(listed), kind))
        for text in listed[:SHOWN]:
            print("  " + text)
        if len(listed) > SHOWN:
            print("  ... %d more in %s" % (len(listed) - SHOWN, report))
    if failures:
        print("FAIL: %d failures" % len(failures))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
