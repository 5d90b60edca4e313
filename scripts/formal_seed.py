#!/usr/bin/env python3
"""Seed witness from a recorded run of the formal harness"""

import argparse
import json
import sys

# Inputs of shn_formal_top in the order the testbench records them
INPUTS = [
    ("req_try_i", 1),
    ("req_agent_i", 2),
    ("req_line_i", 1),
    ("req_kind_i", 3),
    ("req_qos_i", 1),
    ("drop_try_i", 1),
    ("drop_agent_i", 1),
    ("drop_line_i", 1),
    ("store_try_i", 1),
    ("rsp_hold_i", 2),
    ("rsp_start_i", 6),
    ("dat_hold_i", 1),
    ("dat_start_i", 4),
    ("credit_hold_i", 3),
    ("ar_go_i", 1),
    ("r_go_i", 1),
    ("r_pick_i", 2),
    ("aw_go_i", 1),
    ("w_go_i", 1),
    ("b_go_i", 1),
    ("req_atomic_i", 1),
    ("atomic_op_i", 3),
    ("atomic_size_i", 1),
    ("atomic_slot_i", 4),
    ("apb_go_i", 1),
    ("apb_write_i", 1),
    ("apb_reg_i", 3),
    ("apb_value_i", 4),
    ("data_i", 512),
]


def bits(values):
    """Pack one step, the last signal first as Yosys witness files expect"""
    return "".join(format(value, f"0{width}b") for value, width in reversed(values))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("record", help="choices recorded by tb_shn_formal +record")
    parser.add_argument("witness", help="Yosys witness file to write")
    parser.add_argument("--cycles", type=int, required=True, help="edges to replay")
    args = parser.parse_args()

    # Read the recorded edges
    steps = []
    with open(args.record, encoding="ascii") as record:
        for line in record:
            fields = line.split()
            if len(fields) != len(INPUTS) + 1:
                sys.exit(f"formal_seed: bad line in {args.record}: {line.strip()}")
            if int(fields[0]) != len(steps) + 1:
                sys.exit(f"formal_seed: edge {fields[0]} out of order in {args.record}")
            steps.append([int(field, 16) for field in fields[1:]])
    if len(steps) < args.cycles:
        sys.exit(f"formal_seed: {args.record} holds {len(steps)} edges, {args.cycles} wanted")

    # Hold the reset in step 0 and replay edge n + 1 in step n. The last
    # state of the replay is then the one the testbench prints at the edge.
    signals = [("clk_i", 1), ("rst_ni", 1)] + INPUTS
    rows = [bits([(0, 1), (0, 1)] + [(0, width) for _, width in INPUTS])]
    for choices in steps[1 : args.cycles]:
        rows.append(bits([(0, 1), (1, 1)] + [(value, width) for value, (_, width) in zip(choices, INPUTS)]))

    witness = {
        "format": "Yosys Witness Trace",
        "generator": "scripts/formal_seed.py",
        "clocks": [{"path": ["\\clk_i"], "edge": "posedge", "offset": 0}],
        "signals": [
            {"path": ["\\" + name], "width": width, "offset": 0, "init_only": False}
            for name, width in signals
        ],
        "steps": [{"bits": row} for row in rows],
    }
    with open(args.witness, "w", encoding="ascii") as out:
        json.dump(witness, out, indent=1)
    print(f"formal_seed: {args.witness}: reset and edges 2 to {args.cycles} of {args.record}")


if __name__ == "__main__":
    main()
