#!/usr/bin/env python3
"""RTL mutant draw and run"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent))

from run_tests import build_label, parse_list  # noqa: E402

TABLE = ROOT / "dv" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants_waived.tsv"
RANDOM_SOURCE = ROOT / "scripts" / "mutants.seed"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
MAX_WAIVERS = 2
COPIED_FOLDERS = ["rtl", "dv", "syn"]

OPERATORS = [
    "invert-condition", "swap-equality", "swap-compare", "swap-add-sub", "swap-and-or",
    "replace-constant", "drop-term", "stuck-at", "off-by-one",
]

DECLARATION = re.compile(
    r"^(module|endmodule|interface|endinterface|package|endpackage|import|input|output|inout|"
    r"parameter|localparam|logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|typedef|"
    r"struct|enum|function|endfunction|task|endtask|modport|for|foreach|while|repeat|case|"
    r"unique|priority|always|always_ff|always_comb|always_latch|initial|final|generate|"
    r"endgenerate|begin|end|endcase|assert|assume|cover|property|sequence|bind|`)\b")
CONTROL_NAME = re.compile(
    r"(valid|ready|enable|_en$|^en$|full|empty|count|state|addr|ptr|pending|staged|stored|fire|"
    r"issue|bypass|arrive|select|sel$|bank|rst|reset|last|kill|grant|req|ack|busy|push$|pop$|"
    r"stall|hold|flag|done|start|epoch|credit|_write$|_read$)")
CONDITION = re.compile(r"\b(?:if)\s*\(")
GENERATE_LABEL = re.compile(r"begin\s*:\s*g_\w*$")
LITERAL = re.compile(r"(\d+)?'([bdhBDH])([0-9a-fA-F_]+)|'([01])\b|\b(\d+)\b")


# Text helpers

def code_part(text):
    """Return the line without a trailing // comment."""
    return text.split("//", 1)[0].rstrip()


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return -1


def depth_map(text):
    """Nesting depth of every character within brackets of any kind."""
    depths = []
    depth = 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths


def find_assignment(code):
    """Return (start, end) of the assignment operator at depth 0, or None."""
    depths = depth_map(code)
    index = 0
    while index < len(code):
        char = code[index]
        if depths[index] == 0 and char == "<" and code[index + 1:index + 2] == "=" \
                and code[index + 2:index + 3] != "=":
            return index, index + 2
        if depths[index] == 0 and char == "=" and code[index + 1:index + 2] != "=" \
                and (index == 0 or code[index - 1] not in "=!<>"):
            return index, index + 1
        index += 1
    return None


def statement_regions(code):
    """Return the expression region to mutate, its kind and the assignment span."""
    match = CONDITION.search(code)
    if match:
        open_at = match.end() - 1
        close_at = matching_paren(code, open_at)
        if close_at > open_at:
            return (open_at + 1, close_at), "condition", None
    assignment = find_assignment(code)
    if assignment and code.endswith(";"):
        return (assignment[1], len(code) - 1), "assignment", assignment
    return None, None, None


def replace_span(code, start, end, text):
    return code[:start] + text + code[end:]


def first_outside_brackets(code, region, pattern):
    start, end = region
    depths = depth_map(code)
    base = depths[start] if start < len(depths) else 0
    for match in pattern.finditer(code, start, end):
        if depths[match.start()] == base:
            return match
    return None


# Mutation operators, each returning the new code or None

def op_invert_condition(code, region, kind, assignment):
    if kind != "condition":
        return None
    start, end = region
    return replace_span(code, start, end, f"!({code[start:end].strip()})")


def op_swap_equality(code, region, kind, assignment):
    match = re.compile(r"(?<![=!<>])(==|!=)(?!=)").search(code, *region)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return replace_span(code, match.start(), match.end(), swapped)


def op_swap_compare(code, region, kind, assignment):
    match = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])").search(code, *region)
    if not match:
        return None
    swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return replace_span(code, match.start(), match.end(), swapped)


def op_swap_add_sub(code, region, kind, assignment):
    match = re.compile(r"(?<=\s)([+-])(?=\s)").search(code, *region)
    if not match:
        return None
    return replace_span(code, match.start(), match.end(), "-" if match.group(1) == "+" else "+")


def op_swap_and_or(code, region, kind, assignment):
    match = re.compile(r"&&|\|\||(?<=\s)[&|](?=\s)").search(code, *region)
    if not match:
        return None
    swapped = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
    return replace_span(code, match.start(), match.end(), swapped)


