"""Full-size held cell and ingress reserve entries"""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import full_build  # noqa: E402
from cocotb_tools.runner import get_results  # noqa: E402

CASES = json.loads((full_build.ROOT / "dv" / "tests" / "cases"
                    / "port_defect_cases.json").read_text())


def run(label, testcases, extra_env=None):
    """Run on the shared build. A checker that stops the simulation fails the running test, and
    the results file still says so."""
    try:
        return full_build.run_tests("port_defect_tests", label, testcases, extra_env)
    except RuntimeError as error:
        print(f"simulation of {label} stopped: {error}", flush=True)
        results = full_build.BUILD_DIR / f"results_{label}.xml"
        return get_results(results) if results.exists() else (0, 0)


@pytest.mark.parametrize("case", sorted(CASES["held"]))
def test_held_cells(case):
    total, failed = run(f"held_{case}", [f"held_{case}_cells"])
    assert total == 1, f"the held cell test of the {case} runs did not run to its end"
    assert failed == 0, (f"held cells of the {case} runs were not decided within the gap timeout "
                         f"and the timer bound, or not as the model decides them")


@pytest.mark.parametrize("level", CASES["reserve_levels"])
def test_reserve_at_level(level):
    total, failed = run(f"reserve_{level}", ["reserve_at_level"], {"AFA_RESERVE_LEVEL": str(level)})
    assert total == 1, f"the reserve test at {level} free buffers did not run to its end"
    assert failed == 0, (f"a 9,216-byte packet offered at {level} free buffers was neither "
                         f"refused and counted nor delivered whole, or other packets were lost")
