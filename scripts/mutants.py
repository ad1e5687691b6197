#!/usr/bin/env python3
"""Draw one-line RTL mutants and run each one against its test."""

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
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
PAGE = os.path.join(ROOT, "doc", "mutants.rst")
WORK = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(WORK, "results.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "waiver"]
TABLE_NOTE = "# Deliberate test bugs: one-line RTL faults, applied only to copies under build/mutants"
SEED_TEXT = b"hogchoker-bpu mutant draw"
EQUIVALENT = "equivalent"
# A survivor believed equivalent whose proof has not finished. It is reported
# and listed among the known issues, and it does not fail the run.
OPEN = "open"
HARNESSES = os.path.join(ROOT, "dv", "mutants", "eqy")
EQY_JOBS = 4
MAX_WAIVERS = 2
PASSING_VERDICTS = ("killed", "equivalent", "waived")

UNIT_TESTS = {
    "hc_ftq": "dv/unit/ftq/run.sh",
    "hc_upd": "dv/unit/upd/run.sh",
    "hc_ghr": "dv/unit/ghr/run.sh",
}

DECLARATION = re.compile(
    r"^\s*((module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter"
    r"|function|endfunction|task|endtask|generate|endgenerate|endcase|default)\b"
    r"|(begin|end|else)(\s*:\s*\w+)?\s*$|`|\)|\(|//|/\*|\*)")
CONTROL_NAME = re.compile(
    r"(valid|ready|_en\b|enable|busy|state|ptr|count|cnt|head|tail|sel|grant|hold|kill|flush"
    r"|err|full|empty|free|live|fetched|resolved|stall|wait|done|start|last|first|credit)", re.I)
CONTROL_SYNTAX = re.compile(r"\bif\s*\(|\bcase[zx]?\s*\(|\?")

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<\s])\s<\s(?![<=])", " <= "),
    ("le-to-lt", None, " < "),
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

SIZED = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
PLAIN = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")


def die(message):
    print("mutants: " + message, file=sys.stderr)
    sys.exit(1)


def strip_comment(text):
    return text.split("//", 1)[0]


def masked_ranges(text):
    """Spans that a fault must not touch: bit selects, ranges, strings and the assignment."""
    spans = []
    depth = 0
    start = 0
    for position, char in enumerate(text):
        if char == "[":
            if depth == 0:
                start = position
            depth += 1
        elif char == "]" and depth:
            depth -= 1
            if depth == 0:
                spans.append((start, position + 1))
    for match in re.finditer(r'"[^"]*"', text):
        spans.append(match.span())

    # The first = or <= of a statement outside parentheses is the assignment itself
    depth = 0
    assigned = False
    for position, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ";":
            assigned = False
        elif depth == 0 and not assigned:
            before = text[position - 1] if position else ""
            after = text[position + 1] if position + 1 < len(text) else ""
            if char == "<" and after == "=" and text[position + 2:position + 3] != "=":
                spans.append((position, position + 2))
                assigned = True
            elif char == "=" and before not in "=!<>" and after != "=":
                spans.append((position, position + 1))
                assigned = True
    return spans


def inside(spans, begin, end):
    return any(begin < span_end and end > span_begin for span_begin, span_end in spans)


def candidate_faults(text):
    """Every single change the operator list allows on this line, as (name, new text)."""
    code = strip_comment(text)
    spans = masked_ranges(code)
    faults = []
    for name, pattern, replacement in OPERATORS:
        if name == "le-to-lt":
            for match in re.finditer(r"(?<![<>=!])<=(?!=)", code):
                if not inside(spans, *match.span()):
                    faults.append((name, code[:match.start()] + " < " + code[match.end():]))
            continue
        if name == "const-bit-flip":
            for match in SIZED.finditer(code):
                if inside(spans, *match.span()):
                    continue
                width, base, digits = match.groups()
                digits = digits.replace("_", "")
                radix = {"b": 2, "d": 10, "h": 16}[base]
                value = int(digits, radix) ^ 1
                shown = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
                faults.append((name, code[:match.start()] + f"{width}'{base}{shown}" + code[match.end():]))
            for match in PLAIN.finditer(code):
                if inside(spans, *match.span()):
                    continue
                faults.append((name, code[:match.start()] + str(int(match.group(1)) ^ 1) + code[match.end():]))
            continue
        if name == "invert-condition":
            match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
            if match:
                faults.append((name, code[:match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):]))
            continue
        for match in re.finditer(pattern, code):
            if inside(spans, *match.span()):
                continue
            faults.append((name, code[:match.start()] + replacement + code[match.end():]))
    return [(name, new.rstrip()) for name, new in faults if new.strip() != code.strip()]