def op_replace_constant(code, region, kind, assignment):
    match = first_outside_brackets(code, region, LITERAL)
    if not match:
        return None
    size, base, digits, fill, plain = match.groups()
    if fill is not None:
        return replace_span(code, match.start(), match.end(), "'1" if fill == "0" else "'0")
    if plain is not None:
        value = int(plain)
        return replace_span(code, match.start(), match.end(), str(value + 1 if value == 0 else value - 1))
    radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
    try:
        value = int(digits.replace("_", ""), radix)
    except ValueError:
        return None
    width = int(size) if size else 32
    new_value = (value + 1) % (1 << width) if value == 0 else value - 1
    return replace_span(code, match.start(), match.end(), f"{size or ''}'d{new_value}")


def op_drop_term(code, region, kind, assignment):
    start, end = region
    depths = depth_map(code)
    base = depths[start] if start < len(depths) else 0
    pattern = re.compile(r"&&|\|\||(?<=\s)[&|^+-](?=\s)")
    last = None
    for match in pattern.finditer(code, start, end):
        if depths[match.start()] == base:
            last = match
    if not last:
        return None
    kept = code[start:last.start()].rstrip()
    if not kept.strip():
        return None
    return replace_span(code, start, end, kept)


def op_stuck_at(code, region, kind, assignment):
    if kind != "assignment":
        return None
    start, end = region
    right = code[start:end].strip()
    stuck = "'1" if zlib.crc32(code.encode()) % 2 else "'0"
    if re.fullmatch(r"(\d*'[bdh])?0+|'0", right):
        stuck = "'1"
    elif re.fullmatch(r"1'b1|'1", right):
        stuck = "'0"
    return replace_span(code, start, end, f" {stuck}")


def op_off_by_one(code, region, kind, assignment):
    for match in re.finditer(r"\[([^\[\]:]+)\]", code):
        index = match.group(1).strip()
        if "+:" in index or "-:" in index or not index:
            continue
        return replace_span(code, match.start(1), match.end(1), f"{index} + 1")
    return None


OPERATOR_FUNCTIONS = {
    "invert-condition": op_invert_condition,
    "swap-equality": op_swap_equality,
    "swap-compare": op_swap_compare,
    "swap-add-sub": op_swap_add_sub,
    "swap-and-or": op_swap_and_or,
    "replace-constant": op_replace_constant,
    "drop-term": op_drop_term,
    "stuck-at": op_stuck_at,
    "off-by-one": op_off_by_one,
}


def mutations(text):
    """Return {operator: new line} for every operator that applies to a line."""
    code = code_part(text.strip())
    if not code or code.startswith(("//", "/*", "*")) or "$" in code:
        return {}
    if not CONDITION.search(code) and DECLARATION.match(code):
        return {}
    if GENERATE_LABEL.search(code):
        return {}
    region, kind, assignment = statement_regions(code)
    if region is None:
        return {}
    found = {}
    for name in OPERATORS:
        new = OPERATOR_FUNCTIONS[name](code, region, kind, assignment)
        if new is not None and new != code:
            found[name] = re.sub(r"\s+", " ", new).strip()
    return found


def classify(text):
    code = code_part(text.strip())
    region, kind, assignment = statement_regions(code)
    if kind == "condition" or "?" in code:
        return "control"
    left = code[:assignment[0]] if assignment else code
    left = re.sub(r"^(assign\s+|[\w']+\s*:\s*)", "", left.strip())
    name = re.split(r"[\[\s.]", left.strip(), 1)[0]
    return "control" if CONTROL_NAME.search(name) else "data"


# Table helpers

def read_table(path):
    if not path.exists():
        return []
    rows = []
    lines = path.read_text().splitlines()
    for line in lines[1:]:
        if line.strip():
            values = line.split("\t")
            values += [""] * (len(COLUMNS) - len(values))
            rows.append(dict(zip(COLUMNS, values)))
    return rows


