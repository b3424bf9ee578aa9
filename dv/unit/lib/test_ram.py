"""Pytest entries of the RAM wrapper testbench, behavioural and as synthesized."""

import fcntl
import json
import os
import pathlib
import sys

from cocotb_tools.runner import get_results

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE))

import ram_points  # noqa: E402
import runner  # noqa: E402

ROOT = runner.ROOT
WRAPPERS = [runner.RTL_ROOT / "rtl" / "lib" / "afa_ram_1r1w.sv",
            runner.RTL_ROOT / "rtl" / "lib" / "afa_ram_1rw.sv"]
CHECKERS = [runner.RTL_ROOT / "rtl" / "check" / "afa_ram_1r1w_check.sv"]
MACRO_MODELS = sorted((HERE / "macros").glob("*.sv"))
FORMS = {
    "model": {"defines": [], "sources": []},
    "synth": {"defines": ["-DSYNTHESIS"], "sources": MACRO_MODELS},
}

def build_dir(form):
    return ROOT / "build" / (f"ram_unit_{form}" + runner.COVERAGE_SUFFIX + runner.BUILD_TAG)


def harness_runner():
    """Return a runner that shows the checker of each point to the tests."""
    simulator = runner.TopLevelVerilator()
    simulator.public_depth = 3
    return simulator


def build_once(form):
    """Write the harness and build it once per form, under a lock."""
    folder = build_dir(form)
    folder.parent.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f"ram_unit_{form}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        folder.mkdir(exist_ok=True)
        stamp = folder / "build.stamp"
        inputs = WRAPPERS + CHECKERS + MACRO_MODELS + [ram_points.CASES, pathlib.Path(ram_points.__file__),
                                             runner.RTL_ROOT / "rtl" / "afa_top.f"]
        newest = max(path.stat().st_mtime for path in inputs)
        if stamp.exists() and stamp.stat().st_mtime >= newest:
            return
        print(f"listing wrapper sizes of afa_top at SIZE_SMALL, SIZE_LAYOUT and SIZE_FULL")
        points = ram_points.all_points()
        (folder / "points.json").write_text(json.dumps(points, indent=1))
        harness = folder / "afa_ram_tb.sv"
        harness.write_text(ram_points.harness(points))
        print(f"building {len(points)} points into {folder} ({form} form)")
        harness_runner().build(
            sources=WRAPPERS + CHECKERS + FORMS[form]["sources"] + [harness],
            hdl_toplevel="afa_ram_tb",
            build_dir=folder,
            build_args=runner.verilator_args(FORMS[form]["defines"]),
            timescale=("1ns", "1ps"),
            waves=False,
        )
        stamp.touch()


def run_test(form, test, extra_plusargs=(), errors_expected=False):
    build_once(form)
    folder = build_dir(form)
    results = folder / f"results_{test}.xml"
    results.unlink(missing_ok=True)
    print(f"running {test} on the {form} form")
    try:
        harness_runner().test(
            hdl_toplevel="afa_ram_tb",
            hdl_toplevel_lang="verilog",
            test_module="ram_tests",
            testcase=[test],
            build_dir=folder,
            test_dir=folder / f"run_{test}",
            results_xml=str(results),
            plusargs=runner.plusargs(f"{folder.name}_{test}") + list(extra_plusargs),
            test_args=runner.test_args(),
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(HERE)]),
                       "AFA_RAM_POINTS": str(folder / "points.json"),
                       "AFA_RAM_FORM": form},
            timescale=("1ns", "1ps"),
        )
    except SystemExit as error:
        print(f"simulation of {test} exited with {error.code}")
    except RuntimeError as error:
        # A simulation that met checker errors exits with 1 after running to its end
        if not errors_expected:
            raise
        print(f"simulation of {test} ended with checker errors: {error}")
    assert results.exists(), f"{test} wrote no results"
    total, failed = get_results(results)
    assert total == 1, f"{test} did not run"
    assert failed == 0, f"{test} failed on the {form} form"


def test_points_reach_every_mapping():
    """The listed points reach each macro, several rows and columns, ragged edges and flops."""
    points = ram_points.all_points()
    branches = set()
    for point in points:
        macro, rows, columns = point["mapping"]
        depth, width = ram_points.MACROS.get(macro, (None, None))
        branches.add((point["kind"], macro))
        if macro != "flops":
            branches.add((macro, "rows" if rows > 1 else "one row"))
            branches.add((macro, "columns" if columns > 1 else "one column"))
            branches.add((macro, "ragged depth" if point["depth"] % depth else "whole depth"))
            branches.add((macro, "ragged width" if point["width"] % width else "whole width"))
    missing = []
    for kind, macros in (("1r1w", ["fakeregfile_128x64"]),
                         ("1rw", ["fakeram7_256x32", "fakeram7_256x256", "fakeram7_2048x39"])):
        missing += [(kind, "flops")] if (kind, "flops") not in branches else []
        for macro in macros:
            for branch in ("rows", "columns", "ragged depth", "ragged width"):
                if (macro, branch) not in branches:
                    missing.append((macro, branch))
    if not any(ram_points.split(point["kind"], point["depth"], point["width"]) for point in points):
        missing.append(("1rw", "split"))
    for rule in ("WRITE_FIRST", "DISCARD"):
        forms = {point["mapping"][0] == "flops" for point in points if point["collision"] == rule}
        missing += [(rule, "flops")] if rule == "WRITE_FIRST" and True not in forms else []
        missing += [(rule, "macro")] if False not in forms else []
    origins = {origin for point in points for origin in point["origin"]}
    print(f"{len(points)} points, {len(branches)} mapping branches, origins {sorted(origins)}")
    assert {"listed", "SMALL", "LAYOUT", "FULL"} <= origins, "the design sizes were not found"
    assert not missing, f"no point reaches {missing}"


def test_synth_mapping_as_documented(tmp_path):
    """With SYNTHESIS each point holds the macros, rows and columns that the mapping rule gives."""
    points = ram_points.all_points()
    harness = tmp_path / "afa_ram_tb.sv"
    harness.write_text(ram_points.harness(points))
    counts = ram_points.macro_counts(harness, WRAPPERS, MACRO_MODELS)
    wrong = []
    for index, point in enumerate(points):
        expected = ram_points.expected_macros(point["kind"], point["depth"], point["width"])
        if counts.get(index, {}) != expected:
            wrong.append(f"{point['kind']} {point['depth']}x{point['width']}: expected "
                         f"{expected or 'flops'}, elaborated {counts.get(index) or 'flops'}")
    print(f"{len(points)} points, {sum(sum(c.values()) for c in counts.values())} macros")
    assert not wrong, "; ".join(wrong)


def test_ram_model_random_access():
    run_test("model", "random_access")


def test_ram_model_read_data_held():
    run_test("model", "read_data_held")


def test_ram_synth_random_access():
    run_test("synth", "random_access")


def test_ram_synth_read_data_held():
    run_test("synth", "read_data_held")


def test_ram_model_held_across_write():
    run_test("model", "held_across_write")


def test_ram_synth_held_across_write():
    run_test("synth", "held_across_write")


# Let the simulation run on past the checker's errors, so every pair is seen
ERROR_LIMIT = 100000


def test_ram_model_collision_flagged():
    run_test("model", "collision_flagged", [f"+verilator+error+limit+{ERROR_LIMIT}"],
             errors_expected=True)


def test_ram_synth_collision_flagged():
    run_test("synth", "collision_flagged", [f"+verilator+error+limit+{ERROR_LIMIT}"],
             errors_expected=True)
