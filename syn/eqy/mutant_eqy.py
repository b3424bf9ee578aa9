#!/usr/bin/env python3
"""Equivalence check of a module with and without one mutant."""

import argparse
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BOXES = ROOT / "syn" / "eqy" / "afa_ram_boxes.sv"

# Let the mutated copy elaborate when the mutant selects past the end of a vector. Slang rejects
# such a select by default, but the language defines it (a write is ignored, a read gives X).
GATE_FLAGS = "-Wno-error=range-oob -Wno-error=index-oob"

EQY_TEXT = """[options]
splitnets off

[gold]
read_slang -f {gold_list} --top {module} {size}
prep -top {module}
memory_map
{cleanup}

[gate]
read_slang -f {gate_list} --top {module} {size} {gate_flags}
prep -top {module}
memory_map
{cleanup}

[strategy sat]
use sat
depth 2
"""


EQUIV_TEXT = """read_slang -f {gold_list} --top {module} {size}
prep -top {module}
rename {module} gold
design -stash gold
read_slang -f {gate_list} --top {module} {size} {gate_flags}
prep -top {module}
rename {module} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
"""


def mutant_row(mutant):
    fields = ["id", "seed", "kind", "path", "line", "old", "new", "test"]
    for text in TABLE.read_text().splitlines():
        if text and not text.startswith("#"):
            row = dict(zip(fields, text.split("\t")))
            if row["id"] == mutant:
                return row
    sys.exit(f"mutant {mutant} is not in {TABLE}")


def write_list(path, file_list, rtl_root):
    names = [line.strip() for line in (ROOT / file_list).read_text().splitlines() if line.strip()]
    paths = []
    for name in names:
        if name.startswith("rtl/check/"):
            continue
        if name.startswith("rtl/lib/afa_ram_"):
            if BOXES not in paths:
                paths.append(BOXES)
            continue
        paths.append(rtl_root / name if name.startswith("rtl/") else ROOT / name)
    path.write_text("".join(f"{item}\n" for item in paths))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="mutant id from dv/mutants/mutants.tsv")
    parser.add_argument("module", help="module that holds the mutated line, or a module above it")
    parser.add_argument("--files", default="rtl/afa_top.f",
                        help="file list, for example a unit testbench wrapper with flat ports")
    parser.add_argument("--size", default="-G SZ=afa_pkg::SIZE_SMALL",
                        help="parameter override of the top, empty when the top fixes the size")
    parser.add_argument("--equiv", action="store_true",
                        help="run the Yosys equiv passes in one process instead of eqy")
    parser.add_argument("--purge", action="store_true",
                        help="flatten and drop internal names, where submodule ports alias them")
    args = parser.parse_args()
    row = mutant_row(args.mutant)

    # Copy the RTL and apply the mutant
    work = ROOT / "build" / "eqy" / args.mutant
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["path"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if lines[number].strip() != row["old"]:
        sys.exit(f"{args.mutant}: line {row['line']} of {row['path']} has changed")
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    print(f"mutant {args.mutant}: {row['path']}:{row['line']} -> {row['new']}", flush=True)

    # Write the file lists and the eqy job
    write_list(work / "gold.f", args.files, ROOT)
    write_list(work / "gate.f", args.files, work)
    job = work / f"{args.module}.eqy"
    job.write_text(EQY_TEXT.format(gold_list=work / "gold.f", gate_list=work / "gate.f",
                                   module=args.module, size=args.size,
                                   cleanup="flatten\nopt_clean -purge" if args.purge else "opt_clean",
                                   gate_flags=GATE_FLAGS))

    # Run the Yosys equiv passes, which fail unless every matched signal is proven equal
    if args.equiv:
        script = work / f"{args.module}_equiv.ys"
        script.write_text(EQUIV_TEXT.format(gold_list=work / "gold.f", gate_list=work / "gate.f",
                                            module=args.module, size=args.size,
                                            gate_flags=GATE_FLAGS))
        print(f"yosys equiv on {args.module} at SIZE_SMALL in {work}", flush=True)
        result = subprocess.run(["yosys", "-m", "slang", "-q", "-l", str(work / "equiv.log"),
                                 str(script)], cwd=work)
        verdict = "equivalent" if result.returncode == 0 else "NOT proven equivalent"
        print(f"mutant {args.mutant} in {args.module}: {verdict}", flush=True)
        return result.returncode

    # Run eqy, it fails unless every partition is proven equivalent
    print(f"eqy on {args.module} at SIZE_SMALL in {work}", flush=True)
    result = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(work / "run"), str(job)], cwd=work)
    verdict = "equivalent" if result.returncode == 0 else "NOT proven equivalent"
    print(f"mutant {args.mutant} in {args.module}: {verdict}", flush=True)
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
