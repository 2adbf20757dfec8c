#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""
import argparse
import os
import re
import subprocess
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" & ", " | "),
    (" | ", " & "),
    ("[0]", "[1]"),
    ("~", ""),
    ("!", ""),
    (">>>", ">>"),
    (" ^ ", " & "),
]

SKIP = re.compile(r"^\s*(wire|reg|input|output|localparam|parameter|module|integer|genvar|"
                  r"for\s*\(|end|begin|`|\)|\(|assert|cover|always|default)")
# Reset and clear values are overwritten before use too often to make useful faults
CLEAR = re.compile(r"<=\s*(\{[^;]*\{1'b0\}\}|\d*'[bdh]0+|0);")
CONTROL = re.compile(r"if \(|case|valid|busy|pending|enable|_en\b|state|count|first|late|bank|"
                     r"req|ready|slverr|sel|1'b")


def candidates(files):
    rows = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP.match(code) or "rst_n" in code or CLEAR.search(code):
                    continue
                if not ("=" in code or "if (" in code or "?" in code):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path, number, kind, code))
    return rows


def shuffled(lines, seed):
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write((seed + "\n") * 200000)
    result = subprocess.run(["shuf", "--random-source=" + source.name],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    os.unlink(source.name)
    return [line for line in result.stdout.splitlines() if line]


def mutate(code, start):
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old in code:
            return code.replace(old, new, 1)
    if "if (" in code:
        return code.replace("if (", "if (!", 1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--seed", required=True)
    args = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[1], row[2]) for row in existing}
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1

    pool = [row for row in candidates(args.files) if (row[0], str(row[1])) not in taken]
    new_rows = []
    for kind, count in (("control", args.control), ("data", args.data)):
        keys = [f"{path}:{number}" for path, number, row_kind, _ in pool if row_kind == kind]
        drawn = 0
        for key in shuffled(keys, args.seed + kind):
            if drawn == count:
                break
            path, number = key.rsplit(":", 1)
            code = next(row[3] for row in pool if row[0] == path and row[1] == int(number))
            mutated = mutate(code, next_id)
            if mutated is None:
                continue
            drawn += 1
            new_rows.append([f"m{next_id:02d}", path, number, kind, code.strip(),
                             mutated.strip(), "-", "not run"])
            next_id += 1

    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n"
                         "# the RTL, never to the product. Columns are tab separated.\n")
            handle.write("id\tfile\tline\tkind\told\tnew\ttest\tresult\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added")


if __name__ == "__main__":
    main()
