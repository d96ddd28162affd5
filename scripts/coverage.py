#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over a chosen test set."""

import argparse
import collections
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

import run_tests

ROOT = run_tests.ROOT
CASES = ROOT / "dv" / "tests" / "cases"
SELECTION = CASES / "coverage_tests.txt"
EXCLUSIONS = CASES / "coverage_exclusions.tsv"
COVER_POINTS = CASES / "cover_points.tsv"
TEST_PLAN = ROOT / "doc" / "verification.rst"
UNHIT_TITLE = "Bins not hit"
THRESHOLD = 90.0

# Checkers bound only in coverage builds, per bench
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
            *BANK_COVERGROUPS,
            *TOP_COVERGROUPS],
}


# TEST SELECTION
def select_jobs(patterns):
    jobs = []
    for bench in run_tests.find_benches(["dv"]):
        name = run_tests.bench_name(bench)
        variants = {}
        for line in run_tests.read_lines(bench / "builds.txt"):
            variant, _, extra = line.partition(" ")
            variants[variant] = extra
        for line in run_tests.read_lines(bench / "tests.txt"):
            words = shlex.split(line)
            if words[0] == "xfail":
                continue
            label = f"{name}.{words[0]}"
            chosen = False
            for sign, pattern in patterns:
                if fnmatch.fnmatchcase(f"{label}@{words[1]}", pattern):
                    chosen = sign
            if not chosen:
                continue
            extra = variants[words[1]]
            checkers = [str(ROOT / path) for path in EXTRA_CHECKERS.get(name, [])]
            extra = " ".join([extra, *checkers])
            jobs.append((bench, words[1], extra, label, words[2:]))
    return jobs


def read_selection(path):
    patterns = []
    for line in run_tests.read_lines(path):
        if line.startswith("-"):
            patterns.append((False, line[1:].strip()))
        else:
            patterns.append((True, line))
    return patterns


def coverage_builds():
    return {(job[0], job[1]): job[2] for job in select_jobs(read_selection(SELECTION))}


# BUILDS AND RUNS
# Data that run_tests.py --coverage (make test) left from a build of the
# same tree and options are used as they are. Every other test is built and
# run here.
def data_file(job):
    return run_tests.build_dir(job[0], job[1], True) / f"{job[3]}.dat"


def data_complete(dat):
    # A run that lost its disk can leave a cut-off file, and
    # verilator_coverage merges what it finds, so the last line is checked.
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
    if not (stamp.exists() and log.exists() and result.exists()):
        return False
    if stamp.read_text().strip() != run_tests.build_stamp(job[0], job[1], job[2], True):
        return False
    if result.read_text().strip() != "PASS":
        return False
    return (run_tests.log_passed(log.read_text(errors="replace")) and
            data_complete(data_file(job)))


def run_all(jobs, workers, reuse):
    data = []
    scheduled = []
    for job in jobs:
        dat = data_file(job)
        if reuse and reusable(job):
            data.append(dat)
            continue
        dat.unlink(missing_ok=True)
        scheduled.append((*job[:4], [*job[4], f"+verilator+coverage+file+{dat}"],
                          False, True))
    print(f"coverage: data of {len(data)} tests taken from an earlier run of this "
          f"tree, {len(scheduled)} tests to run")
    build_times = {}
    failures = []
    times = {}
    for label, passed, _, detail, log, seconds in run_tests.schedule(
            scheduled, workers, build_times):
        times[label] = seconds
        dat = log.parent / f"{label}.dat"
        if not passed:
            failures.append(f"{label}: {detail} ({log})")
        elif not dat.exists():
            failures.append(f"{label}: no coverage data written")
        elif not data_complete(dat):
            failures.append(f"{label}: coverage data cut off")
        else:
            data.append(dat)
    return data, failures, times, build_times


def merge(data, out):
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise SystemExit("coverage: verilator_coverage not found")
    cmd = [tool, "--write", str(out), *map(str, sorted(data))]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not out.exists():
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit("coverage: verilator_coverage --write failed")


