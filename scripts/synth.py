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

# Top-level instances timed one per Yosys process. Every other instance
# repeats one of these with only its session index changed.
UNITS = [
    "u_decision",
    "u_issue",
    "g_session[0].u_order_framer",
    "g_session[0].u_execution_framer",
    "u_reference_framer",
    "g_session[0].u_egress",
    "g_session[0].u_egress_cancel",
    "u_rate",
    "u_static",
    "u_kill",
    "u_audit",
    "u_exec",
    "u_exposure",
    "u_config",
    "u_order_table",
    "u_lookup",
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
BITWISE = {"$buf", "$pos", "$not", "$and", "$or", "$xor", "$xnor", "$mux"}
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
                        help="synthesize every top-level unit in turn, each in its own Yosys "
                        "process, and check the timing between units")
    parser.add_argument("--keep-done", action="store_true",
                        help="with --units, keep the elaboration and the unit reports that an "
                        "earlier run of the same tree finished")
    parser.add_argument("--rtlil", default="", help=argparse.SUPPRESS)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--paths", type=int, default=10, help="worst paths to print")
    parser.add_argument("--root", default=str(ROOT), help="tree to synthesize")
    parser.add_argument("--summary-only", action="store_true",
                        help="print the figures of an earlier run in --out")
    parser.add_argument("--report-only", action="store_true",
                        help="time again the netlists that an earlier run left in --out, "
                        "skipping Yosys; with --units, every unit and the check between "
                        "units")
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
        "SZP_RTLIL": args.rtlil,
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
    names = ["stat.json", "design.txt", "timing_totals.txt", "repaired_totals.txt",
             "timing_ports.txt", "repaired_ports.txt", "repaired_macro_pins.txt",
             "timing_through.txt", "repaired_through.txt"]
    if any(not (out / name).exists() for name in names):
        return None
    stat, design = read_statistics(out)
    cells, area, macros = hierarchy_totals(stat.get("modules", {}), design)
    mapped = read_totals(out / "timing_totals.txt")
    repaired = read_totals(out / "repaired_totals.txt")
    if any(key not in totals for totals in (mapped, repaired) for key in ("wns", "failing")):
        return None
    return {"design": design, "cells": cells, "area": area, "macros": macros,
            "mapped": mapped, "repaired": repaired}


def port_slack(word):
    """Return a reported slack, None where no path is constrained."""
    if word == "none":
        return None
    slack = float(word)
    return None if abs(slack) > 1e9 else slack


def read_ports(path):
    """Return the worst slack of each port bit, None where no path is constrained."""
    ports = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 3 or words[0] not in ("input", "output"):
            raise ValueError(f"unparsed line in {path}: {line}")
        try:
            ports[words[1]] = port_slack(words[2])
        except ValueError:
            raise ValueError(f"unparsed slack in {path}: {line}") from None
    return ports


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


