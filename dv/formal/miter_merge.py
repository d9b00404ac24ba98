#!/usr/bin/env python3
"""Let the mutated copy of a miter read the original copy's registers.

Usage: miter_merge.py IN.json OUT.json TOP GATE_SOURCE REGISTERS

The miter asserts that every register in REGISTERS (one name a line, relative to the
instance) is equal in u_gold and u_gate. Every cell of the mutated copy (its source file
is GATE_SOURCE) then reads the u_gold register in place of its own. The u_gate registers
stay and are still compared, so the first cycle in which the original miter fails is one in
which this one fails too. Identical logic of the two copies then merges, which leaves the
solver only the logic that the mutation changed.
"""
import json
import sys


def main():
    source, target, top, gate_source, registers = sys.argv[1:6]
    with open(source) as handle:
        design = json.load(handle)
    module = design["modules"][top]
    nets = module["netnames"]

    # Map each bit of a mutated register to the bit of the original one
    bit_map = {}
    with open(registers) as handle:
        names = [line.strip() for line in handle if line.strip()]
    for name in names:
        gold = nets.get("u_gold." + name)
        gate = nets.get("u_gate." + name)
        if gold is None or gate is None or len(gold["bits"]) != len(gate["bits"]):
            sys.exit(f"miter_merge: register {name} not found in both copies")
        for gold_bit, gate_bit in zip(gold["bits"], gate["bits"]):
            if isinstance(gate_bit, int):
                bit_map[gate_bit] = gold_bit

    # Rewire the inputs of the mutated copy's cells
    rewired = 0
    for cell in module["cells"].values():
        if gate_source not in cell.get("attributes", {}).get("src", ""):
            continue
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) != "input":
                continue
            mapped = [bit_map.get(bit, bit) if isinstance(bit, int) else bit for bit in bits]
            if mapped != bits:
                cell["connections"][port] = mapped
                rewired += 1
    if rewired == 0:
        sys.exit("miter_merge: no cell of the mutated copy reads a compared register")

    with open(target, "w") as handle:
        json.dump(design, handle)
    print(f"miter_merge: {len(names)} registers, {rewired} cell inputs rewired")


if __name__ == "__main__":
    main()
