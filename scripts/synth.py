#!/usr/bin/env python3
"""Synthesize and time one build or one unit on ASAP7"""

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

# Share of the period taken outside a unit, before each input and after each output
UNIT_IO_SHARE = 0.25

CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
DFF_LIB = "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
CELL_LEFS = ["asap7_tech_1x_201209.lef", "asap7sc7p5t_28_R_1x_220121a.lef"]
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
INDEX = re.compile(r"\[\d+\]")
UNIT_SDC = """# Unit timing constraints

set period {period}
create_clock -name clk -period $period [get_ports clk]

# Budget every port alike
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay [expr {{{share} * $period}}] -clock clk $inputs
set_output_delay [expr {{{share} * $period}}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Time data pins only
set reset [get_ports -quiet rst]
if {{[llength $reset] > 0}} {{
  set_false_path -from $reset
}}
"""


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


def distinct(rows):
    """Keep the worst row of each start and end with indices folded."""
    seen = set()
    kept = []
    for start, end, slack in rows:
        key = (INDEX.sub("[*]", start.rsplit("/", 1)[0]), INDEX.sub("[*]", end.rsplit("/", 1)[0]))
        if key not in seen:
            seen.add(key)
            kept.append((start, end, slack))
    return kept


def read_totals(path):
    totals = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            totals[words[0]] = words[1]
    return totals


def unit_rows(path):
    """Return the worst paths of each startpoint group, keyed by group."""
    groups = {}
    group = None
    for line in path.read_text().splitlines():
        if line.startswith("group "):
            group = line.split()[1]
            groups[group] = []
            continue
        match = SUMMARY_ROW.match(line.strip())
        if match and group is not None:
            groups[group].append((match.group(1), match.group(2), float(match.group(3))))
    return groups


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="build name, e.g. small")
    parser.add_argument("--out", required=True, help="folder for the netlist and reports")
    parser.add_argument("--unit", default="",
                        help="synthesize one instance, given by path (u_exposure.u_ledger) or "
                        "by module (szp_exposure, its first instance)")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--paths", type=int, default=10, help="worst paths to print")
    parser.add_argument("--root", default=str(ROOT), help="tree to synthesize")
    parser.add_argument("--summary-only", action="store_true",
                        help="print the figures of an earlier run in --out")
    parser.add_argument("--speed-script", action="store_true",
                        help="map with the flow's ABC speed script instead of the single pass")
    parser.add_argument("--no-repair", action="store_true",
                        help="skip the OpenROAD timing after fanout repair")
    args = parser.parse_args()

    # Find the platform files
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return fail("FLOW_HOME is not set")
    platform = Path(flow) / "platforms" / "asap7"
    lib_dir = platform / "lib" / "NLDM"
    cell_libs = [lib_dir / name for name in CELL_LIBS]
    macro_libs = [lib_dir / f"{name}.lib" for name in MACROS]
    lefs = [platform / "lef" / name for name in CELL_LEFS] + \
        [platform / "lef" / f"{name}.lef" for name in MACROS]
    latch_map = platform / "yoSys" / "cells_latch_R.v"
    set_rc = platform / "setRC.tcl"
    missing = [str(path) for path in cell_libs + macro_libs + lefs + [latch_map, set_rc]
               if not path.exists()]
    if missing:
        return fail(f"missing platform files: {' '.join(missing)}")
    repair = not args.no_repair

    out = Path(args.out).resolve()
    if args.summary_only:
        return summarize(args, out, repair)
    out.mkdir(parents=True, exist_ok=True)
    for stale in out.glob("*"):
        if stale.is_file():
            stale.unlink()

    # Constrain a unit's ports
    sdc = ROOT / "syn" / "szp_gate.sdc"
    if args.unit:
        sdc = out / "unit.sdc"
        sdc.write_text(UNIT_SDC.format(period=CLOCK_PS, share=UNIT_IO_SHARE))

    root = Path(args.root).resolve()
    env = dict(os.environ)
    env.update({
        "SZP_ROOT": str(ROOT),
        "SZP_TOP": "szp_gate",
        "SZP_UNIT": args.unit,
        "SZP_FILELIST": f"rtl/szp_{args.build}.f",
        "SZP_OUT": str(out),
        "SZP_THREADS": str(args.threads),
        "SZP_CELL_LIBS": " ".join(str(path) for path in cell_libs),
        "SZP_MACRO_LIBS": " ".join(str(path) for path in macro_libs),
        "SZP_LEFS": " ".join(str(path) for path in lefs),
        "SZP_SET_RC": str(set_rc),
        "SZP_DFF_LIB": str(lib_dir / DFF_LIB),
        "SZP_LATCH_MAP": str(latch_map),
        "SZP_DONT_USE": " ".join(DONT_USE),
        "SZP_DRIVER_CELL": "BUFx2_ASAP7_75t_R",
        "SZP_TIEHI": "TIEHIx1_ASAP7_75t_R H",
        "SZP_TIELO": "TIELOx1_ASAP7_75t_R L",
        "SZP_BUFFER": "BUFx2_ASAP7_75t_R A Y",
        "SZP_CLOCK_PS": str(CLOCK_PS),
        "SZP_ABC_SCRIPT": str(Path(flow) / "scripts" / "abc_speed.script") if args.speed_script else "",
        "SZP_SDC": str(sdc),
    })

    # Synthesize
    mapping = "flow ABC speed script" if args.speed_script else "single-pass ABC script"
    subject = f"unit {args.unit} of the {args.build} build" if args.unit else f"{args.build} build"
    print(f"synth: {subject} with the {mapping}, reports in {out}", flush=True)
    if run("Yosys", ["yosys", "-q", "-l", str(out / "yosys.log"), "-c", str(ROOT / "syn" / "szp_synth.tcl")],
           out / "yosys.out", env, root):
        return fail(f"Yosys stopped, see {out / 'yosys.log'}")
    for line in (out / "yosys.out").read_text(errors="replace").splitlines():
        if line.startswith("synth: "):
            print(line, flush=True)
    if not (out / "netlist.v").exists() or not (out / "stat.json").exists():
        return fail("Yosys wrote no netlist or statistics")

    # Time as mapped
    if run("OpenSTA", ["sta", "-no_splash", "-exit", str(ROOT / "syn" / "szp_sta.tcl")],
           out / "sta.log", env, root):
        return fail(f"OpenSTA stopped, see {out / 'sta.log'}")

    # Time after buffering high fanout, slew and load
    if repair and run("OpenROAD repair_design",
                      ["openroad", "-no_init", "-no_splash", "-threads", str(args.threads),
                       "-exit", str(ROOT / "syn" / "szp_repair.tcl")],
                      out / "repair.log", env, root):
        return fail(f"OpenROAD stopped, see {out / 'repair.log'}")
    return summarize(args, out, repair)