def append_rows(path, rows):
    new_file = not path.exists()
    with open(path, "a") as handle:
        if new_file:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def read_waivers(path):
    waivers = {}
    problems = []
    if not path.exists():
        return waivers, problems
    for line in path.read_text().splitlines()[1:]:
        if not line.strip():
            continue
        mutant, _, reason = line.partition("\t")
        if not reason.strip():
            problems.append(f"waiver for {mutant} has no reason")
        waivers[mutant.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers, problems


# Draw

def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}

    # List mutable lines
    candidates = []
    texts = {}
    for name in args.files:
        path = ROOT / name
        if not path.exists():
            print(f"draw: FAILED, no file {name}")
            return 1
        in_block_comment = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "/*" in text:
                in_block_comment = "*/" not in text.split("/*", 1)[1]
                continue
            if in_block_comment:
                in_block_comment = "*/" not in text
                continue
            if (name, str(number)) in taken or not mutations(text):
                continue
            candidates.append(f"{name}:{number}")
            texts[f"{name}:{number}"] = text
    if len(candidates) < args.count:
        print(f"draw: FAILED, {len(candidates)} mutable lines left, {args.count} asked")
        return 1

    # Draw lines with shuf on the committed random source
    result = subprocess.run(["shuf", f"--random-source={args.random_source}", "-n",
                             str(args.count)], input="\n".join(candidates) + "\n",
                            capture_output=True, text=True, check=True)
    chosen = result.stdout.split()

    # Pick each line's fault from the operator list
    next_number = 1 + max((int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()),
                          default=0)
    new_rows = []
    for entry in chosen:
        name, number = entry.rsplit(":", 1)
        text = texts[entry]
        options = mutations(text)
        operators = [operator for operator in OPERATORS if operator in options]
        operator = operators[zlib.crc32(entry.encode()) % len(operators)]
        new_rows.append({
            "id": f"M{next_number:03d}", "unit": args.unit, "file": name, "line": number,
            "class": classify(text), "operator": operator,
            "old": re.sub(r"\s+", " ", text).strip(), "new": options[operator], "test": "-",
        })
        next_number += 1

    append_rows(table, new_rows)
    for row in new_rows:
        print(f"draw: {row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']}")
        print(f"      - {row['old']}")
        print(f"      + {row['new']}")
    print(f"draw: appended {len(new_rows)} rows to {table}")
    return 0


# Run

def apply_mutant(row, copy):
    """Copy the tree and change one line. Return None or the reason it failed."""
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in COPIED_FOLDERS:
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, copy / folder)
    target = copy / row["file"]
    if not target.exists():
        return "line gone"
    lines = target.read_text().splitlines(True)
    number = int(row["line"])
    if number > len(lines) or re.sub(r"\s+", " ", lines[number - 1]).strip() != row["old"]:
        return "line gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run_runner(tree, tests, build_dir, jobs, stop_early=False):
    """Run tests through the test runner and return {name: (outcome, failing check)}."""
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.tsv"
    results.unlink(missing_ok=True)
    command = [sys.executable, str(ROOT / "scripts" / "run_tests.py"), "--root", str(tree),
               "--build-dir", str(build_dir), "--jobs", str(jobs), "--results", str(results)]
    if stop_early:
        command.append("--stop-at-first-failure")
    for test in tests:
        command += ["--only", test]
    with open(build_dir / "runner.log", "w") as handle:
        subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    outcomes = {}
    if results.exists():
        for line in results.read_text().splitlines():
            name, outcome, _, _, _, check = line.split("\t")
            outcomes[name] = (outcome, check)
    return outcomes


def earlier_results(path, tests):
    """Return make test's results if they cover the tests and no source changed since."""
    if not path.exists():
        return None
    written = path.stat().st_mtime
    for folder in COPIED_FOLDERS:
        for source in (ROOT / folder).rglob("*"):
            if source.is_file() and source.stat().st_mtime >= written:
                print(f"mutants: {source.relative_to(ROOT)} changed after {path}")
                return None
    outcomes = {}
    for line in path.read_text().splitlines():
        name, outcome, _, _, _, check = line.split("\t")
        outcomes[name] = (outcome, check)
    if any(test not in outcomes for test in tests):
        return None
    return outcomes


def build_costs(results):
    """Return the CPU seconds of each test's build in make test, by test name."""
    builds = results.with_suffix(".builds.tsv")
    if not builds.exists():
        return {}
    seconds = {}
    for line in builds.read_text().splitlines():
        label, _, cpu = line.split("\t")
        seconds[label] = float(cpu)
    tests, _ = parse_list(ROOT / "dv" / "tests.list")
    return {test.name: seconds.get(build_label(test.key), 0.0) for test in tests}


