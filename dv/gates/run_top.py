#!/usr/bin/env python3
"""Run top-level cases with a unit netlist in place of the unit's RTL."""
import argparse
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))

import run  # noqa: E402

PORT = re.compile(r"^\s*(input|output|inout)\s*(\[[0-9]+:[0-9]+\])?\s*([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def bench_sources():
    """Top module, sources and make flags that run.py hands to Verilator for the RTL bench."""
    calls = []
    original = run.verilator_build
    run.verilator_build = lambda root, folder, top, sources, *rest: calls.append(
        (top, list(sources), list(rest)))
    try:
        run.build(False)
    finally:
        run.verilator_build = original
    if len(calls) != 1:
        raise SystemExit("could not read the source list of the top-level bench")
    return calls[0]


def file_list(path):
    with open(os.path.join(ROOT, path)) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


def write(path, text):
    """Write text unless the file holds it already, and tell whether it changed."""
    if os.path.exists(path):
        with open(path) as handle:
            if handle.read() == text:
                return False
    with open(path, "w") as handle:
        handle.write(text)
    return True


def netlist_ports(text, module):
    """Port declarations of module in a Yosys netlist, in order."""
    start = re.search(rf"^module\s+{re.escape(module)}\s*\(", text, re.M)
    if not start:
        raise SystemExit(f"module {module} not found in the netlist")
    ports = []
    for line in text[start.end():].splitlines():
        if line.startswith("endmodule"):
            break
        match = PORT.match(line)
        if match:
            ports.append((match.group(1), match.group(2) or "", match.group(3)))
    if not ports:
        raise SystemExit(f"no ports found for {module}")
    return ports


def wrapper(module, rtl, ports, params):
    """Module with the RTL header of the unit around the renamed netlist.

    Synthesis fixed the parameters of the netlist, so the wrapper stops the
    simulation when an instance gets ports of other widths or asks for other
    parameter values.
    """
    header = re.search(rf"^module\s+{re.escape(module)}\b.*?^\);", rtl, re.M | re.S)
    if not header:
        raise SystemExit(f"no header of {module} in its RTL")
    lines = re.findall(r"^`include.*$", rtl, re.M)
    lines.append(header.group(0))
    lines.append(f"  {module}_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines.append("  );")
    for _, width, name in ports:
        bits = 1
        if width:
            high, low = (int(value) for value in width[1:-1].split(":"))
            bits = abs(high - low) + 1
        lines.append(f"  initial if ($bits({name}) != {bits}) "
                     f"$fatal(1, \"{module}: port {name} has %0d bits, the netlist {bits}\", "
                     f"$bits({name}));")
    for name, value in params:
        lines.append(f"  initial if ({name} != {value}) "
                     f"$fatal(1, \"{module}: netlist built for {name} = {value}, "
                     f"instance asks for %0d\", {name});")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prepare(args, folder):
    """Renamed netlist, its wrapper and the file list without the unit's RTL."""
    with open(args.netlist) as handle:
        text = handle.read()
    ports = netlist_ports(text, args.module)
    renamed, count = re.subn(rf"^module\s+{re.escape(args.module)}\s*\(",
                             f"module {args.module}_netlist (", text, flags=re.M)
    if count != 1:
        raise SystemExit(f"module {args.module} defined {count} times in the netlist")
    params = [tuple(item.split("=", 1)) for item in args.param]

    os.makedirs(folder, exist_ok=True)
    netlist = os.path.join(folder, "netlist.v")
    changed = write(netlist, renamed)
    with open(os.path.join(ROOT, "rtl", f"{args.module}.v")) as handle:
        header = handle.read()
    changed |= write(os.path.join(folder, "wrapper.v"), wrapper(args.module, header, ports, params))

    top, sources, rest = bench_sources()
    if sources[:2] != ["-f", "rtl/sbd.f"]:
        raise SystemExit(f"unexpected source list of the top-level bench: {sources[:2]}")
    rtl = file_list("rtl/sbd.f")
    unit_rtl = f"rtl/{args.module}.v"
    if unit_rtl not in rtl:
        raise SystemExit(f"{unit_rtl} is not in rtl/sbd.f")
    listed = [line for line in rtl if line != unit_rtl]
    listed += [os.path.abspath(netlist), os.path.abspath(os.path.join(folder, "wrapper.v"))]
    listed += [os.path.abspath(path) for path in args.cells]
    source_file = os.path.join(folder, "sources.f")
    changed |= write(source_file, "\n".join(listed) + "\n")

    # The build helper may not look into the source list, so a new netlist
    # or cell model clears the old binary here.
    binary = os.path.join(folder, "tb", "obj", "V" + top)
    if os.path.exists(binary):
        built = os.path.getmtime(binary)
        if changed or any(os.path.getmtime(path) > built for path in args.cells):
            os.remove(binary)
    return top, ["-f", os.path.relpath(source_file, ROOT)] + sources[2:], rest


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True, help="unit replaced by its netlist")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--param", nargs="*", default=[], metavar="NAME=VALUE",
                        help="parameters the netlist was synthesized with")
    parser.add_argument("--cells", nargs="+", required=True, help="cell models")
    parser.add_argument("--only", nargs="+", required=True, metavar="NAME")
    args = parser.parse_args()

    for path in [args.netlist] + args.cells:
        if not os.path.exists(path):
            print(f"FAIL missing {path}")
            return 1
    folder = os.path.join(ROOT, "build", "gates", f"top_{args.module}")
    top, sources, rest = prepare(args, folder)

    cases = run.all_cases()
    missing = [name for name in args.only if name not in cases]
    if missing:
        print(f"FAIL unknown case {' '.join(missing)}")
        return 1
    failures = 0
    for name in args.only:
        _, error = run.generate((name, cases[name]))
        if error:
            print(f"FAIL {name} {error}")
            failures += 1
    if failures:
        return 1

    binary = run.verilator_build(ROOT, os.path.join(folder, "tb"), top, sources, *rest)
    if binary is None:
        print(f"FAIL testbench build, see {os.path.relpath(folder, ROOT)}/tb/build.log")
        return 1
    for name in args.only:
        _, error = run.simulate((name, binary))
        if error:
            failures += 1
            print(f"FAIL {name} {error}")
        else:
            print(f"PASS {name} with the {args.module} netlist")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
