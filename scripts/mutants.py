#!/usr/bin/env python3
"""Draw one-line RTL mutants, and run each one against its test."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
PAGE = os.path.join(ROOT, "doc", "mutants.rst")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "waiver"]
TABLE_NOTE = "# Deliberate test bugs: one-line RTL faults, applied only to copies under build/mutants"
SEED_TEXT = b"hogchoker-bpu mutant draw"
MAX_WAIVERS = 2
PASSING = ("killed", "equivalent", "waived")
UNIT_TESTS = {"hc_ftq": "dv/unit/ftq/run.sh", "hc_upd": "dv/unit/upd/run.sh", "hc_ghr": "dv/unit/ghr/run.sh",
              "hc_itp_upd": "dv/unit/itpupd/run.sh"}
TOP_COMMAND = re.compile(r"^dv/run_tests\.sh '([\w|]+)'$")

# Output of a test run that stopped for a reason other than the fault: a
# missing tool, a death by signal (the test scripts print one for their
# simulations), a compiler killed for memory, or a filter that selects no test
RUN_ERROR = re.compile(r"command not found|: not found$|^[\w./-]+ not found$|killed by signal \d+"
                       r"|Killed signal terminated program|no test name matches", re.M)

# Drawing
DECLARATION = re.compile(
    r"^\s*((module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter"
    r"|function|endfunction|task|endtask|generate|endgenerate|endcase|default)\b"
    r"|(begin|end|else)(\s*:\s*\w+)?\s*$|`|\)|\(|//|/\*|\*)")
CONTROL_NAME = re.compile(
    r"(valid|ready|_en\b|enable|busy|state|ptr|count|cnt|head|tail|sel|grant|hold|kill|flush"
    r"|err|full|empty|free|live|fetched|resolved|stall|wait|done|start|last|first|credit)", re.I)
CONTROL_SYNTAX = re.compile(r"\bif\s*\(|\bcase[zx]?\s*\(|\?")
SIZED = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
PLAIN = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<\s])\s<\s(?![<=])", " <= "),
    ("le-to-lt", r"(?<![<>=!])<=(?!=)", " < "),
    ("gt-to-ge", r"(?<![->\s])\s>\s(?![>=])", " >= "),
    ("ge-to-gt", r"(?<![>])>=", ">"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("band-to-bor", r"(?<=[\w)\]])\s*&\s*(?=[\w(~!{])(?!&)", " | "),
    ("bor-to-band", r"(?<=[\w)\]])\s*\|\s*(?=[\w(~!{])(?!\|)", " & "),
    ("xor-to-and", r"(?<=[\w)\]])\s*\^\s*(?=[\w(~!{])", " & "),
    ("add-to-sub", r"(?<=[\w)\]])\s*\+\s*(?=[\w(])", " - "),
    ("sub-to-add", r"(?<=[\w)\]])\s*-\s*(?=[\w(])", " + "),
    ("const-bit-flip", None, None),
    ("invert-condition", None, None),
]


def die(message):
    sys.exit("mutants: " + message)


def strip_comment(text):
    return text.split("//", 1)[0]


def masked_ranges(text):
    """Bit selects, strings and the assignment operator, which no fault may touch."""
    spans = [match.span() for match in re.finditer(r'"[^"]*"', text)]
    depth = 0
    for position, char in enumerate(text):
        if char == "[":
            start = position if depth == 0 else start
            depth += 1
        elif char == "]" and depth:
            depth -= 1
            if depth == 0:
                spans.append((start, position + 1))
    depth = 0
    assigned = False
    for position, char in enumerate(text):
        before, after = text[position - 1:position], text[position + 1:position + 2]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ";":
            assigned = False
        elif depth == 0 and not assigned:
            if char == "<" and after == "=" and text[position + 2:position + 3] != "=":
                spans.append((position, position + 2))
                assigned = True
            elif char == "=" and before not in "=!<>" and after != "=":
                spans.append((position, position + 1))
                assigned = True
    return spans


def candidate_faults(text):
    """Every single change that the operator list allows on this line, as (operator, new text)."""
    code = strip_comment(text)
    spans = masked_ranges(code)
    free = lambda match: not any(match.start() < end and match.end() > begin for begin, end in spans)
    faults = []
    for name, pattern, replacement in OPERATORS:
        if name == "const-bit-flip":
            for match in filter(free, SIZED.finditer(code)):
                width, base, digits = match.groups()
                value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) ^ 1
                shown = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
                faults.append((name, code[:match.start()] + f"{width}'{base}{shown}" + code[match.end():]))
            for match in filter(free, PLAIN.finditer(code)):
                faults.append((name, code[:match.start()] + str(int(match.group(1)) ^ 1) + code[match.end():]))
        elif name == "invert-condition":
            match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
            if match:
                faults.append((name, code[:match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):]))
        else:
            for match in filter(free, re.finditer(pattern, code)):
                faults.append((name, code[:match.start()] + replacement + code[match.end():]))
    return [(name, new.rstrip()) for name, new in faults if new.strip() != code.strip()]


def classify(text):
    code = strip_comment(text)
    lvalue = re.match(r"^\s*(assign\s+)?([\w.]+)", code)
    control = CONTROL_SYNTAX.search(code) or (lvalue and CONTROL_NAME.search(lvalue.group(2)))
    return "control" if control else "data"


def candidate_lines(path):
    """Code lines with an operator or constant, leaving out declarations, port hookups and loop headers."""
    found = []
    in_comment = False
    for number, text in enumerate(open(path).read().split("\n"), 1):
        stripped = text.strip()
        if in_comment or stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if (stripped and not DECLARATION.match(text) and not re.match(r"^\s*\.\w+\s*\(", text)
                and not re.match(r"^\s*for\s*\(", text) and candidate_faults(text)):
            found.append((number, text))
    return found


def shuf(items, count, salt):
    """shuf with a byte stream seeded from what is drawn, so that a draw repeats exactly."""
    if count <= 0 or not items:
        return []
    os.makedirs(WORK, exist_ok=True)
    source = os.path.join(WORK, "random-source")
    block = hashlib.sha256(SEED_TEXT + b"\0" + salt.encode()).digest()
    with open(source, "wb") as handle:
        for _ in range(4096):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="".join(item + "\n" for item in items),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


# Table
def read_table():
    lines = [line for line in open(TABLE, newline="") if not line.startswith("#")]
    return [{key: row.get(key) or "" for key in COLUMNS} for row in csv.DictReader(lines, delimiter="\t")]


def write_table(rows, verdicts):
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)

    # The page keeps its own copy of the table between two markers
    begin, end = ".. mutant table begin", ".. mutant table end"
    page = open(PAGE).read()
    if begin not in page or end not in page:
        die(f"{PAGE} has no mutant table markers")
    body = [begin, "", ".. list-table::", "   :header-rows: 1", "   :widths: 5 14 5 26 26 7 17 8", ""]
    for cells in [["Id", "File", "Line", "Old text", "New text", "Class", "Test", "Result"]] + [
            [row["id"], row["file"], row["line"], f"``{row['old']}``", f"``{row['new']}``", row["class"],
             f"``{row['test']}``", verdicts.get(row["id"], "not run")] for row in rows]:
        body += [f"   * - {cells[0]}"] + [f"     - {cell}" for cell in cells[1:]]
    head, rest = page.split(begin, 1)
    with open(PAGE, "w") as handle:
        handle.write(head + "\n".join(body + ["", end]) + rest.split(end, 1)[1])


def page_verdicts():
    """The result column of the page, so that a draw keeps the recorded verdicts."""
    page = open(PAGE).read()
    cells = re.findall(r"^   \* - (M\d+)\n(?:     - .*\n){6}     - (.*)$", page, re.M)
    return dict(cells)


def changed_lines(unit, revision):
    """Line numbers of the unit that differ from the given revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", unit], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        die(f"git diff against {revision} failed: {result.stderr.strip()}")
    lines = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        lines.update(range(int(start), int(start) + int(count if count else 1)))
    return lines


