"""Run each mutant of the table against its test and expect the test to fail."""

import os
import pathlib
import shutil
import subprocess
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")

# Mutants that do not run in CI: proved equivalent, or waived with the reason
WAIVED = {
    "m20": "equivalent: the extra loop pass only reaches an entry that does not exist, "
           "proved by Yosys equivalence passes (syn/eqy/mutant_eqy.py --equiv)",
    "m21": "equivalent: the extra byte strobe is past the end of the word, "
           "proved by eqy (syn/eqy/mutant_eqy.py)",
    "m18": "equivalent: the release queue of a reorder slice has 64 entries, so the mutated "
           "5-bit cast still gives 16, proved by Yosys equivalence passes "
           "(syn/eqy/mutant_eqy.py --equiv)",
    "m24": "waived: a stash insert always finds room, because an arrival is only taken with "
           "three free stash entries and at most two operations are ahead of it",
    "m26": "equivalent: the loop pass at index REACH is overwritten right after the loop, "
           "proved by eqy (syn/eqy/afa_spray_ctrl_m26.eqy)",
    "m27": "equivalent: the extra decoder only reaches a word that does not exist, "
           "proved by Yosys equivalence passes (syn/eqy/mutant_eqy.py --equiv)",
}


def rows():
    """Yield the table rows as dictionaries."""
    fields = ["id", "seed", "kind", "path", "line", "old", "new", "test"]
    for text in TABLE.read_text().splitlines():
        if text and not text.startswith("#"):
            yield dict(zip(fields, text.split("\t")))


# Mutants that still survive, each a known issue with its reason
SURVIVORS = {}

SELECTED = [
    pytest.param(row, marks=pytest.mark.xfail(reason=SURVIVORS[row["id"]], strict=True))
    if row["id"] in SURVIVORS else row
    for row in rows() if row["id"] not in WAIVED
]


@pytest.mark.parametrize("row", SELECTED, ids=lambda row: row["id"])
def test_mutant_is_caught(row):
    # Apply the mutant to a private copy of rtl/
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["path"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    assert lines[number].strip() == row["old"], f"{row['id']}: line {row['line']} has changed"
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    # Run the mutant's test against the copy
    print(f"mutant {row['id']}: {row['path']}:{row['line']} -> {row['new']}", flush=True)
    # Stop at the first entry and the first cocotb test that fail, and collect no coverage of the
    # mutated copy
    env = dict(os.environ, AFA_RTL_ROOT=str(work), AFA_BUILD_TAG="_" + row["id"], AFA_COVERAGE="0",
               COCOTB_MAX_FAILURES="1")
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
        cwd=ROOT, env=env, capture_output=True, text=True, timeout=1800)
    output = result.stdout + result.stderr
    assert result.returncode != 0, f"{row['id']} survived its test {row['test']}"

    # Count a failure only once the simulation ran, so a build error is no kill
    assert "+verilator+rand+reset" in output, f"{row['id']} does not build:\n{output[-3000:]}"
    caught = [line for line in output.splitlines() if line.startswith("FAILED")]
    print(f"mutant {row['id']}: caught by {', '.join(caught) or 'an error'}", flush=True)
