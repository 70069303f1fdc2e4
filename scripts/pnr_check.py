#!/usr/bin/env python3
"""Check the place-and-route results of one unit"""

import argparse
import json
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Report every corner and count the nets left without a wire
CORNER_TCL = """source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $path] == 1} {
      puts "pnr_corner $corner $delay [get_property $path slack]"
    }
  }
}
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "pnr_nets $routed $unrouted"
"""
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
PEAK = re.compile(r"Peak memory: (\d+)KB")


def fail(message):
    print(f"pnr_check: FAILED, {message}", flush=True)
    return 1


def metrics(logs, stage):
    path = logs / f"{stage}.json"
    return json.loads(path.read_text()) if path.exists() else {}


def run_time(logs):
    """Sum the elapsed time of every stage log, in seconds, and find the peak memory in GB."""
    total = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                memory = PEAK.search(line)
                if memory:
                    peak = max(peak, int(memory.group(1)))
    return total, peak / 1e6


def synth_size(args, work, limit):
    """Read the flow's synthesis statistics and refuse a unit too large to lay out here."""
    stat = work / "reports" / "asap7" / args.unit / args.variant / "synth_stat.txt"
    if not stat.exists():
        return fail(f"no {stat}")
    text = stat.read_text(errors="replace")

    # Count the submodules that synthesis kept, each of which has one instance
    modules, _, hierarchy = text.partition("=== design hierarchy ===")
    if hierarchy:
        cells = re.search(rf"^\s*(\d+)\s+\S+\s+{re.escape(args.unit)}$", hierarchy, re.M)
    else:
        cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", modules.partition(f"=== {args.unit} ===")[2], re.M)
    if not cells:
        return fail(f"{stat} holds no cell count of {args.unit}")
    macros = sum(int(count) for count in re.findall(r"^\s*(\d+)\s+\S+\s+fake\w+$", modules, re.M))
    count = int(cells.group(1))
    print(f"pnr_check: {args.unit}: {count} cells as synthesized, {macros} of them macros", flush=True)
    if count > limit:
        return fail(f"{args.unit} maps to {count} cells, more than the {limit} that a layout run may take here")
    return 0


def corner_report(args, work, results):
    """Time each corner on the routed design through the flow's own loader."""
    out = work / "pnr_check"
    out.mkdir(exist_ok=True)
    report = out / "corners.txt"
    final = results / "6_final.odb"
    if report.exists() and report.stat().st_mtime > final.stat().st_mtime:
        return report.read_text()
    script = out / "corners.tcl"
    script.write_text(CORNER_TCL)
    print("pnr_check: timing each corner with OpenROAD", flush=True)
    command = ["make", "-C", os.environ["FLOW_HOME"], f"DESIGN_CONFIG={ROOT / 'syn' / 'config.mk'}",
               f"UNIT={args.unit}", f"WORK_HOME={work}", "run", f"RUN_SCRIPT={script}",
               "RUN_LOG_NAME_STEM=pnr_check", "NUM_CORES=2"]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "corners.log").write_text(result.stdout)
    lines = [line for line in result.stdout.splitlines() if line.startswith(("pnr_corner ", "pnr_nets "))]
    if result.returncode or not lines:
        return ""
    report.write_text("\n".join(lines) + "\n")
    return report.read_text()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow run")
    parser.add_argument("--unit", required=True, help="design name of the run")
    parser.add_argument("--variant", default="base", help="flow variant")
    parser.add_argument("--cell-limit", type=int, help="check only the synthesized size against this limit")
    args = parser.parse_args()
    if not os.environ.get("FLOW_HOME"):
        return fail("FLOW_HOME is not set")
    work = Path(args.work).resolve()
    if args.cell_limit is not None:
        return synth_size(args, work, args.cell_limit)

    # Find the final results
    logs = work / "logs" / "asap7" / args.unit / args.variant
    results = work / "results" / "asap7" / args.unit / args.variant
    for path in (results / "6_final.odb", results / "6_final.spef", logs / "6_report.json",
                 logs / "5_2_route.json"):
        if not path.exists():
            return fail(f"no {path}")
    final = metrics(logs, "6_report")
    route = metrics(logs, "5_2_route")

    # Read the size of the design
    figures = {}
    for key, name in (("finish__design__instance__count__stdcell", "cells"),
                      ("finish__design__instance__area", "area"),
                      ("finish__design__instance__count__macros", "macros")):
        if key not in final:
            return fail(f"6_report.json holds no {key}")
        figures[name] = final[key]
    if "detailedroute__route__drc_errors" not in route:
        return fail("5_2_route.json holds no detailedroute__route__drc_errors")
    drc = int(route["detailedroute__route__drc_errors"])

    # Time each corner and count the routed nets
    text = corner_report(args, work, results)
    slack = {}
    nets = None
    for line in text.splitlines():
        words = line.split()
        if words[0] == "pnr_corner" and len(words) == 4:
            slack[(words[1], words[2])] = float(words[3])
        elif words[0] == "pnr_nets" and len(words) == 3:
            nets = (int(words[1]), int(words[2]))
    if nets is None:
        return fail(f"the corner report holds no net count, see {work / 'pnr_check' / 'corners.log'}")
    seconds, peak = run_time(logs)

    print(f"pnr_check: {args.unit}: {figures['cells']} standard cells, area {float(figures['area']):.1f} um^2, "
          f"{figures['macros']} macros, run time {seconds / 60:.1f} min, peak memory {peak:.1f} GB", flush=True)
    print(f"pnr_check: {args.unit}: {nets[0]} nets routed, {nets[1]} unrouted, {drc} router DRC violations")
    errors = []
    if nets[1]:
        errors.append(f"{nets[1]} unrouted nets")
    if drc:
        errors.append(f"{drc} router DRC violations")
    for corner in ("WC", "BC"):
        for delay, name in (("max", "setup"), ("min", "hold")):
            if (corner, delay) not in slack:
                errors.append(f"no {name} slack at {corner}")
                continue
            value = slack[(corner, delay)]
            print(f"pnr_check: {args.unit}: {corner} worst {name} slack {value:.1f} ps")
            if value < 0:
                errors.append(f"negative {name} slack at {corner}")
    if errors:
        return fail(", ".join(errors))
    print(f"pnr_check: {args.unit}: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
