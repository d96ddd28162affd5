#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, or run the table.

draw: picks candidate lines with shuf, half in control logic, and appends
rows to the table with a fault from the fixed operator list. Existing rows
are never changed. run: applies each enabled row to a copy of the
repository and runs the test named in its row; the mutant is killed when
that test fails. A build failure is reported as such and is no kill.
"""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "tests" / "cases" / "mutants.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "bench",
           "test", "ci"]

# Fixed operator list, tried in this order on a drawn line. Each entry is a
# pattern and its replacement; the first that matches the code part of the
# line is applied once. Non-blocking assignments and part selects are never
# touched.
CONTROL_OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<=[\w)\]] )>=(?= )", ">"), (r"(?<=[\w)\]] )<(?= )", "<="),
    (r"(?<=[\w)\]] )>(?= )", ">="), (r"!(?!=)", ""),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
]
DATA_OPERATORS = [
    (r"(?<=[\w)\]] )\+(?= )", "-"), (r"(?<=[\w)\]] )-(?= )", "+"),
    (r"\^", "|"), (r"~", ""), (r"(?<![&|])&(?![&|])", "|"),
    (r"(?<![&|])\|(?![&|])", "&"), (r"<<(?!=)", ">>"), (r">>(?!=)", "<<"),
]
# Unit of each RTL file and the testbench and tests that exercise it.
UNITS = [
    ("rtl/lib/cl2_secded", "secded", "dv/unit/secded", "unit_secded."),
    ("rtl/lib/cl2_ram", "ram", "dv/unit/data_array", "unit_data_array."),
    ("rtl/lib/cl2_fifo", "fifo", "dv/unit/fifo", "unit_fifo."),
    ("rtl/lib/cl2_rst_sync", "rst_sync", "dv/unit/rst_sync", "unit_rst_sync."),
    ("rtl/bank/cl2_data_array", "data_array", "dv/unit/data_array",
     "unit_data_array."),
    ("rtl/bank/cl2_amo_alu", "amo_alu", "dv/unit/amo_alu", "unit_amo_alu."),
    ("rtl/bank/cl2_bank_rmw", "rmw", "dv/unit/rmw", "unit_rmw."),
    ("rtl/bank/cl2_scrub", "scrub", "dv/unit/scrub", "unit_scrub."),
    ("rtl/bank/", "bank", "dv/bank", "bank.random_s4"),
    ("rtl/port/cl2_req_arb", "req_arb", "dv/unit/req_arb", "unit_req_arb."),
    ("rtl/port/", "port", "dv/unit/port", "unit_port."),
    ("rtl/mem/", "axi_master", "dv/unit/axi_master", "unit_axi_master."),
    ("rtl/ctl/cl2_perf", "perf", "dv/unit/perf", "unit_perf."),
    ("rtl/ctl/cl2_maint", "maint", "dv/unit/maint", "unit_maint."),
    ("rtl/ctl/", "regs", "dv/unit/regs", "unit_regs."),
    ("rtl/io/cl2_io_decerr", "io_decerr", "dv/unit/io_decerr",
     "unit_io_decerr."),
    ("rtl/io/", "io_port", "dv/unit/io_port", "unit_io_port."),
    ("rtl/pf/", "prefetch", "dv/unit/prefetch", "unit_prefetch."),
    ("rtl/top/", "top", "dv/top", "top.random_b"),
]
CONTROL_HINT = re.compile(r"\bif\b|==|!=|&&|\|\||\?|valid|ready|state|busy")
SKIP = re.compile(r"^\s*(//|`|for\b|module\b|endmodule|input\b|output\b|"
                  r"localparam\b|parameter\b|wire\b|reg\b|integer\b|genvar\b|"
                  r"function\b|endfunction|begin\s*$|end\b|else\s*$)")


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    header = ("# Deliberate test bugs: one-line RTL faults applied to a copy "
              "of the design, never to the product.\n"
              "# Drawn by scripts/mutants.py draw; rows are only ever added.\n")
    body = "\t".join(COLUMNS) + "\n"
    for row in rows:
        body += "\t".join(row[column] for column in COLUMNS) + "\n"
    TABLE.write_text(header + body)


def mutate(text, kind):
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    code, sep, comment = text.partition("//")
    for pattern, new in operators:
        if re.search(pattern, code):
            return re.sub(pattern, new, code, count=1) + sep + comment
    return None


def candidates(files):
    pools = {"control": [], "data": []}
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or "=" not in text and "?" not in text:
                continue
            kind = "control" if CONTROL_HINT.search(text) else "data"
            if mutate(text, kind) is not None:
                pools[kind].append(f"{path.relative_to(ROOT)}:{number}")
    return pools


def shuf(items, count, seed):
    source = ROOT / "build" / "mutants" / "random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                      for block in range(4096))
    source.write_bytes(stream)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items), capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def unit_of(name):
    for prefix, unit, bench, test in UNITS:
        if name.startswith(prefix):
            return unit, bench, test
    raise SystemExit(f"{name}: no unit")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted(path for path in (ROOT / "rtl").rglob("*.v")
                   if not args.under or any(
                       str(path.relative_to(ROOT)).startswith(prefix)
                       for prefix in args.under))
    pools = candidates(files)
    half = args.count // 2
    picks = []
    for kind, count in (("control", half), ("data", args.count - half)):
        pool = [item for item in pools[kind]
                if tuple(item.split(":")) not in taken]
        picks += [(kind, item) for item in shuf(pool, count, args.seed)]
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, item in picks:
        name, number = item.split(":")
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        unit, bench, test = unit_of(name)
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "kind": kind,
            "file": name, "line": number, "old": text.strip(),
            "new": mutate(text, kind).strip(), "bench": bench,
            "test": test, "ci": "no"})
        next_id += 1
    write_table(rows)
    print(f"{len(picks)} rows added to {TABLE.relative_to(ROOT)}")


def run_one(row, jobs):
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, work / part)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved; it counts only while its text is unique
        matches = [number for number, text in enumerate(lines)
                   if text.strip() == row["old"]]
        if len(matches) != 1:
            shutil.rmtree(work, ignore_errors=True)
            return row["id"], "LINE GONE", ""
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    result = subprocess.run(
        [sys.executable, "scripts/run_tests.py", "--jobs", str(jobs),
         "--stop-on-failure", "--filter", row["test"], row["bench"]],
        cwd=work, capture_output=True, text=True)
    output = result.stdout
    if "BUILD FAILED" in output:
        return row["id"], "BUILD ERROR", output
    if " 0 passed, 0 failed" in output or "passed," not in output:
        return row["id"], "NOT RUN", output
    if result.returncode:
        # A killed mutant's copy is of no further use. The copy of a mutant
        # that survived stays for debugging, and run_tests.py has already
        # deleted its build.
        shutil.rmtree(work, ignore_errors=True)
        return row["id"], "KILLED", output
    return row["id"], "SURVIVED", output


def run(args):
    if args.ids:
        rows = [row for row in read_table() if row["id"] in args.ids]
    else:
        rows = [row for row in read_table()
                if row["ci"] in ("yes", "waived") or args.all]
    if not rows:
        print("no mutant rows enabled")
        return 1
    # Every copy shares one compiler cache, so the parts of a build that a
    # mutant leaves alone are compiled once.
    if "CCACHE_DIR" not in os.environ:
        os.environ["CCACHE_DIR"] = str(ROOT / "build" / "ccache")
        os.environ.setdefault("CCACHE_MAXSIZE", run_tests.CACHE_SIZE)
    workers = min(args.jobs, len(rows))
    jobs = max(1, args.jobs // workers)
    # largest testbenches first, so that no long build is left to the end
    order = sorted(rows, key=lambda row: -sum(
        path.stat().st_size for path in (ROOT / row["bench"]).iterdir()
        if path.is_file()))
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        done = dict(zip((row["id"] for row in order),
                        pool.map(lambda row: run_one(row, jobs), order)))
    results = [done[row["id"]] for row in rows]
    bad = 0
    for (ident, state, _), row in zip(results, rows):
        waived = row["ci"] == "waived"
        print(f"{ident} {state:11} {row['file']}:{row['line']} "
              f"[{row['old']}] -> [{row['new']}]  {row['test']}")
        if state != "KILLED" and not waived:
            bad += 1
    print(f"mutants: {len(rows) - bad} killed or waived, {bad} not killed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--under", action="append", default=[],
                             help="draw only from files under this prefix")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