def command_draw(arguments):
    unit = os.path.relpath(os.path.abspath(arguments.unit), ROOT)
    if not os.path.isfile(os.path.join(ROOT, unit)):
        die(f"no such unit file {unit}")
    base = os.path.splitext(os.path.basename(unit))[0]

    # Submodules such as hc_ftq_fetch share the testbench of their parent unit
    owners = [name for name in UNIT_TESTS if base == name or base.startswith(name + "_")]
    test = arguments.test or (UNIT_TESTS[max(owners, key=len)] if owners else None)
    if not test:
        die(f"no unit test known for {base}, give --test")

    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    changed = changed_lines(unit, arguments.since) if arguments.since else None
    pools = {"control": [], "data": []}
    texts = {}
    for number, text in candidate_lines(os.path.join(ROOT, unit)):
        if (unit, number) not in taken and (changed is None or number in changed):
            pools[classify(text)].append(str(number))
            texts[number] = text
    wanted = {"control": arguments.control, "data": arguments.count - arguments.control}
    for kind in pools:
        if wanted[kind] < 0 or len(pools[kind]) < wanted[kind]:
            die(f"{unit} has {len(pools[kind])} {kind} candidates, {wanted[kind]} asked")

    identifier = max([int(row["id"][1:]) for row in rows], default=0) + 1
    for kind in ("control", "data"):
        for picked in shuf(pools[kind], wanted[kind], f"{unit} {kind}"):
            number = int(picked)
            text = texts[number]
            faults = candidate_faults(text)
            names = [entry[0] for entry in OPERATORS]
            operator = shuf(sorted({name for name, _ in faults}, key=names.index), 1, f"{unit} {number} operator")[0]
            places = [str(index) for index, (name, _) in enumerate(faults) if name == operator]
            chosen = int(shuf(places, 1, f"{unit} {number} place")[0])
            comment = text[len(strip_comment(text)):]
            new_text = faults[chosen][1].strip() + (" " + comment if comment else "")
            row = {"id": f"M{identifier:03d}", "file": unit, "line": str(number), "old": text.strip(),
                   "new": new_text.strip(), "class": kind, "test": test, "waiver": ""}
            rows.append(row)
            identifier += 1
            print(f"{row['id']} {unit}:{number} [{kind}, {operator}]\n    - {row['old']}\n    + {row['new']}")
    write_table(rows, page_verdicts())


