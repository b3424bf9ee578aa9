"""Short synthesis check, run from make test beside the other tests."""

import pathlib
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]


def test_synth_check():
    print("synth check: make synth-check", flush=True)
    result = subprocess.run(["make", "--no-print-directory", "synth-check"], cwd=ROOT)
    assert result.returncode == 0, "make synth-check failed"
