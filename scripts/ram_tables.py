#!/usr/bin/env python3
"""List every RAM of a build with its shape, ports and ASAP7 macro tiling"""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Arrays of fewer rows and at most this many bits stay flops in the macro view
MACRO_ROWS = 128
FLOP_BITS = 4096

# Macro candidates of each wrapper's macro view: depth, width and footprint with the
# placement halo, in the order the view lists them
ONE_PORT = [("fakeram7_2048x39", 2048, 39, 4150698), ("fakeram7_256x256", 256, 256, 3278000),
            ("fakeram7_256x32", 256, 32, 568560), ("fakeram7_128x64", 128, 64, 530432)]
TWO_PORT = [("fakeregfile_128x64", 128, 64, 464736), ("fakeregfile_64x64", 64, 64, 395520),
            ("fakeregfile_32x46", 32, 46, 209664)]
WRAPPERS = {"szp_ram_1rw": ("1RW", ONE_PORT, 1), "szp_ram_1r1w": ("1R1W", TWO_PORT, 1),
            "szp_ram_2r1w": ("2R1W", TWO_PORT, 2)}


def pick_macro(depth, width, candidates):
    """Apply the macro view's rule: fewest banks, then least footprint."""
    best = None
    for name, macro_depth, macro_width, footprint in candidates:
        banks = -(-depth // macro_depth)
        columns = -(-width // macro_width)
        key = (banks, banks * columns * footprint)
        if best is None or key < best[0]:
            best = (key, name, banks, columns)
    return best[1], best[2], best[3]


def elaborate(filelist, top):
    """Return the slang AST of a build as JSON."""
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "ast.json"
        result = subprocess.run(["slang", "--quiet", "-Wno-useless-cast", "--top", top,
                                 "-f", filelist, "--ast-json", str(dump)], cwd=ROOT)
        if result.returncode or not dump.exists():
            raise RuntimeError(f"slang could not elaborate {filelist}")
        return json.loads(dump.read_text())


def find_rams(tree):
    """Return path, wrapper, depth and width of every wrapper instance."""
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node.get("addr"))] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    found = []

    def walk(node, path):
        if isinstance(node, list):
            for value in node:
                walk(value, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            # Repeated bodies are dumped once and referred to by address
            body = node.get("body")
            if isinstance(body, str):
                body = bodies.get(body.split()[0])
            if not isinstance(body, dict):
                raise RuntimeError(f"no body for instance {'.'.join(path + [node.get('name')])}")
            here = path + [node.get("name")]
            if body.get("name") in WRAPPERS:
                values = {member["name"]: member.get("value") for member in body.get("members", [])
                          if member.get("kind") == "Parameter"}
                depth, width = (int(re.sub(r"^\d*'[sd]?", "", str(values.get(name))))
                                for name in ("DEPTH", "WIDTH"))
                found.append((".".join(here[1:]), body["name"], depth, width))
                return
            walk(body.get("members", []), here)
        elif kind == "GenerateBlockArray":
            blocks = [member for member in node.get("members", [])
                      if member.get("kind") == "GenerateBlock"]
            for index, block in enumerate(blocks):
                walk(block.get("members", []), path + [f"{node.get('name')}[{index}]"])
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                walk(node.get("members", []), path + ([node["name"]] if node.get("name") else []))
        else:
            for value in node.values():
                if isinstance(value, (list, dict)):
                    walk(value, path)

    collect(tree)
    walk(tree, [])
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", action="append", default=[], help="build name, e.g. small")
    parser.add_argument("--top", default="szp_gate")
    args = parser.parse_args()
    builds = args.build or ["large", "small"]

    # Elaborate each build and tile its RAMs
    tables = {}
    for build in builds:
        print(f"ram_tables: elaborating the {build} build", file=sys.stderr, flush=True)
        for path, wrapper, depth, width in find_rams(elaborate(f"rtl/szp_{build}.f", args.top)):
            ports, candidates, copies = WRAPPERS[wrapper]
            if depth >= MACRO_ROWS or depth * width > FLOP_BITS:
                macro, banks, columns = pick_macro(depth, width, candidates)
                tiles = copies * banks * columns
            else:
                macro, tiles = "flops", 0
            # Fold generate indices, so that the slot RAMs of a way share a row
            table = tables.setdefault(re.sub(r"\[\d+\]", "[*]", path), {"ports": ports})
            count = table.get(build, (0, 0, 0, "", 0))[0] + 1
            table[build] = (count, depth, width, macro, tiles * count)

    # Print one reStructuredText row per instance
    header = ["Instance", "Ports"]
    for build in builds:
        header += [f"{build.capitalize()} rows x bits", f"{build.capitalize()} macro",
                   f"{build.capitalize()} tiles"]
    rows = []
    totals = {build: 0 for build in builds}
    for path, table in tables.items():
        row = [f"``{path}``", table["ports"]]
        for build in builds:
            if build not in table:
                row += ["none", "", ""]
                continue
            count, depth, width, macro, tiles = table[build]
            totals[build] += tiles
            shape = f"{count} x " if count > 1 else ""
            row += [f"{shape}{depth:,} x {width}", f"``{macro}``" if tiles else macro, f"{tiles:,}"]
        rows.append(row)
    total_row = ["Total", ""]
    for build in builds:
        total_row += ["", "", f"{totals[build]:,}"]
    rows.append(total_row)

    print(".. list-table::\n   :header-rows: 1\n")
    for row in [header] + rows:
        print("   * - " + "\n     - ".join(cell if cell else " " for cell in row))
    for build in builds:
        print(f"ram_tables: {build} build, {totals[build]} macro tiles", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