# Running
def locate(file_name, old, near, tree):
    """Line number of old text in the tree, the copy nearest to the recorded line, or None."""
    path = os.path.join(tree, file_name)
    lines = [text.strip() for text in open(path).read().split("\n")] if os.path.exists(path) else []
    matches = [index + 1 for index, text in enumerate(lines) if text == old.strip()]
    return min(matches, key=lambda found: abs(found - near)) if matches else None


def mutate(source_path, target_path, number, new_text, module=None):
    lines = open(source_path).read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + new_text
    body = "\n".join(lines)
    if module:
        body, renamed = re.subn(rf"^module {module}\b", f"module {module}_mutant", body, count=1, flags=re.M)
        if not renamed:
            die(f"no module {module} in {source_path}")
    with open(target_path, "w") as handle:
        handle.write(body)


def run(command, cwd, timeout, environment=None):
    """Exit status and output of a shell command, with 'timeout' when the wall-clock limit ran out."""
    process = subprocess.Popen(command, shell=True, cwd=cwd, env=environment, text=True, start_new_session=True,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    try:
        return process.communicate(timeout=timeout)[0], process.returncode
    except subprocess.TimeoutExpired:
        # The simulators run below the shell, so the whole group goes
        os.killpg(process.pid, signal.SIGKILL)
        return process.communicate()[0], "timeout"


# Verilator's own make reads MAKEFLAGS. The unit testbenches inline every task
# into one huge function, which takes minutes at -Os and seconds at -O0.
# OPT_SLOW keeps Verilator's empty default, which the compiler takes as -O0.
# Spelled like OPT_FAST, it would make ccache file the fast and the slow
# precompiled header under one key and hand a copy the wrong one, so that
# none of its fast objects hit.
TEST_ENVIRONMENT = dict(os.environ, MAKEFLAGS="OPT_FAST=-O0 OPT_GLOBAL=-O0",
                        GIT_CEILING_DIRECTORIES=WORK, TMPDIR="/tmp")
for name in ("MFLAGS", "MAKELEVEL"):
    TEST_ENVIRONMENT.pop(name, None)

# Every copy rebuilds its whole testbench, and only the C++ of the faulty module
# differs from the baseline build, so the compiles go through ccache where it is
# installed. The base folder makes the copies' absolute paths hash alike.
CACHE = os.path.join(ROOT, "build", "ccache")
if shutil.which("ccache"):
    TEST_ENVIRONMENT.update(OBJCACHE="ccache", CCACHE_DIR=CACHE, CCACHE_BASEDIR=ROOT, CCACHE_NOHASHDIR="1")

# Verilator groups its C++ into as many files as build jobs by default, so a
# one-line fault recompiled half of the model. Small files and functions keep
# a fault's change to a few objects, and ccache supplies the rest. Inlining
# puts every module into one class, and the DFG pass numbers its temporaries
# across the whole design, so either one shifts names in every file after a
# fault. Without both, a copy recompiles only the module it changed.
SPLIT = "-fno-inline -fno-dfg --output-groups 0 --output-split 3000 --output-split-cfuncs 3000"
TEST_ENVIRONMENT.update(TB_EXTRA=SPLIT, UNIT_EXTRA=SPLIT)

# Plain builds without coverage, which would only slow the test down
TEST_ENVIRONMENT["COVERAGE"] = "0"

# A row is killed by its first failing test, so the top-level script starts no
# further test after one
TEST_ENVIRONMENT["STOP_AT_FAIL"] = "1"


def copy_tree(name):
    tree = os.path.join(WORK, name)
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, symlinks=True, ignore=lambda folder, names:
                    [entry for entry in names if folder == ROOT and entry in (".git", "build")])
    return tree


