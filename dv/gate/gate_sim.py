#!/usr/bin/env python3
"""Simulate a unit netlist from X through reset with Icarus Verilog"""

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
    with open(netlist) as handle:
        for line in handle:
            if re.match(rf"^module\s+{re.escape(top)}\s*\(", line):
                inside = True
                continue
            if inside and line.startswith("endmodule"):
                break
            match = PORT.match(line) if inside else None
            if match:
                width = 1 if match.group(2) is None else abs(int(match.group(3)) - int(match.group(4))) + 1
                ports.append((match.group(1), width, match.group(5)))
    return ports


def signal(name):
    return "p_" + re.sub(r"\W", "_", name.lstrip("\\"))


def write_ports(ports, top, path):
    """Write the declarations, the instance and the drive and check tasks."""
    lines = []
    controls = []
    inputs = []
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        bare = name.lstrip("\\")
        if bare in ("clk", "rst"):
            continue
        lines.append(f"  {kind} [{width - 1}:0] {signal(name)};")
        if direction == "input":
            inputs.append((width, name))
        elif CONTROL.search(bare.split(".")[-1]):
            controls.append(name)

    # Instantiate the netlist
    lines.append(f"  {top} dut (")
    connections = []
    for _, _, name in ports:
        bare = name.lstrip("\\")
        target = bare if bare in ("clk", "rst") else signal(name)
        port = f"{name} " if name.startswith("\\") else name
        connections.append(f"    .{port}({target})")
    lines.append(",\n".join(connections))
    lines.append("  );")

    # Drive the inputs
    for task, value in (("drive_unknown", "x"), ("drive_idle", "0")):
        lines.append(f"  task {task};")
        lines.append("    begin")
        for width, name in inputs:
            lines.append(f"      {signal(name)} = {{{width}{{1'b{value}}}}};")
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
    path.write_text("\n".join(lines) + "\n")
    return controls


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="synthesized netlist of the unit")
    parser.add_argument("--top", required=True, help="module of the unit")
    parser.add_argument("--out", required=True, help="folder for the generated files and logs")
    args = parser.parse_args()

    # Find the cell and macro models
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        return fail("FLOW_HOME is not set")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    netlist = Path(args.netlist)
    if not netlist.exists():
        return fail(f"no netlist {netlist}")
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
    controls = write_ports(ports, args.top, out / "szp_gate_ports.vh")
    if not controls:
        return fail(f"{args.top} has no control output")
    print(f"gate: {args.top}, {len(ports)} ports, control outputs checked: "
          f"{' '.join(name.lstrip(chr(92)) for name in controls)}", flush=True)

    # Compile and run
    binary = out / "tb.vvp"
    command = ["iverilog", "-g2012", "-o", str(binary), "-I", str(out), "-s", "szp_gate_reset_tb",
               str(HERE / "szp_gate_reset_tb.v"), str(netlist)] + \
        [str(path) for path in models + macro_files]
    print("gate: compiling with Icarus Verilog", flush=True)
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "compile.log").write_text(result.stdout)
    if result.returncode:
        print(result.stdout[-3000:])
        return fail(f"iverilog stopped, see {out / 'compile.log'}")
    print("gate: running", flush=True)
    result = subprocess.run(["vvp", "-n", str(binary)], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, timeout=1800)
    (out / "sim.log").write_text(result.stdout)
    report = [line for line in result.stdout.splitlines() if line.startswith("gate: ")]
    for line in report[:40]:
        print(line)
    if result.returncode or not any(line.startswith("gate: PASS") for line in report) or \
            any("FAIL" in line for line in report):
        return fail(f"see {out / 'sim.log'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
