#!/usr/bin/env python3
"""Expected captured responses of the test cores, computed with kyupy.

The Makefile runs it at build time after dv/tests/cases/cores/enf_core_stitch.py. For every core
it reads the stitched netlist from the netlist folder, traces each scan chain from its scan output
back to its scan input, draws random load patterns from a fixed seed and simulates one to four
capture pulses, with and without the core's stuck-at fault. The result goes to <core>.pat in the
output folder.

Pattern file: lines starting with '#' are comments. Then
  core <name> chains <C> length <L> patterns <P> pulses <N>
  fault <net> <stuck value>
and one line per pattern:
  <index> load[L] good[N][L] fault[N][L]
Every field is a hex word of C bits, bit i for chain i, listed by chain position from the scan
output end: position q of the load is the bit shifted in at shift q, and position q of a
response is the bit unloaded at shift q of the next pattern.
"""

import argparse
import os
import sys

import numpy as np
from kyupy import logic, verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

PATTERNS = 32
PULSES = 4
SEED = 20250
FAULT_MODELS = {0: 0, 1: 1}  # stuck value to kyupy fault model

CORES = [
    # core, fault net, stuck value
    ("enf_tile_core", "sum_ab_4", 0),
    ("enf_part_core", None, 0),
]

CELLS = TechLib(r"""
enf_cell_inv   input(A)     output(Y) Y=INV1(A) ;
enf_cell_buf   input(A)     output(Y) Y=BUF1(A) ;
enf_cell_and2  input(A,B)   output(Y) Y=AND2(A,B) ;
enf_cell_nand2 input(A,B)   output(Y) Y=NAND2(A,B) ;
enf_cell_or2   input(A,B)   output(Y) Y=OR2(A,B) ;
enf_cell_nor2  input(A,B)   output(Y) Y=NOR2(A,B) ;
enf_cell_xor2  input(A,B)   output(Y) Y=XOR2(A,B) ;
enf_cell_xnor2 input(A,B)   output(Y) Y=XNOR2(A,B) ;
enf_cell_mux2  input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
enf_cell_sdff  input(D,SI,SE,CK) output(Q) DI=MUX21(D,SI,SE) Q=DFF(DI,CK) ;
""")


def source_node(line):
    node = line.driver
    while node.kind == "__fork__":
        node = node.ins[0].driver
    return node


def trace_chains(circuit):
    """Flop names of every chain, position 0 at the scan output."""
    chains = []
    index = 0
    while f"scan_out[{index}]" in circuit.cells:
        port = circuit.cells[f"scan_out[{index}]"]
        flop = source_node(port.ins[0])
        chain = []
        while flop.kind == "enf_cell_sdff":
            if flop.name in (name for members in chains for name in members) or flop.name in chain:
                sys.exit(f"{circuit.name}: flop {flop.name} is on two chains")
            chain.append(flop.name)
            flop = source_node(flop.ins[CELLS.pin_index("enf_cell_sdff", "SI")])
        if flop.name != f"scan_in[{index}]":
            sys.exit(f"{circuit.name}: chain {index} ends at {flop.name}, not at its scan input")
        chains.append(chain)
        index += 1
    lengths = {len(chain) for chain in chains}
    if len(lengths) != 1:
        sys.exit(f"{circuit.name}: chains of unequal length {sorted(lengths)}")
    return chains


def simulate(circuit, flop_locations, pin_values, loads, fault_line, stuck):
    """Flop contents after each of PULSES capture pulses, as [pulse][pattern][flop]."""
    state_count = len(circuit.s_nodes)
    pattern_count = loads.shape[0]
    values = np.full((state_count, pattern_count), logic.ZERO, dtype=np.uint8)
    for location, value in pin_values.items():
        values[location] = logic.ONE if value else logic.ZERO
    values[flop_locations] = np.where(loads.T != 0, logic.ONE, logic.ZERO)

    simulator = LogicSim(circuit, sims=pattern_count, m=2)
    simulator.s[0] = logic.mv_to_bp(values)
    captured = []
    for _ in range(PULSES):
        simulator.s_to_c()
        if fault_line is None:
            simulator.c_prop()
        else:
            simulator.c_prop(fault_line=fault_line, fault_model=FAULT_MODELS[stuck])
        simulator.c_to_s()
        result = logic.bp_to_mv(simulator.s[1])[:, :pattern_count]
        captured.append((result[flop_locations] == logic.ONE).T.astype(np.uint8))
        simulator.s_ppo_to_ppi()
    return captured


def words(bits, chains):
    """Hex words by chain position for one pattern's flop values."""
    length = len(chains[0])
    text = []
    for position in range(length):
        value = 0
        for chain_index, chain in enumerate(chains):
            value |= int(bits[chain[position]]) << chain_index
        text.append(f"{value:x}")
    return text


def generate(core, fault_net, stuck, rng, netlists, output):
    netlist = os.path.join(netlists, f"{core}_scan.v")
    circuit = verilog.load(netlist, tlib=CELLS)
    chains = trace_chains(circuit)

    fault_line = None
    if fault_net is not None:
        if fault_net not in circuit.forks:
            sys.exit(f"{core}: fault net {fault_net} is not in the netlist")
        fault_line = circuit.forks[fault_net].ins[0].index

    circuit.resolve_tlib_cells(CELLS)
    names = [node.name for node in circuit.s_nodes]
    flop_order = [name for chain in chains for name in chain]
    flop_locations = [names.index(name) for name in flop_order]
    flop_index = {name: position for position, name in enumerate(flop_order)}

    # capture with scan enable low and the scan inputs at zero
    pin_values = {}
    for location, node in enumerate(circuit.s_nodes):
        if node in circuit.io_nodes and len(node.ins) == 0:
            pin_values[location] = 0

    loads = rng.integers(0, 2, size=(PATTERNS, len(flop_order)), dtype=np.uint8)
    good = simulate(circuit, flop_locations, pin_values, loads, None, stuck)
    if fault_line is not None:
        faulty = simulate(circuit, flop_locations, pin_values, loads, fault_line, stuck)
    else:
        faulty = good

    def by_name(row):
        return {name: row[flop_index[name]] for name in flop_order}

    length = len(chains[0])
    lines = [
        f"# generated at build time by dv/tests/cases/enf_scan_patterns.py from {core}_scan.v "
        "with kyupy, do not edit",
        f"core {core} chains {len(chains)} length {length} patterns {PATTERNS} pulses {PULSES}",
        f"fault {fault_net if fault_net else 'none'} {stuck}",
    ]
    detected = 0
    for pattern in range(PATTERNS):
        fields = [str(pattern)] + words(by_name(loads[pattern]), chains)
        for pulse in range(PULSES):
            fields += words(by_name(good[pulse][pattern]), chains)
        for pulse in range(PULSES):
            fields += words(by_name(faulty[pulse][pattern]), chains)
        if any((good[pulse][pattern] != faulty[pulse][pattern]).any() for pulse in range(PULSES)):
            detected += 1
        lines.append(" ".join(fields))

    target = os.path.join(output, f"{core}.pat")
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{core}: {len(chains)} chains of {length}, {PATTERNS} patterns, "
          f"fault {fault_net} stuck-at-{stuck} changes {detected} of them")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlists", required=True, help="folder of the stitched scan netlists")
    parser.add_argument("--output", required=True, help="folder for the pattern files")
    args = parser.parse_args()

    os.makedirs(args.output, exist_ok=True)
    rng = np.random.default_rng(SEED)
    for core, fault_net, stuck in CORES:
        generate(core, fault_net, stuck, rng, args.netlists, args.output)


if __name__ == "__main__":
    main()
