#!/usr/bin/env python3
"""Check that the port budgets of the laid-out units add up at the top.

usage: port_budgets.py TOP_JSON BUDGETS SDC UNITS... [--list FILE]

TOP_JSON is the top written as a JSON netlist with every unit a black box,
BUDGETS the table of port delays, SDC the constraints that hold the clock,
and UNITS the lists of units that are laid out or synthesized alone. Exits 1 on any miss and 2
when an input cannot be read.
"""
import fnmatch
import json
import re
import sys

TOP = "ipr_top"

# cells of the top's own logic that are combinational; any other fails
GLUE_CELLS = {
    "$and", "$or", "$xor", "$xnor", "$not", "$mux", "$pmux", "$logic_and",
    "$logic_or", "$logic_not", "$reduce_and", "$reduce_or", "$reduce_xor",
    "$reduce_bool", "$eq", "$ne", "$add", "$sub", "$buf", "$pos",
}


def fail_input(message):
    print(f"port budgets: {message}")
    sys.exit(2)


def read_sdc(path):
    text = open(path).read()
    period = re.search(r"^set clk_period (\d+(?:\.\d+)?)\s*$", text, re.M)
    uncertainty = re.search(r"^set_clock_uncertainty (\d+(?:\.\d+)?) \[get_clocks clk\]", text, re.M)
    clock = re.search(r"^create_clock -name clk .*\[get_ports (\w+)\]", text, re.M)
    if not period or not uncertainty or not clock:
        fail_input(f"no clock, period or setup uncertainty in {path}")
    return float(period.group(1)), float(uncertainty.group(1)), clock.group(1)


def read_budgets(path):
    rows = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[2] in ("input", "output") and len(words) == 5:
            unit, port, direction = words[:3]
            try:
                maximum, minimum = float(words[3]), float(words[4])
            except ValueError:
                fail_input(f"{path}:{number}: delays are not numbers")
            rows.append((number, unit, port, direction, maximum, minimum))
        elif words[2] in ("through", "glue") and len(words) == 4:
            rows.append((number, *words))
        else:
            fail_input(f"{path}:{number}: unparsed row")
    return rows


class Budgets:
    def __init__(self, rows, units, alone):
        self.rows = rows
        self.units = units
        self.glue = None
        self.throughs = []
        self.errors = []
        for row in rows:
            number, unit, port, direction = row[:4]
            if direction == "glue":
                if unit != TOP or port != "*":
                    self.errors.append(f"row {number}: glue belongs to {TOP} *")
                self.glue = float(row[4])
                continue
            names = [u for u in units if fnmatch.fnmatchcase(u, unit)]
            if unit in alone:
                continue
            if not names:
                self.errors.append(f"row {number}: no unit {unit}")
            if direction == "through":
                if "*" in unit or "*" in port or "*" in row[4]:
                    self.errors.append(f"row {number}: a feed-through names one unit and two ports")
                    continue
                self.throughs.append((number, unit, port, row[4]))
                for name, want in ((port, "input"), (row[4], "output")):
                    if units.get(unit, {}).get(name) != want:
                        self.errors.append(f"row {number}: {unit} has no {want} {name}")
                continue
            if port == "*":
                continue
            if "*" in port or "?" in port or "[" in port:
                self.errors.append(f"row {number}: a port is named whole or by *")
            for name in names:
                if units[name].get(port) != direction:
                    self.errors.append(f"row {number}: {name} has no {direction} {port}")
        if self.glue is None:
            self.errors.append(f"no glue row for {TOP}")

    def delay(self, unit, port, direction):
        found = None
        for row in self.rows:
            number, unit_glob, port_glob, row_direction = row[:4]
            if row_direction != direction:
                continue
            if fnmatch.fnmatchcase(unit, unit_glob) and port_glob in ("*", port):
                found = (row[4], row[5], number)
        return found


def bit_key(bit):
    return bit if isinstance(bit, int) else None


