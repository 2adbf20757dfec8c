#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the top-level, loop and unit tests."""
import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

ROOT = run.ROOT
COV = os.path.join(ROOT, "build", "cov")
# The runners build below their own root, so they get a root of links here
# to keep every build, case and log of this run out of the shared folders
SHADOW = os.path.join(COV, "root")
DATA = os.path.join(COV, "data")
BIN = os.path.join(COV, "bin")
COVER_SV = os.path.join(SHADOW, "dv", "checkers", "sbd_cover.sv")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
LOOP_CONFIG = os.path.join(ROOT, "dv", "coverage_loop.vlt")
BOUND = {"sbd_actuator.v", "sbd_cfr_search.v", "sbd_capture.v", "sbd_sequencer.v"}
UNITS = [name for name in run.SUITES if name.startswith(("unit_", "loop_"))]
TARGET = 90.0


# Verilator wrapper

def verilator(real, args):
    """Build with coverage and put a shim in place of the binary that names its own data file."""
    # Only benches that hold a bound module get the cover points. Verilator looks
    # up a missing bind target in the include folders, which would pull in RTL
    # that the bench never uses.
    sources = {os.path.basename(arg) for arg in args}
    if "sbd_cover.sv" not in sources and sources & BOUND:
        args = args + [COVER_SV]
    if "tb_loop" in args:
        args = args + [LOOP_CONFIG]
    if "--binary" not in args:
        return subprocess.call([real, "--coverage-line", "--coverage-user"] + args)
    flag = next((flag for flag in ("--Mdir", "-Mdir") if flag in args), None)
    mdir = args[args.index(flag) + 1] if flag else "obj_dir"
    name = args[args.index("-o") + 1] if "-o" in args else "V" + args[args.index("--top-module") + 1]
    binary = os.path.join(mdir, name)

    # Put the last binary back first, or an up-to-date build leaves the shim in its place
    if os.path.exists(binary + ".bin"):
        os.replace(binary + ".bin", binary)
    code = subprocess.call([real, "--coverage-line", "--coverage-user"] + args)
    if code:
        return code
    os.replace(binary, binary + ".bin")
    with open(binary, "w") as handle:
        handle.write('#!/bin/sh\nexec "$0.bin" "$@" '
                     f'+verilator+coverage+file+"$(mktemp -u {DATA}/{name}_XXXXXXXX.dat)"\n')
    os.chmod(binary, 0o755)
    return 0


def use_shadow():
    run.ROOT = SHADOW
    run.CASES = os.path.join(SHADOW, "build", "cases")


def prepare():
    os.makedirs(os.path.join(SHADOW, "build"), exist_ok=True)
    for name in ("rtl", "dv", "include"):
        link = os.path.join(SHADOW, name)
        if not os.path.islink(link):
            os.symlink(os.path.join("..", "..", "..", name), link)
    shutil.rmtree(DATA, ignore_errors=True)
    os.makedirs(DATA)
    os.makedirs(BIN, exist_ok=True)
    real = shutil.which("verilator")
    wrapper = os.path.join(BIN, "verilator")
    with open(wrapper, "w") as handle:
        handle.write(f'#!/bin/sh\nexec "{sys.executable}" "{os.path.abspath(__file__)}" '
                     f'--verilator "{real}" "$@"\n')
    os.chmod(wrapper, 0o755)
    os.environ["PATH"] = BIN + os.pathsep + os.environ["PATH"]


# Runs

def run_all(jobs, patterns, everything):
    """Run the cases and suites with coverage; each run gives its verdict as in make test."""
    cases, suites = run.select(patterns)
    if not everything:
        suites = {name: command for name, command in suites.items() if name in UNITS}
    failures = run.run_all(cases, suites, jobs, initializer=use_shadow)
    return run.verdicts(list(suites) + list(cases), failures)


# Report

def exclusions():
    rules = []
    with open(EXCLUSIONS) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                raise SystemExit(f"exclusion without a reason: {line}")
            rules.append(fields)
    return rules


def excluded(rules, path, number, text):
    for file, where, _ in rules:
        if file != path:
            continue
        span = re.fullmatch(r"(\d+)(?:-(\d+))?", where)
        if span and int(span[1]) <= number <= int(span[2] or span[1]):
            return True
        if not span and re.search(where, text):
            return True
    return False


def rtl_path(name):
    match = re.search(r"(?:^|/)(rtl/[^/]+)$", name)
    return match[1] if match else None


