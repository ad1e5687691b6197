#!/usr/bin/env python3
"""RTL line, branch and toggle coverage of the top-level tests, and the test plan's cover points."""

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
BINARY = os.path.join(BUILD, "obj", "Vtb_top")
MANIFEST = os.path.join(BUILD, "manifest.txt")
MERGED = os.path.join(BUILD, "merged.dat")
REPORT = os.path.join(BUILD, "report.txt")
EXCLUSIONS = os.path.join(ROOT, "dv", "tb", "toggle_exclusions.txt")
TESTBENCH = os.path.join(ROOT, "dv", "tb", "tb_top.sv")
TARGET = 90.0

# Units whose logic is mostly continuous assignments, so only toggle coverage sees it
TOGGLE_MODULES = ["hc_tage_pred", "hc_tage_hash", "hc_ghr_fold_push", "hc_ghr_fold_tree",
                  "hc_upd_tage", "hc_upd_tage_slot", "hc_ras_restore", "hc_btb_slots",
                  "hc_itp_hash", "hc_itp_pred"]

KEY_FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")
COVER_LINE = re.compile(r"^cover (\w+) (-?\d+)$")
REQUIRE_CALL = re.compile(r"\brequire\s*\(\s*(?:\"(\w+)\"|\$sformatf\(\s*\"([\w%]+)\")")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
TOGGLE_NAME = re.compile(r"^(.*?)(?:\[(\d+)\])?:(0->1|1->0)$")


def statement_lines(ranges):
    lines = set()
    for part in filter(None, ranges.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path, problems):
    # Points of one source location are summed over every instance of the module
    points = collections.defaultdict(int)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            record = RECORD.match(text)
            fields = dict(KEY_FIELD.findall(record.group(1))) if record else {}
            if not all(key in fields for key in "flnto"):
                problems.append(f"unparsed record on line {number} of {os.path.relpath(path)}")
                continue
            if not fields["f"].startswith("rtl/"):
                continue
            location = (fields["f"], int(fields["l"]), int(fields["n"]), fields["t"], fields["o"],
                        fields.get("S", fields["l"]))
            points[location] += int(record.group(2))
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


def planned_cover_points(problems):
    """The cover points that the testbench declares, as the require() calls of tb_top.sv.

    A name built with $sformatf, such as need_provider%0d, stands for every
    point it can print and is met by any one of them.
    """
    names = []
    if not os.path.exists(TESTBENCH):
        problems.append(f"{os.path.relpath(TESTBENCH, ROOT)} is missing, so the planned cover points are unknown")
        return names
    for number, text in enumerate(open(TESTBENCH), 1):
        code = text.split("//", 1)[0]
        if not re.search(r"\brequire\s*\(", code) or re.search(r"\bfunction\b", code):
            continue
        call = REQUIRE_CALL.search(code)
        if not call:
            problems.append(f"cannot read the cover point of the require() call on line {number} of tb_top.sv")
            continue
        literal, formatted = call.groups()
        names.append((literal or formatted, literal or re.sub(r"%0?d", r"\\d+", formatted)))
    if not names:
        problems.append("tb_top.sv declares no cover point")
    return names


def module_of(name):
    return os.path.splitext(os.path.basename(name))[0]


def toggle_points(points, problems):
    """Per module: (signal, bit, direction) to count, summed over every instance."""
    modules = collections.defaultdict(dict)
    for (name, _, _, kind, comment, _), count in points.items():
        if kind != "toggle":
            continue
        match = TOGGLE_NAME.match(comment)
        if not match:
            problems.append(f"unparsed toggle point {comment!r} in {name}")
            continue
        # A one-bit signal has no index and goes in as bit -1
        signal, bit, direction = match.group(1), int(match.group(2) or -1), match.group(3)
        key = (signal, bit, direction)
        table = modules[module_of(name)]
        table[key] = table.get(key, 0) + count
    return modules


def read_exclusions(problems):
    """Lines of module, signal with optional bits such as [7:5,2], and the reason."""
    exclusions = []
    if not os.path.exists(EXCLUSIONS):
        problems.append(f"toggle exclusion list {os.path.relpath(EXCLUSIONS)} is missing")
        return exclusions
    with open(EXCLUSIONS) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            words = text.split(None, 2)
            match = re.match(r"^(.+?)(?:\[(\d+(?::\d+)?(?:,\d+(?::\d+)?)*)\])?$", words[1]) \
                if len(words) == 3 else None
            if not match:
                problems.append(f"unparsed toggle exclusion on line {number}: {text.strip()}")
                continue
            pattern = re.compile("^" + ".*".join(map(re.escape, match.group(1).split("*"))) + "$")
            ranges = []
            for part in (match.group(2) or "").split(",") if match.group(2) else []:
                high, _, low = part.partition(":")
                ranges.append((int(low or high), int(high)))
            exclusions.append({"module": words[0], "text": words[1], "pattern": pattern, "ranges": ranges,
                               "reason": words[2].strip(), "points": 0})
    return exclusions


