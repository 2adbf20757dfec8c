#!/usr/bin/env python3
"""MEM_DATA reads around a power-on reset from X, the whole RTL in Icarus."""
import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.environ.get("SBD_TEST_ROOT") or os.path.abspath(
    os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.join(ROOT, "build", "reset_x")
BENCH = "dv/tb/tb_reset_x.v"
TIMEOUT = 300

# Name, power-on reset cycles and setup-phase cycle of the read, 0 being the
# first cycle after reset
SCENARIOS = [
    ("reset1_last_reset_cycle", 1, -1),
    ("reset1_first_after", 1, 0),
    ("reset1_second_after", 1, 1),
    ("reset2_held", 2, -2),
    ("reset2_last_reset_cycle", 2, -1),
    ("reset2_first_after", 2, 0),
    ("reset2_second_after", 2, 1),
]


def sources(netlists, cells):
    """The RTL of rtl/sbd.f, with each module given a netlist left out."""
    with open(os.path.join(ROOT, "rtl", "sbd.f")) as handle:
        listed = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    replaced = {f"rtl/{module}.v" for module in netlists}
    rtl = [path for path in listed if not path.startswith("+") and path not in replaced]
    missing = [path for path in replaced if path not in listed]
    if missing:
        raise SystemExit(f"FAIL no RTL file {missing[0]} to replace")
    return [BENCH] + rtl + list(netlists.values()) + cells


def compile_bench(files):
    """Error text of the compile, or None when it built."""
    os.makedirs(BUILD, exist_ok=True)
    command = ["iverilog", "-g2005", "-I", "rtl", "-I", "dv/tb", "-s", "tb_reset_x", "-o",
               os.path.join(BUILD, "sim.vvp")] + files
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return f"compile timed out after {TIMEOUT} s"
    text = result.stdout + result.stderr
    with open(os.path.join(BUILD, "compile.log"), "w") as handle:
        handle.write(text)
    if result.returncode != 0:
        lines = [line for line in text.splitlines() if line.strip()]
        return "compile: " + (lines[0] if lines else f"exit {result.returncode}")
    # An undefined macro is only a warning in Icarus, and leaves a width or value wrong
    warnings = [line for line in text.splitlines() if "macro" in line and "undefined" in line]
    if warnings:
        return "compile: " + warnings[0]
    return None


def simulate(name, reset_cycles, setup):
    """Error text of one scenario, or None when it passed."""
    command = ["vvp", "-n", os.path.join(BUILD, "sim.vvp"), f"+reset_cycles={reset_cycles}",
               f"+setup={setup}"]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return f"timeout after {TIMEOUT} s"
    text = result.stdout + result.stderr
    with open(os.path.join(BUILD, f"{name}.log"), "w") as handle:
        handle.write(text)
    lines = text.splitlines()
    for line in lines:
        if line.startswith("  "):
            print(f"  {name}: {line.strip()}")
    failed = [line for line in lines if line.startswith("FAIL")]
    passed = [line for line in lines if line.startswith("PASS")]
    if failed:
        return failed[0][len("FAIL "):]
    if result.returncode != 0:
        return f"vvp exit {result.returncode}"
    if len(passed) != 1:
        return "no verdict" if not passed else "more than one verdict"
    return None


def main():
    global BUILD
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", nargs="+", default=[], metavar="MODULE=FILE",
                        help="gate-level netlists in place of the RTL of these modules")
    parser.add_argument("--cells", nargs="+", default=[], help="cell models of the netlists")
    parser.add_argument("--build", help="build folder instead of build/reset_x")
    args = parser.parse_args()
    netlists = dict(item.split("=", 1) for item in args.netlist)
    for path in list(netlists.values()) + args.cells:
        if not os.path.isfile(path):
            print(f"FAIL missing file {path}")
            print(f"0 passed, {len(SCENARIOS)} failed")
            return 1
    if args.build:
        BUILD = os.path.abspath(args.build)

    missing = [tool for tool in ("iverilog", "vvp") if not shutil.which(tool)]
    if missing:
        print(f"FAIL missing tool: {', '.join(missing)}")
        print(f"0 passed, {len(SCENARIOS)} failed")
        return 1
    error = compile_bench(sources(netlists, args.cells))
    if error:
        print(f"FAIL {error} ({os.path.relpath(BUILD, ROOT)}/compile.log)")
        print(f"0 passed, {len(SCENARIOS)} failed")
        return 1

    passed = failed = 0
    for name, reset_cycles, setup in SCENARIOS:
        error = simulate(name, reset_cycles, setup)
        if error:
            failed += 1
            print(f"FAIL {name} {error}")
        else:
            passed += 1
            print(f"PASS {name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
