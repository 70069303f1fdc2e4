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

# Top-level units in the order they are run, one per Yosys process, the
# longest first so that a run of several at a time ends sooner. The units of
# further sessions follow their session 0 entry.
UNITS = [
    "u_order_table",
    "u_exposure",
    "u_lookup",
    "u_kill",
    "u_exec",
    "u_config",
    "u_audit",
    "u_static",
    "u_rate",
    "u_issue",
    "u_decision",
    "g_session[0].u_order_framer",
    "g_session[0].u_execution_framer",
    "u_reference_framer",
    "g_session[0].u_egress",
    "g_session[0].u_egress_cancel",
]
SESSION = re.compile(r"g_session\[\d+\]")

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

# Budget every port alike, with the hold budget of the layout constraints
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {{{share} * $period}}] -clock clk $inputs
set_output_delay -max [expr {{{share} * $period}}] -clock clk [all_outputs]
set_input_delay -min 100.0 -clock clk $inputs
set_output_delay -min -100.0 -clock clk [all_outputs]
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


def hierarchy_totals(modules, name):
    """Return cells, area and macros of a module and everything below it."""
    module = modules[f"\\{name}"] if f"\\{name}" in modules else modules[name]
    cells = 0
    area = float(module.get("area", 0.0))
    macros = 0
    for cell_type, count in module.get("num_cells_by_type", {}).items():
        if f"\\{cell_type}" in modules or cell_type in modules:
            below = hierarchy_totals(modules, cell_type)
            cells += count * below[0]
            area += count * below[1]
            macros += count * below[2]
        else:
            cells += count
            macros += count if cell_type.startswith("fake") else 0
    return cells, area, macros