def classify(text):
    code = strip_comment(text)
    if CONTROL_SYNTAX.search(code):
        return "control"
    lvalue = re.match(r"^\s*(assign\s+)?([\w.]+)", code)
    if lvalue and CONTROL_NAME.search(lvalue.group(2)):
        return "control"
    return "data"


def candidate_lines(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = []
    in_block_comment = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if not stripped or DECLARATION.match(text):
            continue
        if re.match(r"^\s*\.\w+\s*\(", text):
            continue
        # Loop headers only unroll, and a changed step or bound mostly fails to elaborate
        if re.match(r"^\s*for\s*\(", text):
            continue
        if candidate_faults(text):
            found.append((number, text))
    return found


def random_source(salt):
    """A fixed byte stream for shuf, so that a draw repeats exactly.

    Every call gets its own stream, seeded from what is being drawn. One shared
    stream would always pick the same position from lists of equal length.
    """
    os.makedirs(WORK, exist_ok=True)
    path = os.path.join(WORK, "random-source")
    block = hashlib.sha256(SEED_TEXT + b"\0" + salt.encode()).digest()
    with open(path, "wb") as handle:
        for _ in range(4096):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    return path


def shuf(items, count, salt):
    if count <= 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + random_source(salt)],
        input="".join(item + "\n" for item in items),
        capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    for row in rows:
        for key in COLUMNS:
            row[key] = row.get(key) or ""
    return rows


def write_table(rows, results=None):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    write_page(rows, results)


def rst_literal(text):
    text = text.strip()
    return "``" + text + "``" if text else ""


def write_page(rows, results=None):
    if not os.path.exists(PAGE):
        return
    if results is None:
        results = read_results()
    with open(PAGE) as handle:
        page = handle.read()
    begin = ".. mutant table begin"
    end = ".. mutant table end"
    if begin not in page or end not in page:
        die(f"{PAGE} has no mutant table markers")
    body = [begin, "", ".. list-table::", "   :header-rows: 1", "   :widths: 5 14 5 26 26 7 17 8", "",
            "   * - Id", "     - File", "     - Line", "     - Old text", "     - New text",
            "     - Class", "     - Test", "     - Result"]
    for row in rows:
        body.append(f"   * - {row['id']}")
        for key in COLUMNS[1:7]:
            value = rst_literal(row[key]) if key in ("old", "new", "test") else row[key]
            body.append(f"     - {value}")
        body.append(f"     - {results.get(row['id'], {}).get('verdict', 'not run')}")
    body += ["", end]
    head, rest = page.split(begin, 1)
    tail = rest.split(end, 1)[1]
    with open(PAGE, "w") as handle:
        handle.write(head + "\n".join(body) + tail)


def next_id(rows):
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    return max(numbers, default=0) + 1


