#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys

import run_tests

ROOT = run_tests.ROOT
CASES = ROOT / "dv" / "tests" / "cases"
SELECTION = CASES / "coverage_tests.txt"
EXCLUSIONS = CASES / "coverage_exclusions.tsv"
COVER_POINTS = CASES / "cover_points.tsv"
TEST_PLAN = ROOT / "doc" / "verification.rst"
UNHIT_TITLE = "Bins not hit"
THRESHOLD = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")

# CHECKERS BOUND IN COVERAGE BUILDS
BANK_COVERGROUPS = ["dv/sva/cl2_bank_cov.sv", "dv/sva/cl2_bank_mnt_cov.sv",
                    "dv/sva/cl2_bank_rmw_cov.sv", "dv/sva/cl2_scrub_cov.sv"]
TOP_COVERGROUPS = ["dv/sva/cl2_port_cov.sv", "dv/sva/cl2_io_cov.sv",
                   "dv/sva/cl2_maint_cov.sv", "dv/sva/cl2_axi_master_cov.sv",
                   "dv/sva/cl2_pf_cov.sv"]
EXTRA_CHECKERS = {
    "bank": ["dv/sva/cl2_corner_cov.sv", "dv/sva/cl2_bank_formal_chk.sv",
             *BANK_COVERGROUPS],
    "top": ["dv/sva/cl2_corner_cov.sv", "dv/sva/cl2_bank_formal_chk.sv",
            "dv/sva/cl2_axi_master_formal_chk.sv", "dv/sva/cl2_req_wait_chk.sv",
            *BANK_COVERGROUPS, *TOP_COVERGROUPS],
}


# TEST SELECTION
# Patterns match bench.test@build, and a leading minus drops a match.
def select_jobs():
    patterns = [(not line.startswith("-"), line.lstrip("-").strip())
                for line in run_tests.read_lines(SELECTION)]
    jobs = []
    for bench in run_tests.find_benches(["dv"]):
        name = run_tests.bench_name(bench)
        variants = dict(line.partition(" ")[::2]
                        for line in run_tests.read_lines(bench / "builds.txt"))
        checkers = [str(ROOT / path) for path in EXTRA_CHECKERS.get(name, [])]
        for line in run_tests.read_lines(bench / "tests.txt"):
            words = shlex.split(line)
            if words[0] == "xfail":
                continue
            label = f"{name}.{words[0]}"
            chosen = False
            for sign, pattern in patterns:
                if fnmatch.fnmatchcase(f"{label}@{words[1]}", pattern):
                    chosen = sign
            if chosen:
                extra = " ".join([variants[words[1]], *checkers])
                jobs.append((bench, words[1], extra, label, words[2:]))
    return jobs


def coverage_builds():
    return {(job[0], job[1]): job[2] for job in select_jobs()}


# BUILDS AND RUNS
# Data that make test left from a build of the same tree and options are
# taken as they are, and every other selected test is built and run here.
def data_file(job):
    return run_tests.build_dir(job[0], job[1], True) / f"{job[3]}.dat"


def data_complete(dat):
    # A run that lost its disk can leave a cut-off file, which
    # verilator_coverage would merge without complaint.
    if not dat.exists() or dat.stat().st_size == 0:
        return False
    with dat.open("rb") as handle:
        handle.seek(max(0, dat.stat().st_size - 4096))
        tail = handle.read().decode(errors="replace")
    last = tail.rstrip("\n").rsplit("\n", 1)[-1]
    return tail.endswith("\n") and bool(POINT.match(last))


def reusable(job):
    out = run_tests.build_dir(job[0], job[1], True)
    stamp = out / run_tests.STAMP
    log = out / f"{job[3]}.log"
    result = run_tests.result_file(out, job[3])
    return (stamp.exists() and log.exists() and result.exists()
            and stamp.read_text().strip() == run_tests.build_stamp(job[0], job[1], job[2], True)
            and result.read_text().strip() == "PASS"
            and run_tests.log_passed(log.read_text(errors="replace"))
            and data_complete(data_file(job)))


def run_all(jobs, workers, reuse):
    data = [data_file(job) for job in jobs if reuse and reusable(job)]
    scheduled = []
    for job in jobs:
        if data_file(job) not in data:
            data_file(job).unlink(missing_ok=True)
            plusargs = [*job[4], f"+verilator+coverage+file+{data_file(job)}"]
            scheduled.append((*job[:4], plusargs, False, True))
    print(f"coverage: data of {len(data)} tests taken from an earlier run of this tree, "
          f"{len(scheduled)} tests to run")
    failures = []
    for label, passed, _, detail, log, _ in run_tests.schedule(scheduled, workers):
        dat = log.parent / f"{label}.dat"
        if not passed:
            failures.append(f"{label}: {detail} ({log})")
        elif not data_complete(dat):
            failures.append(f"{label}: coverage data missing or cut off")
        else:
            data.append(dat)
    return data, failures


