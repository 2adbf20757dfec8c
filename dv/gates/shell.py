#!/usr/bin/env python3
"""Write a module with the ports of its RTL and nothing inside, for gate-level runs."""
import re
import sys


def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: shell.py RTL_FILE NETLIST...")
    rtl_file, netlists = sys.argv[1], sys.argv[2:]
    with open(rtl_file) as handle:
        rtl = handle.read()
    header = re.search(r"^module\s+(\w+).*?^\);", rtl, re.M | re.S)
    if not header:
        raise SystemExit(f"no module header in {rtl_file}")
    module = header.group(1)

    # Yosys hands every parameter and localparam of a black box to its
    # instances, so the shell declares each name it finds there.
    names = set()
    for path in netlists:
        with open(path) as handle:
            for block in re.findall(rf"^\s*{module} #\((.*?)\)\s*\S+\s*\(", handle.read(), re.M | re.S):
                names.update(re.findall(r"\.(\w+)\(", block))

    # A module with a parameter port list turns body parameters into
    # localparams, so the extra names join that list instead
    text = header.group(0)
    declared = set(re.findall(r"\bparameter\s+(\w+)", text))
    extra = sorted(names - declared)
    lines = re.findall(r"^`include.*$", rtl, re.M)
    if extra and re.match(r"module\s+\w+\s*#\s*\(", text):
        first = re.search(r"#\s*\(", text).end()
        text = text[:first] + "".join(f"\n    parameter {name} = 0," for name in extra) + text[first:]
        extra = []
    lines.append(text)
    lines += [f"  parameter {name} = 0;" for name in extra]
    lines.append("endmodule")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
