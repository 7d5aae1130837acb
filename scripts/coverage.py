#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL from the tests run in Verilator."""

import argparse
import fnmatch
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
from collections import defaultdict

from run_tests import parse_known

# the requirements' figure for lines and for branches
TARGET = 90.0

# the generated code is compiled without optimization, because its compile takes longer than the tests
VERILATOR_ARGS = "--coverage-line --coverage-user -CFLAGS -O0"
POINT = re.compile(r"^C '(.*)' (\d+)$")
KNOWN_SOURCES = re.compile(r"^rtl/[^/]+\.sv$")


def read_tests(path):
    """Test name globs, one a line, comments after '#'."""
    globs = []
    for raw in open(path):
        globs += raw.split("#", 1)[0].split()
    return globs


def read_exclusions(path):
    """Rows of '<file glob> <first text> <last text> # reason'; the reason is required."""
    rows, errors = [], []
    for number, raw in enumerate(open(path), 1):
        text, _, reason = raw.partition("#")
        if not text.strip():
            continue
        try:
            words = shlex.split(text)
        except ValueError as err:
            errors.append(f"{path}:{number}: {err}")
            continue
        if len(words) != 3 or not reason.strip():
            errors.append(f"{path}:{number}: expected '<file glob> \"<first text>\" \"<last text>\" # reason'")
            continue
        rows.append((words[0], words[1], words[2], number))
    return rows, errors


def excluded_lines(root, rows):
    """Map each source to the set of its excluded line numbers, and rows that matched nothing."""
    lines = defaultdict(set)
    unused = []
    for pattern, first, last, number in rows:
        found = False
        for source in sorted(glob.glob(os.path.join(root, pattern))):
            relative = os.path.relpath(source, root)
            inside = False
            for index, text in enumerate(open(source, errors="replace"), 1):
                if not inside and first in text:
                    inside = found = True
                if inside:
                    lines[relative].add(index)
                    inside = last not in text
        if not found:
            unused.append(number)
    return lines, unused