def merge(data, out):
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise SystemExit("coverage: verilator_coverage not found")
    out.unlink(missing_ok=True)
    result = subprocess.run([tool, "--write", str(out), *map(str, sorted(data))],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not out.exists():
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit("coverage: verilator_coverage --write failed")


def parse_points(path):
    points = []
    for raw in path.read_text(errors="replace").splitlines():
        match = POINT.match(raw)
        if not match:
            if raw.startswith("#") or not raw.strip():
                continue
            raise SystemExit(f"coverage: unparsed line in {path}: {raw[:80]}")
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


# LINES AND BRANCHES
def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# A row must still match the text of its first line, so that an exclusion
# cannot drift onto other code.
def read_exclusions():
    excluded = {}
    problems = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        where = f"{EXCLUSIONS.name}:{number}"
        if len(fields) != 4 or not fields[3].strip():
            problems.append(f"{where}: needs file, line, text and reason")
            continue
        name, span, text, _ = fields
        source = ROOT / name
        if not source.exists():
            problems.append(f"{where}: {name} does not exist")
            continue
        first, _, last = span.partition("-")
        span = range(int(first), int(last or first) + 1)
        source_lines = source.read_text().splitlines()
        if span.stop - 1 > len(source_lines) or text.strip() not in source_lines[span.start - 1]:
            problems.append(f"{where}: {name}:{span.start} no longer reads '{text.strip()}'")
            continue
        excluded.setdefault(name, set()).update(span)
    return excluded, problems


def summarize(points, excluded):
    # Points of one module are numbered in source order, so the ordinal of a
    # point among those of its file, line and kind matches it across
    # parameterizations and instances.
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    ordinal = collections.Counter()
    users = collections.defaultdict(int)
    for point in points:
        name = point.get("f", "")
        if point.get("t") == "user":
            users[point.get("o", "")] += point["count"]
            continue
        if point.get("t") == "covergroup" or not name.startswith("rtl/"):
            continue
        skip = excluded.get(name, set())
        if point.get("t") == "branch":
            key = (point["page"], point["h"], name, point["l"], point["o"])
            ordinal[key] += 1
            if int(point["l"]) not in skip:
                branches[name][(int(point["l"]), point["o"], ordinal[key])] += point["count"]
        for number in line_set(point.get("S", "")) - skip:
            lines[name][number] += point["count"]
    return lines, branches, users


def spans(numbers):
    runs = []
    for number in numbers:
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in runs)


# COVERGROUPS
# Verilator 5.052 ignores binsof, so the ignore_bins and illegal_bins of a
# cross are read from the covergroup source. Each must be a conjunction of
# binsof(coverpoint.bin) terms.
COVERGROUP = re.compile(r"covergroup\s+(\w+)(.*?)endgroup", re.S)
CROSS = re.compile(r"(\w+)\s*:\s*cross\s+([\w\s,]+?)\s*(?:\{([^{}]*)\}|;)", re.S)
CROSS_RULE = re.compile(r"(ignore_bins|illegal_bins)\s+(\w+)\s*=\s*([^;]+);")
BINSOF = re.compile(r"^binsof\s*\(\s*(\w+)\.(\w+)\s*\)$")


def read_cross_rules(paths):
    groups = set()
    rules = {}
    for name in paths:
        text = re.sub(r"//[^\n]*", "", (ROOT / name).read_text())
        for group, body in COVERGROUP.findall(text):
            groups.add(group)
            for cross, points, rule_text in CROSS.findall(body):
                order = [point.strip() for point in points.split(",")]
                for kind, label, expr in CROSS_RULE.findall(rule_text or ""):
                    terms = {}
                    for term in expr.split("&&"):
                        match = BINSOF.match(term.strip())
                        if not match or match.group(1) not in order:
                            raise SystemExit(f"coverage: {name}: {group}.{cross}.{label}: "
                                             f"cannot read '{term.strip()}'")
                        terms[order.index(match.group(1))] = match.group(2)
                    rules.setdefault((group, cross), []).append((kind, terms))
    return groups, rules


# The list-table under UNHIT_TITLE in the test plan, a bin pattern and its
# reason on each row
def read_unhit_list():
    lines = TEST_PLAN.read_text().splitlines()
    if UNHIT_TITLE not in lines:
        raise SystemExit(f"coverage: {TEST_PLAN.name} has no section '{UNHIT_TITLE}'")
    rows = []
    name = None
    for raw in lines[lines.index(UNHIT_TITLE) + 2:]:
        if re.match(r"^[=~^\-]{4,}$", raw):
            break
        match = re.match(r"^\s*\* - ``([^`]+)``\s*$", raw)
        if match:
            name = match.group(1)
        elif name and re.match(r"^\s+- (.+)$", raw):
            rows.append(name)
            name = None
    return rows


