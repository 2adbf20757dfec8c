#!/usr/bin/env python3
"""Join netlists into one file, dropping the parameters of the named black boxes."""
import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plain", nargs="*", default=[], metavar="MODULE",
                        help="black boxes filled by a netlist without parameters")
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()

    # Yosys hands every parameter of a black box to its instances, which a
    # netlist in its place does not declare
    for path in args.netlists:
        with open(path) as handle:
            text = handle.read()
        for module in args.plain:
            text = re.sub(rf"^(\s*{re.escape(module)})\s*#\(.*?\)(\s*\S+\s*\()", r"\1\2", text,
                          flags=re.M | re.S)
        sys.stdout.write(text)
        sys.stdout.write("\n")


if __name__ == "__main__":
    main()
