#!/usr/bin/env python3
"""Sum the Yosys statistics of a hierarchical netlist per unit."""

import json
import sys


def short_name(module):
    """Name a module by its instance path and its unit."""
    name = module.lstrip("\\")
    if "$" not in name:
        return name
    unit, instance = name.split("$", 1)
    instance = instance.split(".", 1)[1] if "." in instance else instance
    return f"{instance.rsplit('.', 1)[-1]} ({unit})"


def main():
    stat_path, top = sys.argv[1], sys.argv[2]
    with open(stat_path, encoding="utf-8") as handle:
        modules = json.load(handle)["modules"]
    names = {name.lstrip("\\"): name for name in modules}

    totals = {}

    # Add up one module with everything below it
    def total(module):
        if module in totals:
            return totals[module]
        entry = modules[module]
        cells = 0
        # Yosys gives the area with everything below the module
        area = float(entry.get("area", 0.0))
        flops = 0
        macros = 0
        for cell_type, count in entry["num_cells_by_type"].items():
            key = names.get(cell_type.lstrip("\\"))
            if key is not None:
                sub = total(key)
                cells += count * sub[0]
                flops += count * sub[2]
                macros += count * sub[3]
            else:
                cells += count
                if cell_type.startswith("DFF") or cell_type.startswith("ASYNC_DFF"):
                    flops += count
                if cell_type.startswith("fakeregfile"):
                    macros += count
        totals[module] = (cells, area, flops, macros)
        return totals[module]

    # Print the unit tree
    def show(module, depth, count):
        cells, area, flops, macros = total(module)
        label = "  " * depth + short_name(module) + (f" x{count}" if count > 1 else "")
        print(f"{label:<40} {cells:>9} {area:>12.1f} {flops:>8} {macros:>6}")
        for cell_type, number in sorted(modules[module]["num_cells_by_type"].items()):
            key = names.get(cell_type.lstrip("\\"))
            if key is not None:
                show(key, depth + 1, number)

    if top not in names:
        sys.exit(f"no module {top} in {stat_path}")
    root = names[top]
    print(f"{'unit':<40} {'cells':>9} {'area um^2':>12} {'flops':>8} {'macros':>6}")
    show(root, 0, 1)
    cells, area, flops, macros = total(root)
    print()
    print(f"total cells {cells}")
    print(f"total area {area:.1f}")
    print(f"total flops {flops}")
    print(f"total macros {macros}")


if __name__ == "__main__":
    main()
