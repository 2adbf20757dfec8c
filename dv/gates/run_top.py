#!/usr/bin/env python3
"""Run top-level or closed-loop cases with a unit netlist in place of the unit's RTL."""
import argparse
import glob
import os
import re
import runpy
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TESTS = os.path.join(ROOT, "dv", "tests")
sys.path.insert(0, TESTS)

import run  # noqa: E402
import loop  # noqa: E402

PORT = re.compile(r"^\s*(input|output|inout)\s*(\[[0-9]+:[0-9]+\])?\s*([A-Za-z_][A-Za-z0-9_$]*)\s*;")
MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)", re.M)
PARAMETER = re.compile(r"\bparameter\s+(?:integer\s+)?(\w+)\s*=\s*([^,\n)]+)")

LOOP_BUILD = loop.build
BUILD_SECONDS = []

# Reset moves the outputs of a unit a few times at most, so a unit that the
# case never starts stays below this count and fails the run
MIN_CHANGES = 16


def captured_build(build):
    """Top module, sources and make flags that build() hands to Verilator."""
    calls = []
    original = run.verilator_build
    run.verilator_build = lambda root, folder, top, sources, *rest: calls.append(
        (top, list(sources), list(rest)))
    try:
        build()
    finally:
        run.verilator_build = original
    if len(calls) != 1:
        raise SystemExit("could not read the source list of the testbench")
    return calls[0]


def timed_build(*args):
    start = time.time()
    binary = run.verilator_build(*args)
    BUILD_SECONDS.append(time.time() - start)
    return binary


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
    """Port declarations of module in a netlist, in order."""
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


def rename_modules(text, module, rtl_modules):
    """Netlist with the unit and every module that shares a name with the RTL renamed.

    A routed netlist may keep sub-modules under their RTL names, which would
    clash with the RTL of the rest of the block.
    """
    defined = MODULE.findall(text)
    if defined.count(module) != 1:
        raise SystemExit(f"module {module} defined {defined.count(module)} times in the netlist")
    for name in defined:
        if name != module and name not in rtl_modules:
            continue
        new = f"{module}_netlist" if name == module else f"{name}_{module}_netlist"
        text = re.sub(rf"^module\s+{re.escape(name)}(?=[\s(])", f"module {new}", text, flags=re.M)
        if name != module:
            text = re.sub(rf"^(\s+){re.escape(name)}(?=\s)", rf"\g<1>{new}", text, flags=re.M)
    return text


def header_parameters(header):
    return [(name, value.strip()) for name, value in PARAMETER.findall(header)]


def wrapper(module, rtl, ports, built):
    """Module with the RTL header of the unit, around the netlist or the renamed RTL.

    An instance takes the netlist when its parameters are those the netlist
    was built with, and keeps the RTL otherwise. Both choices are printed at
    the start and the netlist's output changes at the end, for the report.
    """
    header = re.search(rf"^module\s+{re.escape(module)}\b.*?^\);", rtl, re.M | re.S)
    if not header:
        raise SystemExit(f"no header of {module} in its RTL")
    lines = re.findall(r"^`include.*$", rtl, re.M)
    lines.append(header.group(0))
    connections = ",\n".join(f"          .{name}({name})" for _, _, name in ports)
    outputs = [name for direction, _, name in ports if direction == "output"]
    if not outputs:
        raise SystemExit(f"{module} has no outputs in the netlist")

    netlist = [f"      {module}_netlist u_netlist (", connections, "      );"]
    for _, width, name in ports:
        bits = 1
        if width:
            high, low = (int(value) for value in width[1:-1].split(":"))
            bits = abs(high - low) + 1
        netlist.append(f"      initial if ($bits({name}) != {bits}) "
                       f"$fatal(1, \"{module}: port {name} has %0d bits, the netlist {bits}\", "
                       f"$bits({name}));")
    netlist += ["      integer changes;",
                "      initial changes = 0;",
                f"      always @({' or '.join(outputs)}) changes = changes + 1;",
                "      initial $display(\"GATES netlist %m\");",
                "      final $display(\"GATES changes %m %0d\", changes);"]

    if not built:
        lines += [line[2:] for line in netlist]
    else:
        match = " && ".join(f"{name} == {value}" for name, value in built)
        values = ", ".join(f"{name} %0d" for name, _ in built)
        lines += ["  generate", f"    if ({match}) begin : netlist"] + netlist
        lines += ["    end else begin : rtl",
                  f"      {module}_rtl #(",
                  ",\n".join(f"          .{name}({name})" for name, _ in built),
                  "      ) u_rtl (", connections, "      );",
                  f"      initial $display(\"GATES rtl %m {values}\", "
                  f"{', '.join(name for name, _ in built)});",
                  "    end", "  endgenerate"]
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def built_parameters(module, rtl, overrides):
    """Every parameter of the unit with the value the netlist was built with."""
    header = re.search(rf"^module\s+{re.escape(module)}\b.*?^\);", rtl, re.M | re.S)
    values = dict(header_parameters(header.group(0)) if header else [])
    for name, value in overrides:
        if name not in values:
            raise SystemExit(f"{module} has no parameter {name}")
        values[name] = value
    for name, value in values.items():
        if not re.fullmatch(r"-?[0-9]+", value):
            raise SystemExit(f"{module}: parameter {name} = {value} is not a plain number")
    return list(values.items())


