#!/usr/bin/env python3
"""Formal proofs with SymbiYosys and mutant equivalence with eqy"""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
MUTANTS = ROOT / "dv" / "mutants.tsv"
BUILD_LIST = ROOT / "rtl" / "szp_large.f"
SMALL_PARAMETERS = "-GNUM_SESSIONS=1 -GNUM_ACCOUNTS=256 -GNUM_INSTRUMENTS=4096 -GNUM_HANDLES=8192"

# SymbiYosys proofs: name, .sby file, task, time limit in seconds
PROOFS = [
    ("exposure_order", "szp_exposure.sby", "order", 1200),
    ("exposure_release_15", "szp_exposure.sby", "release_15", 900),
    ("exposure_net_15", "szp_exposure.sby", "net_15", 900),
    ("epoch_reads", "szp_config_epoch.sby", "reads", 900),
    ("epoch_stamp", "szp_config_epoch.sby", "stamp", 300),
    ("fifo_flop_4", "szp_fifo.sby", "flop_4", 300),
    ("fifo_flop_5", "szp_fifo.sby", "flop_5", 300),
    ("fifo_ram_4", "szp_fifo.sby", "ram_4", 300),
    ("fifo_ram_5", "szp_fifo.sby", "ram_5", 300),
    ("order_free_list_4", "szp_order_free_list.sby", "handles_4", 300),
    ("egress_queue_3", "szp_egress_queue.sby", "depth_3", 300),
    ("lookup_freelist_4", "szp_lookup_freelist.sby", "handles_4", 300),
    ("audit_fifo", "szp_audit_fifo.sby", "full", 300),
    ("compare_open", "szp_exposure_compare.sby", "open", 300),
    ("compare_net", "szp_exposure_compare.sby", "net", 300),
    ("compare_gross", "szp_exposure_compare.sby", "gross", 300),
    ("compare_wrap", "szp_exposure_compare.sby", "wrap", 300),
    ("compare_wrap_edge", "szp_exposure_compare.sby", "wrap_edge", 300),
    ("compare_step", "szp_exposure_compare.sby", "step", 300),
    ("compare_reduce", "szp_exposure_compare.sby", "reduce", 300),
    ("compare_sign", "szp_exposure_compare.sby", "sign", 300),
]

# Proofs too long for CI, run by make formal-long before each release. The
# released and net notional at 16 cycles take about 25 and 12 minutes of one
# core, against a few minutes at 15, so CI proves them to 15 cycles. The
# 16-bit ledger runs reach the whole forwarding window at 22 cycles, and the
# free staging hold lets the epoch reads reach a write made after a commit.
LONG_PROOFS = [
    ("exposure_release_narrow", "szp_exposure_narrow.sby", "release_16", 3600),
    ("exposure_order_narrow", "szp_exposure_narrow.sby", "order_16", 2400),
    ("exposure_net_narrow", "szp_exposure_narrow.sby", "net_16", 2400),
    ("epoch_reads_hold", "szp_config_reads.sby", "hold_3", 3600),
    ("exposure_release", "szp_exposure.sby", "release", 2400),
    ("exposure_net", "szp_exposure.sby", "net", 1800),
    ("compare_net_ends", "szp_exposure_compare.sby", "net_ends", 900),
]

# Proofs that run and are reported but do not fail the target, each with its reason
KNOWN_ISSUES = {}

# Mutant equivalence with eqy: mutant id, top module, parameters
EQUIVALENCES = [
    ("M020", "szp_config_regs", SMALL_PARAMETERS),
]

# Mutant equivalence by a miter harness: mutant id, .sby template, module renamed in the copy
MITERS = [
    ("M027", "szp_exec_distance.sby.in", "szp_exec_view"),
]

EQY_DEPTH = 2
TIMEOUT = 300


def read_mutant(mutant):
    lines = MUTANTS.read_text().splitlines()
    columns = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(columns, line.split("\t")))
        if row.get("id") == mutant:
            return row
    return None


