#!/usr/bin/env python3
"""Run a top-level test with one unit's synthesized netlist in Verilator"""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402

# Build as make test does, without coverage, because line coverage of a flat
# netlist and its cell models only slows the build
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--x-initial", "unique", "--x-assign", "unique",
                   "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
DESIGN_LISTS = {"small": ["rtl/szp_small.f", "rtl/szp_sva.f"],
                "large": ["rtl/szp_large.f", "rtl/szp_sva.f"]}
NETLIST_LINE = "gate: netlist in "


def fail(message):
    print(f"gate-test: FAILED, {message}", flush=True)
    return 1


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def closing(text, start):
    """Return the index just past the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced parentheses")


def split_top(text):
    """Split a list at the commas outside any brackets."""
    parts, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    if current.strip():
        parts.append(current)
    return parts


def read_header(source, unit):
    """Return the module header of the RTL unit, its parameters and its port names."""
    text = strip_comments(source.read_text())
    match = re.search(rf"\bmodule\s+{unit}\b", text)
    if not match:
        return None
    position = match.end()
    parameters = {}
    hash_mark = re.compile(r"\s*(import\s+[\w:*,\s]+;\s*)*#\s*\(")
    found = hash_mark.match(text, position)
    if found:
        start = found.end() - 1
        end = closing(text, start)
        local = False
        for item in split_top(text[start + 1:end - 1]):
            item = item.strip()

            # Skip the local parameters, which no instance can set
            keyword = re.match(r"(parameter|localparam)\b", item)
            if keyword:
                local = keyword.group(1) == "localparam"
            assign = re.match(r".*?(\w+)\s*=\s*(.+)$", item, re.S)
            if assign and not local:
                parameters[assign.group(1)] = " ".join(assign.group(2).split())
        position = end
    start = text.index("(", position)
    end = closing(text, start)
    ports = [re.findall(r"\w+", re.sub(r"\[[^\]]*\]", " ", item))[-1]
             for item in split_top(text[start + 1:end - 1])]
    semicolon = text.index(";", end)
    return text[match.start():semicolon + 1], parameters, ports


def netlist_ports(text, unit):
    """Return the port names of the netlist's top module, without escapes."""
    match = re.search(rf"^module\s+{unit}\s*\((.*?)\);", text, re.M | re.S)
    if not match:
        return None
    return [name.strip().lstrip("\\").strip() for name in match.group(1).split(",")]


def write_wrapper(path, unit, header, parameters, overrides, rtl_ports, gate_ports):
    """Write the unit's module: the netlist where the parameters match its run, the RTL elsewhere."""
    condition = " && ".join(f"({name} == ({overrides.get(name, value)}))"
                            for name, value in parameters.items()) or "1"
    lines = [f"// {unit} with its synthesized netlist", "", header, ""]
    lines.append(f"  if ({condition}) begin : g_netlist")
    lines.append(f"    initial $display(\"{NETLIST_LINE}%m\");")
    lines.append(f"    {unit}_netlist u_netlist (")
    connections = []
    for name in gate_ports:
        port = name if re.fullmatch(r"\w+", name) else f"\\{name} "
        connections.append(f"        .{port}({name})")
    lines.append(",\n".join(connections))
    lines.append("    );")
    lines.append("  end else begin : g_rtl")
    overrides_text = ", ".join(f".{name}({name})" for name in parameters)
    instance = f"{unit}_rtl #({overrides_text})" if parameters else f"{unit}_rtl"
    lines.append(f"    {instance} u_rtl (")
    lines.append(",\n".join(f"        .{name}({name})" for name in rtl_ports))
    lines.append("    );")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")


