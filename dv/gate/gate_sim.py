#!/usr/bin/env python3
"""Simulate a unit netlist beside its RTL with Icarus Verilog"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent

# Control outputs: handshakes, interrupts, strobes and status flags
CONTROL = re.compile(r"(valid|ready|irq|read|write|start|started|running|found|hold|stall"
                     r"|free|pop|push|busy|pending|done|enable|request|grant)$")
PORT = re.compile(r"^\s*(input|output|inout)\s+(\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")


def fail(message):
    print(f"gate: FAILED, {message}", flush=True)
    return 1


def read_ports(netlist, top):
    """Return (direction, width, name) for each port of the top module."""
    ports = []
    inside = False
    in_function = False
    with open(netlist) as handle:
        for line in handle:
            if re.match(rf"^module\s+{re.escape(top)}\s*\(", line):
                inside = True
                continue
            if inside and line.startswith("endmodule"):
                break

            # Skip the arguments of the functions that Yosys writes into the module
            if re.match(r"^\s*function\b", line):
                in_function = True
            elif re.match(r"^\s*endfunction\b", line):
                in_function = False
                continue
            match = PORT.match(line) if inside and not in_function else None
            if match:
                width = 1 if match.group(2) is None else abs(int(match.group(3)) - int(match.group(4))) + 1
                ports.append((match.group(1), width, match.group(5)))
    return ports


def signal(name, prefix="p_"):
    return prefix + re.sub(r"\W", "_", name.lstrip("\\"))


def random_value(width):
    words = [f"$random(seed)" for _ in range((width + 31) // 32)]
    return "{" + ", ".join(words) + "}"


def write_ports(ports, top, reference, path):
    """Write the declarations, both instances and the drive and check tasks."""
    lines = []
    controls = []
    inputs = []
    outputs = []
    for direction, width, name in ports:
        bare = name.lstrip("\\")
        if bare in ("clk", "rst"):
            continue
        if direction == "input":
            lines.append(f"  reg [{width - 1}:0] {signal(name)};")
            inputs.append((width, name))
            continue
        for prefix in ("p_", "r_"):
            lines.append(f"  wire [{width - 1}:0] {signal(name, prefix)};")
        lines.append(f"  reg [{width - 1}:0] {signal(name, 'q_')};")
        outputs.append((width, name))
        if CONTROL.search(bare.split(".")[-1]):
            controls.append(name)

    # Instantiate the netlist and the RTL
    for module, instance, prefix in ((top, "dut", "p_"), (reference, "rtl", "r_")):
        lines.append(f"  {module} {instance} (")
        connections = []
        for direction, _, name in ports:
            bare = name.lstrip("\\")
            if bare in ("clk", "rst"):
                target = bare
            else:
                target = signal(name, "p_" if direction == "input" else prefix)
            port = f"{name} " if name.startswith("\\") else name
            connections.append(f"    .{port}({target})")
        lines.append(",\n".join(connections))
        lines.append("  );")

    # Drive the inputs
    for task, kind in (("drive_unknown", "x"), ("drive_idle", "0"), ("drive_random", "random")):
        lines.append(f"  task {task};")
        lines.append("    begin")
        for width, name in inputs:
            value = random_value(width) if kind == "random" else f"{{{width}{{1'b{kind}}}}}"
            lines.append(f"      {signal(name)} = {value};")
        lines.append("    end")
        lines.append("  endtask")

    # Count unknown control outputs
    lines.append("  task count_unknown(output integer count);")
    lines.append("    begin")
    lines.append("      count = 0;")
    for name in controls:
        bare = name.lstrip("\\")
        lines.append(f"      if (^{signal(name)} === 1'bx) begin")
        lines.append(f"        count = count + 1;")
        lines.append(f"        $display(\"gate: %0t ps, {bare} = %b\", $time, {signal(name)});")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")

    # Compare every output bit that the RTL knows
    lines.append(f"  localparam integer OUTPUT_BITS = {sum(width for width, _ in outputs)};")
    lines.append("  task compare_outputs(input integer at);")
    lines.append("    integer index;")
    lines.append("    reg differs;")
    lines.append("    begin")
    for width, name in outputs:
        bare = name.lstrip("\\")
        netlist, rtl, last = signal(name), signal(name, "r_"), signal(name, "q_")
        lines.append(f"      differs = 1'b0;")
        lines.append(f"      if (^{rtl} !== 1'bx) begin")
        lines.append(f"        compared = compared + {width};")
        lines.append(f"        differs = {netlist} !== {rtl};")
        lines.append(f"        if (^{last} !== 1'bx && {last} !== {rtl}) changed = changed + 1;")
        lines.append("      end else begin")
        lines.append(f"        for (index = 0; index < {width}; index = index + 1) begin")
        lines.append(f"          if ({rtl}[index] === 1'b0 || {rtl}[index] === 1'b1) begin")
        lines.append("            compared = compared + 1;")
        lines.append(f"            if ({netlist}[index] !== {rtl}[index]) differs = 1'b1;")
        lines.append("          end")
        lines.append("        end")
        lines.append("      end")
        lines.append("      if (differs) begin")
        lines.append("        mismatches = mismatches + 1;")
        lines.append("        if (mismatches <= MISMATCH_LIMIT)")
        lines.append(f"          $display(\"gate: cycle %0d, {bare} netlist %h, RTL %h\", at, {netlist}, {rtl});")
        lines.append("      end")
        lines.append(f"      {last} = {rtl};")
    lines.append("    end")
    lines.append("  endtask")
    path.write_text("\n".join(lines) + "\n")
    return controls


def write_reference(rtlil, top, reference, out):
    """Write the elaborated RTL of the unit as one flat module, before any mapping."""
    script = out / "reference.ys"
    target = out / f"{reference}.v"
    script.write_text("\n".join([
        f"read_rtlil {rtlil}",
        f"hierarchy -top {top}",
        "setattr -mod -unset keep_hierarchy",
        "proc",
        "flatten",
        "bmuxmap",
        "demuxmap",
        "bwmuxmap",
        "opt_clean",
        f"rename {top} {reference}",
        f"write_verilog -noattr {target}",
    ]) + "\n")
    result = subprocess.run(["yosys", "-q", "-s", str(script)], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    (out / "reference.log").write_text(result.stdout)
    if result.returncode or not target.exists():
        return None
    return target


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="synthesized netlist of the unit")
    parser.add_argument("--top", required=True, help="module of the unit")
    parser.add_argument("--rtlil", required=True, help="elaborated RTL of the unit from the flow")
    parser.add_argument("--out", required=True, help="folder for the generated files and logs")
    parser.add_argument("--cycles", type=int, default=4000, help="random cycles to compare")
    parser.add_argument("--seed", type=int, default=1, help="seed of the random inputs")
    args = parser.parse_args()

    # Find the cell and macro models
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return fail("FLOW_HOME is not set")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    netlist = Path(args.netlist)
    rtlil = Path(args.rtlil)
    for path in (netlist, rtlil):
        if not path.exists():
            return fail(f"no {path}")
    if not all(path.exists() for path in models) or len(models) < 2:
        return fail(f"no RVT cell models in {cells}")
    text = netlist.read_text()
    macro_files = []
    for line in (ROOT / "syn" / "szp_ram_models.f").read_text().splitlines():
        if line and not line.startswith("//"):
            macro = Path(line).stem
            if macro.startswith("fake") and not re.search(rf"\b{macro}\b", text):
                continue
            macro_files.append(ROOT / line)

    # Bind the ports
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    ports = read_ports(netlist, args.top)
    names = [name.lstrip("\\") for _, _, name in ports]
    if "clk" not in names or "rst" not in names:
        return fail(f"{args.top} has no clk or rst port in {netlist}")
    if not any(direction == "output" for direction, _, _ in ports):
        return fail(f"{args.top} has no output in {netlist}")

    # Write the RTL beside the netlist under a name of its own
    reference_name = f"{args.top}_rtl"
    print("gate: writing the elaborated RTL with Yosys", flush=True)
    reference = write_reference(rtlil.resolve(), args.top, reference_name, out)
    if reference is None:
        return fail(f"Yosys could not write the RTL, see {out / 'reference.log'}")
    if sorted(read_ports(reference, reference_name)) != sorted(ports):
        return fail(f"the ports of {reference} differ from those of {netlist}")
    clashes = set(re.findall(r"^module\s+(\S+?)\s*\(", reference.read_text(), re.M)) & \
        set(re.findall(r"^module\s+(\S+?)\s*\(", text, re.M))
    if clashes:
        return fail(f"modules in both the netlist and the RTL: {' '.join(sorted(clashes))}")
    controls = write_ports(ports, args.top, reference_name, out / "szp_gate_ports.vh")
    if not controls:
        return fail(f"{args.top} has no control output")
    print(f"gate: {args.top}, {len(ports)} ports, control outputs checked: "
          f"{' '.join(name.lstrip(chr(92)) for name in controls)}", flush=True)

    # Compile and run
    binary = out / "tb.vvp"
    command = ["iverilog", "-g2012", "-o", str(binary), "-I", str(out), "-s", "szp_gate_tb",
               str(HERE / "szp_gate_tb.v"), str(netlist), str(reference)] + \
        [str(path) for path in models + macro_files]
    print("gate: compiling with Icarus Verilog", flush=True)
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "compile.log").write_text(result.stdout)
    if result.returncode:
        print(result.stdout[-3000:])
        return fail(f"iverilog stopped, see {out / 'compile.log'}")
    print("gate: running", flush=True)
    try:
        result = subprocess.run(["vvp", "-n", str(binary), f"+cycles={args.cycles}", f"+seed={args.seed}"],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=3600)
    except subprocess.TimeoutExpired:
        return fail("the simulation ran past an hour")
    (out / "sim.log").write_text(result.stdout)
    report = [line for line in result.stdout.splitlines() if line.startswith("gate: ")]
    for line in report[:60]:
        print(line)
    if result.returncode or not any(line.startswith("gate: PASS") for line in report) or \
            any("FAIL" in line for line in report):
        return fail(f"see {out / 'sim.log'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
