#!/usr/bin/env python3
"""Join a top netlist synthesized with black-box units and the unit netlists."""

import argparse
import collections
import gzip
import hashlib
import re
import sys

IDENTIFIER = r"(\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(r"^module\s+" + IDENTIFIER)
INSTANCE = re.compile(r"^(\s+)" + IDENTIFIER + r"(\s+)" + IDENTIFIER + r"\s*\(")
PARAMETERS = re.compile(r"^(\s+)" + IDENTIFIER + r"\s+#\(\s*$")
PARAMETERS_END = re.compile(r"^\s+\)\s+" + IDENTIFIER + r"\s*\(")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
PORT_DECLARATION = re.compile(r"^\s+(?:input|output|inout)\s+(?:\[[^\]]*\]\s+)?" + IDENTIFIER + r"\s*;")
CONNECTION = re.compile(r"(?:^|[\s,])\.\s*" + IDENTIFIER + r"\s*\(")
INSTANCE_END = re.compile(r"^\s*\);")
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}
LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
LIB_AREA = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def liberty_areas(paths):
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt") as lib:
            for line in lib:
                match = LIB_CELL.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = LIB_AREA.match(line)
                if match and cell is not None and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


def modules(path):
    """Every module of a netlist as (name, lines), attribute lines included."""
    pending = []
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = plain(match.group(1))
                    lines = pending + [line]
                    pending = []
                elif line.startswith("(*"):
                    pending.append(line)
                else:
                    pending = []
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                yield name, lines
                name = None
    if name is not None:
        sys.exit(f"{path}: module {name} has no endmodule")


def scan(path):
    """Module names of a netlist, their ports and the types each instantiates."""
    names = []
    ports = {}
    calls = {}
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                names.append(plain(match.group(1)))
                ports[names[-1]] = set()
                calls[names[-1]] = set()
                continue
            match = PORT_DECLARATION.match(line)
            if match and names:
                ports[names[-1]].add(plain(match.group(1)))
                continue
            match = INSTANCE.match(line) or PARAMETERS.match(line)
            if match and names and match.group(2) not in KEYWORDS:
                calls[names[-1]].add(plain(match.group(2)))
    return names, ports, calls


def digest(lines):
    body = "".join(line for line in lines if not ATTRIBUTE.match(line))
    return hashlib.sha256(body.encode()).hexdigest()


def with_name(identifier, name):
    return ("\\" + name) if identifier.startswith("\\") else name