def report():
    files = sorted(path for path in glob.glob(os.path.join(DATA, "*.dat")) if os.path.getsize(path))
    if not files:
        print("no coverage data")
        return False
    merged = os.path.join(COV, "merged.dat")
    info = os.path.join(COV, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True,
                   stdout=subprocess.DEVNULL)

    # Lines per RTL file from the info file, summed over instances and runs
    lines = collections.defaultdict(collections.Counter)
    path = None
    with open(info) as handle:
        for record in handle:
            kind, _, value = record.strip().partition(":")
            if kind == "SF":
                path = rtl_path(value)
            elif path and kind == "DA":
                number, count = value.split(",")[:2]
                lines[path][int(number)] += int(count)

    # Branches and cover points from the data file. The info file repeats a
    # branch on every line of its span, once per build, so it is not used here.
    branches = collections.defaultdict(collections.Counter)
    user = collections.Counter()
    with open(merged) as handle:
        for record in handle:
            if not record.startswith("C '"):
                continue
            key, count = record.rsplit(" ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("'")[1].split("\x01")[1:])
            path = rtl_path(fields["f"])
            if fields["t"] == "branch" and path:
                branches[path][(int(fields["l"]), fields["n"], fields["o"])] += int(count)
            elif fields["t"] == "user":
                user[f"{fields['page'].split('/', 1)[1]}.{fields['o']}"] += int(count)

    rules = exclusions()
    totals = collections.Counter()
    missed = {}
    print(f"{'file':32} {'lines':>14} {'branches':>14}")
    for path in sorted(lines):
        with open(os.path.join(ROOT, path)) as handle:
            text = [""] + handle.read().splitlines()
        kept = {n for n in set(lines[path]) | {key[0] for key in branches[path]}
                if not excluded(rules, path, n, text[n] if n < len(text) else "")}
        line_hits = {n: c for n, c in lines[path].items() if n in kept}
        branch_hits = {key: c for key, c in branches[path].items() if key[0] in kept}
        counts = (sum(c > 0 for c in line_hits.values()), len(line_hits),
                  sum(c > 0 for c in branch_hits.values()), len(branch_hits))
        totals.update(dict(zip(("lh", "lf", "bh", "bf"), counts)))
        missed[path] = sorted(n for n, c in line_hits.items() if not c)
        print(f"{path:32} {percent(*counts[:2]):>14} {percent(*counts[2:]):>14}")
    line_total = 100.0 * totals["lh"] / max(totals["lf"], 1)
    branch_total = 100.0 * totals["bh"] / max(totals["bf"], 1)
    print(f"{'total':32} {percent(totals['lh'], totals['lf']):>14} "
          f"{percent(totals['bh'], totals['bf']):>14}")

    with open(os.path.join(COV, "missed_lines.txt"), "w") as handle:
        for path, numbers in missed.items():
            if numbers:
                handle.write(f"{path} {spans(numbers)}\n")
    print("missed lines are listed in build/cov/missed_lines.txt")

    # Cover points of sbd_cover.sv, summed over instances. A point that no
    # build holds counts as missed, because a bind to a renamed module is silent.
    points = collections.Counter()
    with open(os.path.join(ROOT, "dv", "checkers", "sbd_cover.sv")) as handle:
        for module, body in re.findall(r"^module (\w+)(.*?)^endmodule", handle.read(), re.M | re.S):
            for name in re.findall(r"^\s*(c_\w+)\s*:\s*cover property", body, re.M):
                points[f"{module}.{name}"] = 0
    points.update(user)
    for name in sorted(points):
        print(f"{'HIT ' if points[name] else 'MISS'} {name} {points[name]}")
    cover_ok = bool(points) and all(points.values())
    print(f"line {line_total:.1f} %, branch {branch_total:.1f} %, "
          f"{sum(map(bool, points.values()))} of {len(points)} cover points hit")
    return line_total >= TARGET and branch_total >= TARGET and cover_ok


def percent(hit, found):
    return f"{100.0 * hit / found:5.1f} % {hit}/{found}" if found else "-"


def spans(numbers):
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{a}-{b}" if a != b else f"{a}" for a, b in groups)


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--verilator":
        return verilator(sys.argv[2], sys.argv[3:])
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="+", metavar="NAME", help="cases or unit suites to run")
    parser.add_argument("--report", action="store_true", help="report the data of the last run")
    parser.add_argument("--all", action="store_true",
                        help="every suite of make test, not only the unit and loop suites")
    args = parser.parse_args()
    if args.report:
        return 0 if report() else 1
    prepare()
    use_shadow()
    run.TIMING = os.path.join(COV, "timing.txt")
    if os.path.exists(run.TIMING):
        os.remove(run.TIMING)
    failed = run_all(args.jobs, args.only, args.all)
    covered = report()
    if failed:
        print(f"{failed} runs failed")
    return 0 if covered and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