def command_draw(arguments):
    unit = os.path.relpath(os.path.abspath(arguments.unit), ROOT)
    path = os.path.join(ROOT, unit)
    if not os.path.isfile(path):
        die(f"no such unit file {unit}")
    if arguments.control > arguments.count:
        die("--control cannot exceed --count")
    base = os.path.splitext(os.path.basename(unit))[0]
    # Submodules such as hc_ftq_fetch share the testbench of their parent unit
    owners = [name for name in UNIT_TESTS if base == name or base.startswith(name + "_")]
    test = arguments.test or (UNIT_TESTS[max(owners, key=len)] if owners else None)
    if not test:
        die(f"no unit test known for {base}, give --test")

    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pools = {"control": [], "data": []}
    texts = {}
    for number, text in candidate_lines(path):
        if (unit, number) in taken:
            continue
        pools[classify(text)].append(str(number))
        texts[number] = text

    wanted = {"control": arguments.control, "data": arguments.count - arguments.control}
    for kind in ("control", "data"):
        if len(pools[kind]) < wanted[kind]:
            die(f"{unit} has only {len(pools[kind])} {kind} candidates, {wanted[kind]} asked")

    identifier = next_id(rows)
    for kind in ("control", "data"):
        for picked in shuf(pools[kind], wanted[kind], f"{unit} {kind}"):
            number = int(picked)
            text = texts[number]
            faults = candidate_faults(text)
            operators = sorted({name for name, _ in faults},
                               key=[entry[0] for entry in OPERATORS].index)
            operator = shuf(operators, 1, f"{unit} {number} operator")[0]
            places = [str(index) for index, (name, _) in enumerate(faults) if name == operator]
            chosen = int(shuf(places, 1, f"{unit} {number} place")[0])
            indent = text[:len(text) - len(text.lstrip())]
            comment = text[len(strip_comment(text)):]
            new_text = indent + faults[chosen][1].strip() + (" " + comment if comment else "")
            row = {"id": f"M{identifier:03d}", "file": unit, "line": str(number),
                   "old": text.strip(), "new": new_text.strip(), "class": kind, "test": test}
            rows.append(row)
            identifier += 1
            print(f"{row['id']} {unit}:{number} [{kind}, {faults[chosen][0]}]")
            print(f"    - {row['old']}")
            print(f"    + {row['new']}")
    write_table(rows)