def check_covergroups(points, sources):
    groups, rules = read_cross_rules(sources)
    unhit_rows = read_unhit_list()
    bins = {}
    for point in points:
        if point.get("t") == "covergroup":
            entry = bins.setdefault(point["h"], [0, point.get("bin_type", ""),
                                                 point.get("cross") == "1",
                                                 point.get("Cb", "").split(",")])
            entry[0] += point["count"]
    problems = [f"covergroup {group} has no data"
                for group in sorted(groups - {key.split(".")[0] for key in bins})]
    counts = collections.Counter()
    used_rows = set()
    for key, (count, kind, is_cross, parts) in sorted(bins.items()):
        group, item, _ = key.split(".", 2)
        for rule_kind, terms in rules.get((group, item), []) if is_cross else []:
            if all(index < len(parts) and (parts[index] == want or parts[index].startswith(want + "["))
                   for index, want in terms.items()):
                kind = "ignore" if rule_kind == "ignore_bins" else "illegal"
                break
        if kind == "ignore":
            counts["ignored"] += 1
            continue
        if kind == "illegal":
            counts["illegal"] += 1
            if count:
                problems.append(f"illegal bin {key} hit {count} times")
            continue
        counts["bins"] += 1
        row = next((index for index, pattern in enumerate(unhit_rows)
                    if fnmatch.fnmatchcase(key, pattern)), None)
        used_rows.add(row)
        if count:
            counts["hit"] += 1
            if row is not None:
                print(f"coverage: bin listed under '{UNHIT_TITLE}' is hit: {key}")
        elif row is not None:
            counts["listed"] += 1
        else:
            problems.append(f"bin not hit and not listed: {key}")
    problems += [f"'{pattern}' in {UNHIT_TITLE} matches no bin"
                 for index, pattern in enumerate(unhit_rows) if index not in used_rows]
    print(f"coverage: covergroups {counts['hit']} of {counts['bins']} bins hit, "
          f"{counts['listed']} listed as not hit, {counts['ignored']} ignore and "
          f"{counts['illegal']} illegal bins")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="",
                        help="only selected tests whose label contains one of these, comma separated")
    parser.add_argument("--rerun", action="store_true",
                        help="build and run every selected test, even with data from make test")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and check the data that the selected tests left in the last run")
    args = parser.parse_args()
    out_dir = ROOT / os.environ.get("CL2_BUILD", "build/sim") / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"

    jobs = select_jobs()
    if args.filter:
        jobs = [job for job in jobs if any(part in job[3] for part in args.filter.split(","))]
    if not jobs:
        raise SystemExit("coverage: no tests selected")
    print(f"coverage: {len(jobs)} tests in {len({job[:2] for job in jobs})} builds")

    if args.report_only:
        data = [data_file(job) for job in jobs]
        failures = [f"{path}: no complete data from the last run"
                    for path in data if not data_complete(path)]
    else:
        data, failures = run_all(jobs, args.jobs, not args.rerun)
    for failure in sorted(failures):
        print(f"FAIL   {failure}")
    if failures:
        print(f"coverage: {len(failures)} of {len(jobs)} tests gave no data")
        return 1
    merge(data, merged)
    excluded, problems = read_exclusions()
    points = parse_points(merged)
    lines, branches, users = summarize(points, excluded)

    # LINES AND BRANCHES
    # Verilator places no point on a continuous assignment without a
    # conditional operator, so only a file with procedural code or a
    # conditional outside its parameters must have points.
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        name = str(path.relative_to(ROOT))
        code = re.sub(r"//.*", "", path.read_text())
        code = re.sub(r"\b(localparam|parameter)\b[^;]*;", "", code)
        if name not in lines and ("always" in code or "?" in code):
            problems.append(f"no points from {name}")
    report = []
    for name in sorted(set(lines) | set(branches)):
        missed = sorted(number for number, count in lines[name].items() if not count)
        if missed:
            report.append(f"{name} lines {spans(missed)}")
        missed = sorted((number, kind) for (number, kind, _), count in branches[name].items()
                        if not count)
        if missed:
            report.append(f"{name} branches " + ", ".join(f"{n} {kind}" for n, kind in missed))
    (out_dir / "uncovered.txt").write_text("".join(f"{line}\n" for line in report))
    totals = []
    for table in (lines, branches):
        counts = [count for points in table.values() for count in points.values()]
        hit = sum(1 for count in counts if count)
        totals.append(100.0 * hit / len(counts) if counts else 100.0)
        print(f"coverage: {hit} of {len(counts)} {'lines' if table is lines else 'branches'} "
              f"({totals[-1]:.1f}%)")
    print(f"coverage: {sum(len(span) for span in excluded.values())} lines excluded, "
          f"uncovered lines and branches in {out_dir / 'uncovered.txt'}")
    if min(totals) < THRESHOLD:
        problems.append(f"below {THRESHOLD:.0f}%")

    # COVER POINTS
    for raw in run_tests.read_lines(COVER_POINTS):
        name = raw.split("\t")[0].strip()
        print(f"coverage: cover point {name:28} {users.get(name, 0):>8}")
        if not users.get(name):
            problems.append(f"cover point never hit: {name}")

    sources = sorted({name for names in EXTRA_CHECKERS.values() for name in names
                      if name.endswith("_cov.sv")})
    problems += check_covergroups(points, sources)
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
