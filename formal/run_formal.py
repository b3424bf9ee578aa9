#!/usr/bin/env python3
"""Run the SymbiYosys proofs and covers, or show that each planted fault makes its proof fail."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
FORMAL = ROOT / "formal"
FAULTS = FORMAL / "faults.tsv"
WORK = ROOT / "build" / "formal"
TIMEOUT = 900
LONG_TIMEOUT = 4 * 3600

# Proofs and covers as (sby file, task), longest first, a task of None runs the file's only task
PROOFS = [
    ("reorder_slice.sby", "order_reach"),
    ("reorder_slice.sby", "expiry"),
    ("reorder_timer.sby", None),
    ("ebuf_out.sby", None),
    ("reorder_slice.sby", "order"),
    ("isched_credit.sby", None),
    ("isched_bound.sby", None),
    ("isched_bound_reach.sby", None),
    ("ibuf_free.sby", None),
    ("ebuf_free.sby", None),
    ("ram_1r1w.sby", "model"),
    ("ram_1r1w.sby", "macro"),
]

# Proofs that take too long for CI
LONG_PROOFS = [
    ("reorder_slice.sby", "progress"),
    ("reorder_slice.sby", "progress_reach"),
]


def proof_name(sby, task):
    return sby[:-len(".sby")] + (f"_{task}" if task else "")


def cover_task(tree, sby, task):
    """Tell whether the task runs in cover mode, from the options of its sby file."""
    text = (tree / "formal" / sby).read_text()
    options = text.split("[options]", 1)[1].split("\n[", 1)[0]
    for line in options.splitlines():
        prefix, _, setting = line.rpartition(":")
        if setting.split() == ["mode", "cover"] and prefix.strip() in ("", task or ""):
            return True
    return False


def run_sby(tree, sby, task, work, timeout=TIMEOUT):
    """Run one proof in its own folder and return (status, seconds, failed assertion, report).

    A cover task passes only when it reached a cover statement and left none unreached, and its
    report names each cover statement with the step that reached it.
    """
    command = ["sby", "-f", "-d", str(work), str(tree / "formal" / sby)]
    if task:
        command.append(task)
    environment = dict(os.environ, TMPDIR="/tmp", TERM="xterm")
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=tree / "formal", env=environment,
                                capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.monotonic() - start, "", ""
    seconds = time.monotonic() - start
    done = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    status = done[-1] if done else "ERROR"
    failed = re.findall(r"failed assertion \S+ at (\S+)", output)
    failed = failed[0] if failed else ""
    if not cover_task(tree, sby, task):
        return status, seconds, failed, ""

    # Fail a cover task that leaves a cover statement unreached or reaches none
    reached = re.findall(r"reached cover statement \S+?\.(\w+) at \S+ step (\d+)", output)
    unreached = sorted(set(re.findall(r"Unreached cover statement at \S+: (\S+)", output)))
    report = ", ".join(f"{name} in step {step}" for name, step in reached)
    report = f"reached {report}" if reached else "no cover statement reached"
    if unreached:
        report += ", unreached " + ", ".join(unreached)
    if status == "PASS" and (unreached or not reached):
        status = "FAIL"
    return status, seconds, failed, report


def run_proofs(jobs, proofs, timeout):
    WORK.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(proofs)} proofs and covers, {jobs} at a time", flush=True)
    failures = []
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_sby, ROOT, sby, task, WORK / proof_name(sby, task), timeout):
                   proof_name(sby, task) for sby, task in proofs}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            status, seconds, failed, report = future.result()
            print(f"formal: {name} {status} in {seconds:.0f} s"
                  + (f", fails at {failed}" if failed else "")
                  + (f", {report}" if report else ""), flush=True)
            if status != "PASS":
                failures.append(name)
    if failures:
        print(f"formal: {len(failures)} failed or were undecided: {', '.join(failures)}")
        return 1
    print("formal: every proof passed and every cover was reached")
    return 0


def faults():
    fields = ["id", "proof", "path", "old", "new"]
    for text in FAULTS.read_text().splitlines():
        if text and not text.startswith("#"):
            yield dict(zip(fields, text.split("\t")))


def run_fault(fault):
    """Plant one fault in a copy of rtl/ and formal/ and run its proof there."""
    tree = ROOT / "build" / "formal_faults" / fault["id"]
    shutil.rmtree(tree, ignore_errors=True)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, tree / folder)
    target = tree / fault["path"]
    lines = target.read_text().splitlines(keepends=True)
    found = [number for number, line in enumerate(lines) if line.strip() == fault["old"]]
    if len(found) != 1:
        return "NOT PLANTED", 0.0, f"{len(found)} lines match", ""
    lines[found[0]] = lines[found[0]].replace(fault["old"], fault["new"], 1)
    target.write_text("".join(lines))
    sby, _, task = fault["proof"].partition(":")
    timeout = LONG_TIMEOUT if (sby, task or None) in LONG_PROOFS else TIMEOUT
    return run_sby(tree, sby, task or None, tree / "work", timeout)


def run_faults(jobs, only=None):
    table = [fault for fault in faults() if only is None or fault["proof"].startswith(only)]
    if not table:
        print(f"formal faults: no fault on a proof named {only}")
        return 1
    print(f"formal faults: {len(table)} planted faults, {jobs} at a time", flush=True)
    survivors = []

    # Run each long proof once without a fault. Make formal already shows that the others pass, and
    # a fault cannot count as caught by a proof that fails without it.
    WORK.mkdir(parents=True, exist_ok=True)
    long_names = {proof_name(sby, task): (sby, task) for sby, task in LONG_PROOFS}
    failing = set()
    for fault_proof in sorted({fault["proof"] for fault in table}):
        sby, _, task = fault_proof.partition(":")
        name = proof_name(sby, task or None)
        if name in long_names:
            status, seconds, failed, _ = run_sby(ROOT, sby, task or None, WORK / name, LONG_TIMEOUT)
            print(f"formal faults: {name} without a fault {status} in {seconds:.0f} s"
                  + (f" at {failed}" if failed else ""), flush=True)
            if status != "PASS":
                failing.add(fault_proof)

    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_fault, fault): fault for fault in table}
        for future in concurrent.futures.as_completed(futures):
            fault = futures[future]
            status, seconds, failed, _ = future.result()
            caught = status == "FAIL" and failed and fault["proof"] not in failing
            print(f"formal faults: {fault['id']} on {fault['proof']}: {status} in {seconds:.0f} s"
                  + (f" at {failed}" if failed else "")
                  + (", not counted, the proof fails without it"
                     if fault["proof"] in failing else ""), flush=True)
            if not caught:
                survivors.append(fault["id"])
    if survivors:
        print(f"formal faults: not caught: {', '.join(sorted(survivors))}")
        return 1
    print("formal faults: every fault made its proof fail")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--faults", action="store_true",
                        help="plant the faults of formal/faults.tsv instead")
    parser.add_argument("--long", action="store_true", help="run the proofs too long for CI")
    parser.add_argument("--only", metavar="PROOF",
                        help="with --faults, plant only the faults of the proofs that start so")
    arguments = parser.parse_args()
    if arguments.faults:
        return run_faults(arguments.jobs, arguments.only)
    if arguments.long:
        return run_proofs(arguments.jobs, LONG_PROOFS, LONG_TIMEOUT)
    return run_proofs(arguments.jobs, PROOFS, TIMEOUT)


if __name__ == "__main__":
    sys.exit(main())