def lint(tree, unit):
    return run(f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl/include -y rtl/core -y rtl/common {unit}",
               tree, 600)


def baseline(commands, units, timeout, name):
    """The unfaulted copy must lint and pass each test command, or no mutant under it can be judged.

    Top-level commands that differ only in their name filter share one run of
    all their tests, so the testbench is built once and a test that several
    rows name runs once. That run has the time limits of all those commands,
    goes on past a failure, and a command passes when its filter selects a test
    and every test it selects passed or is a known failure.
    """
    tree = copy_tree(name)
    for unit in units:
        output, status = lint(tree, unit)
        if status != 0:
            print(f"baseline: {unit} does not lint\n{output[-2000:]}", flush=True)
            return {command: False for command in commands}
    started = time.time()
    if len(commands) == 1:
        output, status = run(commands[0], tree, timeout, TEST_ENVIRONMENT)
        passing = {commands[0]: status == 0}
    else:
        filters = {command: TOP_COMMAND.match(command).group(1) for command in commands}
        output, status = run(f"dv/run_tests.sh '{'|'.join(filters.values())}'", tree, timeout * len(commands),
                             dict(TEST_ENVIRONMENT, STOP_AT_FAIL="0"))
        outcomes = {test: outcome for outcome, test in re.findall(r"^(PASS|FAIL|KNOWN|SKIP) +(\S+)", output, re.M)}
        passing = {}
        for command, pattern in filters.items():
            selected = [outcomes[test] for test in outcomes if re.search(pattern, test)]
            passing[command] = (status != "timeout" and bool(selected)
                                and all(outcome in ("PASS", "KNOWN") for outcome in selected))
    seconds = time.time() - started
    for command in commands:
        print(f"baseline: '{command}' {'passes' if passing[command] else f'fails ({status})'} in {seconds:.0f} s",
              flush=True)
    if not all(passing.values()):
        print(output[-2000:], flush=True)
    shutil.rmtree(tree, ignore_errors=True)
    return passing


def run_error(status, output):
    """Why a failed test run says nothing about the fault, or None when its failure is the test's own.

    A shell gives 128 + N for a command that died by signal N, and Python a
    negative status when the shell itself did.
    """
    if not isinstance(status, int) or status == 0:
        return None
    if status < 0:
        return f"killed by signal {-status}"
    if status > 128:
        return f"killed by signal {status - 128}"
    if status == 127:
        return "command not found"
    lines = [text.strip() for text in output.splitlines() if RUN_ERROR.search(text)]
    return lines[0] if lines else None