def print_timing(label, out, prefix, args):
    totals = read_totals(out / f"{prefix}_totals.txt")
    rows = summary_rows(out / f"{prefix}_summary.txt")
    if "wns" not in totals or not rows:
        return False
    print(f"synth: {label}: clock {CLOCK_PS} ps, worst slack {totals['wns']} ps, "
          f"total negative slack {totals.get('tns', '?')} ps, "
          f"{totals.get('failing', '?')} failing endpoints", flush=True)
    print(f"synth: {label}: worst paths with bus bits and generate indices folded "
          f"(slack in ps, start, end)")
    for start, end, slack in distinct(rows)[:args.paths]:
        print(f"  {slack:9.1f}  {start}  ->  {end}")
    units = out / f"{prefix}_units.txt"
    if units.exists():
        print(f"synth: {label}: worst paths by the top-level instance they start in")
        for group, group_rows in unit_rows(units).items():
            if not group_rows:
                print(f"  {group}: no constrained path")
                continue
            for start, end, slack in distinct(group_rows)[:3]:
                print(f"  {group}: {slack:9.1f}  {start}  ->  {end}")
    return True


def summarize(args, out, repair):
    reports = ["timing_summary.txt", "timing_paths.txt", "timing_totals.txt"]
    if repair:
        reports += ["repaired_summary.txt", "repaired_totals.txt"]
    missing = [name for name in reports if not (out / name).exists()]
    if missing:
        return fail(f"no {' '.join(missing)} in {out}")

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
    subject = f"unit {args.unit}" if args.unit else f"{args.build} build"
    print(f"synth: {subject}: {cells} cells, area {float(area):.0f} um^2, "
          f"{macros} macros", flush=True)

    # Report both timings
    if not print_timing("as mapped, no buffering", out, "timing", args):
        return fail("the timing report holds no worst slack or no path")
    if repair:
        log = (out / "repair.log").read_text(errors="replace") if (out / "repair.log").exists() else ""
        changes = [line.split("] ", 1)[1].rstrip(".") for line in log.splitlines()
                   if line.startswith(("[INFO RSZ-0027]", "[INFO RSZ-0028]", "[INFO RSZ-0038]",
                                       "[INFO RSZ-0039]"))]
        print(f"synth: repair_design: {', '.join(changes) or 'no change reported'}")
        if not print_timing("after repair_design", out, "repaired", args):
            return fail("the repaired timing report holds no worst slack or no path")
    return 0


if __name__ == "__main__":
    sys.exit(main())