class Joiner:
    def __init__(self, areas, unit_ports):
        self.areas = areas
        self.unit_ports = unit_ports
        self.cells = {}
        self.children = {}
        self.parameters = collections.defaultdict(set)

    def rewrite(self, name, lines, rename):
        """Apply renames, drop parameter values on unit instances, count cells."""
        cells = collections.Counter()
        children = collections.Counter()
        result = []
        unit = None
        values = []
        connected = None
        for line in lines:
            if connected is not None:
                connected.update(plain(port) for port in CONNECTION.findall(line))
                if INSTANCE_END.match(line):
                    self.check_ports(name, connected_unit, connected)
                    connected = None
                result.append(line)
                continue
            if unit is not None:
                match = PARAMETERS_END.match(line)
                if not match:
                    values.append(line.strip())
                    continue
                # The black-box instance carries the unit's localparams, which a
                # gate-level module cannot take; they must match on every instance
                self.parameters[unit].add(" ".join(values))
                result.append(f"{indent}{unit} {match.group(1)} (\n")
                children[unit] += 1
                connected = set()
                connected_unit = unit
                unit = None
                continue
            match = MODULE.match(line)
            if match:
                old = plain(match.group(1))
                if old in rename:
                    line = line.replace(match.group(1), with_name(match.group(1), rename[old]), 1)
                result.append(line)
                continue
            match = PARAMETERS.match(line)
            if match:
                kind = plain(match.group(2))
                if kind not in self.unit_ports:
                    sys.exit(f"module {name}: parameter values on an instance of {kind}")
                indent = match.group(1)
                unit = kind
                values = []
                continue
            match = INSTANCE.match(line)
            if match and match.group(2) not in KEYWORDS:
                kind = plain(match.group(2))
                if kind in rename:
                    kind = rename[kind]
                    line = (
                        match.group(1)
                        + with_name(match.group(2), kind)
                        + match.group(3)
                        + line[match.start(4):]
                    )
                if kind in self.areas:
                    cells[kind] += 1
                else:
                    children[kind] += 1
                if kind in self.unit_ports:
                    connected = {plain(port) for port in CONNECTION.findall(line[match.end():])}
                    connected_unit = kind
                    if line.rstrip().endswith(");"):
                        self.check_ports(name, kind, connected)
                        connected = None
            result.append(line)
        if unit is not None:
            sys.exit(f"module {name}: unterminated parameter list on {unit}")
        new_name = rename.get(name, name)
        if new_name in self.cells:
            sys.exit(f"module {new_name} written twice")
        self.cells[new_name] = cells
        self.children[new_name] = children
        return result

    def check_ports(self, name, unit, connected):
        unknown = connected - self.unit_ports[unit]
        if unknown:
            sys.exit(f"module {name}: {unit} has no port {' '.join(sorted(unknown))}")

    def totals(self, name, trail=frozenset()):
        if name not in self.cells:
            sys.exit(f"module {name} is instantiated but defined nowhere")
        if name in trail:
            sys.exit(f"module {name} instantiates itself")
        total = collections.Counter(self.cells[name])
        for child, number in self.children[name].items():
            for kind, count in self.totals(child, trail | {name}).items():
                total[kind] += count * number
        return total

    def reachable(self, name, seen):
        if name not in seen:
            seen.add(name)
            for child in self.children.get(name, ()):
                self.reachable(child, seen)
        return seen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--macros", required=True)
    parser.add_argument("shell")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # Module names of every netlist. The top of a unit netlist is the one
    # module nothing in it instantiates.
    tops = []
    paths = [args.shell] + args.units
    defined = []
    calls = []
    unit_ports = {}
    log = []
    for index, path in enumerate(paths):
        names, ports, module_calls = scan(path)
        called = set().union(*module_calls.values())
        if len(names) != len(set(names)):
            sys.exit(f"{path}: a module is defined twice")
        if index == 0:
            if args.top not in names:
                sys.exit(f"{path}: no module {args.top}")
            top = args.top
        else:
            uncalled = [name for name in names if name not in called]
            if len(uncalled) != 1:
                sys.exit(f"{path}: expected one top module, found {' '.join(uncalled) or 'none'}")
            top = uncalled[0]
            unit_ports[top] = ports[top]
        tops.append(top)
        defined.append(names)
        calls.append(module_calls)
        log.append(f"netlist {top}: {len(names)} modules")
    unit_tops = tops[1:]

    # Stubs of the units in the top netlist give way to the unit netlists
    skip = [set() for _ in paths]
    for unit in unit_tops:
        if unit in defined[0]:
            skip[0].add(unit)
            log.append(f"dropped: stub of {unit} in the {args.top} netlist")

    # A module in two netlists is kept once if both copies are the same and
    # renamed in the later netlist if not
    owners = collections.defaultdict(list)
    for index, names in enumerate(defined):
        for name in names:
            if name not in skip[index]:
                owners[name].append(index)
    clashes = {name: where for name, where in owners.items() if len(where) > 1}
    renames = [{} for _ in paths]
    if clashes:
        digests = {}
        for index, path in enumerate(paths):
            for name, lines in modules(path):
                if name in clashes:
                    digests[(name, index)] = digest(lines)
        same = set()
        for name, where in clashes.items():
            if name in tops:
                sys.exit(f"top module {name} is defined in two netlists")
            for index in where[1:]:
                if digests[(name, index)] == digests[(name, where[0])]:
                    same.add((name, index))
                else:
                    renames[index][name] = None

        # Equal text is not enough when the module instantiates one that is
        # renamed, so those are renamed as well, up to the top
        changed = True
        while changed:
            changed = False
            for name, index in sorted(same):
                if calls[index][name] & set(renames[index]):
                    same.discard((name, index))
                    renames[index][name] = None
                    changed = True

        taken = set(owners)
        for name, where in sorted(clashes.items()):
            for index in where[1:]:
                if (name, index) in same:
                    skip[index].add(name)
                    log.append(f"deduplicated: {name} of {tops[index]}, same as in {tops[where[0]]}")
                    continue
                new_name = f"{name}_{tops[index]}"
                if new_name in taken:
                    sys.exit(f"cannot rename {name} of {tops[index]}: {new_name} exists")
                taken.add(new_name)
                renames[index][name] = new_name
                log.append(f"renamed: {name} of {tops[index]} to {new_name}, as it differs from the one in {tops[where[0]]}")
    else:
        log.append("module name clashes: none")

    # Joined netlist
    areas = liberty_areas(args.libs.split())
    joiner = Joiner(areas, unit_ports)
    with open(args.output, "w") as output:
        for index, path in enumerate(paths):
            for name, lines in modules(path):
                if name not in skip[index]:
                    output.writelines(joiner.rewrite(name, lines, renames[index]))

    # Checks of the hierarchy
    unused = sorted(set(joiner.cells) - joiner.reachable(args.top, set()))
    if unused:
        sys.exit(f"modules outside the {args.top} hierarchy: {' '.join(unused)}")
    for unit in unit_tops:
        number = joiner.children[args.top][unit]
        if number == 0:
            sys.exit(f"{args.top} has no instance of {unit}")
        if len(joiner.parameters[unit]) > 1:
            sys.exit(f"instances of {unit} differ in their parameter values")
        log.append(f"instances of {unit} in {args.top}: {number}")

    # Cells, area and macros over the whole hierarchy
    macros = set(args.macros.split())
    log.append("== counts")
    for name in unit_tops + [args.top]:
        total = joiner.totals(name)
        area = sum(areas[kind] * count for kind, count in total.items())
        macro_count = sum(count for kind, count in total.items() if kind in macros)
        log.append(f"{name} cells {sum(total.values())} area {area:.3f} macros {macro_count}")

    with open(args.report, "w") as report:
        report.write("\n".join(log) + "\n")
    print("\n".join(log))


if __name__ == "__main__":
    main()
