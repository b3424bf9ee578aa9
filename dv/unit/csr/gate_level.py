"""Gate-level run of the csr unit tests on the synthesized afa_csr."""

import os
import pathlib
import subprocess
import sys

from cocotb_tools.runner import Icarus, get_results

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

DEFAULT_NETLIST = ROOT / "build/synth_check/results/asap7/afa_csr_small/base/1_2_yosys.v"
BUILD_DIR = ROOT / "build" / "csr_gate_level"


def netlist_path():
    path = pathlib.Path(os.environ.get("AFA_CSR_NETLIST", DEFAULT_NETLIST))
    assert path.is_file(), f"no netlist at {path}, run make synth-check first"
    return path


def write_wrapper(netlist, wrapper):
    """Write afa_csr_tb in plain Verilog, its afa_csr instance bound to the netlist's flat ports."""
    checkers = runner.RTL_ROOT / "rtl/check"
    sources = [str(path) for path in runner.read_file_list("dv/unit/csr/afa_csr_tb.f")
               if path.parent != checkers]
    assert sources, "dv/unit/csr/afa_csr_tb.f names no sources"

    # Swap the RTL instance for the netlist's module, then fail on any port it does not have
    # or whose width differs.
    script = "; ".join([
        f"read_slang {' '.join(sources)} --top afa_csr_tb --keep-hierarchy",
        "hierarchy -top afa_csr_tb",
        "chtype -set afa_csr afa_csr_tb/u_csr",
        f"read_verilog -lib {netlist}",
        "hierarchy -check -top afa_csr_tb",
        "select -assert-count 1 afa_csr_tb/t:afa_csr",
        "select afa_csr_tb",
        f"write_verilog -noattr -selected {wrapper}",
    ])
    subprocess.run(["yosys", "-q", "-e", "Resizing cell port", "-p", script], check=True)


def test_csr_gate_level():
    netlist = netlist_path()
    models = runner.asap7_cell_models()
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    wrapper = BUILD_DIR / "afa_csr_tb_gates.v"

    print(f"gate level: wrapper for {netlist}", flush=True)
    write_wrapper(netlist, wrapper)

    print(f"gate level: Icarus build with {len(models)} cell model files", flush=True)
    simulator = Icarus()
    simulator.build(
        sources=[wrapper, netlist] + models,
        hdl_toplevel="afa_csr_tb",
        build_dir=BUILD_DIR,
        timescale=("1ns", "1ps"),
        always=True,
    )

    print("gate level: csr unit tests", flush=True)
    results = simulator.test(
        hdl_toplevel="afa_csr_tb",
        test_module="csr_tests",
        test_dir=HERE,
        build_dir=BUILD_DIR,
        results_xml=str(BUILD_DIR / "results.xml"),
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(HERE)])},
    )
    tests, failed = get_results(results)
    print(f"gate level: {tests - failed} of {tests} csr tests passed", flush=True)
    assert tests > 0 and failed == 0