def sby_result(workdir):
    status_file = workdir / "status"
    if not status_file.exists():
        return "ERROR", "no status written"
    status = status_file.read_text().split()[0]
    if status != "PASS":
        return status, "see " + str(workdir / "logfile.txt")
    config = (workdir / "config.sby").read_text()
    engine = re.search(r"^\[engines\]\s*\n\s*(.+)$", config, re.M)
    engine = engine.group(1).strip() if engine else "unknown engine"
    # Take the last mode and depth, because a task's own options follow the common ones
    modes = re.findall(r"^mode\s+(\w+)", config, re.M)
    depths = re.findall(r"^depth\s+(\d+)", config, re.M)
    mode = modes[-1] if modes else "bmc"
    depth = depths[-1] if depths else 20
    if mode == "prove":
        return "PASS", f"unbounded, {engine}"
    if mode == "cover":
        return "PASS", f"every cover reached within depth {depth}, {engine}"
    return "PASS", f"bounded, depth {depth}, {engine}"


def run_command(command, cwd, timeout=TIMEOUT):
    """Run a tool in its own process group, so that a time-out stops its solvers too."""
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise
    return process.returncode, output


def run_proof(build_dir, name, sby_file, task, timeout):
    # Give every proof its own prefix folder, because sby keeps one status
    # database per prefix and its -f removes it under a parallel task
    prefix = build_dir / "sby" / name / sby_file.removesuffix(".sby")
    workdir = Path(f"{prefix}_{task}")
    command = ["sby", "-f", "--prefix", str(prefix), sby_file, task]
    start = time.monotonic()
    try:
        prefix.parent.mkdir(parents=True, exist_ok=True)
        _, output = run_command(command, FORMAL, timeout)
        (prefix.parent / "sby.log").write_text(output)
        outcome, detail = sby_result(workdir)
        if outcome == "ERROR":
            lines = [line for line in output.splitlines() if "ERROR" in line] or output.splitlines()
            detail += f": {lines[-1].strip() if lines else 'sby printed nothing'}"
    except subprocess.TimeoutExpired:
        outcome, detail = "TIMEOUT", f"over {timeout} s"
    except FileNotFoundError:
        outcome, detail = "ERROR", "sby not found"
    return name, outcome, detail, time.monotonic() - start


def mutant_text(mutant):
    """Return (row, text of the file with the mutant applied) or (None, reason)."""
    row = read_mutant(mutant)
    if row is None:
        return None, f"{mutant} not in {MUTANTS.name}"
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(True)
    number = int(row["line"])
    if number > len(lines) or re.sub(r"\s+", " ", lines[number - 1]).strip() != row["old"]:
        return None, f"line {number} of {row['file']} no longer holds the mutant's old text"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    return row, "".join(lines)


def mutant_lists(build_dir, mutant):
    """Write file lists for the tree and for a copy with the mutant applied."""
    row, text = mutant_text(mutant)
    if row is None:
        return None, text
    source = ROOT / row["file"]

    # Keep the copy outside the tree
    copy = build_dir / "eqy" / mutant / "gate" / row["file"]
    copy.parent.mkdir(parents=True, exist_ok=True)
    copy.write_text(text)

    gold = []
    for entry in BUILD_LIST.read_text().splitlines():
        entry = entry.strip()
        if entry and not entry.startswith("//") and not entry.startswith("-"):
            gold.append(str(ROOT / entry))
    gate = [str(copy) if path == str(source) else path for path in gold]
    if str(copy) not in gate:
        return None, f"{row['file']} is not in {BUILD_LIST.name}"
    gold_list = build_dir / "eqy" / mutant / "gold.f"
    gate_list = build_dir / "eqy" / mutant / "gate.f"
    gold_list.write_text("\n".join(gold) + "\n")
    gate_list.write_text("\n".join(gate) + "\n")
    return (gold_list, gate_list), None


