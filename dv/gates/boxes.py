#!/usr/bin/env python3
"""Black boxes of the gate-level runs: empty shells, and netlists joined into one file."""
import argparse
import re
import sys


# Yosys hands every parameter and localparam of a black box to its
# instances. A shell must declare each of these names, and a netlist that
# fills the box declares none, so the same instance pattern serves both.
def instance_pattern(module):
    return re.compile(rf"^(\s*{re.escape(module)})\s*#\((.*?)\)(\s*\S+\s*\()", re.M | re.S)


def shell(rtl_file, netlists):
    with open(rtl_file) as handle:
        rtl = handle.read()
    header = re.search(r"^module\s+(\w+).*?^\);", rtl, re.M | re.S)
    if not header:
        raise SystemExit(f"no module header in {rtl_file}")
    module = header.group(1)

    names = set()
    for path in netlists:
        with open(path) as handle:
            for match in instance_pattern(module).finditer(handle.read()):
                names.update(re.findall(r"\.(\w+)\(", match.group(2)))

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


def join(netlists, plain):
    for path in netlists:
        with open(path) as handle:
            text = handle.read()
        for module in plain:
            text = instance_pattern(module).sub(r"\1\3", text)
        sys.stdout.write(text)
        sys.stdout.write("\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    shell_args = commands.add_parser("shell", help="module with the ports of its RTL and nothing inside")
    shell_args.add_argument("rtl_file")
    shell_args.add_argument("netlists", nargs="+")
    join_args = commands.add_parser("join", help="netlists in one file")
    join_args.add_argument("--plain", nargs="*", default=[], metavar="MODULE",
                           help="black boxes filled by a netlist without parameters")
    join_args.add_argument("netlists", nargs="+")
    args = parser.parse_args()
    if args.command == "shell":
        shell(args.rtl_file, args.netlists)
    else:
        join(args.netlists, args.plain)


if __name__ == "__main__":
    main()