def parse_points(path, root):
    """Sum the merged counts over instances: (file, line, column, type, kind) -> (count, lines)."""
    points = {}
    groups = {}
    for raw in open(path, errors="replace"):
        match = POINT.match(raw.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        count = int(match.group(2))
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields.get("h", "")
            groups[name] = groups.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            continue
        source = os.path.relpath(fields.get("f", ""), root)
        if not KNOWN_SOURCES.match(source):
            continue
        line = int(fields.get("l", "0"))
        span = set()
        for part in fields.get("S", "").split(","):
            if "-" in part:
                low, high = part.split("-", 1)
                span.update(range(int(low), int(high) + 1))
            elif part:
                span.add(int(part))
        span = span or {line}
        key = (source, line, fields.get("n", ""), kind, fields.get("o", ""))
        old_count, old_span = points.get(key, (0, set()))
        points[key] = (old_count + count, old_span | span)
    return points, groups


def tally(points, excluded):
    """Per file: hit and total lines, hit and total branches."""
    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    for (source, line, _, kind, _), (count, span) in points.items():
        if kind == "branch":
            if line in excluded[source]:
                continue
            branches[source][1] += 1
            branches[source][0] += count > 0
        for number in span:
            if number in excluded[source]:
                continue
            line_hits[source][number] = line_hits[source].get(number, False) or count > 0
    files = sorted(set(line_hits) | set(branches))
    table = {}
    for source in files:
        hits = line_hits[source]
        table[source] = (sum(hits.values()), len(hits), branches[source][0], branches[source][1])
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--tests", default="dv/coverage_tests")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions")
    parser.add_argument("--cover-points", default="dv/coverage_points")
    parser.add_argument("--compile-timeout", type=int, default=900, help="wall-clock limit of one compile, in seconds")
    args = parser.parse_args()

    root = os.path.abspath(".")
    out = os.path.abspath(args.out)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    passed, failed = 0, 0

    def verdict(good, text):
        nonlocal passed, failed
        print(f"{'PASS' if good else 'FAIL':6} {text}", flush=True)
        passed += good
        failed += not good

    # tests; the top-level ones start at once beside the unit tests, because their compile is the longest
    tests = ",".join(read_tests(args.tests))
    top_jobs = max(1, (args.jobs + 1) // 2)
    runs = []
    # every top-level list goes to one runner, so that no two runners compile a build in one folder
    lists = sorted(os.path.basename(p)[:-5] for p in glob.glob("dv/tests.d/*.list"))
    top_groups = [name for name in lists if name.startswith("top")]
    unit_groups = [name for name in lists if not name.startswith("top")]
    for groups, jobs in ((top_groups, top_jobs), (unit_groups, max(1, args.jobs - top_jobs))):
        command = [sys.executable, "scripts/run_tests.py", "--sim", "verilator", "-j", str(jobs),
                   "--out", os.path.join(out, "tests"), "--tests", tests, "--verilator-args", VERILATOR_ARGS,
                   "--compile-timeout", str(args.compile_timeout), "--groups", ",".join(groups)]
        runs.append(subprocess.Popen(command, stdout=subprocess.PIPE, text=True))
    for run in runs:
        text = run.communicate()[0]
        print(text, end="", flush=True)
        counts = re.findall(r"^(\d+) passed, (\d+) failed$", text, re.M)
        if counts:
            passed += int(counts[-1][0])
            failed += int(counts[-1][1])
        else:
            verdict(False, "coverage tests gave no count")

    # merge
    data = sorted(glob.glob(os.path.join(out, "tests", "*", "coverage.dat")))
    merged = os.path.join(out, "merged.dat")
    if not data:
        verdict(False, "coverage no coverage data written")
        print(f"{passed} passed, {failed} failed")
        return 1
    if subprocess.run(["verilator_coverage", "--write", merged] + data).returncode != 0:
        verdict(False, "coverage verilator_coverage could not merge the counts")
        print(f"{passed} passed, {failed} failed")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"), merged],
                   stdout=subprocess.DEVNULL)

    # exclusions
    rows, errors = read_exclusions(args.exclusions)
    for error in errors:
        verdict(False, f"coverage exclusion {error}")
    excluded, unused = excluded_lines(root, rows)
    for number in unused:
        verdict(False, f"coverage exclusion {args.exclusions}:{number} matches no line")

    # lines and branches per file
    points, groups = parse_points(merged, root)
    table = tally(points, excluded)
    totals = [sum(row[i] for row in table.values()) for i in range(4)]
    with open(os.path.join(out, "summary.txt"), "w") as summary:
        summary.write(f"{'file':34} {'lines':>15} {'branches':>15}\n")
        for source, (line_hit, line_total, branch_hit, branch_total) in table.items():
            summary.write(f"{source:34} {percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<4} "
                          f"{percent(branch_hit, branch_total):6.1f}% {branch_hit:4}/{branch_total:<4}\n")
        summary.write(f"{'total':34} {percent(totals[0], totals[1]):6.1f}% {totals[0]:4}/{totals[1]:<4} "
                      f"{percent(totals[2], totals[3]):6.1f}% {totals[2]:4}/{totals[3]:<4}\n")
    print(open(os.path.join(out, "summary.txt")).read(), end="")
    modules = sorted(os.path.relpath(p, root) for p in glob.glob(os.path.join(root, "rtl", "*.sv"))
                     if re.search(r"^module\b", open(p, errors="replace").read(), re.M))
    for source in modules:
        if source not in table:
            verdict(False, f"coverage {source} has no coverage point in any test")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    verdict(totals[1] > 0 and line_figure >= TARGET,
            f"coverage lines {line_figure:.1f}% ({totals[0]} of {totals[1]}), target {TARGET:.0f}%")
    verdict(totals[3] > 0 and branch_figure >= TARGET,
            f"coverage branches {branch_figure:.1f}% ({totals[2]} of {totals[3]}), target {TARGET:.0f}%")

    # cover points of the test plan; a missed bin listed in the known issues as cover.GROUP.BIN is
    # reported and not counted, as a listed failing test is
    known, known_errors = parse_known(os.path.join(root, "dv", "known_issues.list"))
    for error in known_errors:
        verdict(False, f"coverage known issue {error}")
    for pattern in read_tests(args.cover_points):
        names = sorted(name for name in groups if fnmatch.fnmatchcase(name, pattern))
        if not names:
            verdict(False, f"coverage cover point {pattern} not in the coverage data")
            continue
        missed = [name for name in names if groups[name] == 0]
        unknown_missed = [n for n in missed if "cover." + ".".join(n.split(".")[-2:]) not in known]
        verdict(not unknown_missed, f"coverage cover point {pattern}: {len(names) - len(missed)} of {len(names)} bins hit"
                + (f", missed {' '.join(n.rsplit('.', 1)[-1] for n in missed)}" if missed else ""))
        for name in missed:
            key = "cover." + ".".join(name.split(".")[-2:])
            if key in known:
                print(f"KNOWN  {key}  not hit  (known issue: {known[key]})", flush=True)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
