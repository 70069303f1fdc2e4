#!/usr/bin/env python3
"""Merge the tests' coverage and check it per build"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent))

from run_tests import parse_list  # noqa: E402

BUILDS = ("large", "small")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILES = "rtl/sva/szp_cover_*.sv"
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(?:cover\b|$)")


def counted(path):
    """Only the RTL counts, not the testbench and not the checkers."""
    return path.startswith("rtl/") and not path.startswith("rtl/sva/")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def source_lines(spec, line):
    """Expand a point's source list such as 117,119,126-131."""
    if not spec:
        return [line]
    lines = []
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines


def read_points(path):
    """Yield (fields, count) for every point of a coverage file."""
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, count = raw[3:].rsplit("' ", 1)
        fields = {}
        for part in body.split("\x01"):
            if "\x02" in part:
                key, value = part.split("\x02", 1)
                fields[key] = value
        yield fields, int(count)


def read_exclusions(path):
    """Read lines of the form path[:first[-last]] reason, and cover label reason."""
    rows, known, errors = [], {}, []
    if not path.exists():
        return rows, known, [f"no exclusion file at {path}"]
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        if line.split()[0] == "cover":
            words = line.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                errors.append(f"{where}: a known miss needs a cover point and a reason")
            else:
                known[words[1]] = words[2].strip()
            continue
        words = line.split(None, 1)
        if len(words) < 2 or not words[1].strip():
            errors.append(f"{where}: an exclusion needs a reason")
            continue
        target, reason = words
        file_name, _, span = target.partition(":")
        if span:
            first, _, last = span.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                errors.append(f"{where}: expected path:line or path:first-last")
                continue
            low, high = int(first), int(last or first)
        else:
            low, high = 1, 10 ** 9
        rows.append({"where": where, "file": file_name, "low": low, "high": high,
                     "reason": reason.strip()})
    return rows, known, errors


def excluded(rows, path, line):
    for row in rows:
        if row["file"] == path and row["low"] <= line <= row["high"]:
            return row
    return None