def run_units(args, out, repair, env, root):
    out.mkdir(parents=True, exist_ok=True)
    status = 0
    pending = [] if args.summary_only else \
        [path for path in UNITS if not (args.keep_done and unit_figures(out / unit_folder(path)))]
    if args.report_only and not (out / "top.json").exists():
        return fail(f"no top.json in {out} to time again")

    # Elaborate the build once and write each unit to its own file, unless an
    # earlier run of the same tree left every file still needed
    split = out / "split"
    kept = args.keep_done and (out / "top.json").exists() and \
        all((split / f"{unit_folder(path)}.il.module").exists() for path in pending)
    if pending and (kept or args.report_only):
        print(f"synth: {args.build} build, keeping the elaboration in {split}", flush=True)
    elif pending:
        split.mkdir(exist_ok=True)
        for stale in split.glob("*"):
            stale.unlink()
        files = []
        for path in pending:
            files += [path, str(split / f"{unit_folder(path)}.il")]
        split_env = dict(env, SZP_OUT=str(out), SZP_SPLIT=" ".join(files))
        print(f"synth: {args.build} build, elaborating once for {len(pending)} units", flush=True)
        if run("Yosys elaboration", ["yosys", "-q", "-l", str(out / "split.log"), "-c",
                                     str(ROOT / "syn" / "szp_synth.tcl")],
               out / "split.out", split_env, root):
            return fail(f"Yosys stopped, see {out / 'split.log'}")

    # Synthesize and time each unit in its own process
    for index, path in enumerate(UNITS):
        unit_out = out / unit_folder(path)
        if path not in pending:
            continue
        print(f"synth: unit {index + 1} of {len(UNITS)}, {path}", flush=True)
        command = [sys.executable, __file__, "--build", args.build, "--unit", path,
                   "--rtlil", str(split / f"{unit_folder(path)}.il"),
                   "--out", str(unit_out), "--threads", str(args.threads),
                   "--paths", str(args.paths), "--root", args.root]
        if args.speed_script:
            command.append("--speed-script")
        if not repair:
            command.append("--no-repair")
        if args.report_only:
            command.append("--report-only")
        if subprocess.run(command).returncode:
            print(f"synth: unit {path} stopped", flush=True)
            status = 1

    # Tabulate the units
    rows = []
    figures = {}
    for path in UNITS:
        unit = unit_figures(out / unit_folder(path))
        if unit is None:
            print(f"synth: FAILED, unit {path} has no complete reports in "
                  f"{out / unit_folder(path)}", flush=True)
            status = 1
            continue
        figures[path] = unit
        rows.append(f"{path:34} {unit['design']:18} {unit['cells']:9} {unit['macros']:6} "
                    f"{unit['area']:11.0f} {unit['mapped']['wns']:>10} "
                    f"{unit['mapped']['failing']:>7} {unit['repaired']['wns']:>10} "
                    f"{unit['repaired']['failing']:>7}")
    header = (f"{'instance':34} {'module':18} {'cells':>9} {'macros':>6} {'area um^2':>11} "
              f"{'mapped ps':>10} {'failing':>7} {'buffered':>10} {'failing':>7}")
    table = "\n".join([header] + rows)
    (out / "units.txt").write_text(table + "\n")
    print(f"synth: {args.build} build by unit, worst slack as mapped and after buffering, "
          f"clock {CLOCK_PS} ps, ports budgeted {UNIT_IO_SHARE:.0%} of the period")
    print(table, flush=True)
    for path, unit in figures.items():
        if float(unit["repaired"]["wns"]) < 0:
            status = 1

    # Check the connections between units
    if len(figures) != len(UNITS):
        print("synth: FAILED, the timing between units needs every unit", flush=True)
        return 1
    try:
        if check_connections(out, figures):
            status = 1
    except (OSError, ValueError, KeyError) as error:
        return fail(f"the timing between units could not be checked: {error}")
    if status:
        print("synth: FAILED, a unit or a connection misses the clock or has no report", flush=True)
    return status


def glue_sources(cell):
    """Return each output bit of a top-level glue cell with the input bits it depends on."""
    directions = cell.get("port_directions", {})
    connections = cell["connections"]
    inputs = [port for port in connections if directions.get(port) == "input"]
    outputs = [port for port in connections if directions.get(port) == "output"]
    pairs = []

    # Bitwise cells map bit to bit, with a select feeding every bit
    if cell["type"] in BITWISE and outputs == ["Y"]:
        width = len(connections["Y"])
        data = [port for port in inputs if port != "S"]
        if all(len(connections[port]) == width for port in data):
            for index, bit in enumerate(connections["Y"]):
                sources = [connections[port][index] for port in data] + connections.get("S", [])
                pairs.append((bit, [source for source in sources if not isinstance(source, str)]))
            return pairs

    # Anything else maps every input bit to every output bit
    every = [bit for port in inputs for bit in connections[port] if not isinstance(bit, str)]
    return [(bit, every) for port in outputs for bit in connections[port]]