def run(args):
    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    rows = read_table(Path(args.table))
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if not rows:
        print(f"mutants: FAILED, no mutant to run in {args.table}")
        return 1
    waivers, problems = read_waivers(Path(args.waivers))
    for problem in problems:
        print(f"mutants: {problem}")

    # Every row needs a test from the test list
    listed = set()
    test_list = ROOT / "dv" / "tests.list"
    if test_list.exists():
        for line in test_list.read_text().splitlines():
            if line.strip() and not line.lstrip().startswith("#"):
                listed.add(line.split()[0])
    missing = [row for row in rows if row["test"] in ("", "-") or row["test"] not in listed]
    for row in missing:
        print(f"mutants: {row['id']} names no listed test ({row['test'] or '-'})")
    if missing:
        print("mutants: FAILED, fill the test column with a test from dv/tests.list")
        return 1

    # Check that every named test passes unchanged
    tests = sorted({row["test"] for row in rows})
    baseline_dir = build_dir / "baseline"
    baseline = earlier_results(Path(args.baseline), tests) if args.baseline else None
    if baseline:
        print(f"mutants: baseline from {args.baseline}, which is newer than every file of "
              f"{', '.join(COPIED_FOLDERS)}", flush=True)
    else:
        print(f"mutants: baseline run of {', '.join(tests)}", flush=True)
        baseline_dir.mkdir(parents=True, exist_ok=True)
        baseline = run_runner(ROOT, tests, baseline_dir, args.jobs)
    broken = [test for test in tests if baseline.get(test, ("not run", ""))[0] != "passed"]
    if broken:
        print(f"mutants: FAILED, baseline does not pass: {', '.join(broken)} "
              f"(log {baseline_dir / 'runner.log'})")
        return 1

    # Run each mutant on its own copy, rows side by side with one compile job
    # each. The build flags are those of make test, so the compiler cache holds
    # every object that the changed line leaves alone. A run ends at its first
    # failing check, and only a failing check of the test (an assertion, an
    # ERROR line or the cycle watchdog) kills the mutant.
    parallel = max(1, args.jobs)
    jobs_each = 1

    def run_row(row):
        copy = build_dir / row["id"]
        start = time.monotonic()
        failure = apply_mutant(row, copy)
        row["check"] = ""
        if failure:
            row["outcome"] = failure
        else:
            outcome, check = run_runner(copy, [row["test"]], copy / "build", jobs_each,
                                        stop_early=True).get(row["test"], ("build-error", ""))
            if outcome == "failed" and check:
                row["outcome"], row["check"] = "killed", check
            elif outcome == "failed":
                row["outcome"] = "no-check"
            else:
                row["outcome"] = {"passed": "survived"}.get(outcome, outcome)
        row["seconds"] = time.monotonic() - start
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} "
              f"-> {row['outcome']} in {row['seconds']:.0f} s {row['check'][:100]}", flush=True)
        return row

    # Start the rows whose testbench took longest to build in make test, so
    # that two long rebuilds do not end the run on their own
    costs = build_costs(Path(args.baseline)) if args.baseline else {}
    order = sorted(range(len(rows)), key=lambda index: -costs.get(rows[index]["test"], 0.0))
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        finished = dict(zip(order, pool.map(run_row, [rows[index] for index in order])))
    rows = [finished[index] for index in range(len(rows))]

    # Summarize
    print("\nsummary:")
    for row in rows:
        waived = " (waived)" if row["id"] in waivers else ""
        print(f"  {row['id']}  {row['unit']:<10} {row['class']:<8} {row['outcome']:<11}{waived}  "
              f"{row.get('seconds', 0):5.0f} s  {row['file']}:{row['line']}  {row['test']}")
    counts = {}
    for row in rows:
        counts[row["outcome"]] = counts.get(row["outcome"], 0) + 1
    print("totals: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    classes = [row["class"] for row in rows]
    print(f"classes: {classes.count('control')} control, {classes.count('data')} data")
    for row in rows:
        if row["outcome"] in ("build-error", "line gone"):
            print(f"mutants: {row['id']} {row['outcome']}, its row may leave the table")

    escaped = [row for row in rows if row["outcome"] != "killed" and row["id"] not in waivers]
    killed = sum(row["outcome"] == "killed" for row in rows)
    print(f"{killed} passed, {len(escaped)} failed")
    if escaped or problems:
        print(f"mutants: FAILED, not killed and not waived: "
              f"{', '.join(row['id'] for row in escaped) or 'none'}")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(TABLE))
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append drawn mutants to the table")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--files", nargs="+", required=True,
                             help="RTL files relative to the repository root")
    draw_parser.add_argument("--random-source", default=str(RANDOM_SOURCE))

    run_parser = commands.add_parser("run", help="apply and test every mutant")
    run_parser.add_argument("--unit")
    run_parser.add_argument("--waivers", default=str(WAIVERS))
    run_parser.add_argument("--build-dir", default=str(ROOT / "build" / "mutants"))
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--baseline", help="results of make test to take as the baseline "
                            "when no source changed after them")

    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