class Figures:
    """Line and branch points of the RTL, and user points, from one merged file."""

    def __init__(self, path, exclusions):
        self.lines = {}
        self.branches = {}
        self.covers = defaultdict(int)
        self.excluded = defaultdict(lambda: (set(), set()))
        for fields, count in read_points(path):
            kind = fields.get("t", "")
            source = fields.get("f", "")
            if kind in ("user", "covergroup"):
                name = fields.get("o", "") if kind == "user" else fields.get("h", "")
                self.covers[(source, name)] += count
                continue
            if kind not in ("line", "branch") or not counted(source):
                continue
            if kind == "branch":
                key = (source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                row = excluded(exclusions, source, key[1])
                if row is None:
                    self.branches[key] = self.branches.get(key, 0) + count
                else:
                    self.excluded[row["where"]][1].add(key)
            for number in source_lines(fields.get("S", ""), int(fields["l"])):
                row = excluded(exclusions, source, number)
                if row is None:
                    self.lines[(source, number)] = self.lines.get((source, number), 0) + count
                else:
                    self.excluded[row["where"]][0].add((source, number))

    def by_unit(self):
        units = defaultdict(lambda: [0, 0, 0, 0])
        for (source, _), count in self.lines.items():
            units[unit_of(source)][0] += count > 0
            units[unit_of(source)][1] += 1
        for (source, *_), count in self.branches.items():
            units[unit_of(source)][2] += count > 0
            units[unit_of(source)][3] += 1
        return units

    def total(self):
        lines_hit = sum(count > 0 for count in self.lines.values())
        branches_hit = sum(count > 0 for count in self.branches.values())
        return lines_hit, len(self.lines), branches_hit, len(self.branches)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def merge(files, target):
    """Merge coverage files with verilator_coverage."""
    target.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(target)] + [str(path) for path in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not target.exists():
        print(result.stdout + result.stderr)
        return False
    return True


def cover_labels(root):
    """The cover points declared in the cover checkers, by file and label."""
    labels = []
    for path in sorted(root.glob(COVER_FILES)):
        for raw in path.read_text().splitlines():
            match = COVER_LABEL.match(raw)
            if match:
                labels.append((path.relative_to(root).as_posix(), match.group(1)))
    return labels


def design_units(root, file_list):
    """Units whose files in a build's file list hold procedural code."""
    units = set()
    for raw in (root / file_list).read_text().splitlines():
        words = raw.split()
        if len(words) == 2 and words[0] == "-f":
            units |= design_units(root, words[1])
        elif len(words) == 1 and words[0].endswith(".sv") and counted(words[0]):
            text = (root / words[0]).read_text()
            if re.search(r"\balways(_ff|_comb)?\b", text):
                units.add(unit_of(words[0]))
    return units


def write_missed(figures, path):
    """List the RTL lines and branches that no test reached."""
    with open(path, "w") as handle:
        for (source, number), count in sorted(figures.lines.items()):
            if count == 0:
                handle.write(f"line {source}:{number}\n")
        for (source, number, column, comment), count in sorted(figures.branches.items()):
            if count == 0:
                handle.write(f"branch {source}:{number}:{column} {comment}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=str(ROOT), help="source tree")
    parser.add_argument("--list", help="test list (default ROOT/dv/tests.list)")
    parser.add_argument("--build-dir", required=True, help="the test runner's build folder")
    parser.add_argument("--out", required=True, help="folder for the merged files and report")
    parser.add_argument("--exclusions", help="default ROOT/dv/coverage_exclusions.txt")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    runs = Path(args.build_dir).resolve() / "runs"
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    test_list = Path(args.list) if args.list else root / "dv" / "tests.list"
    exclusion_file = (Path(args.exclusions) if args.exclusions
                      else root / "dv" / "coverage_exclusions.txt")
    failures = []

    # Collect one coverage file per test
    print("coverage: reading the test list")
    tests, errors = parse_list(test_list)
    if errors:
        for error in errors:
            print(f"coverage: {error}")
        print("coverage: FAILED, the test list has errors")
        return 1
    files = defaultdict(list)
    missing = []
    for test in tests:
        data = runs / test.name / "coverage.dat"
        if data.exists() and data.stat().st_size > 0:
            files[test.build].append(data)
        elif test.status == "expect-pass":
            missing.append(test.name)
        else:
            print(f"coverage: no coverage.dat from known issue {test.name}, left out")
    if missing:
        failures.append(f"{len(missing)} tests left no coverage.dat: {', '.join(missing[:8])}"
                        + (" ..." if len(missing) > 8 else ""))
    print(f"coverage: {sum(len(group) for group in files.values())} coverage files, "
          + ", ".join(f"{len(files[build])} {build}" for build in (*BUILDS, "unit")))

    exclusions, known_misses, exclusion_errors = read_exclusions(exclusion_file)
    failures.extend(exclusion_errors)

    # Merge per build: its own top-level tests, then the unit tests as well
    figures = {}
    for build in BUILDS:
        if not files[build]:
            failures.append(f"no coverage file from the {build} build")
            continue
        for scope, group in (("top", files[build]), ("with-unit", files[build] + files["unit"])):
            merged = out / f"{build}-{scope}.dat"
            print(f"coverage: merging {len(group)} files into {merged.name}", flush=True)
            if not merge(group, merged):
                failures.append(f"verilator_coverage could not merge {merged.name}")
                continue
            figures[(build, scope)] = Figures(merged, exclusions)
            subprocess.run(["verilator_coverage", "--write-info", str(merged.with_suffix(".info")),
                            str(merged)], capture_output=True)
        if (build, "with-unit") in figures:
            write_missed(figures[(build, "with-unit")], out / f"{build}-missed.txt")

    # Report per unit and per build
    report = []
    for build in BUILDS:
        full = figures.get((build, "with-unit"))
        top = figures.get((build, "top"))
        if full is None or top is None:
            failures.append(f"no figures for the {build} build")
            continue
        report.append(f"\n{build} build, top-level and unit tests (top-level tests alone in brackets)")
        report.append(f"  {'unit':<10} {'lines':<34} {'branches'}")
        top_units = top.by_unit()
        for unit, (lh, lt, bh, bt) in sorted(full.by_unit().items()):
            tlh, _, tbh, _ = top_units.get(unit, [0, 0, 0, 0])
            report.append(f"  {unit:<10} {lh:>7} of {lt:<7} {percent(lh, lt):6.1f}% "
                          f"({percent(tlh, lt):5.1f}%)  {bh:>7} of {bt:<7} "
                          f"{percent(bh, bt):6.1f}% ({percent(tbh, bt):5.1f}%)")
        absent = design_units(root, f"rtl/szp_{build}.f") - set(full.by_unit())
        if absent:
            failures.append(f"{build} build: no figures for {', '.join(sorted(absent))}")
        lh, lt, bh, bt = full.total()
        tlh, _, tbh, _ = top.total()
        report.append(f"  {'total':<10} {lh:>7} of {lt:<7} {percent(lh, lt):6.1f}% "
                      f"({percent(tlh, lt):5.1f}%)  {bh:>7} of {bt:<7} "
                      f"{percent(bh, bt):6.1f}% ({percent(tbh, bt):5.1f}%)")
        if lt == 0 or bt == 0:
            failures.append(f"the {build} build has no line or branch point")
        if percent(lh, lt) < LINE_TARGET:
            failures.append(f"{build} build: lines {percent(lh, lt):.1f}%, "
                            f"target {LINE_TARGET:.0f}%")
        if percent(bh, bt) < BRANCH_TARGET:
            failures.append(f"{build} build: branches {percent(bh, bt):.1f}%, "
                            f"target {BRANCH_TARGET:.0f}%")

    # Exclusions in force
    report.append("\nexclusions")
    if not exclusions:
        report.append("  none")
    for row in exclusions:
        span = f"{row['low']}-{row['high']}" if row["high"] < 10 ** 9 else "all"
        counts = [figures[key].excluded[row["where"]] for key in figures if key[1] == "with-unit"]
        lines = max((len(count[0]) for count in counts), default=0)
        branches = max((len(count[1]) for count in counts), default=0)
        report.append(f"  {row['file']}:{span} (up to {lines} lines and {branches} branches "
                      f"in a build): {row['reason']}")
        if lines == 0 and branches == 0:
            failures.append(f"{row['where']}: the exclusion matches no point")

    # Cover points of the test plan, hit in either build
    report.append("\ncover points (hits in the large and small builds)")
    labels = cover_labels(root)
    if not labels:
        failures.append(f"no cover point found in {COVER_FILES}")
    missed = []
    absent = []
    for source, label in labels:
        hits = {}
        for build in BUILDS:
            group = figures.get((build, "top"))
            hits[build] = group.covers.get((source, label)) if group else None
        if all(value is None for value in hits.values()):
            report.append(f"  {label:<34} not in the coverage data")
            missed.append(label)
            absent.append(label)
            continue
        large, small = (hits[build] or 0 for build in BUILDS)
        status = "hit" if large + small > 0 else ("known miss" if label in known_misses else "MISSED")
        report.append(f"  {label:<34} {large:>10} {small:>10}  {status}")
        if large + small == 0:
            missed.append(label)
    hit_count = len(labels) - len(missed)
    report.append(f"  {hit_count} of {len(labels)} cover points hit")
    if absent:
        failures.append(f"{len(absent)} cover points not in the coverage data: {', '.join(absent)}")
    for label in missed:
        if label in known_misses and label not in absent:
            report.append(f"  known miss: {label} ({known_misses[label]})")
    for label, reason in known_misses.items():
        if label not in {name for _, name in labels}:
            failures.append(f"known miss {label} names no cover point")
        elif label not in missed:
            report.append(f"  known miss now hit: {label} ({reason})")
    unexpected = [label for label in missed if label not in known_misses and label not in absent]
    if unexpected:
        failures.append(f"{len(unexpected)} cover points missed: {', '.join(unexpected)}")

    text = "\n".join(report) + "\n"
    (out / "coverage.txt").write_text(text)
    print(text)
    if failures:
        for failure in failures:
            print(f"coverage: {failure}")
        print("coverage: FAILED")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
