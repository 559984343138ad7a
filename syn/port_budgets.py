#!/usr/bin/env python3
"""Split the clock period between the ports of the laid-out units and write the budget table of cvt.sdc."""

import argparse
import json
import math
import subprocess
import sys
import tempfile
from pathlib import Path

from scipy.optimize import linprog

# Times in ps, as in cvt.sdc
PERIOD = 1666
UNCERTAINTY = 50
USABLE = PERIOD - UNCERTAINTY
PIN_OUTSIDE = PERIOD // 3
GLUE_LAUNCH = 150
GLUE_CAPTURE = 150
GLUE_GATE = 60
CLOCK_TREE = 100
FEEDTHROUGH_PAD = 100
REGISTER_NEED = 200
STEP = 10

# Ports whose routed paths took more than synthesis showed, with the time added
# to what the port needs
ALLOWANCES = {
    # Routed path to the frequency register missed by 9.5 ps on the earlier split
    ("cvt_cfc", "transfer_amount"): 60,
}

# Ports that the table leaves out, as cvt.sdc does
UNBUDGETED = {"clk", "pps_async"}

FIXED = {"pin": PIN_OUTSIDE, "launch": GLUE_LAUNCH, "capture": GLUE_CAPTURE}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$mux", "$bwmux"}


def elaborate(file_list, top_params, units, work):
    """The top with every unit as a black box and the logic between them flattened, as a netlist."""
    target = work / "top.json"
    blackboxes = " ".join(f"--blackboxed-module {unit}" for unit in units)
    params = " ".join(f"-G{setting}" for setting in top_params)
    script = (
        f"read_slang -Irtl/include -f {file_list} --top cvt_top {params} {blackboxes}; "
        f"hierarchy -top cvt_top; proc; flatten; opt_clean; write_json {target}"
    )
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0 or not target.is_file():
        raise RuntimeError(f"cannot elaborate cvt_top: {result.stdout}{result.stderr}".strip())
    return json.loads(target.read_text())


def is_register(kind):
    return "dff" in kind or "latch" in kind


def connections(netlist, units):
    """Every pair of a source and a sink that the logic between the units joins.

    A source or sink is a unit port (unit, name), a chip pin, or a register of
    the top (launch or capture). A pair that goes through a gate of the top is
    marked, apart from the enable and reset multiplexers of a capturing
    register, which its own budget covers.
    """
    top = netlist["modules"]["cvt_top"]
    modules = netlist["modules"]
    drivers = {}
    sinks = []
    unit_ports = {}

    for name, port in top["ports"].items():
        for bit in port["bits"]:
            if port["direction"] == "input":
                drivers[bit] = ("pin", name)
            else:
                sinks.append((("pin", name), bit, False))

    for cell_name, cell in top["cells"].items():
        kind = cell["type"]
        if kind in units:
            ports = modules[kind]["ports"]
            for port, bits in cell["connections"].items():
                unit_ports.setdefault(kind, set()).add(port)
                for bit in bits:
                    if ports[port]["direction"] == "output":
                        drivers[bit] = ("unit", (kind, port))
                    elif port not in UNBUDGETED:
                        sinks.append((("unit", (kind, port)), bit, False))
            continue
        directions = cell["port_directions"]
        outputs = [port for port, way in directions.items() if way == "output"]
        for port in outputs:
            for index, bit in enumerate(cell["connections"][port]):
                drivers[bit] = ("register", cell_name) if is_register(kind) else ("gate", cell_name, port, index)
        if is_register(kind):
            for port, way in directions.items():
                if way == "input" and port not in ("CLK", "C"):
                    for bit in cell["connections"][port]:
                        sinks.append((("capture", cell_name), bit, True))

    # Sources of one bit, each with whether a gate of the top lies on the way
    cells = top["cells"]
    memo = {}

    def sources(bit, own_mux):
        key = (bit, own_mux)
        if key in memo:
            return memo[key]
        memo[key] = set()
        found = set()
        if isinstance(bit, str):
            memo[key] = found
            return found
        driver = drivers.get(bit)
        if driver is None:
            raise RuntimeError(f"bit {bit} of cvt_top has no driver")
        if driver[0] == "pin":
            found.add((("pin", driver[1]), False))
        elif driver[0] == "unit":
            found.add((("unit", driver[1]), False))
        elif driver[0] == "register":
            found.add((("launch", driver[1]), False))
        else:
            _, cell_name, port, index = driver
            cell = cells[cell_name]
            kind = cell["type"]
            inputs = [p for p, way in cell["port_directions"].items() if way == "input"]
            through_own = own_mux and kind == "$mux"
            for inport in inputs:
                bits = cell["connections"][inport]
                if kind in BITWISE and len(bits) == len(cell["connections"][port]):
                    bits = [bits[index]]
                for inbit in bits:
                    for source, gated in sources(inbit, through_own):
                        found.add((source, gated or not through_own))
        memo[key] = found
        return found

    pairs = {}
    for sink, bit, own_mux in sinks:
        for source, gated in sources(bit, own_mux):
            if source[0] != "unit" and sink[0] != "unit":
                continue
            key = (source, sink)
            pairs[key] = pairs.get(key, False) or gated
    return pairs, unit_ports


