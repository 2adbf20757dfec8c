#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")


def rows():
    with open(TABLE) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                yield line.rstrip("\n").split("\t")


EQY_CONFIG = """[gold]
read_slang --std 1364-2005 -I {gold}/rtl {gold_files} --top {top}
prep -top {top}

[gate]
read_slang --std 1364-2005 -I rtl {gate_files} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 1
"""


def prove_equivalent(copy, top):
    """Combinational equivalence of the unit holding the fault, by eqy."""
    with open(os.path.join(ROOT, "rtl", "sbd.f")) as handle:
        files = [line.strip() for line in handle if line.strip().endswith(".v")]
    config = EQY_CONFIG.format(gold=ROOT, top=top,
                               gold_files=" ".join(os.path.join(ROOT, f) for f in files),
                               gate_files=" ".join(files))
    with open(os.path.join(copy, "mutant.eqy"), "w") as handle:
        handle.write(config)
    result = subprocess.run(["eqy", "-f", "mutant.eqy", "-j", "2"], cwd=copy,
                            capture_output=True, text=True)
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 else "not proved"


def run_one(row):
    ident, path, number, _, old, new, test = row[:7]
    if test in ("-", ""):
        return "no test"
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))

    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.readlines()
    # The line may have moved since the draw: take the nearest line with the same text
    index = int(number) - 1
    if index >= len(lines) or old not in lines[index]:
        matches = [k for k, line in enumerate(lines) if line.strip() == old]
        if not matches:
            return "line gone"
        index = min(matches, key=lambda k: abs(k - index))
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    kind, _, name = test.partition(":")
    if kind == "eqy":
        return prove_equivalent(copy, name)
    if kind == "unit":
        command = [sys.executable, f"dv/unit/{name}/run.py"]
    elif kind == "loop":
        command = [sys.executable, "dv/tests/loop_cases.py", "--only", name]
    else:
        command = [sys.executable, "dv/tests/run.py", "--only", name]
    return run_test(command, copy)


def run_test(command, copy):
    """Run the test of a row and stop it at its first failed check.

    A build error shows before any verdict, so it is never taken for a kill.
    The test runs in a session of its own, so the stop also ends the simulator
    it started."""
    lines = []
    outcome = None
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True,
                               env=dict(os.environ, PYTHONUNBUFFERED="1", SBD_SEPARATE_FILES="1"))
    for line in process.stdout:
        lines.append(line)
        text = line.strip()
        if "BUILD ERROR" in text or "build failed" in text:
            outcome = "build error"
        elif text.startswith("FAIL ") or text == "FAIL":
            outcome = "killed"
        if outcome:
            os.killpg(process.pid, signal.SIGTERM)
            break
    process.stdout.close()
    code = process.wait()
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.writelines(lines)
        if outcome == "killed":
            handle.write("stopped at the first failed check\n")
    if outcome:
        return outcome
    return "killed" if code != 0 else "survived"


FIRST = ("loop", "unit", "case")


def timed_run(row):
    start = time.time()
    outcome = run_one(row)
    return outcome, time.time() - start


def record(outcomes):
    with open(TABLE) as handle:
        lines = handle.read().splitlines()
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if fields[0] in outcomes and not fields[7].startswith("waived"):
            fields[7] = outcomes[fields[0]]
            lines[index] = "\t".join(fields)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    outcomes = {}
    os.makedirs(WORK, exist_ok=True)
    # The copies share one compiler cache, so each build compiles only what its fault changed
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    tally = {}
    selected = [row for row in rows() if not args.only or row[0] in args.only]
    # The closed-loop rows build the largest bench, so they start first, with
    # the rows whose test is a closed-loop suite of run.py
    def rank(row):
        kind, _, name = row[6].partition(":")
        kind = "loop" if name.startswith("loop_") else kind
        return FIRST.index(kind) if kind in FIRST else len(FIRST)

    order = sorted(selected, key=rank)
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((row[0] for row in order), pool.map(timed_run, order)))
    for row in selected:
        outcome, seconds = results[row[0]]
        waived = len(row) > 7 and row[7].startswith("waived")
        if outcome == "survived" and waived:
            outcome = "survived (waived)"
        outcomes[row[0]] = outcome
        tally[outcome] = tally.get(outcome, 0) + 1
        print(f"{row[0]} {row[1]}:{row[2]} {row[6]} {outcome} ({seconds:.0f} s)", flush=True)
    print(", ".join(f"{count} {name}" for name, count in sorted(tally.items())))
    if args.record:
        record(outcomes)
    bad = sum(count for name, count in tally.items()
              if name in ("survived", "no test", "build error", "not proved"))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
