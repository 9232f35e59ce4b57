#!/usr/bin/env python3
"""Synthesizes the test cores with Yosys and stitches their flops into scan chains.

The Makefile runs it at build time with the folder of the core sources and an output folder.
Each core is read by Yosys, mapped by enf_core_synth.ys to single-bit gates and positive-edge
flops, and written as JSON. Every flop is then replaced by a scan flop, the flops are dealt into
chains of equal length in name order, and the netlist is written as flat Verilog over the cells
of enf_core_cells.v.
"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

CORES = [
    # core, scan chains
    ("enf_tile_core", 4),
    ("enf_part_core", 3),
]

GATES = {
    "$_NOT_": ("enf_cell_inv", ["A"]),
    "$_BUF_": ("enf_cell_buf", ["A"]),
    "$_AND_": ("enf_cell_and2", ["A", "B"]),
    "$_NAND_": ("enf_cell_nand2", ["A", "B"]),
    "$_OR_": ("enf_cell_or2", ["A", "B"]),
    "$_NOR_": ("enf_cell_nor2", ["A", "B"]),
    "$_XOR_": ("enf_cell_xor2", ["A", "B"]),
    "$_XNOR_": ("enf_cell_xnor2", ["A", "B"]),
    "$_MUX_": ("enf_cell_mux2", ["A", "B", "S"]),
}


def natural_key(text):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", text)]


def synthesize(core, sources, yosys):
    source = os.path.join(sources, core + ".v")
    script = os.path.join(sources, "enf_core_synth.ys")
    with tempfile.TemporaryDirectory() as folder:
        netlist = os.path.join(folder, core + ".json")
        command = [yosys, "-q", "-p",
                   f"read_verilog {source}; script {script}; write_json {netlist}"]
        subprocess.run(command, check=True, stdout=subprocess.DEVNULL,
                       env=dict(os.environ, TMPDIR="/tmp"))
        with open(netlist) as handle:
            return json.load(handle)["modules"][core]


def net_names(module):
    """One legal Verilog name per net bit: public names first, then n<bit>."""
    names = {}
    inputs = {}
    for port, info in module["ports"].items():
        if info["direction"] == "input":
            for index, bit in enumerate(info["bits"]):
                inputs[bit] = port if len(info["bits"]) == 1 else f"{port}[{index}]"
    ports = set(module["ports"])
    for name, info in sorted(module["netnames"].items(), key=lambda item: natural_key(item[0])):
        if info["hide_name"] or name in ports:
            continue
        for index, bit in enumerate(info["bits"]):
            if isinstance(bit, int) and bit not in names and bit not in inputs:
                names[bit] = name if len(info["bits"]) == 1 else f"{name}_{index}"
    return names, inputs


def stitch(core, chain_count, sources, output, yosys):
    module = synthesize(core, sources, yosys)
    names, inputs = net_names(module)

    def signal(bit):
        if bit in ("0", "1"):
            return "1'b" + bit
        if bit in inputs:
            return inputs[bit]
        if bit not in names:
            names[bit] = f"n{bit}"
        return names[bit]

    gates = []
    flops = []
    for cell_name, cell in sorted(module["cells"].items(), key=lambda item: natural_key(item[0])):
        kind = cell["type"]
        pins = {pin: bits[0] for pin, bits in cell["connections"].items()}
        if kind == "$_DFF_P_":
            flops.append(pins)
        elif kind in GATES:
            gates.append((kind, pins))
        else:
            sys.exit(f"{core}: cell {cell_name} of type {kind} has no scan cell")

    flops.sort(key=lambda pins: natural_key(signal(pins["Q"])))
    if len(flops) % chain_count != 0:
        sys.exit(f"{core}: {len(flops)} flops do not split into {chain_count} equal chains")
    length = len(flops) // chain_count

    outputs = {port: info for port, info in module["ports"].items() if info["direction"] == "output"}
    lines = ["// generated at build time by dv/tests/cases/cores/enf_core_stitch.py "
             f"from {core}.v, do not edit"]
    port_names = ["clk", "scan_enable", "scan_in", "scan_out"] + sorted(outputs)
    lines.append(f"module {core}_scan ({', '.join(port_names)});")
    lines.append("  input clk;")
    lines.append("  input scan_enable;")
    lines.append(f"  input [{chain_count - 1}:0] scan_in;")
    lines.append(f"  output [{chain_count - 1}:0] scan_out;")
    for port, info in sorted(outputs.items()):
        lines.append(f"  output [{len(info['bits']) - 1}:0] {port};")

    body = []
    for index, (kind, pins) in enumerate(gates):
        cell, order = GATES[kind]
        connections = ", ".join(f".{pin}({signal(pins[pin])})" for pin in order)
        body.append(f"  {cell} g{index} ({connections}, .Y({signal(pins['Y'])}));")

    # position 0 of a chain drives its scan output
    for chain in range(chain_count):
        members = flops[chain * length:(chain + 1) * length]
        for position, pins in enumerate(members):
            if position == length - 1:
                scan_in = f"scan_in[{chain}]"
            else:
                scan_in = signal(members[position + 1]["Q"])
            q_net = signal(pins["Q"])
            body.append(f"  enf_cell_sdff ff_{q_net} (.D({signal(pins['D'])}), .SI({scan_in}), "
                        f".SE(scan_enable), .CK(clk), .Q({q_net}));")
        body.append(f"  assign scan_out[{chain}] = {signal(members[0]['Q'])};")

    for port, info in sorted(outputs.items()):
        for index, bit in enumerate(info["bits"]):
            body.append(f"  assign {port}[{index}] = {signal(bit)};")

    wires = sorted(set(names.values()), key=natural_key)
    lines += [f"  wire {wire};" for wire in wires]
    lines += body
    lines.append("endmodule")

    target = os.path.join(output, f"{core}_scan.v")
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{core}: {len(gates)} gates, {len(flops)} scan flops in {chain_count} chains of {length}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sources", required=True,
                        help="folder of the core sources and enf_core_synth.ys")
    parser.add_argument("--output", required=True, help="folder for the scan netlists")
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    os.makedirs(args.output, exist_ok=True)
    for core, chains in CORES:
        stitch(core, chains, args.sources, args.output, args.yosys)


if __name__ == "__main__":
    main()