def read_port_times(path):
    """Times that each port needs in its unit, and the feedthroughs, from make port-times."""
    needs, kinds, feedthroughs = {}, {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) == 5 and words[2] == "feedthrough":
            feedthroughs[((words[0], words[1]), (words[0], words[4]))] = float(words[3])
        elif len(words) == 4 and words[2] in ("input", "output"):
            needs[(words[0], words[1])] = 0.0 if words[3] == "none" else float(words[3])
            kinds[(words[0], words[1])] = words[2]
        else:
            raise RuntimeError(f"{path}:{number}: cannot read '{line}'")
    return needs, kinds, feedthroughs


def split(ports, links, feedthroughs, floor):
    """Raise every share from its floor by the same amount until a limit holds it, then the rest, in turn."""
    index = {port: number for number, port in enumerate(ports)}
    count = len(ports)
    rows, limits = [], []
    for members, limit in links:
        row = [0.0] * (count + 1)
        for port in members:
            row[index[port]] += 1.0
        rows.append(row)
        limits.append(limit)
    for (first, second), least in feedthroughs.items():
        row = [0.0] * (count + 1)
        row[index[first]] = -1.0
        row[index[second]] = -1.0
        rows.append(row)
        limits.append(-least)
    shared = len(rows)

    settled = {}
    while len(settled) < count:
        step_rows = [list(row) for row in rows]
        step_limits = list(limits)
        open_ports = [port for port in ports if port not in settled]
        for port in open_ports:
            row = [0.0] * (count + 1)
            row[index[port]] = -1.0
            row[count] = 1.0
            step_rows.append(row)
            step_limits.append(-floor[port])
        bounds = [(settled.get(port, 0.0), USABLE) for port in ports] + [(None, None)]
        cost = [0.0] * count + [-1.0]
        result = linprog(cost, A_ub=step_rows, b_ub=step_limits, bounds=bounds, method="highs")
        if result.status != 0:
            raise RuntimeError(f"no split fits the period: {result.message}")
        spare = result.x[count]
        prices = result.ineqlin.marginals[shared:]
        held = [port for port, price in zip(open_ports, prices) if abs(price) > 1e-9] or open_ports
        for port in held:
            settled[port] = floor[port] + spare
    return settled