def read_statistics(out):
    """Return the Yosys statistics and the name of the synthesized design."""
    text = (out / "stat.json").read_text()
    stat = json.loads(text[text.find("{"):])
    design = (out / "design.txt").read_text().strip()
    return stat, design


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
    parser.add_argument("--units", action="store_true",
                        help="synthesize every top-level unit, each in its own Yosys process, "
                        "and time them with the top-level glue as one block")
    parser.add_argument("--parallel", type=int, default=1,
                        help="with --units, unit processes to run at a time")
    parser.add_argument("--block-only", action="store_true",
                        help="with --units, time the block again from the unit netlists and "
                        "glue that an earlier run left in --out")
    parser.add_argument("--keep-done", action="store_true",
                        help="with --units, keep the elaboration, the glue and the unit reports "
                        "that an earlier run of the same tree finished")
    parser.add_argument("--rtlil", default="", help=argparse.SUPPRESS)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--paths", type=int, default=10, help="worst paths to print")
    parser.add_argument("--root", default=str(ROOT), help="tree to synthesize")
    parser.add_argument("--summary-only", action="store_true",
                        help="print the figures of an earlier run in --out")
    parser.add_argument("--report-only", action="store_true",
                        help="time again the netlists that an earlier run left in --out, "
                        "skipping Yosys; with --units, every unit and the block")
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
    fast_cell_libs = [lib_dir / name.replace("_SS_", "_FF_") for name in CELL_LIBS]
    macro_libs = [lib_dir / f"{name}.lib" for name in MACROS]
    lefs = [platform / "lef" / name for name in CELL_LEFS] + \
        [platform / "lef" / f"{name}.lef" for name in MACROS]
    latch_map = platform / "yoSys" / "cells_latch_R.v"
    set_rc = platform / "setRC.tcl"
    missing = [str(path) for path in cell_libs + fast_cell_libs + macro_libs + lefs +
               [latch_map, set_rc] if not path.exists()]
    if missing:
        return fail(f"missing platform files: {' '.join(missing)}")
    repair = not args.no_repair

    out = Path(args.out).resolve()
    sdc = ROOT / "syn" / "szp_gate.sdc"
    if args.unit:
        sdc = out / "unit.sdc"

    root = Path(args.root).resolve()
    env = dict(os.environ)
    env.update({
        "SZP_ROOT": str(ROOT),
        "SZP_TOP": "szp_gate",
        "SZP_UNIT": args.unit,
        "SZP_SPLIT": "",
        "SZP_GLUE": "",
        "SZP_RTLIL": args.rtlil,
        "SZP_FILELIST": f"rtl/szp_{args.build}.f",
        "SZP_OUT": str(out),
        "SZP_THREADS": str(args.threads),
        "SZP_CELL_LIBS": " ".join(str(path) for path in cell_libs),
        "SZP_FAST_CELL_LIBS": " ".join(str(path) for path in fast_cell_libs),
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
    if args.units:
        return run_units(args, out, repair, env, root)
    if args.summary_only:
        return summarize(args, out, repair)
    subject = f"unit {args.unit} of the {args.build} build" if args.unit else f"{args.build} build"
    if args.report_only:
        print(f"synth: {subject}, timing the netlist in {out} again", flush=True)
        missing = [name for name in ("netlist.v", "stat.json", "design.txt")
                   if not (out / name).exists()]
        if missing:
            return fail(f"no {' '.join(missing)} in {out} to time again")
        for stale in out.glob("*"):
            if stale.name.startswith(("timing_", "repaired_")):
                stale.unlink()
    else:
        out.mkdir(parents=True, exist_ok=True)
        for stale in out.glob("*"):
            if stale.is_file():
                stale.unlink()

    # Constrain a unit's ports
    if args.unit:
        sdc.write_text(UNIT_SDC.format(period=CLOCK_PS, share=UNIT_IO_SHARE))

    # Synthesize
    mapping = "flow ABC speed script" if args.speed_script else "single-pass ABC script"
    if not args.report_only:
        print(f"synth: {subject} with the {mapping}, reports in {out}", flush=True)
        if run("Yosys", ["yosys", "-q", "-l", str(out / "yosys.log"), "-c",
                         str(ROOT / "syn" / "szp_synth.tcl")], out / "yosys.out", env, root):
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


def print_timing(label, out, prefix, args, hold_corners):
    totals = read_totals(out / f"{prefix}_totals.txt")
    rows = summary_rows(out / f"{prefix}_summary.txt")
    if "wns" not in totals or not rows:
        return False
    print(f"synth: {label}: clock {CLOCK_PS} ps, worst slack {totals['wns']} ps, "
          f"total negative slack {totals.get('tns', '?')} ps, "
          f"{totals.get('failing', '?')} failing endpoints, worst hold slack "
          f"{totals.get('whs', '?')} ps at {hold_corners}", flush=True)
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

    # Count cells, area and macros through the kept modules
    stat, design = read_statistics(out)
    modules = stat.get("modules", {})
    if f"\\{design}" not in modules:
        return fail(f"the statistics hold no module {design}")
    cells, area, macros = hierarchy_totals(modules, design)
    subject = f"unit {args.unit}" if args.unit else f"{args.build} build"
    print(f"synth: {subject}: {cells} cells, area {area:.0f} um^2, "
          f"{macros} macros", flush=True)
    if not args.unit:
        print("synth: cells, area and macros by top-level instance")
        top = modules[f"\\{design}"]
        for cell_type, count in sorted(top.get("num_cells_by_type", {}).items()):
            if f"\\{cell_type}" in modules:
                unit_cells, unit_area, unit_macros = hierarchy_totals(modules, cell_type)
                print(f"  {cell_type:48} {unit_cells:9} cells {unit_area:11.0f} um^2 "
                      f"{unit_macros:6} macros")

    # Report both timings
    if not print_timing("as mapped, no buffering", out, "timing", args, "the slow corner"):
        return fail("the timing report holds no worst slack or no path")
    if repair:
        log = (out / "repair.log").read_text(errors="replace") if (out / "repair.log").exists() else ""
        changes = [line.split("] ", 1)[1].rstrip(".") for line in log.splitlines()
                   if line.startswith(("[INFO RSZ-0027]", "[INFO RSZ-0028]", "[INFO RSZ-0038]",
                                       "[INFO RSZ-0039]", "[INFO RSZ-0032]"))]
        print(f"synth: repair_design and hold repair: {', '.join(changes) or 'no change reported'}")
        if not print_timing("after repair_design and hold repair", out, "repaired", args,
                            "either corner"):
            return fail("the repaired timing report holds no worst slack or no path")

    # Report the paths from inputs to outputs
    if args.unit:
        prefix = "repaired" if repair else "timing"
        if not (out / f"{prefix}_through.txt").exists():
            return fail(f"no {prefix}_through.txt in {out}")
        try:
            _, _, through = read_through(out / f"{prefix}_through.txt")
        except ValueError as error:
            return fail(str(error))
        pairs = [(slack, start, end, bounded) for end, entries in through.items()
                 for start, slack, bounded in entries]
        worst = f", worst slack {min(pairs)[0]:.1f} ps" if pairs else ""
        print(f"synth: {len(through)} outputs combinational from inputs, {len(pairs)} "
              f"input-to-output pairs, {sum(1 for row in pairs if row[3])} bounded{worst}")
        shown = set()
        for slack, start, end, bounded in sorted(pairs):
            key = (INDEX.sub("[*]", start), INDEX.sub("[*]", end))
            if key not in shown:
                shown.add(key)
                print(f"  {slack:9.1f}  {start}  ->  {end}{'  (bound)' if bounded else ''}")
            if len(shown) == args.paths:
                break
    return 0


def unit_folder(path):
    return re.sub(r"\W+", "_", path).strip("_")


def unit_figures(out):
    """Return the figures of one unit run, or None when a report is missing."""
    names = ["stat.json", "design.txt", "repaired.v", "timing_totals.txt", "repaired_totals.txt",
             "repaired_macro_pins.txt"]
    if any(not (out / name).exists() for name in names):
        return None
    stat, design = read_statistics(out)
    cells, area, macros = hierarchy_totals(stat.get("modules", {}), design)
    mapped = read_totals(out / "timing_totals.txt")
    repaired = read_totals(out / "repaired_totals.txt")
    if any(key not in totals for totals in (mapped, repaired) for key in ("wns", "failing")) or \
            "whs" not in repaired:
        return None
    return {"design": design, "cells": cells, "area": area, "macros": macros,
            "mapped": mapped, "repaired": repaired}


def port_slack(word):
    """Return a reported slack, None where no path is constrained."""
    if word == "none":
        return None
    slack = float(word)
    return None if abs(slack) > 1e9 else slack


def read_through(path):
    """Return the slacks of each output from registers, of each input to registers, and
    of each input-to-output pair keyed by output, as (input, slack, bounded)."""
    registered = {}
    captured = {}
    through = {}
    for line in path.read_text().splitlines():
        words = line.split()
        try:
            if len(words) == 3 and words[0] == "registered":
                registered[words[1]] = port_slack(words[2])
            elif len(words) == 3 and words[0] == "captured":
                captured[words[1]] = port_slack(words[2])
            elif len(words) == 5 and words[0] == "through" and words[4] in ("exact", "bound"):
                through.setdefault(words[2], []).append(
                    (words[1], float(words[3]), words[4] == "bound"))
            else:
                raise ValueError
        except ValueError:
            raise ValueError(f"unparsed line in {path}: {line}") from None
    return registered, captured, through


def read_units(split):
    """Return the top-level units that the elaboration listed, in the order of UNITS."""
    listed = []
    for line in (split / "units.txt").read_text().splitlines():
        words = line.split()
        if len(words) != 3:
            raise ValueError(f"unparsed line in {split / 'units.txt'}: {line}")
        listed.append({"path": words[0], "module": words[1], "base": words[2]})
    order = {path: index for index, path in enumerate(UNITS)}
    unknown = [unit["path"] for unit in listed
               if SESSION.sub("g_session[0]", unit["path"]) not in order]
    if unknown:
        raise ValueError(f"top-level instances missing from the unit list: {' '.join(unknown)}")
    missing = [path for path in UNITS if path not in {unit["path"] for unit in listed}]
    if missing:
        raise ValueError(f"units not found below szp_gate: {' '.join(missing)}")
    return sorted(listed, key=lambda unit: (order[SESSION.sub("g_session[0]", unit["path"])],
                                            unit["path"]))


def unit_command(args, repair, unit, split, unit_out):
    command = [sys.executable, __file__, "--build", args.build, "--unit", unit["path"],
               "--rtlil", str(split / f"{unit['module']}.il"),
               "--out", str(unit_out), "--threads", str(args.threads),
               "--paths", str(args.paths), "--root", args.root]
    if args.speed_script:
        command.append("--speed-script")
    if not repair:
        command.append("--no-repair")
    if args.report_only:
        command.append("--report-only")
    return command


def synthesize_units(args, out, repair, units, pending, split):
    """Run one process per pending unit, args.parallel at a time. Return 1 on a failure."""
    status = 0
    running = []
    queue = [unit for unit in units if unit["path"] in pending]
    total = len(queue)
    started = 0
    while queue or running:
        while queue and len(running) < args.parallel:
            unit = queue.pop(0)
            started += 1
            unit_out = out / unit_folder(unit["path"])
            command = unit_command(args, repair, unit, split, unit_out)
            print(f"synth: unit {started} of {total}, {unit['path']}", flush=True)
            if args.parallel == 1:
                running.append((unit, subprocess.Popen(command), None))
                continue

            # Keep each unit's progress in its own log when units overlap
            unit_out.mkdir(parents=True, exist_ok=True)
            log = open(out / f"{unit_folder(unit['path'])}.log", "w")
            running.append((unit, subprocess.Popen(command, stdout=log,
                                                   stderr=subprocess.STDOUT), log))
        time.sleep(1 if args.parallel == 1 else 10)
        for entry in list(running):
            unit, process, log = entry
            if process.poll() is None:
                continue
            running.remove(entry)
            if log is not None:
                log.close()
            if process.returncode:
                print(f"synth: unit {unit['path']} stopped", flush=True)
                status = 1
            elif args.parallel > 1:
                print(f"synth: unit {unit['path']} done", flush=True)
    return status


def run_units(args, out, repair, env, root):
    out.mkdir(parents=True, exist_ok=True)
    status = 0
    split = out / "split"
    glue = out / "glue"

    # Elaborate the build once, write each unit to its own file and map the
    # top-level glue, unless an earlier run of the same tree left them
    earlier = args.report_only or args.block_only or args.summary_only
    reuse = args.keep_done or earlier
    kept = reuse and (split / "units.txt").exists() and (glue / "netlist.v").exists()
    if kept:
        try:
            units = read_units(split)
        except (OSError, ValueError) as error:
            return fail(str(error))
        kept = all((split / f"{unit['module']}.il.module").exists() for unit in units)
    if kept:
        print(f"synth: {args.build} build, keeping the elaboration in {split}", flush=True)
    elif earlier:
        return fail(f"no elaboration and glue netlist in {out} from an earlier run")
    else:
        for folder in (split, glue):
            folder.mkdir(exist_ok=True)
            for stale in folder.glob("*"):
                stale.unlink()
        split_env = dict(env, SZP_OUT=str(out), SZP_SPLIT=str(split), SZP_GLUE=str(glue))
        print(f"synth: {args.build} build, elaborating once for every unit and the glue",
              flush=True)
        if run("Yosys elaboration and glue", ["yosys", "-q", "-l", str(out / "split.log"), "-c",
                                              str(ROOT / "syn" / "szp_synth.tcl")],
               out / "split.out", split_env, root):
            return fail(f"Yosys stopped, see {out / 'split.log'}")
        if not (glue / "netlist.v").exists():
            return fail(f"Yosys wrote no glue netlist, see {out / 'split.log'}")
        try:
            units = read_units(split)
        except (OSError, ValueError) as error:
            return fail(str(error))

    # Synthesize and time each unit in its own process
    pending = set() if args.summary_only or args.block_only else \
        {unit["path"] for unit in units
         if not (args.keep_done and unit_figures(out / unit_folder(unit["path"])))}
    if pending:
        print(f"synth: {len(pending)} of {len(units)} units to synthesize, "
              f"{args.parallel} at a time", flush=True)
        status = synthesize_units(args, out, repair, units, pending, split)

    # Tabulate the units
    rows = []
    complete = True
    for unit in units:
        figures = unit_figures(out / unit_folder(unit["path"]))
        if figures is None:
            print(f"synth: FAILED, unit {unit['path']} has no complete reports in "
                  f"{out / unit_folder(unit['path'])}", flush=True)
            status = 1
            complete = False
            continue
        if figures["design"] != unit["module"]:
            print(f"synth: FAILED, unit {unit['path']} holds module {figures['design']} "
                  f"instead of {unit['module']}", flush=True)
            status = 1
            complete = False
            continue
        if float(figures["repaired"]["wns"]) < 0 or float(figures["repaired"]["whs"]) < 0:
            status = 1
        rows.append(f"{unit['path']:34} {unit['base']:18} {figures['cells']:9} "
                    f"{figures['macros']:6} {figures['area']:11.0f} "
                    f"{figures['mapped']['wns']:>10} {figures['mapped']['failing']:>7} "
                    f"{figures['repaired']['wns']:>10} {figures['repaired']['failing']:>7} "
                    f"{figures['repaired']['whs']:>9}")
    header = (f"{'instance':34} {'module':18} {'cells':>9} {'macros':>6} {'area um^2':>11} "
              f"{'mapped ps':>10} {'failing':>7} {'buffered':>10} {'failing':>7} {'hold ps':>9}")
    table = "\n".join([header] + rows)
    (out / "units.txt").write_text(table + "\n")
    print(f"synth: {args.build} build by unit, worst slack as mapped and after buffering, "
          f"clock {CLOCK_PS} ps, ports budgeted {UNIT_IO_SHARE:.0%} of the period, and worst "
          f"hold slack at the fast corner after hold repair")
    print(table, flush=True)

    # Time the whole block from the unit netlists and the glue
    if not complete:
        print("synth: FAILED, the block timing needs the netlist of every unit", flush=True)
        return 1
    if args.summary_only:
        block_status = summarize_block(args, out / "block")
    else:
        block_status = block_timing(args, out, units, env, root)
    if block_status:
        status = 1
    if status:
        print("synth: FAILED, a unit or the block misses the clock or has no report", flush=True)
    return status


def read_block_totals(path, keys):
    totals = read_totals(path)
    missing = [key for key in keys if key not in totals]
    if missing:
        raise ValueError(f"{path} holds no {' '.join(missing)}")
    for key in keys:
        float(totals[key])
    return totals


def block_timing(args, out, units, env, root):
    """Time every unit netlist with the glue in one run at each corner. Return 1 on a miss."""
    block = out / "block"
    block.mkdir(exist_ok=True)
    for stale in block.glob("*"):
        stale.unlink()
    netlists = [out / unit_folder(unit["path"]) / "repaired.v" for unit in units] + \
        [out / "glue" / "netlist.v"]
    missing = [str(path) for path in netlists if not path.exists()]
    if missing:
        return fail(f"missing netlists: {' '.join(missing)}")
    block_env = dict(env, SZP_OUT=str(block), SZP_NETLISTS=" ".join(str(path) for path in netlists),
                     SZP_UNIT_MODULES=" ".join(unit["module"] for unit in units),
                     SZP_SDC=str(ROOT / "syn" / "szp_gate.sdc"))

    # Check setup at the slow corner and hold at the fast corner
    print(f"synth: {args.build} block, {len(units)} buffered unit netlists and the glue as "
          f"mapped, linked at szp_gate, reports in {block}", flush=True)
    corners = [("setup", "max", "slow", env["SZP_CELL_LIBS"]),
               ("hold", "min", "fast", env["SZP_FAST_CELL_LIBS"])]
    for check, delay, corner, libs in corners:
        corner_env = dict(block_env, SZP_CHECK=check, SZP_DELAY=delay, SZP_CELL_LIBS=libs)
        if run(f"OpenSTA block {check}, {corner} corner",
               ["sta", "-no_splash", "-exit", str(ROOT / "syn" / "szp_block.tcl")],
               block / f"{check}.log", corner_env, root):
            return fail(f"OpenSTA stopped, see {block / f'{check}.log'}")
    return summarize_block(args, block)


def link_errors(log):
    text = log.read_text(errors="replace")
    return [line for line in text.splitlines()
            if re.match(r"^\[?(ERROR|Error)", line) or "black box" in line.lower()
            or "not found" in line.lower()]


def summarize_block(args, block):
    """Print the block figures from the reports. Return 1 on a miss or a missing report."""
    for log in (block / "setup.log", block / "hold.log"):
        errors = link_errors(log)
        if errors:
            return fail(f"{log} reports {errors[0]}")
    try:
        setup = read_block_totals(block / "setup_totals.txt",
                                  ("wns", "tns", "failing", "cross_wns", "cross_failing",
                                   "between_wns", "between_failing"))
        hold = read_block_totals(block / "hold_totals.txt",
                                 ("whs", "failing", "cross_whs", "cross_failing",
                                  "input_whs", "input_failing", "output_whs", "output_failing",
                                  "register_whs", "register_failing"))
        views = {name: summary_rows(block / f"{name}.txt")
                 for name in ("setup_summary", "cross_summary", "between_summary",
                              "hold_summary", "cross_hold_summary", "input_hold_summary",
                              "output_hold_summary", "register_hold_summary")}
    except (OSError, ValueError) as error:
        return fail(f"the block reports could not be read: {error}")
    empty = [name for name, rows in views.items() if not rows]
    if empty:
        return fail(f"no path in {' '.join(empty)} of {block}")

    print(f"synth: block setup at the slow corner: worst slack {setup['wns']} ps, "
          f"total negative slack {setup['tns']} ps, {setup['failing']} failing endpoints")
    print(f"synth: block setup through a unit boundary: worst slack {setup['cross_wns']} ps, "
          f"{setup['cross_failing']} failing endpoints")
    print(f"synth: block setup from one unit into another: worst slack "
          f"{setup['between_wns']} ps, {setup['between_failing']} failing endpoints")
    print(f"synth: block hold at the fast corner: worst slack {hold['whs']} ps, "
          f"{hold['failing']} failing endpoints, through a unit boundary {hold['cross_whs']} ps "
          f"with {hold['cross_failing']} failing")
    print(f"synth: block hold at the fast corner from the input ports: worst slack "
          f"{hold['input_whs']} ps, {hold['input_failing']} failing endpoints")
    print(f"synth: block hold at the fast corner to the output ports: worst slack "
          f"{hold['output_whs']} ps, {hold['output_failing']} failing endpoints")
    print(f"synth: block hold at the fast corner from register to register: worst slack "
          f"{hold['register_whs']} ps, {hold['register_failing']} failing endpoints")
    titles = {"setup_summary": "worst setup paths",
              "cross_summary": "worst setup paths through a unit boundary",
              "between_summary": "worst setup paths from one unit into another",
              "hold_summary": "worst hold paths",
              "cross_hold_summary": "worst hold paths through a unit boundary",
              "input_hold_summary": "worst hold paths from the input ports",
              "output_hold_summary": "worst hold paths to the output ports",
              "register_hold_summary": "worst hold paths from register to register"}
    for name, title in titles.items():
        print(f"synth: block {title}, bus bits and generate indices folded "
              f"(slack in ps, start, end)")
        for start, end, slack in distinct(views[name])[:args.paths]:
            print(f"  {slack:9.1f}  {start}  ->  {end}")
    if float(setup["wns"]) < 0 or float(hold["whs"]) < 0 or \
            int(setup["failing"]) > 0 or int(hold["failing"]) > 0:
        print("synth: FAILED, the block has negative slack", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