def judge(row, number, timeout):
    tree = copy_tree(row["id"])
    path = os.path.join(tree, row["file"])
    mutate(path, path, number, row["new"])
    started = time.time()
    output, status = lint(tree, row["file"])
    if run_error(status, output):
        verdict, note = "error", f"the lint run did not finish: {run_error(status, output)}"
    elif status != 0:
        verdict, note = "no-build", "lint error"
    else:
        output, status = run(row["test"], tree, timeout, TEST_ENVIRONMENT)
        mentioned = re.search(rf"%(Error|Warning)[-\w]*: \S*{re.escape(os.path.basename(row['file']))}:{number}:",
                              output)
        error = run_error(status, output)
        if status == "timeout":
            verdict, note = "timeout", f"over {timeout} s, not a kill"
        elif error:
            verdict, note = "error", f"the test did not run to a verdict: {error}"
        elif status != 0 and mentioned:
            verdict, note = "no-build", "the test build rejected the mutated line"
        elif status != 0 and re.search(r"^build failed", output, re.M):
            verdict, note = "no-build", "the test build failed"
        elif status != 0:
            verdict, note = "killed", f"exit {status}"
        elif row["waiver"].startswith("equivalent"):
            verdict, note = prove(row, number)
        elif row["waiver"]:
            verdict, note = "waived", row["waiver"]
        else:
            verdict, note = "survived", "the test passed with the fault in place"
    shutil.rmtree(tree, ignore_errors=True)
    seconds = time.time() - started
    print(f"{row['id']} {verdict} ({seconds:.0f} s) {row['file']}:{number} {note}", flush=True)
    return {"id": row["id"], "verdict": verdict, "seconds": f"{seconds:.0f}", "note": note}


def prove(row, number):
    """Prove the row with the SymbiYosys harness of its unit, then check that the harness can fail.

    The harness reads the committed unit and a copy with the fault whose module
    is renamed <unit>_mutant. Its refute line names a change that the proof must
    reject with a counterexample, written as old text ==> new text.
    """
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    harness = os.path.join(PROOFS, module + ".sby")
    if not os.path.isfile(harness):
        return "survived", f"no proof harness {os.path.relpath(harness, ROOT)}"
    config = open(harness).read()
    refutes = re.findall(r"^# refute: (.*?) ==> (.*)$", config, re.M)
    if not refutes:
        return "survived", "the harness names no refuting change"

    # Source paths of the harness are relative to its folder
    section = None
    lines = []
    for text in config.split("\n"):
        if text.startswith("["):
            section = text.strip()
        elif section == "[files]" and text.strip() and not text.startswith("#"):
            name, path = (text.split() * 2)[:2]
            if os.path.exists(os.path.join(PROOFS, path)):
                text = f"{name} {os.path.normpath(os.path.join(PROOFS, path))}"
        lines.append(text)

    source = os.path.join(ROOT, row["file"])
    started = time.time()
    runs = [(row["id"], number, row["new"], 0)]
    for index, (old, new) in enumerate(refutes):
        line = locate(row["file"], old, number, ROOT)
        if line is None:
            return "survived", f"refuting line not found: {old}"
        runs.append((f"{row['id']}-refute{index}", line, new, 2))
    for name, line, new, expected in runs:
        folder = os.path.join(WORK, "proof-" + name)
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        with open(os.path.join(folder, "proof.sby"), "w") as handle:
            handle.write("\n".join(lines))
        mutate(source, os.path.join(folder, f"{module}_mutant.v"), line, new.strip(), module)
        output, status = run("sby -f proof.sby", folder, 3600, dict(os.environ, TMPDIR="/tmp"))
        # sby returns 0 for a proof and 2 for a counterexample, anything else is undecided
        if status != expected:
            what = "the proof did not pass" if expected == 0 else "a refuting change was not rejected"
            print(f"{name}: {what} (sby status {status})\n" + "\n".join(output.strip().split("\n")[-8:]))
            return "survived", what
    return "equivalent", f"proved, and {len(refutes)} refuting change(s) rejected, {time.time() - started:.0f} s"


