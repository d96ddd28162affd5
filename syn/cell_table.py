#!/usr/bin/env python3
"""Per-module cell, flop and macro counts from a Yosys synth_stat.txt."""

import re
import sys
from collections import OrderedDict

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHLx|DLLx)")
MACRO = re.compile(r"^fake(ram|regfile)")


def parse(path):
    modules = OrderedDict()
    name = None
    for line in open(path):
        header = re.match(r"^=== (.+) ===", line)
        if header:
            if header.group(1) == "design hierarchy":
                break
            name = header.group(1)
            modules[name] = {"cells": 0, "flops": 0, "macros": 0}
            continue
        if name is None:
            continue
        total = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
        if total:
            modules[name]["cells"] = int(total.group(1))
            continue
        cell = re.match(r"^\s+(\d+)\s+\S+\s+(\S+)$", line)
        if cell:
            count, kind = int(cell.group(1)), cell.group(2)
            if FLOP.match(kind):
                modules[name]["flops"] += count
            elif MACRO.match(kind):
                modules[name]["macros"] += count
    return modules


def main():
    modules = parse(sys.argv[1])
    rows = OrderedDict()
    for name, counts in modules.items():
        module, _, instance = name.partition("$")
        row = rows.setdefault(module, {"instances": 0, "cells": 0, "flops": 0, "macros": 0})
        row["instances"] += 1
        for key in ("cells", "flops", "macros"):
            row[key] += counts[key]
    print("| module | instances | cells | flops | macros |")
    print("| --- | ---: | ---: | ---: | ---: |")
    total = {"cells": 0, "flops": 0, "macros": 0}
    for module, row in sorted(rows.items(), key=lambda item: -item[1]["cells"]):
        print(f"| `{module}` | {row['instances']} | {row['cells']:,} | {row['flops']:,} | "
              f"{row['macros']} |")
        for key in total:
            total[key] += row[key]
    print(f"| total | | {total['cells']:,} | {total['flops']:,} | {total['macros']} |")


if __name__ == "__main__":
    main()