def expand(list_path, root, replace, out_lines):
    """Flatten a Verilator file list, replacing the named sources."""
    for raw in (root / list_path).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("-f "):
            expand(line[3:].strip(), root, replace, out_lines)
        elif line in replace:
            out_lines.extend(str(path) for path in replace[line])
        else:
            out_lines.append(line)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="module of the unit")
    parser.add_argument("--netlist", required=True, help="synthesized netlist of the unit")
    parser.add_argument("--params", default="", help="parameters of the flow run, NAME VALUE ...")
    parser.add_argument("--test", action="append", required=True,
                        help="top-level test of dv/tests.list, one or more of the same testbench")
    parser.add_argument("--out", required=True, help="folder for the generated files and the build")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs")
    args = parser.parse_args()

    # Find the cell models
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return fail("FLOW_HOME is not set")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*_RVT_*.v"))
    if len(models) < 5:
        return fail(f"no RVT cell models in {cells}")
    netlist = Path(args.netlist).resolve()
    if not netlist.exists():
        return fail(f"no {netlist}")

    # Find the test
    tests, errors = run_tests.parse_list(ROOT / "dv" / "tests.list")
    if errors:
        return fail("dv/tests.list has errors")
    chosen = [test for name in args.test for test in tests if test.name == name]
    if len(chosen) != len(args.test) or any(test.build not in DESIGN_LISTS for test in chosen):
        return fail(f"not all of {' '.join(args.test)} are top-level tests of dv/tests.list")
    if len({test.key for test in chosen}) != 1:
        return fail("the tests do not share one testbench and file list")
    test = chosen[0]

    # Find the unit's source and its checker binds
    sources = []
    for design_list in DESIGN_LISTS[test.build]:
        expand(design_list, ROOT, {}, sources)
    unit_sources = [line for line in sources if not line.startswith(("-", "+")) and
                    re.search(rf"^\s*module\s+{args.unit}\b", (ROOT / line).read_text(), re.M)]
    if len(unit_sources) != 1:
        return fail(f"expected one source of {args.unit}, found {len(unit_sources)}")
    source = ROOT / unit_sources[0]
    binds = [line for line in sources if line.startswith("rtl/sva/") and
             re.search(rf"^\s*bind\s+{args.unit}\b", (ROOT / line).read_text(), re.M)]

    # Find the checkers bound elsewhere that reach into an instance of the unit
    instances = set()
    for line in sources:
        if not line.startswith(("-", "+")):
            instances.update(re.findall(rf"^\s*{args.unit}\s*(?:#\s*\(.*?\)\s*)?(\w+)\s*\(",
                                        strip_comments((ROOT / line).read_text()), re.M | re.S))
    probes = [line for line in sources if line.startswith("rtl/sva/") and line not in binds and
              any(re.search(rf"\b{name}\.\w", strip_comments((ROOT / line).read_text()))
                  for name in instances)]

    # Rename the RTL and the netlist
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    header = read_header(source, args.unit)
    if header is None:
        return fail(f"no module {args.unit} in {source}")
    header_text, parameters, rtl_ports = header
    words = args.params.split()
    overrides = dict(zip(words[0::2], words[1::2]))
    unknown = sorted(set(overrides) - set(parameters))
    if unknown:
        return fail(f"{args.unit} has no parameter {' '.join(unknown)}")
    text = netlist.read_text()
    gate_ports = netlist_ports(text, args.unit)
    if not gate_ports:
        return fail(f"no module {args.unit} in {netlist}")
    gate_modules = re.findall(r"^module\s+(\w+)", text, re.M)
    renamed = out / f"{args.unit}_netlist.v"
    renamed.write_text(re.sub(rf"^module\s+{args.unit}\b", f"module {args.unit}_netlist", text,
                              flags=re.M))
    rtl_copy = out / f"{args.unit}_rtl.sv"
    rtl_copy.write_text(re.sub(rf"\bmodule\s+{args.unit}\b", f"module {args.unit}_rtl",
                               source.read_text(), count=1))
    wrapper = out / f"{args.unit}.sv"
    write_wrapper(wrapper, args.unit, header_text, parameters, overrides, rtl_ports, gate_ports)
    replace = {unit_sources[0]: [rtl_copy, wrapper]}
    for bind in binds:
        copy = out / Path(bind).name
        copy.write_text(re.sub(rf"^(\s*bind\s+){args.unit}\b", rf"\1{args.unit}_rtl",
                               (ROOT / bind).read_text(), flags=re.M))
        replace[bind] = [copy]

    # Leave out those checkers, because the netlist has none of the signals they probe
    for probe in probes:
        replace[probe] = []
    cells_used = len(re.findall(r"^\s*\w+_ASAP7_75t_R\s", text, re.M))
    print(f"gate-test: {args.unit} netlist with {cells_used} cells and "
          f"{len(gate_modules)} modules, checkers rebound to the RTL: {' '.join(binds) or 'none'}",
          flush=True)
    if probes:
        print(f"gate-test: checkers left out, because they probe inside {' '.join(sorted(instances))}: "
              f"{' '.join(probes)}", flush=True)

    # Add the macro models that the netlist uses
    macros = []
    for line in (ROOT / "syn" / "szp_ram_models.f").read_text().splitlines():
        if line and not line.startswith("//"):
            if Path(line).stem.startswith("fake") and not re.search(rf"\b{Path(line).stem}\b", text):
                continue
            macros.append(line)
    if not any(Path(line).stem.startswith("fake") for line in macros):
        macros = []

    # Write the file list
    lines = []
    for design_list in DESIGN_LISTS[test.build]:
        expand(design_list, ROOT, replace, lines)
    expand(test.filelist, ROOT, {}, lines)
    lines += [str(renamed)] + [str(path) for path in models] + macros
    file_list = out / "files.f"
    file_list.write_text("\n".join(lines) + "\n")

    # Build
    obj = out / "obj"
    binary = obj / test.top
    binary.unlink(missing_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *run_tests.SPLIT_FLAGS,
               "--output-groups", str(run_tests.OUTPUT_GROUPS[test.build]),
               "--build-jobs", str(args.jobs), "--top-module", test.top,
               "-Mdir", str(obj), "-o", test.top, "-f", str(file_list)]
    print(f"gate-test: building {test.top} ({test.build}) with {len(lines)} list entries", flush=True)
    start = time.monotonic()
    with open(out / "build.log", "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode or not binary.exists():
        print("".join((out / "build.log").read_text(errors="replace").splitlines(True)[-20:]))
        return fail(f"the build stopped, see {out / 'build.log'}")
    print(f"gate-test: built in {time.monotonic() - start:.0f} s", flush=True)

    # Run the tests as make test does
    failed = []
    for test in chosen:
        print(f"gate-test: running {test.name}", flush=True)
        output = run_tests.run_test(test, binary, ROOT, out, False)
        instances = [line[len(NETLIST_LINE):].strip() for line in output.splitlines()
                     if line.startswith(NETLIST_LINE)]
        for instance in instances:
            print(f"gate-test: netlist in {instance}")
        if not instances:
            return fail(f"no instance of {args.unit} took the netlist, parameters "
                        f"{condition_text(parameters, overrides)}")
        print(f"gate-test: {test.name} {test.outcome} in {test.seconds:.0f} s {test.detail}".rstrip(),
              flush=True)
        if test.outcome != "passed":
            failed.append(test.name)
    if failed:
        return fail(f"{' '.join(failed)}, see the run logs in {out / 'runs'}")
    print(f"gate-test: {args.unit} passed {' '.join(test.name for test in chosen)}")
    return 0


def condition_text(parameters, overrides):
    return ", ".join(f"{name}={overrides.get(name, value)}" for name, value in parameters.items()) or "none"


if __name__ == "__main__":
    sys.exit(main())
