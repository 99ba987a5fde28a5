#!/usr/bin/env python3
# Combinational paths from inputs to outputs of the top

import argparse
import json
import os
import subprocess
import sys
import time
from pathlib import Path

# Registers and memory writes end a path. A latch is left out on purpose, because it
# passes its input through while it is open.
CUT_CELLS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
             "$aldffe", "$dffsr", "$dffsre", "$ff", "$memwr", "$memwr_v2", "$meminit",
             "$meminit_v2", "$print", "$check", "$assert", "$assume", "$cover", "$live", "$fair"}
BITWISE_CELLS = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$_AND_", "$_OR_", "$_XOR_",
                 "$_NOT_", "$_BUF_"}
CARRY_CELLS = {"$add", "$sub", "$neg"}


def parse_args():
    parser = argparse.ArgumentParser(description="Fail on a combinational input-to-output path")
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True, help="file list of the build")
    parser.add_argument("--sim-list", default="rtl/ldn_sim.f", help="file list of the macro models")
    parser.add_argument("--work", required=True, help="folder for the netlist and the log")
    parser.add_argument("--allow", action="append", default=[],
                        help="input whose paths to outputs are allowed")
    parser.add_argument("--netlist", help="walk this JSON netlist instead of building one")
    return parser.parse_args()


def build_netlist(args, work):
    netlist = work / "netlist.json"
    script = work / "elaborate.ys"
    script.write_text("\n".join([
        f"read_slang -F {args.sim_list} -F {args.list} --top {args.top}",
        f"hierarchy -top {args.top}",
        "proc",
        "flatten",
        "opt_clean -purge",
        f"write_json {netlist}",
        "",
    ]))
    env = dict(os.environ, TMPDIR="/tmp")
    command = ["yosys", "-q", "-l", str(work / "yosys.log"), "-s", str(script)]
    if subprocess.run(command, env=env).returncode != 0:
        print(f"io-paths: elaboration failed, see {work / 'yosys.log'}")
        sys.exit(1)
    return netlist


def signed(cell, port):
    return int(str(cell["parameters"].get(f"{port}_SIGNED", "0")), 2) != 0


def extend(bits, index, is_signed):
    if index < len(bits):
        return [bits[index]]
    if is_signed and bits:
        return [bits[-1]]
    return []


# Input bits of every output bit of a combinational cell
def cell_fanin(cell):
    kind = cell["type"]
    directions = cell.get("port_directions", {})
    connections = cell["connections"]
    inputs = [port for port, way in directions.items() if way == "input"]
    outputs = [port for port, way in directions.items() if way == "output"]

    # Take a registered read as a cut, and follow the address of a plain one
    if kind in ("$memrd", "$memrd_v2"):
        if int(str(cell["parameters"].get("CLK_ENABLE", "0")), 2):
            return
        sources = connections.get("ADDR", []) + connections.get("EN", [])
        for bit in connections["DATA"]:
            yield bit, sources
        return

    if kind in BITWISE_CELLS:
        for index, bit in enumerate(connections["Y"]):
            sources = []
            for port in inputs:
                sources += extend(connections[port], index, signed(cell, port))
            yield bit, sources
        return

    if kind == "$mux":
        select = connections["S"]
        for index, bit in enumerate(connections["Y"]):
            yield bit, [connections["A"][index], connections["B"][index]] + select
        return

    if kind == "$bwmux":
        for index, bit in enumerate(connections["Y"]):
            yield bit, [connections[port][index] for port in ("A", "B", "S")]
        return

    if kind == "$pmux":
        width = len(connections["Y"])
        select = connections["S"]
        parts = len(select)
        for index, bit in enumerate(connections["Y"]):
            sources = [connections["A"][index]] + select
            sources += [connections["B"][part * width + index] for part in range(parts)]
            yield bit, sources
        return

    if kind in CARRY_CELLS:
        for index, bit in enumerate(connections["Y"]):
            sources = []
            for port in inputs:
                bits = connections[port]
                sources += bits[:index + 1] + extend(bits, index, signed(cell, port))
            yield bit, sources
        return

    # Any other cell: every output bit reads every input bit
    sources = [bit for port in inputs for bit in connections[port]]
    for port in outputs:
        for bit in connections[port]:
            yield bit, sources


def walk(module):
    ports = module["ports"]
    input_names = sorted(name for name, port in ports.items() if port["direction"] == "input")
    input_mask = {name: 1 << position for position, name in enumerate(input_names)}

    # Drivers of every net bit
    source_of = {}
    for name in input_names:
        for bit in ports[name]["bits"]:
            if isinstance(bit, int):
                source_of[bit] = input_mask[name]
    drivers = {}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in CUT_CELLS:
            continue
        if kind.startswith("$") and "port_directions" not in cell:
            print(f"io-paths: cell {name} of type {kind} has no port directions")
            sys.exit(1)
        if not kind.startswith("$"):
            print(f"io-paths: instance {name} of {kind} was not flattened")
            sys.exit(1)
        for bit, sources in cell_fanin(cell):
            if isinstance(bit, int):
                drivers.setdefault(bit, []).extend(b for b in sources if isinstance(b, int))

    # Inputs reaching each bit, found depth first without recursion
    reach = {}
    for bit, mask in source_of.items():
        reach[bit] = mask
    on_stack = set()

    def resolve(start):
        stack = [(start, iter(drivers.get(start, ())))]
        on_stack.add(start)
        while stack:
            bit, pending = stack[-1]
            advanced = False
            for source in pending:
                if source in reach or source in on_stack:
                    continue
                on_stack.add(source)
                stack.append((source, iter(drivers.get(source, ()))))
                advanced = True
                break
            if advanced:
                continue
            stack.pop()
            on_stack.discard(bit)
            mask = source_of.get(bit, 0)
            for source in drivers.get(bit, ()):
                mask |= reach.get(source, 0)
            reach[bit] = mask
        return reach[start]

    pairs = {}
    for name, port in sorted(ports.items()):
        if port["direction"] != "output":
            continue
        for bit in port["bits"]:
            if not isinstance(bit, int):
                continue
            mask = reach[bit] if bit in reach else resolve(bit)
            for source in input_names:
                if mask & input_mask[source]:
                    pairs.setdefault((source, name), 0)
                    pairs[(source, name)] += 1
    return pairs


def main():
    args = parse_args()
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    # Elaborate and flatten the build
    start = time.monotonic()
    if args.netlist:
        netlist = Path(args.netlist)
    else:
        print(f"io-paths: elaborating {args.top} from {args.list}")
        netlist = build_netlist(args, work)
        print(f"io-paths: netlist written in {time.monotonic() - start:.0f} s")

    # Walk the fan-in of every output
    design = json.loads(netlist.read_text())
    if args.top not in design["modules"]:
        print(f"io-paths: {args.top} is not in {netlist}")
        return 1
    module = design["modules"][args.top]
    print(f"io-paths: walking {len(module['cells'])} cells")
    pairs = walk(module)

    # Report every pair, and fail on any from an input not allowed
    failed = 0
    for (source, output), count in sorted(pairs.items()):
        allowed = source in args.allow
        verdict = "allowed" if allowed else "FAIL"
        print(f"io-paths: {verdict} {source} -> {output} ({count} output bits)")
        failed += not allowed
    print(f"io-paths: {len(pairs)} input-output pairs, {failed} not allowed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
