#!/usr/bin/env python3
"""Build and run the Verilator testbenches listed under dv/."""

import argparse
import hashlib
import concurrent.futures
import os
import pathlib
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIM_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
# The generated model is compiled without optimization. That builds about
# three times faster, and the slower simulation still adds only seconds.
MAKE_FLAGS = ["OPT_FAST=-O0"]


def read_lines(path):
    lines = []
    if not path.exists():
        return lines
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            lines.append(text)
    return lines


# A row is NAME BUILD PLUSARGS. A known failure is written
# xfail "TEXT" NAME BUILD PLUSARGS, and it is expected only when the run
# fails with TEXT in its TEST FAILED line.
def parse_test(line):
    words = shlex.split(line)
    expected = ""
    if words[0] == "xfail":
        if len(words) < 4 or not words[1].strip():
            raise SystemExit(f"xfail row without its expected failure: {line}")
        expected, words = words[1], words[2:]
    if len(words) < 2:
        raise SystemExit(f"test row without a build: {line}")
    return words[0], words[1], words[2:], expected


def outcome(passed, expected, detail):
    if not expected:
        return "PASS" if passed else "FAIL"
    if passed:
        return "XPASS"
    if "TEST FAILED" in detail and expected in detail:
        return "XFAIL"
    return "FAIL"


def unexpected(passed, expected, detail):
    return outcome(passed, expected, detail) not in ("PASS", "XFAIL")


def find_benches(paths):
    benches = []
    for path in paths:
        path = (ROOT / path).resolve()
        for tests in sorted(path.rglob("tests.txt")):
            benches.append(tests.parent)
    return benches


def top_module(bench):
    words = shlex.split(" ".join(read_lines(bench / "sim.f")))
    for index, word in enumerate(words):
        if word == "--top-module":
            return words[index + 1]
    raise SystemExit(f"{bench}/sim.f names no --top-module")


def bench_name(bench):
    return str(bench.relative_to(ROOT / "dv")).replace("/", "_")


def build_cost(bench):
    return sum(path.stat().st_size for path in bench.iterdir()
               if path.is_file())


def compiler_cache():
    if not shutil.which("ccache"):
        return []
    # A cache kept under build/ is capped well below ccache's default of
    # 5 GiB, because it counts against the disk of a CI run.
    if "CCACHE_DIR" not in os.environ:
        os.environ["CCACHE_DIR"] = str(ROOT / "build" / "ccache")
        os.environ.setdefault("CCACHE_MAXSIZE", CACHE_SIZE)
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    # every translation unit of a build includes the build's own PCH
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros")
    return ["OBJCACHE=ccache"]


def build_dir(bench, variant, coverage):
    root = ROOT / os.environ.get("CL2_BUILD", "build/sim")
    if coverage:
        root = root / "coverage"
    return root / bench_name(bench) / variant


COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
STAMP = "build.stamp"
CACHE_SIZE = "2G"


# BUILD STAMP
# The stamp names the sources and options a build was made from, so that
# coverage.py can tell whether data left by an earlier run still belong to
# the tree.
_tree_hash = None
_tree_lock = threading.Lock()


def tree_hash():
    global _tree_hash
    with _tree_lock:
        if _tree_hash is None:
            _tree_hash = hash_tree()
    return _tree_hash


def hash_tree():
    digest = hashlib.sha256()
    version = subprocess.run(["verilator", "--version"], capture_output=True,
                             text=True).stdout
    digest.update(version.encode())
    for part in ("rtl", "dv"):
        for path in sorted((ROOT / part).rglob("*")):
            if path.is_file():
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0")
                digest.update(path.read_bytes())
    return digest.hexdigest()


def build_stamp(bench, variant, extra, coverage):
    options = [*SIM_FLAGS, *MAKE_FLAGS, str(bench.relative_to(ROOT)), variant,
               *shlex.split(extra), *(COVERAGE_FLAGS if coverage else [])]
    return tree_hash() + " " + " ".join(options).replace(str(ROOT) + "/", "")


def build(bench, variant, extra, coverage, threads):
    out = build_dir(bench, variant, coverage)
    out.mkdir(parents=True, exist_ok=True)
    # runs of an earlier build no longer describe this one
    for path in out.iterdir():
        if path.is_file() and path.name.endswith(KEPT_SUFFIXES):
            path.unlink()
    stamp = build_stamp(bench, variant, extra, coverage)
    top = top_module(bench)
    cmd = ["verilator", *SIM_FLAGS, "-j", str(threads), "-Mdir", str(out),
           "-o", f"V{top}", "-f", str(bench / "sim.f"), *shlex.split(extra)]
    for flag in MAKE_FLAGS + compiler_cache():
        cmd += ["-MAKEFLAGS", flag]
    if coverage:
        cmd += COVERAGE_FLAGS
    log = out / "build.log"
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT)
    if result.returncode == 0:
        (out / STAMP).write_text(stamp + "\n")
    return result.returncode == 0, out / f"V{top}", log


# PRUNING
# A top-level build takes about 350 MB, so once the last run of a build is
# done its generated sources, objects and binary are deleted. Logs and
# coverage data stay. CL2_KEEP_BUILDS=1 keeps everything for debugging.
KEPT_SUFFIXES = (".log", ".dat", ".stamp", ".result")


def prune(out):
    if os.environ.get("CL2_KEEP_BUILDS", "") not in ("", "0"):
        return
    if not out.is_dir():
        return
    for path in out.iterdir():
        if (path.name.endswith(KEPT_SUFFIXES) and
                not path.name.endswith("__verFiles.dat")):
            continue
        if path.is_dir() and not path.is_symlink():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


def log_passed(text):
    lines = text.strip().splitlines()
    return bool(lines) and "TEST PASSED" in lines[-1]


