#!/usr/bin/env python3
"""Per-module cell, flop and macro counts from Yosys synth_stat.txt reports.

Each argument is a report, optionally followed by ":N" when its netlist is
instantiated N times, as the bank and core adapter netlists are in the full
design.
"""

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
            if kind.startswith("cl2_"):
                # a unit black box, counted from its own report
                modules[name]["cells"] -= count
            elif FLOP.match(kind):
                modules[name]["flops"] += count
            elif MACRO.match(kind):
                modules[name]["macros"] += count
    return modules


PORT_MODULES = ("cl2_top", "cl2_core_adapter", "cl2_req_pool", "cl2_rsp_queue", "cl2_snp_queue",
                "cl2_srsp_fifo", "cl2_credit_return", "cl2_xbar", "cl2_req_arb", "cl2_axi_master",
                "cl2_regs", "cl2_io_decerr", "cl2_rst_sync", "cl2_io_port", "cl2_prefetch")


def main():
    rows = OrderedDict()
    for argument in sys.argv[1:]:
        path, _, times = argument.partition(":")
        times = int(times) if times else 1
        for name, counts in parse(path).items():
            module = name.partition("$")[0]
            row = rows.setdefault(module, {"instances": 0, "cells": 0, "flops": 0, "macros": 0})
            row["instances"] += times
            for key in ("cells", "flops", "macros"):
                row[key] += counts[key] * times
    print("| part | module | instances | cells | flops | macros |")
    print("| --- | --- | ---: | ---: | ---: | ---: |")
    for part in ("bank", "port"):
        total = {"cells": 0, "flops": 0, "macros": 0}
        members = [(module, row) for module, row in rows.items()
                   if (module in PORT_MODULES) == (part == "port")]
        for module, row in sorted(members, key=lambda item: -item[1]["cells"]):
            print(f"| {part} | `{module}` | {row['instances']} | {row['cells']:,} | "
                  f"{row['flops']:,} | {row['macros']} |")
            for key in total:
                total[key] += row[key]
        print(f"| {part} | total | | {total['cells']:,} | {total['flops']:,} | "
              f"{total['macros']} |")


if __name__ == "__main__":
    main()
