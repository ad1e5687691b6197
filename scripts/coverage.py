#!/usr/bin/env python3
"""RTL line and branch coverage of the top-level tests, and the test plan's cover points."""

import collections
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "coverage")
LOGS = os.path.join(BUILD, "logs")
MERGED = os.path.join(BUILD, "merged.dat")
REPORT = os.path.join(BUILD, "report.txt")
TARGET = 90.0

KEY_FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")
COVER_LINE = re.compile(r"^cover (\w+) (-?\d+)$")


def statement_lines(ranges):
    lines = set()
    for part in filter(None, ranges.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    # Points of one source location are summed over every instance of the module
    points = collections.defaultdict(int)
    with open(path) as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rstrip("\n").rpartition("' ")
            fields = dict(KEY_FIELD.findall(key))
            if not fields.get("f", "").startswith("rtl/"):
                continue
            location = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"],
                        fields.get("S", fields["l"]))
            points[location] += int(count)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(points):
    """Per file: covered flag of every statement line, and the branch points with their counts."""
    files = collections.defaultdict(lambda: ({}, []))
    for (name, line, column, kind, comment, ranges), count in points.items():
        lines, branches = files[name]
        if kind in ("line", "branch"):
            for number in statement_lines(ranges):
                lines[number] = lines.get(number, False) or count > 0
        if kind == "branch":
            branches.append((line, column, comment, count))
    return files


def cover_points(logs):
    totals = collections.defaultdict(lambda: [0, 0, 0])
    for log in logs:
        with open(log, errors="replace") as handle:
            for text in handle:
                match = COVER_LINE.match(text.strip())
                if match:
                    count = int(match.group(2))
                    entry = totals[match.group(1)]
                    entry[0] += count
                    entry[1] += count > 0
                    entry[2] = max(entry[2], count)
    return totals


def main():
    started = time.time()
    problems = []
    os.chdir(ROOT)

    # Coverage build and the whole top-level test list
    for stale in glob.glob(os.path.join(LOGS, "*.log")) + glob.glob(os.path.join(LOGS, "*.dat")):
        os.remove(stale)
    environment = dict(os.environ, COVERAGE="1", BUILD_DIR=BUILD)
    tests = subprocess.run(["bash", "dv/run_tests.sh"], env=environment)
    if tests.returncode != 0:
        problems.append("a top-level test failed or the build did not finish")

    # A known failure stops at its first error and leaves no data, which the
    # test script has already reported
    known = set()
    known_list = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
    if os.path.exists(known_list):
        with open(known_list) as handle:
            known = {line.split()[0] for line in handle if line.strip()}

    logs = sorted(path for path in glob.glob(os.path.join(LOGS, "*.log"))
                  if os.path.basename(path) != "build.log")
    data = []
    for log in logs:
        dat = log[:-4] + ".dat"
        if os.path.exists(dat):
            data.append(dat)
        elif os.path.basename(log)[:-4] in known:
            print(f"no coverage data from {os.path.basename(log)}, a known failure")
        else:
            problems.append(f"no coverage data from {os.path.basename(log)}")
    if not data:
        print("no coverage data at all")
        return 1

    # Merge, and annotate the sources for reading
    merge = subprocess.run(["verilator_coverage", "--write", MERGED] + data)
    annotate = subprocess.run(["verilator_coverage", "--annotate", os.path.join(BUILD, "annotated"),
                               "--annotate-min", "1", MERGED], stdout=subprocess.DEVNULL)
    if merge.returncode != 0 or not os.path.exists(MERGED):
        print("verilator_coverage could not merge the data")
        return 1
    if annotate.returncode != 0:
        problems.append("verilator_coverage could not annotate the sources")

    points = read_points(MERGED)
    files = summarize(points)
    if not any(branches for _, branches in files.values()):
        print(f"no RTL coverage points in {MERGED}")
        return 1

    # Per-file and total figures, then what was missed
    header = f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"
    report = [header, "-" * len(header)]
    missed = ["", "Uncovered lines and branches"]
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        lines, branches = files[name]
        figures = [sum(lines.values()), len(lines), sum(count > 0 for *_, count in branches), len(branches)]
        totals = [a + b for a, b in zip(totals, figures)]
        report.append(f"{name:32} {figures[0]:>6}/{figures[1]:<6} {percent(*figures[0:2]):6.1f} "
                      f"{figures[2]:>6}/{figures[3]:<6} {percent(*figures[2:4]):6.1f}")
        source = open(name).read().split("\n")
        missed += [f"  {name}:{number}: {source[number - 1].strip()}" for number in sorted(lines) if not lines[number]]
        missed += [f"  {name}:{line}:{column}: {comment}" for line, column, comment, count in sorted(branches)
                   if count == 0]
    report += ["-" * len(header), f"{'total':32} {totals[0]:>6}/{totals[1]:<6} {percent(*totals[0:2]):6.1f} "
               f"{totals[2]:>6}/{totals[3]:<6} {percent(*totals[2:4]):6.1f}"] + missed
    for kind, figure in (("line", percent(*totals[0:2])), ("branch", percent(*totals[2:4]))):
        if figure < TARGET:
            problems.append(f"{kind} coverage {figure:.1f}% is below {TARGET:.0f}%")

    # Test plan cover points over the whole suite
    covers = cover_points(logs)
    report += ["", f"{'cover point':28} {'total':>10} {'tests':>6} {'largest':>10}"]
    for name in sorted(covers):
        total, tests_hit, largest = covers[name]
        report.append(f"{name:28} {total:>10} {tests_hit:>6} {largest:>10}")
        if total <= 0:
            problems.append(f"cover point {name} was never reached")
    if not covers:
        problems.append("no cover point lines in the test logs")

    elapsed = time.time() - started
    report += ["", f"{len(data)} tests merged in {elapsed:.0f} s"]
    report += [f"FAIL {problem}" for problem in problems] or ["PASS"]
    with open(REPORT, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"report in {os.path.relpath(REPORT)}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
