#!/usr/bin/env python3
"""Yosys elaboration check"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Constants that slang drives onto a variable that nothing assigns
UNDRIVEN_CONSTANT = re.compile(r"^\d+'[xz]+$")


def yosys_script(top, filelist, rtlil):
    return "\n".join([
        # Infer memories from the marked RAM arrays only. Pipeline arrays that
        # slang would infer as memories have constant-address reads as wide as
        # a whole stage record, and check spends minutes on each of them.
        f"read_slang -D SYNTHESIS --ignore-assertions --no-implicit-memories -f {filelist} --top {top}",
        f"hierarchy -check -top {top}",
        "proc",
        "flatten",
        f"write_rtlil {rtlil}",
        # Split wide bitwise cells into gates. check copies the whole port for
        # every bit edge it records, so its time grows with the square of the width.
        "simplemap t:$buf t:$pos t:$not t:$and t:$or t:$xor t:$xnor t:$mux t:$bwmux",
        "check -nolatches",
    ]) + "\n"


def undriven_by_constant(rtlil):
    """Return the signals that are driven only by an all-x or all-z constant."""
    found = []
    cell_type = None
    pins = {}
    for line in rtlil.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "cell":
            cell_type, pins = words[1], {}
        elif words[0] == "end" and cell_type is not None:
            if cell_type == "$buf" and UNDRIVEN_CONSTANT.match(pins.get("\\A", "")):
                found.append(pins.get("\\Y", "?"))
            cell_type = None
        elif words[0] == "connect" and len(words) >= 3:
            if cell_type is not None:
                pins[words[1]] = " ".join(words[2:])
            elif UNDRIVEN_CONSTANT.match(words[-1]):
                found.append(" ".join(words[1:-1]))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--out", required=True, help="folder for the script, log and netlist")
    parser.add_argument("--root", default=str(ROOT), help="tree to elaborate")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    script = out / "elab.ys"
    log = out / "yosys.log"
    rtlil = out / "design.il"
    for stale in (log, rtlil):
        stale.unlink(missing_ok=True)
    script.write_text(yosys_script(args.top, args.filelist, rtlil))

    # Elaborate
    print(f"elab: {args.filelist} top {args.top}", flush=True)
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)],
                            cwd=args.root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    if result.returncode != 0 or not rtlil.exists():
        text = log.read_text(errors="replace") if log.exists() else result.stdout
        for line in [line for line in text.splitlines() if "error" in line.lower()][:20]:
            print(f"elab: {line}")
        print(f"elab: FAILED, Yosys could not elaborate {args.filelist} (log {log})")
        return 1

    # Collect check findings
    problems = []
    text = log.read_text()
    for line in text.splitlines():
        if line.startswith("Warning:") and ("logic loop" in line or "driver" in line
                                            or "latch" in line.lower()):
            problems.append(line)
    reported = re.findall(r"Found and reported (\d+) problems", text)
    if not reported:
        problems.append("the check pass did not report")
    elif int(reported[-1]) and not problems:
        problems.append(f"check reported {reported[-1]} problems, see {log}")

    for line in undriven_by_constant(rtlil):
        problems.append(f"never assigned, reads as undefined: {line}")

    if problems:
        for line in problems:
            print(f"elab: {line}")
        print(f"elab: FAILED, {len(problems)} problems in {args.filelist}")
        return 1
    print(f"elab: {args.filelist} clean (no latch, loop, undriven or multiply driven net)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
