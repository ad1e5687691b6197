#!/usr/bin/env python3
"""Draw one-line RTL mutants and run each one against its test."""

import argparse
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
WORK = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(WORK, "results.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "class", "test"]
TABLE_NOTE = "# Deliberate test bugs: one-line RTL faults, applied only to copies under build/mutants"
SEED_TEXT = b"hogchoker-bpu mutant draw"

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
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    write_page(rows)


def rst_literal(text):
    text = text.strip()
    return "``" + text + "``" if text else ""


def write_page(rows):
    if not os.path.exists(PAGE):
        return
    with open(PAGE) as handle:
        page = handle.read()
    begin = ".. mutant table begin"
    end = ".. mutant table end"
    if begin not in page or end not in page:
        die(f"{PAGE} has no mutant table markers")
    body = [begin, "", ".. list-table::", "   :header-rows: 1", "   :widths: 6 18 6 30 30 8 20", "",
            "   * - Id", "     - File", "     - Line", "     - Old text", "     - New text",
            "     - Class", "     - Test"]
    for row in rows:
        body.append(f"   * - {row['id']}")
        for key in COLUMNS[1:]:
            value = rst_literal(row[key]) if key in ("old", "new", "test") else row[key]
            body.append(f"     - {value}")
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
    test = arguments.test or UNIT_TESTS.get(base)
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


def locate(row):
    """Line number of the row's old text now, or None if the line is gone."""
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=lambda folder, names: [n for n in names if folder == ROOT and n in (".git", "build")])


def apply_fault(tree, row, number):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def run_test(tree, command, timeout):
    # Git lookups must not climb out of the copy into the real tree
    environment = dict(os.environ, GIT_CEILING_DIRECTORIES=os.path.dirname(tree))
    started = time.time()
    process = subprocess.Popen(command, shell=True, cwd=tree, env=environment, text=True,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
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


def lint_mutant(tree, row):
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-I" + os.path.join(tree, "rtl", "include"),
         "-y", os.path.join(tree, "rtl", "core"), "-y", os.path.join(tree, "rtl", "common"),
         os.path.join(tree, row["file"])],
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


def baseline(row, timeout, checked):
    """The unmutated copy must lint and pass the test, or no mutant of it can be judged."""
    key = (row["file"], row["test"])
    if key in checked:
        return checked[key]
    tree = os.path.join(WORK, "baseline")
    copy_tree(tree)
    built, lint_output = lint_mutant(tree, row)
    if not built:
        print(f"baseline: {row['file']} does not lint without any fault")
        print("\n".join(lint_output.strip().split("\n")[:10]))
        checked[key] = False
        return False
    status, output, _ = run_test(tree, row["test"], timeout)
    checked[key] = status == 0
    if status != 0:
        print(f"baseline: '{row['test']}' fails without any fault ({status}), its mutants cannot be judged")
        print("\n".join(output.strip().split("\n")[-10:]))
    return checked[key]


def command_run(arguments):
    rows = read_table()
    if not rows:
        die(f"no mutants in {os.path.relpath(TABLE, ROOT)}, draw first")
    selected = [row for row in rows if arguments.id in (None, row["id"])]
    if not selected:
        die(f"no mutant {arguments.id}")

    results = read_results()
    checked = {}
    removed = []
    moved = False
    failed_checks = 0
    for row in selected:
        number = locate(row)
        if number is None:
            print(f"{row['id']} removed: line gone from {row['file']}")
            removed.append(row["id"])
            continue
        if number != int(row["line"]):
            print(f"{row['id']} moved: {row['file']} line {row['line']} is now line {number}")
            row["line"] = str(number)
            moved = True
        if not baseline(row, arguments.timeout, checked):
            results[row["id"]] = {"id": row["id"], "verdict": "baseline-fail", "seconds": "0",
                                  "test": row["test"], "note": "test fails without the fault"}
            failed_checks += 1
            continue

        tree = os.path.join(WORK, row["id"])
        copy_tree(tree)
        apply_fault(tree, row, number)
        built, lint_output = lint_mutant(tree, row)
        if not built:
            print(f"{row['id']} removed: does not build")
            print("\n".join(lint_output.strip().split("\n")[:5]))
            removed.append(row["id"])
            results[row["id"]] = {"id": row["id"], "verdict": "no-build", "seconds": "0",
                                  "test": row["test"], "note": "lint error"}
            if not arguments.keep:
                shutil.rmtree(tree, ignore_errors=True)
            continue

        status, output, seconds = run_test(tree, row["test"], arguments.timeout)
        if status == "timeout":
            verdict, note = "timeout", f"wall clock over {arguments.timeout} s, not a kill"
        elif status != 0 and build_failed(output, row, number):
            verdict, note = "no-build", "test build rejected the mutated line"
            print(f"{row['id']} removed: does not build in its test")
            removed.append(row["id"])
        elif status != 0:
            verdict, note = "killed", f"exit {status}"
        else:
            verdict, note = "survived", ""
        results[row["id"]] = {"id": row["id"], "verdict": verdict, "seconds": f"{seconds:.0f}",
                              "test": row["test"], "note": note}
        print(f"{row['id']} {verdict} ({seconds:.0f} s) {row['file']}:{number}")
        if not arguments.keep:
            shutil.rmtree(tree, ignore_errors=True)
        write_results(results)

    if removed or moved:
        write_table([row for row in rows if row["id"] not in removed])
    write_results(results)
    counts = {}
    for row in selected:
        verdict = results.get(row["id"], {}).get("verdict", "removed")
        counts[verdict] = counts.get(verdict, 0) + 1
    print(" ".join(f"{key}={value}" for key, value in sorted(counts.items())))
    return 1 if failed_checks else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="draw lines of one unit and append them to the table")
    draw.add_argument("--unit", required=True, help="RTL file, relative to the repository")
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--control", type=int, required=True, help="how many of them in control logic")
    draw.add_argument("--test", help="test command, run from the repository root")

    run = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    run.add_argument("--id")
    run.add_argument("--timeout", type=int, default=1800, help="wall-clock limit in seconds")
    run.add_argument("--keep", action="store_true", help="keep the mutated copy")

    arguments = parser.parse_args()
    if arguments.command == "draw":
        command_draw(arguments)
        return 0
    return command_run(arguments)


if __name__ == "__main__":
    sys.exit(main())