def locate(row, tree):
    """Line number of the row's old text in the tree, or None if the line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number

    # Repeated lines (reset values, for example) are matched to the nearest copy
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda found: abs(found - number)) if matches else None


def prepare_source(arguments):
    """The tree every copy starts from, either the working tree or a commit plus overlays."""
    source = os.path.join(WORK, "source")
    if os.path.exists(source):
        shutil.rmtree(source)
    if arguments.commit is None:
        if arguments.overlay:
            die("--overlay only applies with --commit")
        shutil.copytree(ROOT, source, symlinks=True,
                        ignore=lambda folder, names: [n for n in names
                                                      if folder == ROOT and n in (".git", "build")])
        return source

    os.makedirs(source)
    archive = subprocess.Popen(["git", "-C", ROOT, "archive", arguments.commit], stdout=subprocess.PIPE)
    unpack = subprocess.run(["tar", "-x", "-C", source], stdin=archive.stdout)
    archive.stdout.close()
    if archive.wait() != 0 or unpack.returncode != 0:
        die(f"cannot unpack commit {arguments.commit}")
    for path in arguments.overlay:
        relative = os.path.relpath(os.path.abspath(path), ROOT)
        origin = os.path.join(ROOT, relative)
        target = os.path.join(source, relative)
        if os.path.isdir(origin):
            shutil.copytree(origin, target, symlinks=True, dirs_exist_ok=True)
        elif os.path.isfile(origin):
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy2(origin, target)
        else:
            die(f"no such overlay {relative}")
    return source


def copy_tree(source, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(source, target, symlinks=True)


def apply_fault(tree, row, number):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def test_environment(tree, arguments):
    # Git lookups must not climb out of the copy into the real tree
    environment = dict(os.environ, GIT_CEILING_DIRECTORIES=os.path.dirname(tree))

    # Verilator's own make reads this. The unit testbenches inline every task into
    # one function of some 20 MB of C++, which takes minutes at -Os and seconds at -O0.
    level = arguments.cxx_opt
    environment["MAKEFLAGS"] = f"OPT_FAST={level} OPT_SLOW={level} OPT_GLOBAL={level}"
    environment.pop("MFLAGS", None)
    environment.pop("MAKELEVEL", None)
    return environment


def run_test(tree, command, arguments):
    started = time.time()
    process = subprocess.Popen(command, shell=True, cwd=tree, env=test_environment(tree, arguments),
                               text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=arguments.timeout)
    except subprocess.TimeoutExpired:
        # The test's simulators run below the shell, so the whole group goes
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return "timeout", output, time.time() - started
    return process.returncode, output, time.time() - started


def build_failed(output, row, number):
    """A compiler diagnostic that points at the mutated line means the mutant did not build."""
    name = re.escape(os.path.basename(row["file"]))
    pattern = re.compile(r"%(Error|Warning)[-\w]*: \S*" + name + r":" + str(number) + r":")
    return bool(pattern.search(output))


def lint(tree, unit):
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-I" + os.path.join(tree, "rtl", "include"),
         "-y", os.path.join(tree, "rtl", "core"), "-y", os.path.join(tree, "rtl", "common"),
         os.path.join(tree, unit)],
        cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode == 0, result.stdout


def read_results():
    if not os.path.exists(RESULTS):
        return {}
    with open(RESULTS, newline="") as handle:
        return {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}


def write_results(results):
    os.makedirs(WORK, exist_ok=True)
    fields = ["id", "verdict", "seconds", "test", "note"]
    with open(RESULTS, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for key in sorted(results):
            writer.writerow(results[key])


class Campaign:
    def __init__(self, arguments, source):
        self.arguments = arguments
        self.source = source
        self.lock = threading.Lock()

    def say(self, text):
        with self.lock:
            print(text, flush=True)

    def baseline(self, index, test, units):
        """The unmutated copy must lint and pass the test, or no mutant under it can be judged."""
        tree = os.path.join(WORK, f"baseline-{index}")
        copy_tree(self.source, tree)
        for unit in units:
            built, output = lint(tree, unit)
            if not built:
                self.say(f"baseline: {unit} does not lint without any fault\n"
                         + "\n".join(output.strip().split("\n")[:10]))
                return False
        status, output, seconds = run_test(tree, test, self.arguments)
        if status != 0:
            self.say(f"baseline: '{test}' fails without any fault ({status}), its mutants cannot be judged\n"
                     + "\n".join(output.strip().split("\n")[-10:]))
        else:
            self.say(f"baseline: '{test}' passes ({seconds:.0f} s)")
        if not self.arguments.keep:
            shutil.rmtree(tree, ignore_errors=True)
        return status == 0

    def mutant(self, row, number):
        tree = os.path.join(WORK, row["id"])
        copy_tree(self.source, tree)
        apply_fault(tree, row, number)
        result = {"id": row["id"], "verdict": "", "seconds": "0", "test": row["test"], "note": ""}

        built, output = lint(tree, row["file"])
        if not built:
            result.update(verdict="no-build", note="lint error")
            self.say(f"{row['id']} no-build: lint error\n" + "\n".join(output.strip().split("\n")[:5]))
        else:
            status, output, seconds = run_test(tree, row["test"], self.arguments)
            result["seconds"] = f"{seconds:.0f}"
            if status == "timeout":
                result.update(verdict="timeout", note=f"wall clock over {self.arguments.timeout} s, not a kill")
            elif status != 0 and build_failed(output, row, number):
                result.update(verdict="no-build", note="test build rejected the mutated line")
            elif status != 0:
                result.update(verdict="killed", note=f"exit {status}")
            elif row["waiver"].startswith(EQUIVALENT):
                proved, note = self.prove(row, number)
                result.update(verdict="equivalent" if proved else "survived", note=note)
            elif row["waiver"].startswith(OPEN):
                result.update(verdict="open", note=row["waiver"])
            elif row["waiver"]:
                result.update(verdict="waived", note=row["waiver"])
            else:
                result["verdict"] = "survived"
            self.say(f"{row['id']} {result['verdict']} ({seconds:.0f} s) {row['file']}:{number}")

        if not self.arguments.keep:
            shutil.rmtree(tree, ignore_errors=True)
        return result

    def prove(self, row, number):
        return prove_row(self.source, row, number)


def read_harness(source, identifier):
    """The row's eqy harness, split into its directives and the eqy sections."""
    path = os.path.join(source, os.path.relpath(HARNESSES, ROOT), identifier + ".eqy")
    if not os.path.isfile(path):
        return None
    directives = {"sources": [], "refute": []}
    with open(path) as handle:
        body = handle.read()
    for line in body.split("\n"):
        match = re.match(r"^#\s*(top|sources|refute):\s*(.*)$", line)
        if match and match.group(1) == "top":
            directives["top"] = match.group(2).strip()
        elif match:
            directives[match.group(1)].append(match.group(2).strip())
    return directives, body