# A run leaves LABEL.result with PASS or FAIL, so that a later script can
# tell a passing run from one that crashed after its last log line.
def result_file(out, label):
    return out / f"{label}.result"


def run(binary, name, plusargs, log):
    result_file(log.parent, name).unlink(missing_ok=True)
    cmd = [str(binary), *plusargs]
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        cmd.append("+verilator+seed+1")
    cmd += ["+verilator+rand+reset+2", "+verilator+quiet"]
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT)
    raw = log.read_text(errors="replace")
    text = raw.strip().splitlines()
    last = text[-1] if text else ""
    passed = result.returncode == 0 and log_passed(raw)
    result_file(log.parent, name).write_text("PASS\n" if passed else "FAIL\n")
    detail = next((line for line in text if "TEST FAILED" in line), last)
    return passed, detail


def timed(function, *args):
    start = time.time()
    return (*function(*args), time.time() - start)


# SCHEDULE
# Builds and runs share the slots. A test starts as soon as its build is
# done, ahead of any build not yet started. A build gets one slot while
# others wait behind it, and shares out the free slots once it is among the
# last. Each job is (bench, variant, extra, label, plusargs, expected,
# coverage), and each result (label, passed, expected, detail, log,
# seconds), where expected is the text of a known failure or empty. With
# stop set, nothing new starts after the first unexpected result, and the
# runs that are under way finish.
def schedule(jobs, slots, build_times=None, stop=False):
    wanted = sorted({(job[0], job[1], job[2], job[6]) for job in jobs},
                    key=lambda key: (-build_cost(key[0]), key))
    tests_of = {}
    for job in jobs:
        tests_of.setdefault((job[0], job[1]), []).append(job)

    builds = {}
    left = {key: len(tests) for key, tests in tests_of.items()}
    results = []
    ready = []
    running = {}
    free = slots
    with concurrent.futures.ThreadPoolExecutor(slots) as pool:
        while wanted or ready or running:
            if stop and any(unexpected(*result[1:4]) for result in results):
                wanted, ready = [], []
                if not running:
                    break
            while ready and free > 0:
                bench, variant, _, label, plusargs, expected, _ = ready.pop(0)
                binary = builds[(bench, variant)][1]
                log = binary.parent / f"{label}.log"
                future = pool.submit(timed, run, binary, label, plusargs, log)
                running[future] = ("run", label, expected, log, 1,
                                   (bench, variant))
                free -= 1
            while wanted and free > 0 and not ready:
                key = wanted.pop(0)
                threads = max(1, free // (len(wanted) + 1))
                future = pool.submit(timed, build, *key, threads)
                running[future] = ("build", key, None, None, threads, None)
                free -= threads

            done, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, what, expected, log, taken, build_key = \
                    running.pop(future)
                free += taken
                if kind == "run":
                    passed, detail, seconds = future.result()
                    results.append((what, passed, expected, detail, log,
                                    seconds))
                    left[build_key] -= 1
                    if not left[build_key]:
                        prune(log.parent)
                    continue
                ok, binary, build_log, seconds = future.result()
                builds[what[:2]] = (ok, binary, build_log)
                if build_times is not None:
                    build_times[f"{bench_name(what[0])}/{what[1]}"] = seconds
                if ok:
                    ready += tests_of[what[:2]]
                    continue
                print(f"BUILD FAILED {bench_name(what[0])}/{what[1]}: "
                      f"{build_log.relative_to(ROOT)}")
                prune(build_log.parent)
                for job in tests_of[what[:2]]:
                    results.append((job[3], False, job[5], "build failed",
                                    build_log, 0.0))
    for key, count in left.items():
        if count and key in builds:
            prune(builds[key][1].parent)
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("paths", nargs="*", default=["dv"])
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--stop-on-failure", action="store_true",
                        help="start nothing new after the first unexpected failure")
    parser.add_argument("--coverage", action="store_true",
                        help="build the variants of the coverage selection with "
                        "coverage and keep their data for coverage.py")
    args = parser.parse_args()

    covered = {}
    if args.coverage:
        import coverage
        covered = coverage.coverage_builds()
        tree_hash()

    jobs = []
    for bench in find_benches(args.paths):
        variants = {}
        for line in read_lines(bench / "builds.txt"):
            name, _, extra = line.partition(" ")
            variants[name] = extra
        for line in read_lines(bench / "tests.txt"):
            name, variant, plusargs, expected = parse_test(line)
            label = f"{bench_name(bench)}.{name}"
            if args.filter and args.filter not in label:
                continue
            if variant not in variants:
                raise SystemExit(f"{label}: unknown build variant {variant}")
            if (bench, variant) in covered:
                dat = build_dir(bench, variant, True) / f"{label}.dat"
                dat.unlink(missing_ok=True)
                jobs.append((bench, variant, covered[(bench, variant)], label,
                             [*plusargs, f"+verilator+coverage+file+{dat}"],
                             expected, True))
            else:
                jobs.append((bench, variant, variants[variant], label, plusargs,
                             expected, False))

    results = [result[:5] for result in schedule(jobs, args.jobs,
                                                 stop=args.stop_on_failure)]

    passed = failed = known = 0
    for label, ok, expected, detail, log in sorted(results):
        state = outcome(ok, expected, detail)
        if state == "PASS":
            passed += 1
        elif state == "XFAIL":
            known += 1
        else:
            failed += 1
        line = f"{state:6} {label}"
        if not ok:
            line += f"  {detail} ({log.relative_to(ROOT)})"
        if state in ("FAIL", "XPASS") and expected:
            line += f"  expected to fail with \"{expected}\""
        print(line)
    if len(results) < len(jobs):
        print(f"stopped after a failure, {len(jobs) - len(results)} tests not run")
    print(f"known failures: {known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