# COVERAGE DATA
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    points = []
    for raw in path.read_text(errors="replace").splitlines():
        match = POINT.match(raw)
        if not match:
            if raw.startswith("#") or not raw.strip():
                continue
            raise SystemExit(f"coverage: unparsed line in {path}: {raw[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    excluded = {}
    problems = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            problems.append(f"{path.name}:{number}: needs file, line, text and reason")
            continue
        name, where, text, _ = fields
        source = ROOT / name
        if not source.exists():
            problems.append(f"{path.name}:{number}: {name} does not exist")
            continue
        first, _, last = where.partition("-")
        span = range(int(first), int(last or first) + 1)
        source_lines = source.read_text().splitlines()
        if span.stop - 1 > len(source_lines) or text.strip() not in source_lines[span.start - 1]:
            problems.append(f"{path.name}:{number}: {name}:{span.start} no longer reads "
                            f"'{text.strip()}'")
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
        if not name.startswith("rtl/"):
            continue
        skip = excluded.get(name, set())
        if point.get("t") == "branch":
            key = (point["page"], point["h"], name, point["l"], point["o"])
            ordinal[key] += 1
            if int(point["l"]) not in skip:
                branch = (int(point["l"]), point["o"], ordinal[key])
                branches[name][branch] += point["count"]
        for number in line_set(point.get("S", "")) - skip:
            lines[name][number] += point["count"]
    return lines, branches, users


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(lines, branches, users, cover_names, excluded_count, out):
    rows = []
    total = [0, 0, 0, 0]
    uncovered = []
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[name].values() if count)
        branch_hit = sum(1 for count in branches[name].values() if count)
        counts = [line_hit, len(lines[name]), branch_hit, len(branches[name])]
        total = [a + b for a, b in zip(total, counts)]
        rows.append((name, counts))
        missed = sorted(number for number, count in lines[name].items() if not count)
        missed_branch = sorted((number, kind) for (number, kind, _), count
                               in branches[name].items() if not count)
        if missed or missed_branch:
            uncovered.append((name, missed, missed_branch))

    text = []
    text.append(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name, (lh, lt, bh, bt) in rows:
        text.append(f"{name:44} {lh:>6}/{lt:<6} {percent(lh, lt):6.1f} "
                    f"{bh:>6}/{bt:<6} {percent(bh, bt):6.1f}")
    lh, lt, bh, bt = total
    text.append(f"{'total':44} {lh:>6}/{lt:<6} {percent(lh, lt):6.1f} "
                f"{bh:>6}/{bt:<6} {percent(bh, bt):6.1f}")
    text.append(f"excluded lines: {excluded_count}")
    text.append("")
    text.append("cover points:")
    missed_covers = []
    for name, what in cover_names:
        count = users.get(name, 0)
        text.append(f"  {name:28} {count:>8}  {what}")
        if not count:
            missed_covers.append(name)
    text.append("")
    text.append("uncovered lines and branches:")
    for name, missed, missed_branch in uncovered:
        if missed:
            text.append(f"  {name} lines {compress(missed)}")
        if missed_branch:
            shown = ", ".join(f"{number} {kind}" for number, kind in missed_branch)
            text.append(f"  {name} branches {shown}")
    out.write_text("\n".join(text) + "\n")
    return text, percent(lh, lt), percent(bh, bt), missed_covers


def compress(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def read_cover_points(path):
    names = []
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        name, _, what = raw.partition("\t")
        names.append((name.strip(), what.strip()))
    return names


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
                    rules.setdefault((group, cross), []).append((kind, label, terms))
    return groups, rules


def read_unhit_list(path):
    # The list-table under the title UNHIT_TITLE in the test plan: a bin
    # name (fnmatch pattern) and its reason on each row.
    lines = path.read_text().splitlines()
    try:
        start = lines.index(UNHIT_TITLE) + 2
    except ValueError:
        raise SystemExit(f"coverage: {path.name} has no section '{UNHIT_TITLE}'")
    rows = []
    name = None
    for raw in lines[start:]:
        if re.match(r"^[=~^\-]{4,}$", raw):
            break
        match = re.match(r"^\s*\* - ``([^`]+)``\s*$", raw)
        if match:
            name = match.group(1)
            continue
        match = re.match(r"^\s+- (.+)$", raw)
        if match and name:
            rows.append((name, match.group(1).strip()))
            name = None
    return rows


def bin_matches(bin_names, terms):
    return all(index < len(bin_names) and
               (bin_names[index] == want or bin_names[index].startswith(want + "["))
               for index, want in terms.items())


def check_covergroups(points, sources, unhit_rows):
    groups, rules = read_cross_rules(sources)
    bins = {}
    for point in points:
        if point.get("t") != "covergroup":
            continue
        key = point["h"]
        entry = bins.setdefault(key, {"count": 0, "type": point.get("bin_type", ""),
                                      "cross": point.get("cross") == "1",
                                      "parts": point.get("Cb", "").split(",")})
        entry["count"] += point["count"]
    seen = {key.split(".")[0] for key in bins}
    problems = [f"covergroup {group} has no data" for group in sorted(groups - seen)]
    counts = collections.Counter()
    missing = []
    listed_hit = []
    used_rows = set()
    for key in sorted(bins):
        entry = bins[key]
        kind = entry["type"]
        group, item, _ = key.split(".", 2)
        if entry["cross"]:
            for rule_kind, _, terms in rules.get((group, item), []):
                if bin_matches(entry["parts"], terms):
                    kind = "ignore" if rule_kind == "ignore_bins" else "illegal"
                    break
        if kind == "ignore":
            counts["ignored"] += 1
            continue
        if kind == "illegal":
            counts["illegal"] += 1
            if entry["count"]:
                problems.append(f"illegal bin {key} hit {entry['count']} times")
            continue
        counts["bins"] += 1
        row = next((index for index, (pattern, _) in enumerate(unhit_rows)
                    if fnmatch.fnmatchcase(key, pattern)), None)
        if row is not None:
            used_rows.add(row)
        if entry["count"]:
            counts["hit"] += 1
            if row is not None:
                listed_hit.append(key)
        elif row is not None:
            counts["listed"] += 1
        else:
            missing.append(key)
    for index, (pattern, _) in enumerate(unhit_rows):
        if index not in used_rows:
            problems.append(f"'{pattern}' in {UNHIT_TITLE} matches no bin")
    return counts, missing, listed_hit, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="",
                        help="run only selected tests whose label contains one of these, comma separated")
    parser.add_argument("--rerun", action="store_true",
                        help="build and run every selected test, even with data from make test")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and summarize the data the selected tests left in the last run")
    args = parser.parse_args()

    out_dir = ROOT / os.environ.get("CL2_BUILD", "build/sim") / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"
    start = time.time()

    jobs = select_jobs(read_selection(SELECTION))
    if args.filter:
        wanted = args.filter.split(",")
        jobs = [job for job in jobs if any(part in job[3] for part in wanted)]
    if not jobs:
        raise SystemExit("coverage: no tests selected")
    print(f"coverage: {len(jobs)} tests in "
          f"{len({(job[0], job[1]) for job in jobs})} builds")
    if args.report_only:
        data = [data_file(job) for job in jobs]
        absent = [str(path) for path in data if not data_complete(path)]
        if absent:
            print(f"coverage: no data from the last run for {len(absent)} tests")
            return 1
    else:
        data, failures, times, build_times = run_all(jobs, args.jobs, not args.rerun)
        slowest = sorted(times.items(), key=lambda item: -item[1])
        (out_dir / "test_times.txt").write_text(
            "".join(f"{seconds:8.1f} {label}\n" for label, seconds in slowest))
        slowest = sorted(build_times.items(), key=lambda item: -item[1])
        (out_dir / "build_times.txt").write_text(
            "".join(f"{seconds:8.1f} {name}\n" for name, seconds in slowest))
        print(f"coverage: runs done in {time.time() - start:.0f} s")
        for failure in sorted(failures):
            print(f"FAIL   {failure}")
        if failures:
            print(f"coverage: {len(failures)} of {len(jobs)} runs failed")
            return 1
    if merged.exists():
        merged.unlink()
    merge(data, merged)

    if not merged.exists():
        raise SystemExit(f"coverage: {merged} missing")
    excluded, problems = read_exclusions(EXCLUSIONS)
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        return 1
    points = parse_points(merged)
    lines, branches, users = summarize([point for point in points
                                        if point.get("t") != "covergroup"], excluded)
    # Verilator puts no point on a continuous assignment without a
    # conditional operator, so only a file with procedural code or a
    # conditional must have points.
    missing = []
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        name = str(path.relative_to(ROOT))
        code = re.sub(r"//.*", "", path.read_text())
        if name not in lines and ("always" in code or "?" in code):
            missing.append(name)
    if missing:
        print(f"coverage: no points from {', '.join(missing)}")
        return 1
    sources = sorted(set(sum(EXTRA_CHECKERS.values(), [])))
    sources = [name for name in sources if name.endswith("_cov.sv")]
    unhit_rows = read_unhit_list(TEST_PLAN)
    counts, missing_bins, listed_hit, bin_problems = check_covergroups(
        points, sources, unhit_rows)
    cover_names = read_cover_points(COVER_POINTS)
    text, line_pct, branch_pct, missed = report(
        lines, branches, users, cover_names,
        sum(len(span) for span in excluded.values()), out_dir / "coverage.txt")
    print("\n".join(text))
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"{len(cover_names) - len(missed)} of {len(cover_names)} cover points hit, "
          f"{time.time() - start:.0f} s (report {out_dir / 'coverage.txt'})")
    with (out_dir / "coverage.txt").open("a") as handle:
        handle.write("\ncovergroup bins not hit:\n")
        handle.write("".join(f"  {key}\n" for key in missing_bins))
        handle.write("\ncovergroup bins listed as not hit but hit:\n")
        handle.write("".join(f"  {key}\n" for key in listed_hit))
    for key in missing_bins:
        print(f"coverage: bin not hit and not listed: {key}")
    for key in listed_hit:
        print(f"coverage: bin listed under '{UNHIT_TITLE}' is hit: {key}")
    for problem in bin_problems:
        print(f"coverage: {problem}")
    print(f"coverage: covergroups {counts['hit']} of {counts['bins']} bins hit, "
          f"{counts['listed']} listed as not hit, {len(missing_bins)} missed, "
          f"{counts['ignored']} ignore and {counts['illegal']} illegal bins")
    status = 0
    if missing_bins or bin_problems:
        status = 1
    if line_pct < THRESHOLD or branch_pct < THRESHOLD:
        print(f"coverage: below {THRESHOLD:.0f}%")
        status = 1
    if missed:
        print(f"coverage: cover points never hit: {', '.join(missed)}")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