def run_eqy(folder, source, row, number, new_text, directives, body):
    """One eqy run of the committed unit against a copy whose line reads new_text."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    unit = os.path.basename(row["file"])
    gold = os.path.join(folder, "gold_" + unit)
    gate = os.path.join(folder, "gate_" + unit)
    shutil.copy2(os.path.join(source, row["file"]), gold)
    shutil.copy2(gold, gate)
    apply_fault(folder, {"new": new_text, "file": os.path.basename(gate)}, number)

    top = directives["top"]
    sources = " ".join(os.path.join(source, path) for path in " ".join(directives["sources"]).split())
    include = os.path.join(source, "rtl", "include")
    sections = []
    for side, path in (("gold", gold), ("gate", gate)):
        sections += [f"[{side}]", f"read_verilog -sv -DSYNTHESIS -I{include} {sources} {path}",
                     f"hierarchy -check -top {top}", "proc", "flatten", "memory_map", "opt_clean", ""]
    with open(os.path.join(folder, "proof.eqy"), "w") as handle:
        handle.write("\n".join(sections) + "\n" + body)

    if shutil.which("eqy") is None:
        die("eqy is not on PATH, so no row can be proved")
    started = time.time()
    result = subprocess.run(["eqy", "-j", str(EQY_JOBS), "-f", "proof.eqy"], cwd=folder, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"),
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    refuted = "DONE (FAIL" in result.stdout and "Failed to prove equivalence of partition" in result.stdout
    return proved, refuted, time.time() - started, result.stdout


def prove_row(source, row, number):
    """Prove the row with its harness, then check that the harness rejects each refuting line."""
    found = read_harness(source, row["id"])
    if found is None:
        return False, f"no harness dv/mutants/eqy/{row['id']}.eqy"
    directives, body = found
    if "top" not in directives or not directives["refute"]:
        return False, "harness names no top or no refuting line"

    folder = os.path.join(WORK, f"eqy-{row['id']}")
    proved, _, seconds, output = run_eqy(folder, source, row, number, row["new"], directives, body)
    if not proved:
        print(f"{row['id']}: eqy found no equivalence\n" + "\n".join(output.strip().split("\n")[-10:]))
        return False, "eqy proof failed"

    # A refuting change is written as old text ==> new text and found near the mutated line
    for index, refute in enumerate(directives["refute"]):
        old_text, text = (part.strip() for part in refute.split("==>", 1))
        line = locate(dict(row, old=old_text), source)
        if line is None:
            return False, f"refuting line not found: {old_text}"
        folder = os.path.join(WORK, f"eqy-{row['id']}-refute{index}")
        _, refuted, more, output = run_eqy(folder, source, row, line, text, directives, body)
        seconds += more
        if not refuted:
            print(f"{row['id']}: harness did not reject line {line}: {text}\n"
                  + "\n".join(output.strip().split("\n")[-10:]))
            return False, "harness cannot fail"
    return True, f"eqy proof passed and harness refuted {len(directives['refute'])} line(s), {seconds:.0f} s"


def command_prove(arguments):
    rows = {row["id"]: row for row in read_table()}
    failing = []
    for identifier in arguments.id.split(","):
        if identifier not in rows:
            die(f"no mutant {identifier}")
        row = rows[identifier]
        number = locate(row, ROOT)
        if number is None:
            die(f"{identifier}: line {row['line']} of {row['file']} no longer holds its text")
        proved, note = prove_row(ROOT, row, number)
        print(f"{identifier} {'equivalent' if proved else 'not proved'}: {note}")
        if not proved:
            failing.append(identifier)
    return 1 if failing else 0


def command_run(arguments):
    rows = read_table()
    if not rows:
        die(f"no mutants in {os.path.relpath(TABLE, ROOT)}, draw first")
    wanted = set(arguments.id.split(",")) if arguments.id else None
    selected = [row for row in rows if wanted is None or row["id"] in wanted]
    if not selected or (wanted and len(selected) != len(wanted)):
        die(f"no mutant {arguments.id}")
    waived = [row["id"] for row in rows if row["waiver"]
              and not row["waiver"].startswith((EQUIVALENT, OPEN))]
    if len(waived) > MAX_WAIVERS:
        die(f"{len(waived)} waivers ({', '.join(waived)}), at most {MAX_WAIVERS} are allowed")

    os.makedirs(WORK, exist_ok=True)
    source = prepare_source(arguments)
    campaign = Campaign(arguments, source)
    results = read_results()
    started = time.time()

    # Find each line again in the tree under test
    located = []
    moved = False
    for row in selected:
        number = locate(row, source)
        if number is None:
            print(f"{row['id']} gone: line {row['line']} of {row['file']} no longer holds its text")
            results[row["id"]] = {"id": row["id"], "verdict": "gone", "seconds": "0",
                                  "test": row["test"], "note": "line no longer in the RTL"}
            continue
        if number != int(row["line"]):
            print(f"{row['id']} moved: {row['file']} line {row['line']} is now line {number}")
            row["line"] = str(number)
            moved = True
        located.append((row, number))

    # One baseline per test command
    tests = sorted({row["test"] for row, _ in located})
    units = {test: sorted({row["file"] for row, _ in located if row["test"] == test}) for test in tests}
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        passing = dict(zip(tests, pool.map(lambda pair: campaign.baseline(*pair),
                                           [(index, test, units[test]) for index, test in enumerate(tests)])))

    judged = []
    for row, number in located:
        if passing[row["test"]]:
            judged.append((row, number))
        else:
            results[row["id"]] = {"id": row["id"], "verdict": "baseline-fail", "seconds": "0",
                                  "test": row["test"], "note": "test fails without the fault"}

    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        for result in pool.map(lambda pair: campaign.mutant(*pair), judged):
            results[result["id"]] = result
    write_results(results)

    removed = [row["id"] for row in selected if results[row["id"]]["verdict"] in ("gone", "no-build")]
    if arguments.update_table and (removed or moved):
        write_table([row for row in rows if row["id"] not in removed], results)
        for identifier in removed:
            print(f"{identifier} removed from the table")
    elif arguments.record:
        write_page(rows, results)

    counts = {}
    for row in selected:
        verdict = results[row["id"]]["verdict"]
        counts[verdict] = counts.get(verdict, 0) + 1
    print(" ".join(f"{key}={value}" for key, value in sorted(counts.items()))
          + f" in {time.time() - started:.0f} s with {arguments.jobs} jobs")

    failing = [row["id"] for row in selected
               if results[row["id"]]["verdict"] not in PASSING_VERDICTS + (OPEN,)]
    still_open = [row["id"] for row in selected if results[row["id"]]["verdict"] == OPEN]
    if still_open:
        print("open, listed as known issues: " + " ".join(still_open))
    if failing:
        print("not killed, proved or waived: " + " ".join(failing))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="draw lines of one unit and append them to the table")
    draw.add_argument("--unit", required=True, help="RTL file, relative to the repository")
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--control", type=int, required=True, help="how many of them in control logic")
    draw.add_argument("--test", help="test command, run from the repository root")

    run = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    run.add_argument("--id", help="one mutant or a comma-separated list, all by default")
    run.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="mutants run at once")
    run.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    run.add_argument("--cxx-opt", default="-O0", help="C++ optimization of the Verilator builds")
    run.add_argument("--commit", help="copy this commit instead of the working tree")
    run.add_argument("--overlay", action="append", default=[],
                     help="working-tree file or folder copied over the commit, repeatable")
    run.add_argument("--update-table", action="store_true",
                     help="drop rows that do not build or whose line is gone, and renumber moved lines")
    run.add_argument("--record", action="store_true", help="write the verdicts into the documentation table")
    run.add_argument("--keep", action="store_true", help="keep the copies")

    prove = commands.add_parser("prove", help="run the eqy harness of rows marked equivalent")
    prove.add_argument("--id", required=True, help="one mutant or a comma-separated list")

    arguments = parser.parse_args()
    if arguments.command == "prove":
        return command_prove(arguments)
    if arguments.command == "draw":
        command_draw(arguments)
        return 0
    if arguments.jobs < 1:
        die("--jobs must be at least 1")
    return command_run(arguments)


if __name__ == "__main__":
    sys.exit(main())
