#!/usr/bin/env python3
"""Count the generic gates of a Yosys JSON netlist by source line and by type."""

import collections
import json
import re
import sys


def main():
    with open(sys.argv[1], encoding="utf-8") as handle:
        modules = json.load(handle)["modules"]
    for name, module in modules.items():
        by_line = collections.Counter()
        by_type = collections.Counter()
        for cell in module["cells"].values():
            source = cell.get("attributes", {}).get("src", "").split("|")[0]
            match = re.match(r"(.*?):(\d+)", source)
            line = f"{match.group(1).split('/')[-1]}:{match.group(2)}" if match else "unknown"
            by_line[line] += 1
            by_type[cell["type"]] += 1
        print(f"{name}: {sum(by_line.values())} generic cells")
        print("by source line:")
        for line, count in by_line.most_common(30):
            print(f"{count:9} {line}")
        print("by type:")
        for cell_type, count in by_type.most_common():
            print(f"{count:9} {cell_type}")


if __name__ == "__main__":
    main()
