#!/usr/bin/env python3
"""Write the assignments that rebuild the ring words from the hop-register flops of a netlist."""

import argparse
import re
import sys

# flops keep the register's name from synthesis, one bit each, as name[bit]$<yosys cell type>
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")


def flop_outputs(netlist):
    """Register bit name to the expression of its value, from every flop of the netlist."""
    outputs = {}
    for cell, name, pins in INSTANCE.findall(netlist):
        if not cell.startswith("DFF"):
            continue
        connections = dict(PIN.findall(pins))
        register = name.lstrip("\\").split("$")[0]
        if connections.get("QN", "").strip():
            outputs[register] = "~" + connections["QN"].strip()
        elif connections.get("Q", "").strip():
            outputs[register] = connections["Q"].strip()
    return outputs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--node-count", type=int, required=True)
    parser.add_argument("--width", type=int, default=38, help="bits of a ring word")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as source:
        outputs = flop_outputs(source.read())

    targets = []
    registers = ["u_head.u_ingress.u_check.ingress_ring_word"]
    registers += [f"g_node[{node}].u_node.u_aon.u_router.ring_out_word" for node in range(args.node_count)]
    for word, register in enumerate(registers):
        targets += [(f"{register}[{bit}]", f"ring_word_probe[{word}][{bit}]") for bit in range(args.width)]
    targets.append(("u_head.u_core_reset_sync.release_q[1]", "core_rst_n_probe"))

    lines = []
    missing = []
    for name, signal in targets:
        if name not in outputs:
            missing.append(name)
            continue
        net = outputs[name]
        inverted = net.startswith("~")
        net = net.lstrip("~")
        if net.startswith("\\"):
            net += " "
        lines.append(f"  assign {signal} = {'~' if inverted else ''}u_netlist.{net};")
    if missing:
        for name in missing:
            print(f"no flop for {name}")
        print(f"FAILED, {len(missing)} probed bits have no flop in {args.netlist}")
        return 1
    with open(args.output, "w", encoding="utf-8") as output:
        output.write("\n".join(lines) + "\n")
    print(f"{len(lines)} probed bits, {len(registers)} ring words and the core reset")
    return 0


if __name__ == "__main__":
    sys.exit(main())
