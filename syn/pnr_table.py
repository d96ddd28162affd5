#!/usr/bin/env python3

import math
import os
import sys

CORNERS = ("WC", "BC")


def read_result(path):
    result = {}
    if not os.path.exists(path):
        return result
    for line in open(path):
        key, _, value = line.rstrip("\n").partition(" ")
        result[key] = value
    return result


def number(text):
    try:
        return float(text)
    except (TypeError, ValueError):
        return math.nan


def failures(result, rtl, started):
    if not result:
        return ["stopped before sign-off" if started else "not run"]
    reasons = []
    if "error" in result:
        reasons.append(result["error"])
    if result.get("rtl") != rtl or rtl.endswith("+"):
        reasons.append(f"run on RTL {result.get('rtl')}, not {rtl}")
    if "error" in result:
        return reasons
    for corner in CORNERS:
        for check in ("setup", "hold"):
            text = result.get(f"{check}_{corner}", "")
            if text.startswith("-") or not number(text) >= 0:
                reasons.append(f"{check} {corner} {result.get(f'{check}_{corner}', 'missing')}")
    if number(result.get("drc")) != 0:
        reasons.append(f"DRC {result.get('drc', 'missing')}")
    if number(result.get("unrouted_nets")) != 0:
        reasons.append(f"unrouted nets {result.get('unrouted_nets', 'missing')}")
    if result.get("constraints_ok") != "1":
        reasons.append("constraints incomplete")
    return reasons


def main():
    rtl, root, entries = sys.argv[1], sys.argv[2], sys.argv[3:]
    columns = ["unit", "parameters", "cells"]
    columns += [f"{check} {corner}/ps" for corner in CORNERS for check in ("setup", "hold")]
    columns += ["DRC", "unrouted", "result"]
    print("| " + " | ".join(columns) + " |")
    print("| --- | --- |" + " ---: |" * (len(columns) - 3) + " --- |")
    passed = True
    for entry in entries:
        unit, _, params = entry.partition(" ")
        path = os.path.join(root, unit, "signoff.txt")
        result = read_result(path)
        reasons = failures(result, rtl, os.path.exists(path + ".new"))
        passed = passed and not reasons
        cells = [f"`{unit}`", params, result.get("cells", "")]
        cells += [result.get(f"{check}_{corner}", "") for corner in CORNERS
                  for check in ("setup", "hold")]
        cells += [result.get("drc", ""), result.get("unrouted_nets", "")]
        cells.append("pass" if not reasons else "FAIL: " + ", ".join(reasons))
        print("| " + " | ".join(cells) + " |")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
