#!/usr/bin/env python3
# Buffer trees of a synthesized netlist
#
# usage: scripts/netlist_buffers.py build/syn/results/ihp-sg13g2/<unit>/base/1_2_yosys.v [rows]
#
# Follows every sg13g2_buf_* back to the net that feeds its tree and prints the
# cell count, the buffers by tree size and sink count, and the largest trees.
import collections
import re
import sys

OUTPUT_PINS = {"X", "Y", "Q", "Q_N", "L_HI", "L_LO"}
INSTANCE = re.compile(r"^\s*(sg13g2_\w+|RM_\w+)\s+(\S+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")


def main():
    path = sys.argv[1]
    rows = int(sys.argv[2]) if len(sys.argv) > 2 else 20
    print(f"netlist_buffers: reading {path}", file=sys.stderr)
    text = open(path).read()

    # Collect drivers, sinks and buffer inputs
    cells = collections.Counter()
    drivers = {}
    sinks = collections.defaultdict(list)
    buffer_input = {}
    for match in INSTANCE.finditer(text):
        kind, name, body = match.groups()
        cells[kind] += 1
        inputs, outputs = [], []
        for pin, net in PIN.findall(body):
            if net:
                (outputs if pin in OUTPUT_PINS or pin.endswith("DOUT") else inputs).append(net)
        for net in outputs:
            drivers[net] = (kind, name)
        for net in inputs:
            sinks[net].append(kind)
        if kind.startswith("sg13g2_buf") and inputs and outputs:
            buffer_input[outputs[0]] = inputs[0]

    # Find the root of every buffer tree
    def root(net):
        for _ in range(100):
            if net not in buffer_input:
                break
            net = buffer_input[net]
        return net

    tree = collections.Counter(root(net) for net in buffer_input)
    leaves = collections.Counter()
    for net, kinds in sinks.items():
        top = root(net)
        if top in tree:
            leaves[top] += sum(1 for kind in kinds if not kind.startswith("sg13g2_buf"))

    buffers = sum(count for kind, count in cells.items() if kind.startswith("sg13g2_buf"))
    widest = max(tree, key=lambda top: leaves[top], default=None)
    print(f"cells {sum(cells.values())}, buffers {buffers} in {len(tree)} trees")
    if widest is not None:
        print(f"most sinks of one tree: {leaves[widest]} ({widest})")

    # Tally the trees by buffers and sinks
    shapes = collections.Counter((min(tree[top], 5), min(leaves[top], 10)) for top in tree)
    print("trees by buffers and sinks (5 and 10 mean at least):")
    for (count, sink_count), trees in shapes.most_common(12):
        print(f"  {count} buffers, {sink_count} sinks: {trees} trees")

    # Show the largest trees
    print(f"largest {rows} trees:")
    for top, count in tree.most_common(rows):
        kind, name = drivers.get(top, ("port", ""))
        print(f"  {count:5d} buffers {leaves[top]:5d} sinks  {top}  from {kind} {name}")


if __name__ == "__main__":
    main()
