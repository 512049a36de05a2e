#!/usr/bin/env python3
# =============================================================================
# stat.py
# Per-submodule bit counts from Yosys stat output
# =============================================================================
"""Usage: syn/stat.py STAT.json TOP [DEPTH]

Prints, for TOP and each submodule instance down to DEPTH levels, the flop
bits, 2:1 multiplexer bits, adder bits, shifter bits, other logic bits,
comparators and word-level cells of its own logic and of everything below
it. Each row counts its instances.
"""
import json
import sys
from collections import defaultdict

FLOPS = ("$dff", "$adff", "$sdff", "$aldff", "$dffe", "$adffe", "$sdffe", "$sdffce",
         "$dffsr", "$dffsre", "$aldffe")
ARITH = ("$add", "$sub", "$alu", "$neg", "$mul")
SHIFT = ("$shift", "$shiftx", "$shl", "$shr", "$sshl", "$sshr", "$bmux", "$demux")
COMPARE = ("$eq", "$ne", "$lt", "$le", "$gt", "$ge", "$eqx", "$nex", "$logic_not",
           "$reduce_or", "$reduce_and", "$reduce_bool", "$reduce_xor", "$reduce_xnor")
COLUMNS = ("flops", "mux", "arith", "shift", "logic", "compare", "cells")


def split_type(name):
    """'$mux_24' gives ('$mux', [24]); widths follow the first numeric field"""
    parts = name.split("_")
    index = 1
    while index < len(parts) and not parts[index].isdigit():
        index += 1
    return "_".join(parts[:index]), [int(part) for part in parts[index:] if part.isdigit()]


def own_counts(types):
    counts = defaultdict(int)
    children = defaultdict(int)
    for name, number in types.items():
        if not name.startswith("$"):
            children[name.lstrip("\\")] += number
            continue
        base, widths = split_type(name)
        width = widths[-1] if widths else 1
        if base in FLOPS:
            counts["flops"] += number * width
        elif base == "$mux":
            counts["mux"] += number * width
        elif base == "$pmux":
            cases = widths[1] if len(widths) > 1 else 1
            counts["mux"] += number * widths[0] * cases
        elif base in ARITH:
            counts["arith"] += number * width
        elif base in SHIFT:
            counts["shift"] += number * (widths[0] if widths else 1)
        elif base in COMPARE:
            counts["compare"] += number
        else:
            counts["logic"] += number * width
        counts["cells"] += number
    return counts, children


def main():
    path, top = sys.argv[1], sys.argv[2]
    depth_limit = int(sys.argv[3]) if len(sys.argv) > 3 else 2
    modules = json.load(open(path))["modules"]
    own = {}
    children = {}
    for name, info in modules.items():
        own[name.lstrip("\\")], children[name.lstrip("\\")] = own_counts(info["num_cells_by_type"])

    totals = {}

    def total(name):
        if name not in totals:
            counts = defaultdict(int, own.get(name, {}))
            for child, number in children.get(name, {}).items():
                for key, value in total(child).items():
                    counts[key] += number * value
            totals[name] = counts
        return totals[name]

    form = "%-48s %4s" + " %9s" * len(COLUMNS)
    print(form % (("module", "n") + COLUMNS))

    def row(label, number, counts):
        print(form % ((label[:48], number) + tuple(counts.get(key, 0) for key in COLUMNS)))

    def bits(counts):
        return sum(counts.get(key, 0) for key in COLUMNS[:5])

    def walk(name, depth):
        if depth > depth_limit:
            return
        indent = "  " * depth
        row(indent + "(own logic)", "", own.get(name, {}))

        # The slang frontend names a module after its instance path, so equal
        # instances of one module are gathered into one row here
        groups = {}
        for child, number in children.get(name, {}).items():
            label = child.split("$")[0] + " " + child.split(".")[-1].split("[")[0]
            key = (label, tuple(total(child).get(column, 0) for column in COLUMNS))
            if key not in groups:
                groups[key] = [child, 0]
            groups[key][1] += number
        ranked = sorted(groups.items(), key=lambda item: -item[1][1] * bits(total(item[1][0])))
        for (label, _), (child, number) in ranked:
            counts = {key: number * value for key, value in total(child).items()}
            row(indent + label, number, counts)
            walk(child, depth + 1)

    row(top, 1, total(top))
    walk(top, 1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