def budgets(pairs, unit_ports, needs, kinds, feedthroughs):
    ports = sorted({port for (unit, names) in unit_ports.items() for port in ((unit, name) for name in names)
                    if port[1] not in UNBUDGETED})
    faults = [f"{unit}.{name}: no port time" for unit, name in ports if (unit, name) not in needs]
    faults += [f"{unit}.{name}: port time of a port that cvt_top does not have" for unit, name in needs
               if (unit, name) not in ports and name not in UNBUDGETED]
    connected = {end[1] for pair in pairs for end in pair if end[0] == "unit"}
    faults += [f"{unit}.{name}: connected to nothing" for unit, name in ports if (unit, name) not in connected]
    if faults:
        raise RuntimeError("\n".join(faults))

    floor = {}
    for port in ports:
        floor[port] = needs[port] + ALLOWANCES.get(port, 0) + (CLOCK_TREE if kinds[port] == "output" else 0)

    links = []
    partners = {port: set() for port in ports}
    for (source, sink), gated in sorted(pairs.items()):
        members = [end[1] for end in (source, sink) if end[0] == "unit"]
        limit = USABLE - (GLUE_GATE if gated else 0) - sum(FIXED[end[0]] for end in (source, sink) if end[0] != "unit")
        links.append((members, limit))
        for end, other in ((source, sink), (sink, source)):
            if end[0] == "unit":
                partners[end[1]].add(other[0])
    through = {pair: USABLE + time + FEEDTHROUGH_PAD for pair, time in feedthroughs.items()}

    # Both shares of a feedthrough are rounded down, so the split keeps a step more for each
    shares = split(ports, links, {pair: least + 2 * STEP for pair, least in through.items()}, floor)
    table = {}
    feeding = {port for pair in feedthroughs for port in pair}
    for port in ports:
        value = int(math.floor(shares[port] / STEP) * STEP)
        if port in feeding:
            label = "feedthrough"
        elif "pin" in partners[port]:
            label = "pin"
        elif partners[port] <= {"launch", "capture"}:
            label = "glue"
        elif needs[port] <= REGISTER_NEED:
            label = "register"
        else:
            label = "logic"
        table.setdefault(port[0], []).append((port[1], value, label))

    # The shares are rounded down, so every limit still holds; this checks it
    rounded = {(unit, name): value for unit, rows in table.items() for name, value, _ in rows}
    for members, limit in links:
        if sum(rounded[port] for port in members) > limit:
            raise RuntimeError(f"rounded shares of {members} exceed {limit} ps")
    for (first, second), least in through.items():
        if rounded[first] + rounded[second] < least:
            raise RuntimeError(f"feedthrough {first} to {second} has less than {least - USABLE:.0f} ps")
    return table


def render(table):
    lines = ["set port_budgets {"]
    for unit in sorted(table):
        width = max(len(name) for name, _, _ in table[unit])
        lines.append(f"    {unit} {{")
        for name, value, label in sorted(table[unit]):
            lines.append(f"        {name:<{width}} {{{value:>4} {label}}}")
        lines.append("    }")
    lines.append("}")
    return lines


def replace_table(sdc_text, lines):
    """The constraints with the block of set port_budgets replaced, up to the brace that closes it."""
    text = sdc_text.splitlines()
    try:
        start = text.index("set port_budgets {")
        end = text.index("}", start)
    except ValueError as error:
        raise RuntimeError("no port_budgets block in the constraints") from error
    return "\n".join(text[:start] + lines + text[end + 1:]) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--file-list", default="rtl/cvt.f")
    parser.add_argument("--top-params", nargs="*", default=[], help="NAME=VALUE settings of cvt_top")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--port-times", type=Path, required=True, help="output of make port-times")
    parser.add_argument("--sdc", type=Path, default=Path("syn/cvt.sdc"))
    parser.add_argument("--connections", type=Path, help="write the derived connections here")
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--write", action="store_true", help="replace the table in the constraints")
    action.add_argument("--check", action="store_true", help="fail if the table differs from the derived one")
    arguments = parser.parse_args()

    try:
        with tempfile.TemporaryDirectory() as folder:
            netlist = elaborate(arguments.file_list, arguments.top_params, arguments.units, Path(folder))
        pairs, unit_ports = connections(netlist, set(arguments.units))
        missing = sorted(set(arguments.units) - set(unit_ports))
        if missing:
            raise RuntimeError(f"no instance of {' '.join(missing)} in cvt_top")
        needs, kinds, feedthroughs = read_port_times(arguments.port_times)
        table = budgets(pairs, unit_ports, needs, kinds, feedthroughs)
    except RuntimeError as error:
        print(f"port budgets: FAIL, {error}", file=sys.stderr)
        return 1

    if arguments.connections:
        with arguments.connections.open("w") as listing:
            for (source, sink), gated in sorted(pairs.items()):
                ends = [".".join(end[1]) if end[0] == "unit" else f"{end[0]}:{end[1]}" for end in (source, sink)]
                listing.write(f"{ends[0]} {ends[1]}{' gate' if gated else ''}\n")

    current = arguments.sdc.read_text()
    derived = replace_table(current, render(table))
    if arguments.write:
        arguments.sdc.write_text(derived)
        print(f"port budgets: {sum(len(rows) for rows in table.values())} ports written to {arguments.sdc}")
        return 0
    if derived != current:
        print(f"port budgets: FAIL, the table in {arguments.sdc} is not the one derived; run make port-budgets")
        return 1
    print("port budgets: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
