#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")


def rows():
    with open(TABLE) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                yield line.rstrip("\n").split("\t")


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
    if kind == "unit":
        command = [sys.executable, f"dv/unit/{name}/run.py"]
    else:
        command = [sys.executable, "dv/tests/run.py", "--only", name]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(copy, "mutant.log"), "w") as handle:
        handle.write(log)
    if "BUILD ERROR" in log or "build failed" in log:
        return "build error"
    return "killed" if result.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    os.makedirs(WORK, exist_ok=True)
    tally = {}
    for row in rows():
        if args.only and row[0] not in args.only:
            continue
        waived = len(row) > 7 and row[7].startswith("waived")
        outcome = run_one(row)
        if outcome == "survived" and waived:
            outcome = "survived (waived)"
        tally[outcome] = tally.get(outcome, 0) + 1
        print(f"{row[0]} {row[1]}:{row[2]} {outcome}", flush=True)
    print(", ".join(f"{count} {name}" for name, count in sorted(tally.items())))
    bad = sum(count for name, count in tally.items()
              if name in ("survived", "no test", "build error"))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
