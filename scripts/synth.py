#!/usr/bin/env python3
"""Synthesize and time one build on ASAP7"""

import argparse
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

CLOCK_PS = 2560
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
DFF_LIB = "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
MACROS = [
    "fakeram7_2048x39",
    "fakeram7_256x256",
    "fakeram7_256x32",
    "fakeram7_128x64",
    "fakeregfile_128x64",
    "fakeregfile_64x64",
    "fakeregfile_32x46",
]
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"]
SUMMARY_ROW = re.compile(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?\d+(?:\.\d+)?)$")


def fail(message):
    print(f"synth: FAILED, {message}", flush=True)
    return 1


def run(step, command, log, env, root):
    print(f"synth: {step}", flush=True)
    start = time.monotonic()
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=root, env=env, stdout=handle,
                                stderr=subprocess.STDOUT)
    print(f"synth: {step} took {time.monotonic() - start:.0f} s", flush=True)
    return result.returncode


def summary_rows(path):
    """Return (start, end, slack) rows of an OpenSTA summary report."""
    rows = []
    for line in path.read_text().splitlines():
        match = SUMMARY_ROW.match(line.strip())
        if match:
            rows.append((match.group(1), match.group(2), float(match.group(3))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="build name, e.g. small")
    parser.add_argument("--out", required=True, help="folder for the netlist and reports")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--paths", type=int, default=15, help="worst paths to print")
    parser.add_argument("--root", default=str(ROOT), help="tree to synthesize")
    parser.add_argument("--summary-only", action="store_true",
                        help="print the figures of an earlier run in --out")
    parser.add_argument("--quick", action="store_true",
                        help="map with the single-pass Yosys ABC script instead of the flow's")
    args = parser.parse_args()

    # Find the platform files
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return fail("FLOW_HOME is not set")
    platform = Path(flow) / "platforms" / "asap7"
    lib_dir = platform / "lib" / "NLDM"
    cell_libs = [lib_dir / name for name in CELL_LIBS]
    macro_libs = [lib_dir / f"{name}.lib" for name in MACROS]
    latch_map = platform / "yoSys" / "cells_latch_R.v"
    missing = [str(path) for path in cell_libs + macro_libs + [latch_map] if not path.exists()]
    if missing:
        return fail(f"missing platform files: {' '.join(missing)}")

    out = Path(args.out).resolve()
    if args.summary_only:
        return summarize(args, out)
    out.mkdir(parents=True, exist_ok=True)
    for stale in out.glob("*"):
        if stale.is_file():
            stale.unlink()

    root = Path(args.root).resolve()
    env = dict(os.environ)
    env.update({
        "SZP_TOP": "szp_gate",
        "SZP_FILELIST": f"rtl/szp_{args.build}.f",
        "SZP_OUT": str(out),
        "SZP_THREADS": str(args.threads),
        "SZP_CELL_LIBS": " ".join(str(path) for path in cell_libs),
        "SZP_MACRO_LIBS": " ".join(str(path) for path in macro_libs),
        "SZP_DFF_LIB": str(lib_dir / DFF_LIB),
        "SZP_LATCH_MAP": str(latch_map),
        "SZP_DONT_USE": " ".join(DONT_USE),
        "SZP_DRIVER_CELL": "BUFx2_ASAP7_75t_R",
        "SZP_TIEHI": "TIEHIx1_ASAP7_75t_R H",
        "SZP_TIELO": "TIELOx1_ASAP7_75t_R L",
        "SZP_BUFFER": "BUFx2_ASAP7_75t_R A Y",
        "SZP_CLOCK_PS": str(CLOCK_PS),
        "SZP_ABC_SCRIPT": "" if args.quick else str(Path(flow) / "scripts" / "abc_speed.script"),
        "SZP_SDC": str(ROOT / "syn" / "szp_gate.sdc"),
    })

    # Synthesize
    mapping = "single-pass ABC script" if args.quick else "flow ABC speed script"
    print(f"synth: {args.build} build with the {mapping}, reports in {out}", flush=True)
    if run("Yosys", ["yosys", "-q", "-l", str(out / "yosys.log"), "-c", str(ROOT / "syn" / "szp_synth.tcl")],
           out / "yosys.out", env, root):
        return fail(f"Yosys stopped, see {out / 'yosys.log'}")
    if not (out / "netlist.v").exists() or not (out / "stat.json").exists():
        return fail("Yosys wrote no netlist or statistics")

    # Time
    if run("OpenSTA", ["sta", "-no_splash", "-exit", str(ROOT / "syn" / "szp_sta.tcl")],
           out / "sta.log", env, root):
        return fail(f"OpenSTA stopped, see {out / 'sta.log'}")
    return summarize(args, out)


def summarize(args, out):
    reports = ["timing_summary.txt", "timing_paths.txt", "timing_totals.txt"]
    missing = [name for name in reports if not (out / name).exists()]
    if missing:
        return fail(f"OpenSTA wrote no {' '.join(missing)}")

    # Read the cell statistics, which follow the Liberty read messages
    text = (out / "stat.json").read_text()
    stat = json.loads(text[text.find("{"):])
    design = stat.get("design", {})
    cells = design.get("num_cells")
    area = design.get("area")
    by_type = design.get("num_cells_by_type", {})
    macros = sum(count for name, count in by_type.items() if name.startswith("fake"))
    if cells is None or area is None:
        return fail("the statistics hold no cell count or area")

    # Read the timing totals and worst paths
    totals = {}
    for line in (out / "timing_totals.txt").read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            totals[words[0]] = words[1]
    rows = summary_rows(out / "timing_summary.txt")
    if "wns" not in totals or not rows:
        return fail("the timing report holds no worst slack or no path")

    print(f"synth: {args.build} build: {cells} cells, area {float(area):.0f} um^2, "
          f"{macros} macros", flush=True)
    print(f"synth: clock {CLOCK_PS} ps, worst slack {totals['wns']} ps, "
          f"total negative slack {totals.get('tns', '?')} ps, "
          f"{totals.get('failing', '?')} failing endpoints", flush=True)
    print(f"synth: worst paths (start, end, slack in ps)")
    for start, end, slack in rows[:args.paths]:
        print(f"  {slack:9.1f}  {start}  ->  {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
