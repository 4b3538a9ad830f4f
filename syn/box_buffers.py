#!/usr/bin/env python3
"""Buffer the input pins of black-box instances in a Yosys JSON netlist."""

# ABC sees only the cells it maps, so a net that runs from a port or a box
# output straight to box inputs never reaches its buffering. A buffer on each
# box input of such a net turns the pin into an ABC output, which `buffer -p`
# then drives through a tree like any other fanout. Nets that reach fewer box
# inputs than ABC's fanout limit are left alone, because ABC would put a
# buffer in front of every single box pin otherwise.

import collections
import json
import sys

MIN_BOX_LOADS = 10


def main():
    source, target, top = sys.argv[1:4]
    boxes = set(sys.argv[4:])
    with open(source) as handle:
        design = json.load(handle)
    module = design["modules"][top]

    # Number the new nets above every bit in use
    next_bit = 2
    for net in module["netnames"].values():
        next_bit = max([next_bit] + [bit + 1 for bit in net["bits"] if isinstance(bit, int)])
    for cell in module["cells"].values():
        for bits in cell["connections"].values():
            next_bit = max([next_bit] + [bit + 1 for bit in bits if isinstance(bit, int)])

    # Count the box inputs on each net bit
    box_cells = [cell for cell in module["cells"].values() if cell["type"] in boxes]
    box_loads = collections.Counter()
    for cell in box_cells:
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "input":
                box_loads.update(bit for bit in bits if isinstance(bit, int))
    if box_cells and not box_loads:
        print("box_buffers: no box input found, port directions missing")
        return 1

    # Put a buffer in front of every box input of the nets with many of them
    added = 0
    nets = set()
    for cell in box_cells:
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) != "input":
                continue
            buffered = []
            for bit in bits:
                if not isinstance(bit, int) or box_loads[bit] < MIN_BOX_LOADS:
                    buffered.append(bit)
                    continue
                nets.add(bit)
                module["cells"][f"$box_buffer${added}"] = {
                    "hide_name": 1,
                    "type": "$_BUF_",
                    "parameters": {},
                    "attributes": {},
                    "port_directions": {"A": "input", "Y": "output"},
                    "connections": {"A": [bit], "Y": [next_bit]},
                }
                buffered.append(next_bit)
                next_bit += 1
                added += 1
            cell["connections"][port] = buffered

    with open(target, "w") as handle:
        json.dump(design, handle)
    print(f"box_buffers: {top}, {added} buffers on {len(nets)} nets that reach "
          f"{MIN_BOX_LOADS} or more inputs of its {len(box_cells)} box instances")
    return 0


if __name__ == "__main__":
    sys.exit(main())