def check_connections(out, figures):
    """Check every path between units against one period. Return 1 on a miss."""
    # Read how the top connects its units
    top_json = out / "top.json"
    netlist = json.loads(top_json.read_text())
    top = netlist["modules"]["szp_gate"]

    views = {"mapped": "timing", "buffered": "repaired"}
    ports = {}
    slacks = {}
    for path in figures:
        folder = out / unit_folder(path)
        ports[path] = {view: read_ports(folder / f"{prefix}_ports.txt")
                       for view, prefix in views.items()}
        slacks[path] = {view: read_through(folder / f"{prefix}_through.txt")
                        for view, prefix in views.items()}
        for view, prefix in views.items():
            registered, captured, through = slacks[path][view]
            listed = set(registered) | set(captured)
            named = set(through) | {start for entries in through.values()
                                    for start, _, _ in entries}
            if listed != set(ports[path][view]) or not named <= listed:
                raise ValueError(f"{folder / f'{prefix}_through.txt'} and its ports report "
                                 "list different ports")

    # Find the timed run of each instance
    def timed(cell_type):
        match = re.match(r"^\\?\w+\$szp_gate\.(.+)$", cell_type)
        if not match:
            return None
        path = match.group(1)
        if path in figures:
            return path
        if SESSION.sub("g_session[0]", path) in figures:
            return SESSION.sub("g_session[0]", path)
        raise KeyError(f"no timed run for the instance {path}")

    def bit_name(port, index, width):
        return f"{port}[{index}]" if width > 1 else port

    # Index drivers and loads of every net bit
    drivers = {}
    loads = {}
    inputs_of = {}
    forward = {}
    backward = {}
    for name, cell in top["cells"].items():
        path = timed(cell["type"])
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if path is not None and port in ("clk", "rst"):
                continue
            direction = directions.get(port)
            if direction not in ("input", "output"):
                raise KeyError(f"cell {name} has no direction for {port}")
            names = [None] * len(bits)
            if path is not None:
                names = [bit_name(port, index, len(bits)) for index in range(len(bits))]
                known = ports[path]["buffered"]
                if any(bit not in known for bit in names):
                    names = [f"{port}[{index}]" for index in range(len(bits))]
                if any(bit not in known for bit in names):
                    raise KeyError(f"port {port} of {name} is not in the reports of {path}")
            for bit, bit_label in zip(bits, names):
                if path is not None and direction == "input":
                    inputs_of[(name, bit_label)] = bit
                if isinstance(bit, str):
                    continue
                endpoint = (name, path, bit_label)
                if direction == "output":
                    drivers[bit] = endpoint
                else:
                    loads.setdefault(bit, []).append(endpoint)
        if path is None:
            for bit, sources in glue_sources(cell):
                if isinstance(bit, str):
                    continue
                backward[bit] = sources
                for source in sources:
                    forward.setdefault(source, set()).add(bit)
    top_inputs = {}
    top_outputs = {}
    for port, entry in top["ports"].items():
        for index, bit in enumerate(entry["bits"]):
            if isinstance(bit, str) or port in ("clk", "rst"):
                continue
            label = bit_name(port, index, len(entry["bits"]))
            (top_inputs if entry["direction"] == "input" else top_outputs)[bit] = label

    def reached(bit):
        """Return the unit inputs and top-level outputs that a net bit reaches through glue."""
        seen = {bit}
        frontier = [bit]
        units = []
        outputs = []
        while frontier:
            current = frontier.pop()
            if current in top_outputs:
                outputs.append(top_outputs[current])
            for load_name, load_path, load_port in loads.get(current, []):
                if load_path is not None:
                    units.append((load_name, load_path, load_port))
            for following in forward.get(current, ()):
                if following not in seen:
                    seen.add(following)
                    frontier.append(following)
        return units, outputs

    def sources(bit):
        """Return the unit outputs and top-level inputs that drive a net bit through glue."""
        seen = {bit}
        frontier = [bit]
        found = []
        while frontier:
            current = frontier.pop()
            if current in drivers and drivers[current][1] is not None:
                found.append(("unit", drivers[current]))
            elif current in top_inputs:
                found.append(("port", top_inputs[current]))
            elif current in backward:
                for source in backward[current]:
                    if source not in seen:
                        seen.add(source)
                        frontier.append(source)
            elif current not in (top["ports"]["clk"]["bits"] + top["ports"]["rst"]["bits"]):
                raise ValueError(f"net bit {current} has no driver")
        return found

    # Trace a feed-through output back to registers or top-level inputs
    # Each start keeps only its worst route, as the summed port slacks, the
    # connections crossed, whether a bound stands in for an exact slack, and
    # the route. Keeping every route can grow with the product of the fanins.
    share = 2 * UNIT_IO_SHARE * CLOCK_PS
    memo = {}

    def keep(found, start, entry):
        if start not in found or \
                entry[0] - share * entry[1] < found[start][0] - share * found[start][1]:
            found[start] = entry

    def chains(name, path, label, view, stack):
        key = (name, label, view)
        if key in memo:
            return memo[key]
        if key in stack:
            raise ValueError(f"combinational loop between units through {name}/{label}")
        stack.add(key)
        found = {}
        for in_label, slack, bounded in slacks[path][view][2].get(label, ()):
            hop = f"{name} ({in_label} to {label})"
            if (name, in_label) not in inputs_of:
                raise KeyError(f"input {in_label} of {name} is not connected at the top")
            bit = inputs_of[(name, in_label)]
            if isinstance(bit, str):
                continue
            for kind, source in sources(bit):
                if kind == "port":
                    keep(found, source, (slack, 0, bounded, (source, hop)))
                    continue
                source_name, source_path, source_label = source
                start = slacks[source_path][view][0][source_label]
                if start is not None:
                    origin = f"{source_name}/{source_label}"
                    keep(found, origin, (start + slack, 1, bounded, (origin, hop)))
                traced = chains(source_name, source_path, source_label, view, stack)
                for origin, (before, crossed, before_bounded, route) in traced.items():
                    keep(found, origin, (before + slack, crossed + 1, bounded or before_bounded,
                                         route + (hop,)))
        stack.discard(key)
        memo[key] = found
        return found

    # Follow each unit output through top-level glue to the unit inputs it reaches
    direct = []
    chained = {}
    unconstrained = 0
    for bit, (driver_name, driver_path, driver_port) in drivers.items():
        if driver_path is None:
            continue
        units, outputs = reached(bit)
        start = f"{driver_name}/{driver_port}"
        for load_name, load_path, load_port in units:
            slack_pair = []
            for view in views:
                # An input left unconnected as mapped stays so after buffering
                launch = slacks[driver_path][view][0][driver_port]
                capture = slacks[load_path][view][1][load_port]
                if ports[load_path]["mapped"][load_port] is None:
                    capture = None
                slack_pair.append(None if launch is None or capture is None
                                  else launch + capture - share)
            if slack_pair[1] is None:
                unconstrained += 1
            else:
                direct.append((slack_pair[1], slack_pair[0], (start, f"{load_name}/{load_port}"),
                               False))

        # Chain the paths that pass through the driver
        ends = [(f"{name}/{port}", path, port) for name, path, port in units] + \
            [(port, None, None) for port in outputs]
        for view in views:
            traced = chains(driver_name, driver_path, driver_port, view, set())
            if not traced:
                continue
            for end, load_path, load_port in ends:
                capture = 0.0
                crossing = 0
                if load_path is not None:
                    capture = slacks[load_path][view][1][load_port]
                    crossing = 1
                    if capture is None or ports[load_path]["mapped"][load_port] is None:
                        continue
                for origin, (before, crossed, bounded, route) in traced.items():
                    # A path from a top-level input to a top-level output
                    # stays within one unit, whose own report times it
                    if crossed + crossing == 0:
                        continue
                    entry = chained.setdefault((origin, end), [None, None, False, None])
                    entry[0 if view == "buffered" else 1] = \
                        before + capture - share * (crossed + crossing)
                    entry[2] = entry[2] or bounded
                    if view == "buffered":
                        entry[3] = route + (end,)
    results = direct + [(buffered, mapped, route, bounded)
                        for buffered, mapped, bounded, route in chained.values()
                        if buffered is not None]
    if not direct:
        raise ValueError("no constrained connection between units was found")

    # Report the connections and chained paths, worst first
    results.sort(key=lambda row: row[0])
    lines = [f"{buffered:9.1f} {'-' if mapped is None else f'{mapped:.1f}':>9}  "
             f"{'  ->  '.join(route)}{'  (bound)' if bounded else ''}"
             for buffered, mapped, route, bounded in results]
    (out / "connections.txt").write_text(
        "# slack after buffering, slack as mapped, route from the driving port bit through "
        "every feed-through unit to the receiving port bit\n" + "\n".join(lines) + "\n")
    failing = [row for row in results if row[0] < 0]
    bounded = sum(1 for row in results if row[3])
    print(f"synth: timing between units: {len(direct)} port-bit connections, "
          f"{unconstrained} with no constrained path at one end, "
          f"{len(results) - len(direct)} chained paths through feed-throughs "
          f"({bounded} bounded), worst slack {results[0][0]:.1f} ps after buffering, "
          f"{len(failing)} failing")
    print("synth: timing between units: each slack adds the port slacks along the path "
          f"and takes back {share:.0f} ps of port budget per connection; top-level glue and "
          "wires are not timed")

    # List the feed-throughs of each instance and the chained paths through them
    passing = {}
    for buffered, mapped, route, bounded in results:
        for hop in route[1:-1]:
            name = hop.split(" (", 1)[0]
            count, worst = passing.get(name, (0, buffered))
            passing[name] = (count + 1, min(worst, buffered))
    print("synth: timing between units: outputs combinational from inputs by instance")
    for name, cell in top["cells"].items():
        path = timed(cell["type"])
        if path is None:
            continue
        fed = len(slacks[path]["buffered"][2])
        count, worst = passing.get(name, (0, None))
        if fed or count:
            print(f"  {name:34} {fed:6} outputs, {count:8} chained paths"
                  + (f", worst slack {worst:.1f} ps" if count else ""))

    shown = set()
    for buffered, mapped, route, bounded in results:
        key = INDEX.sub("[*]", "  ->  ".join(route))
        if key in shown:
            continue
        shown.add(key)
        print(f"  {buffered:9.1f}  {'  ->  '.join(route)}{'  (bound)' if bounded else ''}")
        if len(shown) == 10:
            break
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