BIND = re.compile(r"^bind\s+(\w+)\s+\w+\s+(\w+)\s*\((.*?)\);[ \t]*\n?", re.M | re.S)
PATH = re.compile(r"(?<![.\w'$])([A-Za-z_]\w*(?:\[[^\]]*\])?(?:\.[A-Za-z_]\w*(?:\[[^\]]*\])?)+)")
NAME = re.compile(r"(?<![.\w'$`])([A-Za-z_]\w*)")
INSTANCE = re.compile(r"^\s*(sbd_\w+)\s*(?:#\s*\(.*?\)\s*)?(\w+)\s*\(", re.M | re.S)


def instances(module, cache={}):
    """Instance name to module of the RTL of module."""
    if module not in cache:
        path = os.path.join(ROOT, "rtl", f"{module}.v")
        text = ""
        if os.path.exists(path):
            with open(path) as handle:
                text = handle.read()
        cache[module] = {name: kind for kind, name in INSTANCE.findall(text)}
    return cache[module]


def reads_inside(target, connections, module, ports):
    """Whether a bind on target reads a signal inside module, which the netlist no longer has."""
    if target == module:
        names = set(NAME.findall(re.sub(r"\.\w+\s*\(", "(", connections)))
        return bool(names - set(ports))
    for path in PATH.findall(connections):
        current = target
        for part in [re.sub(r"\[.*", "", step) for step in path.split(".")][:-1]:
            current = instances(current).get(part, current)
            if current == module:
                return True
    return False


def checker_sources(sources, folder, module, ports):
    """Checker files without the binds that read inside module, and what was left out."""
    kept, dropped = [], []
    for path in sources:
        if path.startswith("-") or not path.startswith("dv/checkers/"):
            kept.append(path)
            continue
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read()
        removed = [match for match in BIND.finditer(text)
                   if reads_inside(match.group(1), match.group(3), module, ports)]
        if not removed:
            kept.append(path)
            continue
        for match in reversed(removed):
            text = text[:match.start()] + text[match.end():]
            dropped.append(f"{match.group(2)} on {match.group(1)}")
        copy = os.path.join(folder, "checkers", os.path.basename(path))
        os.makedirs(os.path.dirname(copy), exist_ok=True)
        write(copy, text)
        kept.append(os.path.relpath(copy, ROOT))
    return kept, dropped


def macro_models(text):
    """Models of the ASAP7 macros the netlist instantiates."""
    models = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "macros", "*.v"))):
        name = os.path.basename(path)[:-2]
        if re.search(rf"^\s*{re.escape(name)}\s", text, re.M):
            models.append(path)
    return models


def prepare(args, folder, bench, top, sources):
    """Renamed netlist, its wrapper and the source list with them in place of the unit's RTL."""
    if sources[:2] != ["-f", "rtl/sbd.f"]:
        raise SystemExit(f"unexpected source list of the testbench: {sources[:2]}")
    rtl = file_list("rtl/sbd.f")
    unit_rtl = f"rtl/{args.module}.v"
    if unit_rtl not in rtl:
        raise SystemExit(f"{unit_rtl} is not in rtl/sbd.f")
    rtl_modules = set()
    for path in rtl:
        if path.endswith(".v"):
            with open(os.path.join(ROOT, path)) as handle:
                rtl_modules.update(MODULE.findall(handle.read()))

    with open(args.netlist) as handle:
        text = handle.read()
    ports = netlist_ports(text, args.module)
    renamed = rename_modules(text, args.module, rtl_modules)
    with open(os.path.join(ROOT, unit_rtl)) as handle:
        unit_text = handle.read()
    overrides = [tuple(item.split("=", 1)) for item in args.param]
    built = built_parameters(args.module, unit_text, overrides)

    os.makedirs(folder, exist_ok=True)
    files = {"netlist.v": renamed, "wrapper.v": wrapper(args.module, unit_text, ports, built)}
    if built:
        files["rtl.v"] = re.sub(rf"^module\s+{re.escape(args.module)}\b",
                                f"module {args.module}_rtl", unit_text, flags=re.M)
    changed = False
    for name, content in files.items():
        changed |= write(os.path.join(folder, name), content)

    listed = [line for line in rtl if line != unit_rtl]
    listed += [os.path.join(folder, name) for name in files]
    extra = list(args.cells) + macro_models(text)
    listed += [os.path.abspath(path) for path in extra]
    source_file = os.path.join(folder, "sources.f")
    changed |= write(source_file, "\n".join(listed) + "\n")

    # The build helper may not look into the source list, so a new netlist
    # or cell model clears the old binary here.
    binary = os.path.join(bench, "obj", "V" + top)
    if os.path.exists(binary):
        built_at = os.path.getmtime(binary)
        if changed or any(os.path.getmtime(path) > built_at for path in extra):
            os.remove(binary)
    checkers, dropped = checker_sources(sources[2:], folder, args.module,
                                        [name for _, _, name in ports])
    for bind in dropped:
        print(f"  checker {bind} left out, it reads inside {args.module}")
    return ["-f", os.path.relpath(source_file, ROOT)] + checkers