def excluded(exclusions, module, signal, bit):
    for rule in exclusions:
        if rule["module"] == module and rule["pattern"].match(signal) and \
                (not rule["ranges"] or any(low <= bit <= high for low, high in rule["ranges"])):
            rule["points"] += 1
            return True
    return False


def bit_ranges(bits):
    """[5, 6, 7, 9] as '[7:5],[9]'."""
    if bits == [-1]:
        return ""
    runs = []
    for bit in sorted(bits):
        if runs and bit == runs[-1][1] + 1:
            runs[-1][1] = bit
        else:
            runs.append([bit, bit])
    return ",".join(f"[{high}:{low}]" if high != low else f"[{low}]" for low, high in runs)


def toggle_report(points, problems):
    modules = toggle_points(points, problems)
    exclusions = read_exclusions(problems)
    header = f"{'module':24} {'toggles':>15} {'%':>6} {'excluded':>9}"
    report = ["", header, "-" * len(header)]
    missed = ["", "Unhit toggle points of the gated modules"]
    for module in sorted(set(modules) | set(TOGGLE_MODULES)):
        table = modules.get(module, {})
        if not table:
            report.append(f"{module:24} {'no points':>15}")
            problems.append(f"no toggle points from {module}")
            continue
        unhit = collections.defaultdict(lambda: collections.defaultdict(list))
        hit = total = dropped = 0
        for (signal, bit, direction), count in sorted(table.items()):
            if module in TOGGLE_MODULES and excluded(exclusions, module, signal, bit):
                dropped += 1
                continue
            total += 1
            hit += count > 0
            if count == 0:
                unhit[signal][bit].append(direction)
        gated = module in TOGGLE_MODULES
        report.append(f"{module:24} {hit:>7}/{total:<7} {percent(hit, total):6.1f} {dropped:>9}"
                      + ("  gated" if gated else ""))
        if not gated:
            continue
        if percent(hit, total) < TARGET:
            problems.append(f"toggle coverage of {module} {percent(hit, total):.1f}% is below {TARGET:.0f}%")
        for signal in sorted(unhit):
            # One line per run of bits that miss the same directions
            groups = collections.defaultdict(list)
            for bit, directions in unhit[signal].items():
                groups[" ".join(sorted(directions))].append(bit)
            for directions, bits in sorted(groups.items()):
                missed.append(f"  {module}: {signal}{bit_ranges(bits)} {directions}")
    report += missed + ["", f"Toggle exclusions ({os.path.relpath(EXCLUSIONS, ROOT)})"]
    for rule in exclusions:
        report.append(f"  {rule['module']}: {rule['text']} ({rule['points']} points) {rule['reason']}")
        if rule["module"] not in TOGGLE_MODULES:
            problems.append(f"toggle exclusion of {rule['module']}, which is not gated")
        elif rule["points"] == 0:
            problems.append(f"toggle exclusion {rule['module']} {rule['text']} matches no point")
    return report


def known_failures():
    known_list = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
    if not os.path.exists(known_list):
        return set()
    with open(known_list) as handle:
        return {line.split("\t")[0] for line in handle if line.strip() and not line.startswith("#")}