def run_equivalence(build_dir, mutant, top, parameters):
    name = f"{mutant}_equivalent"
    start = time.monotonic()
    lists, problem = mutant_lists(build_dir, mutant)
    if problem:
        return name, "ERROR", problem, 0.0
    config = (FORMAL / "szp_mutant.eqy").read_text().format(
        top=top, parameters=parameters, gold_list=lists[0], gate_list=lists[1], depth=EQY_DEPTH)
    config_file = build_dir / "eqy" / mutant / f"{mutant}.eqy"
    config_file.write_text(config)
    workdir = build_dir / "eqy" / mutant / "run"
    command = ["eqy", "-f", "-j", "1", "-d", str(workdir), str(config_file)]
    try:
        returncode, output = run_command(command, ROOT)
        if returncode == 0 and "DONE (PASS, rc=0)" in output:
            outcome, detail = "PASS", f"equivalent, eqy with smtbmc k-induction depth {EQY_DEPTH}"
        else:
            outcome, detail = "FAIL", "see " + str(workdir / "logfile.txt")
    except subprocess.TimeoutExpired:
        outcome, detail = "TIMEOUT", f"over {TIMEOUT} s"
    except FileNotFoundError:
        outcome, detail = "ERROR", "eqy not found"
    return name, outcome, detail, time.monotonic() - start


def run_miter(build_dir, mutant, template, module):
    name = f"{mutant}_equivalent"
    start = time.monotonic()
    row, text = mutant_text(mutant)
    if row is None:
        return name, "ERROR", text, 0.0
    declaration = re.compile(rf"^module {module}\b", re.M)
    if not declaration.search(text):
        return name, "ERROR", f"module {module} not found in {row['file']}", 0.0

    # Rename the mutated module so that both versions elaborate side by side
    folder = build_dir / "miter" / mutant
    folder.mkdir(parents=True, exist_ok=True)
    mutant_file = folder / f"{module}_mutant.sv"
    mutant_file.write_text(declaration.sub(f"module {module}_mutant", text, count=1))
    config = (FORMAL / template).read_text().format(root=ROOT, mutant_file=mutant_file)
    config_file = folder / template.removesuffix(".in")
    config_file.write_text(config)
    workdir = folder / "run"
    command = ["sby", "-f", "-d", str(workdir), str(config_file)]
    try:
        run_command(command, folder)
        outcome, detail = sby_result(workdir)
        if outcome == "PASS":
            detail = "equivalent, combinational miter, " + detail
    except subprocess.TimeoutExpired:
        outcome, detail = "TIMEOUT", f"over {TIMEOUT} s"
    except FileNotFoundError:
        outcome, detail = "ERROR", "sby not found"
    return name, outcome, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", help="run only these proofs")
    parser.add_argument("--long", action="store_true", help="run the proofs too long for CI")
    args = parser.parse_args()
    build_dir = Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    # Queue the proofs with a long limit first, then the equivalence runs
    long_proofs = [entry for entry in PROOFS if entry[3] > TIMEOUT]
    jobs = [(run_proof, (build_dir, *entry), entry[0]) for entry in long_proofs]
    if args.long:
        jobs = [(run_proof, (build_dir, *entry), entry[0]) for entry in LONG_PROOFS]
    else:
        jobs += [(run_equivalence, (build_dir, *entry), f"{entry[0]}_equivalent")
                 for entry in EQUIVALENCES]
        jobs += [(run_miter, (build_dir, *entry), f"{entry[0]}_equivalent") for entry in MITERS]
        jobs += [(run_proof, (build_dir, *entry), entry[0]) for entry in PROOFS
                 if entry not in long_proofs]
    if args.only:
        jobs = [job for job in jobs if job[2] in args.only]
        if not jobs:
            print(f"formal: FAILED, no proof named {' '.join(args.only)}")
            return 1

    def run_job(job):
        function, arguments, name = job
        print(f"formal: {name} started", flush=True)
        result = function(*arguments)
        print(f"formal: {result[0]} {result[1]} ({result[2]}) in {result[3]:.0f} s", flush=True)
        return result

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run_job, jobs))

    # Summarize
    print("\nsummary:")
    for name, outcome, detail, elapsed in results:
        if outcome != "PASS" and name in KNOWN_ISSUES:
            detail = f"{detail}; known issue: {KNOWN_ISSUES[name]}"
        print(f"  {name:<22} {outcome:<8} {elapsed:6.1f} s  {detail}")
    failed = [result[0] for result in results
              if result[1] != "PASS" and result[0] not in KNOWN_ISSUES]
    known = [result[0] for result in results if result[1] != "PASS" and result[0] in KNOWN_ISSUES]
    print(f"{len(results) - len(failed) - len(known)} passed, {len(failed)} failed, "
          f"{len(known)} known issues in {time.monotonic() - start:.0f} s")
    if failed:
        print(f"formal: FAILED: {', '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