def top_case(args, folder, name):
    """One case of dv/tests/run.py on the netlist bench, as (error, sim.logs)."""
    run.CASES = os.path.join(folder, "cases")
    cases = run.all_cases()
    if name not in cases:
        return f"unknown case {name}", []
    _, error = run.generate((name, cases[name]))
    if error:
        return error, []
    top, sources, rest = captured_build(lambda: run.build(False))
    bench = os.path.join(folder, "tb")
    sources = prepare(args, folder, bench, top, sources)
    binary = timed_build(ROOT, bench, top, sources, *rest)
    if binary is None:
        return f"testbench build, see {os.path.relpath(folder, ROOT)}/tb/build.log", []
    _, error = run.simulate((name, binary))
    return error, [os.path.join(run.CASES, name, "sim.log")]


def loop_case(args, folder, suite, name):
    """One case of a closed-loop suite on the netlist bench, as (error, sim.logs)."""
    script = os.path.join(TESTS, f"{suite}.py")
    if not os.path.exists(script):
        return f"unknown suite {suite}", []
    loop.BUILD = os.path.join(folder, "loop")
    top, sources, rest = captured_build(LOOP_BUILD)
    sources = prepare(args, folder, loop.BUILD, top, sources)
    loop.build = lambda: timed_build(ROOT, loop.BUILD, top, sources, *rest)

    # loop.py runs as a module here, since a second copy would build the RTL bench
    argv = sys.argv
    start = time.time()
    try:
        if suite == "loop":
            if name not in loop.CASES:
                return f"unknown case {name}", []
            status = loop.run_cases([name], loop.run_case)
        else:
            sys.argv = [script, "--only", name]
            runpy.run_path(script, run_name="__main__")
            status = 0
    except SystemExit as stop:
        status = stop.code
    finally:
        sys.argv = argv

    # A case can run several simulations, each under a name of its own, so we
    # take every log written since the start. Older logs are from earlier runs.
    logs = sorted(glob.glob(os.path.join(loop.BUILD, "cases", "*", "sim.log")))
    logs = [log for log in logs if os.path.getmtime(log) >= start]
    return (None if status == 0 else f"{suite} exit {status}"), logs


def activity(logs):
    """Instances on the netlist, instances kept on RTL and output changes, from the sim.logs."""
    on_netlist, on_rtl, changes = set(), set(), 0
    for log in logs:
        if not os.path.exists(log):
            continue
        with open(log) as handle:
            for line in handle:
                words = line.split()
                if len(words) >= 3 and words[0] == "GATES":
                    if words[1] == "netlist":
                        on_netlist.add(words[2])
                    elif words[1] == "rtl":
                        on_rtl.add(f"{words[2]} ({' '.join(words[3:])})")
                    elif words[1] == "changes" and len(words) == 4:
                        changes += int(words[3])
    return sorted(on_netlist), sorted(on_rtl), changes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True, help="unit replaced by its netlist")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--param", nargs="*", default=[], metavar="NAME=VALUE",
                        help="parameters the netlist was built with")
    parser.add_argument("--cells", nargs="+", required=True, help="cell models")
    parser.add_argument("--folder", required=True, help="build folder of this netlist")
    parser.add_argument("--case", required=True, nargs="+", metavar="[SUITE:]NAME",
                        help="case of dv/tests/run.py, or SUITE:NAME of a closed-loop suite")
    args = parser.parse_args()

    for path in [args.netlist] + args.cells:
        if not os.path.exists(path):
            print(f"FAIL missing {path}")
            return 1
    folder = os.path.abspath(args.folder)

    failures = 0
    for case in args.case:
        start = time.time()
        BUILD_SECONDS.clear()
        suite, _, name = case.rpartition(":")
        try:
            error, logs = (loop_case(args, folder, suite, name) if suite
                           else top_case(args, folder, name))
        except SystemExit as stop:
            error, logs = str(stop.code), []
        on_netlist, on_rtl, changes = activity(logs)
        if not error and not on_netlist:
            error = "no instance took the netlist"
        elif not error and changes < MIN_CHANGES:
            error = f"the netlist outputs changed {changes} times, the case does not run the unit"
        elapsed = time.time() - start
        built = sum(BUILD_SECONDS)
        times = f"build {built:.0f} s, simulation and checks {elapsed - built:.0f} s"
        for kept in on_rtl:
            print(f"  RTL kept in {kept}, the netlist has other parameters")
        for path in on_netlist:
            print(f"  netlist in {path}")
        if error:
            failures += 1
            print(f"FAIL {case} with the {args.module} netlist: {error} ({times})")
        else:
            print(f"PASS {case} with the {args.module} netlist in {len(on_netlist)} instances, "
                  f"{changes} output changes ({times})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