def run_problems(known):
    """Why the top-level run in build/coverage cannot stand for the current tree, and its tests."""
    if not os.path.exists(MANIFEST):
        return [f"{os.path.relpath(MANIFEST)} is missing, so no finished run is there"], []
    with open(MANIFEST) as handle:
        recorded = handle.read().splitlines()
    current = subprocess.run(["bash", "dv/run_tests.sh", "--manifest"], stdout=subprocess.PIPE, text=True)
    expected = current.stdout.splitlines()
    if current.returncode != 0 or not expected or not expected[0].startswith("sources "):
        return ["dv/run_tests.sh --manifest did not run"], []

    problems = []
    tests = [line.split()[1] for line in recorded if line.startswith("test ")]
    header = [line for line in recorded if line.startswith(("sources ", "test "))]
    if header[:1] != expected[:1]:
        problems.append("the run was made from other sources than the current tree")
    if header[1:] != expected[1:]:
        missing = sorted(set(line[5:] for line in expected[1:]) - set(tests))
        problems.append("the run did not cover the whole test list"
                        + (f" ({len(missing)} missing, such as {missing[0]})" if missing else ""))
    fields = dict(line.split(" ", 1) for line in recorded if " " in line and not line.startswith("test "))
    for key, value, why in (("extra", "", "was built with extra Verilator arguments"),
                            ("stop_at_fail", "0", "stopped at its first failure")):
        if fields.get(key, "").strip() != value:
            problems.append(f"the run {why}")
    totals = fields.get("totals", "").split()
    if len(totals) != 4 or totals[3] != "0":
        problems.append("the run left tests out or did not record its totals")

    # The binary must be a coverage build, and every output of the run newer than it
    if not os.path.exists(BINARY):
        return problems + [f"{os.path.relpath(BINARY)} is missing"], tests
    classes = os.path.join(BUILD, "obj", "Vtb_top_classes.mk")
    if not os.path.exists(classes) or not re.search(r"^VM_COVERAGE = 1$", open(classes).read(), re.M):
        problems.append(f"{os.path.relpath(BINARY)} was built without coverage")
    built = os.path.getmtime(BINARY)
    outputs = [MANIFEST]
    for name in tests:
        outputs.append(os.path.join(LOGS, f"{name}.result"))
        if name == "mpki_suite":
            continue
        outputs.append(os.path.join(LOGS, f"{name}.log"))
        if name not in known or os.path.exists(os.path.join(LOGS, f"{name}.dat")):
            outputs.append(os.path.join(LOGS, f"{name}.dat"))
    missing = [output for output in outputs if not os.path.exists(output)]
    older = [output for output in outputs if output not in missing and os.path.getmtime(output) <= built]
    for files, why in ((missing, "missing"), (older, "older than the testbench")):
        if files:
            others = f" and {len(files) - 1} more files of the run" if len(files) > 1 else ""
            problems.append(f"{os.path.relpath(files[0])}{others} {'are' if others else 'is'} {why}")
    return problems, tests


def main():
    started = time.time()
    problems = []
    os.chdir(ROOT)

    # Data of the top-level run of make test, or a run of our own
    # The run is taken only when its manifest matches the current tree and
    # test list and every data file is newer than the testbench. --report-only
    # reads the data of the last run again, for example after an edit of the
    # exclusion list, and never passes.
    known = known_failures()
    stale, tests = run_problems(known)
    origin = "the earlier top-level run"
    if "--report-only" in sys.argv[1:]:
        problems.append("report only, the tests were not run")
        problems += stale
        origin = "the last top-level run"
    elif stale:
        origin = "a top-level run of its own"
        print("running the top-level tests with coverage, because " + "; ".join(stale[:3]), flush=True)
        for old in glob.glob(os.path.join(LOGS, "*.log")) + glob.glob(os.path.join(LOGS, "*.dat")):
            os.remove(old)
        environment = dict(os.environ, COVERAGE="1", BUILD_DIR=BUILD)
        for name in ("STOP_AT_FAIL", "TB_EXTRA"):
            environment.pop(name, None)
        if subprocess.run(["bash", "dv/run_tests.sh"], env=environment).returncode != 0:
            problems.append("a top-level test failed or the build did not finish")
        stale, tests = run_problems(known)
        problems += stale
    else:
        print(f"using the top-level run in {os.path.relpath(BUILD)}, which matches the current tree")
        with open(MANIFEST) as handle:
            failed = [line.split()[2] for line in handle if line.startswith("totals ")][0]
        if failed != "0":
            problems.append(f"{failed} top-level tests failed")

    # A known failure stops at its first error and leaves no data, which the
    # test script has already reported
    logs = [os.path.join(LOGS, f"{name}.log") for name in tests if name != "mpki_suite"]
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

    points = read_points(MERGED, problems)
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

    report += toggle_report(points, problems)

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
    for planned, pattern in planned_cover_points(problems):
        if not any(re.fullmatch(pattern, name) for name in covers):
            problems.append(f"planned cover point {planned} is absent from every test log")

    elapsed = time.time() - started
    report += ["", f"{len(data)} tests of {origin} merged in {elapsed:.0f} s"]
    report += [f"FAIL {problem}" for problem in problems] or ["PASS"]
    with open(REPORT, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"report in {os.path.relpath(REPORT)}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