def command_run(arguments):
    rows = read_table()
    wanted = arguments.id.split(",") if arguments.id else [row["id"] for row in rows]
    unknown = set(wanted) - {row["id"] for row in rows}
    if unknown or not wanted:
        die(f"no mutant {' '.join(sorted(unknown))}")
    selected = [row for row in rows if row["id"] in wanted]
    waived = [row["id"] for row in rows if row["waiver"] and not row["waiver"].startswith("equivalent")]
    if len(waived) > MAX_WAIVERS:
        die(f"{len(waived)} waivers ({' '.join(waived)}), at most {MAX_WAIVERS} are allowed")
    os.makedirs(WORK, exist_ok=True)
    started = time.time()

    # A line that moved is found again by its text
    results = {}
    located = []
    for row in selected:
        number = locate(row["file"], row["old"], int(row["line"]), ROOT)
        if number is None:
            results[row["id"]] = {"id": row["id"], "verdict": "line-gone", "seconds": "0",
                                  "note": f"{row['file']} no longer holds the line"}
            print(f"{row['id']} line gone: {row['file']} no longer holds '{row['old']}'")
        else:
            located.append((row, number))

    # One baseline for the top-level commands, started first because it is the
    # longest, and one for each other command
    tests = sorted({row["test"] for row, _ in located})
    top = [test for test in tests if TOP_COMMAND.match(test)]
    groups = ([top] if top else []) + [[test] for test in tests if test not in top]
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        baselines = {}
        for index, group in enumerate(groups):
            units = sorted({row["file"] for row, _ in located if row["test"] in group})
            future = pool.submit(baseline, group, units, arguments.timeout, f"baseline-{index}")
            baselines.update({test: future for test in group})

        # A row waits for its own baseline only. The unit rows go first, so they
        # run while the top-level baseline is still going. Every baseline is
        # queued ahead of every row, so a waiting row never blocks one.
        def judge_after_baseline(row, number):
            if not baselines[row["test"]].result()[row["test"]]:
                return {"id": row["id"], "verdict": "baseline-fail", "seconds": "0",
                        "note": "the test fails without the fault"}
            return judge(row, number, arguments.timeout)

        ordered = sorted(located, key=lambda pair: bool(TOP_COMMAND.match(pair[0]["test"])))
        for result in pool.map(lambda pair: judge_after_baseline(*pair), ordered):
            results[result["id"]] = result

    with open(os.path.join(WORK, "results.tsv"), "w", newline="") as handle:
        writer = csv.DictWriter(handle, ["id", "verdict", "seconds", "note"], delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(results[row["id"]] for row in selected)
    if arguments.record:
        verdicts = page_verdicts()
        verdicts.update({key: value["verdict"] for key, value in results.items()})
        write_table(rows, verdicts)

    counts = {}
    for result in results.values():
        counts[result["verdict"]] = counts.get(result["verdict"], 0) + 1
    print(" ".join(f"{key}={value}" for key, value in sorted(counts.items()))
          + f" in {time.time() - started:.0f} s with {arguments.jobs} jobs")
    failing = [f"{key} ({value['verdict']})" for key, value in sorted(results.items())
               if value["verdict"] not in PASSING]
    if failing:
        print("not killed, proved or waived: " + " ".join(failing))
    return 1 if failing else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw = commands.add_parser("draw", help="draw lines of one unit and append them to the table")
    draw.add_argument("--unit", required=True, help="RTL file, relative to the repository")
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--control", type=int, required=True, help="how many of them in control logic")
    draw.add_argument("--test", help="test command, run from the repository root")
    draw.add_argument("--since", help="draw only lines changed since this git revision")
    run_parser = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    run_parser.add_argument("--id", help="one mutant or a comma-separated list, all by default")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="mutants run at once")
    run_parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    run_parser.add_argument("--record", action="store_true", help="write the verdicts into the page's table")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        command_draw(arguments)
        return 0
    if arguments.jobs < 1:
        die("--jobs must be at least 1")
    return command_run(arguments)


if __name__ == "__main__":
    sys.exit(main())
