#!/usr/bin/env python3
# Cells and flop bits per block and unit

import json
import sys


def is_flop(cell_type):
    return cell_type.startswith(("DFF", "SDF", "ASYNC_DFF"))


def is_macro(cell_type):
    return cell_type.startswith(("fakeram", "fakeregfile"))


def main():
    top, path = sys.argv[1], sys.argv[2]
    with open(path) as handle:
        modules = json.load(handle)["modules"]

    # Sum every module instance under its unit name
    units = {}
    for name, stat in modules.items():
        base = name.lstrip("\\").split("$")[0]
        types = stat.get("num_cells_by_type", {})
        cells = sum(int(entry["count"]) for kind, entry in types.items() if not is_macro(kind))
        own = sum(int(entry["local_count"]) for kind, entry in types.items() if not is_macro(kind))
        flops = sum(int(entry["count"]) for kind, entry in types.items() if is_flop(kind))
        macros = sum(int(entry["count"]) for kind, entry in types.items() if is_macro(kind))
        kinds = {}
        for kind, entry in types.items():
            if not is_macro(kind):
                family = kind.split("x")[0].split("_ASAP7")[0]
                kinds[family] = kinds.get(family, 0) + int(entry["count"])
        unit = units.setdefault(base, {"copies": 0, "cells": 0, "own": 0, "flops": 0, "macros": 0, "kinds": {}})
        unit["copies"] += 1
        unit["cells"] += cells
        unit["own"] += own
        unit["flops"] += flops
        unit["macros"] += macros
        for family, count in kinds.items():
            unit["kinds"][family] = unit["kinds"].get(family, 0) + count

    if top not in units:
        print(f"cells: {top}: block missing from the report", file=sys.stderr)
        sys.exit(1)

    # Print the block, then its units largest first
    block = units.pop(top)
    print(f"cells: block {top} cells {block['cells']} flop_bits {block['flops']} macros {block['macros']}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        leading = sorted(unit["kinds"].items(), key=lambda item: -item[1])[:3]
        mix = " ".join(f"{family}:{100 * count // max(unit['cells'], 1)}%" for family, count in leading)
        print(
            f"cells: unit {name} copies {unit['copies']} cells {unit['cells']} own {unit['own']}"
            f" flop_bits {unit['flops']} macros {unit['macros']} leading {mix}"
        )


if __name__ == "__main__":
    main()
