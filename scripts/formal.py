#!/usr/bin/env python3
"""Run the SymbiYosys checks listed in dv/formal/checks.tsv."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "dv" / "formal"
TABLE = FORMAL / "checks.tsv"
COLUMNS = ["name", "sby", "task", "kind", "ci", "timeout", "what"]
# A prove must close, a bmc must pass to its depth, and a cover must reach
# every cover statement within its depth. A reach check is a bmc whose only
# assertions are negated targets, so its counterexample is the witness.
EXPECTED = {"prove": "PASS", "bmc": "PASS", "cover": "PASS", "reach": "FAIL"}


def read_table():
    checks = []
    for number, raw in enumerate(TABLE.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE.name}:{number}: expected {len(COLUMNS)} columns")
        check = dict(zip(COLUMNS, fields))
        if check["kind"] not in EXPECTED:
            raise SystemExit(f"{TABLE.name}:{number}: unknown kind {check['kind']}")
        checks.append(check)
    return checks


def depth_of(sby_file, task):
    result = subprocess.run(["sby", "--dumpcfg", sby_file.name, task], cwd=FORMAL,
                            capture_output=True, text=True)
    depths = re.findall(r"^\s*depth\s+(\d+)\s*$", result.stdout, re.M)
    return int(depths[-1]) if depths else None


def run_check(check, out_root):
    sby_file = FORMAL / check["sby"]
    task = check["task"]
    work = out_root / f"{sby_file.stem}_{task}"
    cmd = ["sby", "-f", "-d", str(work), sby_file.name, task]
    start = time.time()
    # sby runs in its own process group, so that a time-out also stops the
    # solvers it started.
    process = subprocess.Popen(cmd, cwd=FORMAL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=int(check["timeout"]))
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        timed_out = True
    seconds = time.time() - start
    work.mkdir(parents=True, exist_ok=True)
    (work / "run.log").write_text(output)

    status = "TIMEOUT" if timed_out else "ERROR"
    done = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    if done and not timed_out:
        status = done[-1]
    step = None
    if check["kind"] == "prove" and "successful proof by k-induction" in output:
        steps = re.findall(r"Trying induction in step (\d+)", output)
        step = f"induction depth {max(map(int, steps))}" if steps else "induction"
    elif check["kind"] == "prove" and status == "PASS":
        step = "proved (PDR)"
    elif check["kind"] == "bmc":
        step = f"bounded, depth {depth_of(sby_file, task)}"
    elif check["kind"] == "cover":
        reached = re.findall(r"Reached cover statement .*?in step (\d+)", output)
        step = f"reached by step {max(map(int, reached))}" if reached else "not reached"
    elif check["kind"] == "reach":
        frames = re.findall(r"asserted in frame (\d+)", output)
        steps = re.findall(r"[Aa]ssert(?:ion)? failed .*?step (\d+)", output)
        found = frames or steps
        step = f"reached in step {found[-1]}" if found else "not reached"
    passed = status == EXPECTED[check["kind"]] and step != "not reached"
    return check, status, step, seconds, passed, work


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="")
    parser.add_argument("--all", action="store_true",
                        help="also run the checks left out of CI for their run time")
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc"):
        if not shutil.which(tool):
            print(f"formal: {tool} not found")
            return 1
    checks = [check for check in read_table() if args.filter in check["name"]
              and (args.all or check["ci"] == "yes")]
    if not checks:
        print("formal: no checks selected")
        return 1
    out_root = ROOT / os.environ.get("CL2_BUILD", "build/sim") / "formal"
    out_root.mkdir(parents=True, exist_ok=True)

    start = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_check, check, out_root) for check in checks]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    failed = 0
    order = {check["name"]: index for index, check in enumerate(checks)}
    for check, status, step, seconds, passed, work in sorted(
            results, key=lambda item: order[item[0]["name"]]):
        state = "PASS" if passed else "FAIL"
        failed += not passed
        print(f"{state:5} {check['name']:24} {check['kind']:8} {status:8} "
              f"{step or '-':24} {seconds:7.1f} s  {check['what']}")
        if not passed:
            print(f"      see {work.relative_to(ROOT)}/run.log")
    print(f"formal: {len(results) - failed} of {len(results)} checks as expected, "
          f"{time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