def connections(netlist):
    modules = netlist["modules"]
    if TOP not in modules:
        fail_input(f"no module {TOP} in the netlist")
    top = modules[TOP]
    units = {TOP: {name: port["direction"] for name, port in top["ports"].items()}}
    drivers = {}
    sinks = []
    glue = {}
    for name, port in top["ports"].items():
        for index, bit in enumerate(port["bits"]):
            if port["direction"] == "input":
                drivers[bit_key(bit)] = ("port", TOP, TOP, name)
            else:
                sinks.append((bit_key(bit), TOP, TOP, name))
    for instance, cell in top["cells"].items():
        kind = cell["type"]
        directions = cell.get("port_directions", {})
        if kind.startswith("$"):
            if kind not in GLUE_CELLS:
                fail_input(f"cell {instance} of {TOP} is a {kind}, which the check cannot time")
            inputs = [b for p, bits in cell["connections"].items() if directions[p] == "input" for b in bits]
            for p, bits in cell["connections"].items():
                if directions[p] == "output":
                    for bit in bits:
                        drivers[bit_key(bit)] = ("glue", instance, inputs)
            continue
        if kind not in modules or not modules[kind].get("attributes", {}).get("blackbox"):
            fail_input(f"instance {instance} of {kind} is not a black box")
        units.setdefault(kind, {})
        for p, bits in cell["connections"].items():
            if p not in directions:
                fail_input(f"no direction for {instance}.{p}")
            units[kind][p] = directions[p]
            for bit in bits:
                if directions[p] == "output":
                    drivers[bit_key(bit)] = ("port", instance, kind, p)
                elif directions[p] == "input":
                    sinks.append((bit_key(bit), instance, kind, p))
                else:
                    fail_input(f"{instance}.{p} is {directions[p]}")

    # sources of each sink through the top's own logic, with the most cells
    def sources(bit, depth, seen):
        if bit is None or bit not in drivers:
            return {}
        driver = drivers[bit]
        if driver[0] == "port":
            return {driver[1:]: depth}
        if driver[1] in seen:
            fail_input(f"loop through {driver[1]}")
        found = {}
        for source_bit in driver[2]:
            for key, cells in sources(bit_key(source_bit), depth + 1, seen | {driver[1]}).items():
                found[key] = max(cells, found.get(key, 0))
        return found

    links = {}
    for bit, instance, kind, port in sinks:
        for (source_instance, source_kind, source_port), cells in sources(bit, 0, frozenset()).items():
            if source_instance == instance and instance != TOP:
                continue
            key = (source_instance, source_kind, source_port, instance, kind, port)
            links[key] = max(cells, links.get(key, 0))
    return units, links


def main():
    args = sys.argv[1:]
    list_file = None
    if "--list" in args:
        at = args.index("--list")
        list_file = args[at + 1]
        del args[at:at + 2]
    if len(args) < 4:
        fail_input("usage: port_budgets.py TOP_JSON BUDGETS SDC UNITS... [--list FILE]")
    try:
        netlist = json.load(open(args[0]))
        rows = read_budgets(args[1])
        period, uncertainty, clock = read_sdc(args[2])
        listed = [line.split("#", 1)[0].strip() for name in args[3:] for line in open(name)]
    except (OSError, ValueError, IndexError) as error:
        fail_input(str(error))

    units, links = connections(netlist)
    alone = {name for name in listed if name and name not in units}
    budgets = Budgets(rows, units, alone)
    errors = list(budgets.errors)
    lines = []

    def budget(instance, kind, port, direction):
        found = budgets.delay(kind, port, direction)
        if found is None:
            errors.append(f"no {direction} delay for {kind} {port}")
            return None
        return found

    checked = 0
    for key in sorted(links):
        source_instance, source_kind, source_port, instance, kind, port = key
        cells = links[key]
        if source_kind == TOP and (kind == TOP or source_port == clock):
            continue
        # an input of the top drives like an output whose delay leaves the
        # top's input delay, and an output of the top receives likewise
        if source_kind == TOP:
            found = budget(instance, TOP, source_port, "input")
            if found is None:
                continue
            drive = (period - found[0], -found[1])
        else:
            found = budget(source_instance, source_kind, source_port, "output")
            if found is None:
                continue
            drive = found[:2]
        if kind == TOP:
            found = budget(instance, TOP, port, "output")
            if found is None:
                continue
            receive = (period - found[0], -found[1])
        else:
            found = budget(instance, kind, port, "input")
            if found is None:
                continue
            receive = found[:2]
        checked += 1
        need = period + cells * budgets.glue
        total = drive[0] + receive[0]
        lines.append(f"{source_instance}.{source_port} -> {instance}.{port} cells {cells} "
                     f"max {drive[0]:g} + {receive[0]:g} = {total:g} need {need:g} "
                     f"min {drive[1]:g} + {receive[1]:g}")
        if total < need:
            errors.append(f"{source_instance}.{source_port} -> {instance}.{port}: "
                          f"{drive[0]:g} + {receive[0]:g} ps of port delay, {need:g} needed")
        if drive[1] + receive[1] > 0:
            errors.append(f"{source_instance}.{source_port} -> {instance}.{port}: "
                          f"minimum delays {drive[1]:g} + {receive[1]:g} ps add up above 0")

    for number, kind, port_in, port_out in budgets.throughs:
        found_in = budgets.delay(kind, port_in, "input")
        found_out = budgets.delay(kind, port_out, "output")
        if found_in is None or found_out is None:
            errors.append(f"row {number}: no delays for the feed-through")
            continue
        share = period - uncertainty - found_in[0] - found_out[0]
        lines.append(f"through {kind}.{port_in} -> {kind}.{port_out} share {share:g}")
        if share <= 0:
            errors.append(f"row {number}: {kind} {port_in} to {port_out} is left {share:g} ps")

    if list_file:
        with open(list_file, "w") as out:
            out.write("\n".join(lines) + "\n")
    for error in errors:
        print(f"port budgets: {error}")
    print(f"port budgets: {checked} connections, {len(budgets.throughs)} feed-throughs, "
          f"{len(errors)} misses")
    if checked == 0:
        print("port budgets: no connection was checked")
        sys.exit(2)
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
