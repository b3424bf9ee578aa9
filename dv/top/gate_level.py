"""Gate-level runs of the synthesized reduced top."""

import os
import pathlib
import re
import subprocess
import sys
import time

import cocotb_tools.runner
from cocotb_tools.runner import get_results

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

DEFAULT_NETLIST = ROOT / "build/gate/syn/results/asap7/afa_top_small/base/1_2_yosys.v"
MACRO_MODELS = ROOT / "dv" / "unit" / "lib" / "macros"
PAIR_BUILD = ROOT / "build" / "gate_pair"
RESET_BUILD = ROOT / "build" / "gate_reset"
PAIR_WRAPPER = HERE / "afa_tb_pair.sv"
RESET_BENCH = HERE / "afa_tb_gate_reset.v"
PAIR_LINKS = 8
WORD_W = 128
PORT_PATTERN = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):0\]\s+)?(\w+)\s*;")

# Gate netlists need no assertions, and the cell models carry specify blocks Verilator ignores.
# Raise the preprocessor's token limit, because Yosys writes a port connection of afa_rxarb
# (lrx.payload) as one line of 644,273 characters, past the default of 40,000 tokens.
GATE_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-SPECIFYIGN", "-Wno-MULTIDRIVEN",
             "--preproc-token-limit", "1000000", "--x-assign", "unique", "--x-initial", "unique",
             "-O1", "--output-split", "40000", "-CFLAGS", "-O1"]


def netlist_path():
    path = pathlib.Path(os.environ.get("AFA_TOP_NETLIST", DEFAULT_NETLIST))
    assert path.is_file(), f"no netlist at {path}, run make gate first"
    return path


def macro_models():
    models = sorted(MACRO_MODELS.glob("*.sv"))
    assert models, f"no macro models in {MACRO_MODELS}"
    return models


def top_ports(netlist):
    """Return {port: width} of the netlist's afa_top, read from its declarations."""
    ports = {}
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = line.startswith("module afa_top(")
                continue
            if line.startswith("endmodule"):
                break
            match = PORT_PATTERN.match(line)
            if match:
                ports[match.group(3)] = int(match.group(2) or 0) + 1
    assert ports, f"no afa_top module in {netlist}"
    return ports


def check_link_width(ports, links):
    """Fail unless the netlist was built with the testbench's link count."""
    width = ports.get("link_tx_data")
    assert width == links * WORD_W, \
        f"netlist link_tx_data is {width} bits, the testbench needs {links} links"


def test_gate_reset_known():
    """Start one adapter netlist from X in Icarus and check its control outputs after reset."""
    netlist = netlist_path()
    ports = top_ports(netlist)
    links = ports["link_tx_ctrl"]
    check_link_width(ports, links)
    RESET_BUILD.mkdir(parents=True, exist_ok=True)
    image = RESET_BUILD / "afa_tb_gate_reset.vvp"
    parameters = {
        "LINKS": links,
        "CELL_BYTES": ports["s_axis_tkeep"],
        "WORD_W": WORD_W,
        "APB_ADDR_W": ports["paddr"],
        "REG_DATA_W": ports["pwdata"],
    }

    # Build with the netlist's own port widths
    print(f"gate reset: Icarus build of {netlist} ({os.path.getsize(netlist) >> 20} MB), "
          f"{links} links", flush=True)
    started = time.monotonic()
    command = ["iverilog", "-g2012", "-o", str(image), "-s", "afa_tb_gate_reset"]
    command += [f"-Pafa_tb_gate_reset.{name}={value}" for name, value in parameters.items()]
    command += [str(RESET_BENCH), str(netlist)] + [str(path) for path in runner.asap7_cell_models()]
    command += [str(path) for path in macro_models()]
    subprocess.run(command, check=True)
    print(f"gate reset: built in {time.monotonic() - started:.0f} s", flush=True)

    # Run, echoing the bench's progress lines
    started = time.monotonic()
    lines = []
    with subprocess.Popen(["vvp", "-n", str(image)], stdout=subprocess.PIPE, text=True,
                          cwd=RESET_BUILD) as simulation:
        for line in simulation.stdout:
            lines.append(line.rstrip())
            if line.startswith("gate reset:"):
                print(line.rstrip(), flush=True)
    print(f"gate reset: simulated in {time.monotonic() - started:.0f} s", flush=True)
    assert simulation.returncode == 0, f"vvp exited with {simulation.returncode}"
    verdicts = [line for line in lines if line.startswith("gate reset: PASS")
                or line.startswith("gate reset: FAIL")]
    assert len(verdicts) == 1, "the reset bench gave no verdict"
    assert verdicts[0].startswith("gate reset: PASS"), verdicts[0]


def pair_wrapper(build_dir):
    """Write afa_tb_pair with plain afa_top instances, which the netlist's module matches."""
    text = PAIR_WRAPPER.read_text()
    text, count = re.subn(r"afa_top\s*#\(\s*\.SZ\(SZ\)\s*\)\s*(u_[ab])", r"afa_top \1", text)
    assert count == 2, f"{PAIR_WRAPPER.name} has {count} sized afa_top instances, not 2"
    wrapper = build_dir / "afa_tb_pair_gates.sv"
    wrapper.write_text(text)
    return wrapper


def test_gate_pair():
    """Run two adapter netlists through the fabric model in Verilator."""
    netlist = netlist_path()
    check_link_width(top_ports(netlist), PAIR_LINKS)
    PAIR_BUILD.mkdir(parents=True, exist_ok=True)
    sources = [runner.ROOT / "rtl" / "afa_pkg.sv", pair_wrapper(PAIR_BUILD), netlist]
    sources += runner.asap7_cell_models() + macro_models()

    # Keep the C++ compile to two jobs on the shared machine
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    print(f"gate pair: Verilator build of two instances of {netlist}", flush=True)
    started = time.monotonic()
    simulator = runner.TopLevelVerilator()
    simulator.build(
        sources=sources,
        hdl_toplevel="afa_tb_pair",
        build_dir=PAIR_BUILD,
        build_args=GATE_ARGS,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    print(f"gate pair: built in {time.monotonic() - started:.0f} s", flush=True)

    print("gate pair: gate_pair_traffic", flush=True)
    started = time.monotonic()
    results = PAIR_BUILD / "results.xml"
    results.unlink(missing_ok=True)
    try:
        simulator.test(
            hdl_toplevel="afa_tb_pair",
            hdl_toplevel_lang="verilog",
            test_module="gate_tests",
            testcase=["gate_pair_traffic"],
            build_dir=PAIR_BUILD,
            test_dir=PAIR_BUILD / "run",
            results_xml=str(results),
            plusargs=["+verilator+rand+reset+2"],
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(HERE),
                                                      str(ROOT / "dv" / "model")])},
            timescale=("1ns", "1ps"),
        )
    except SystemExit as error:
        print(f"gate pair: simulation exited with {error.code}", flush=True)
    print(f"gate pair: simulated in {time.monotonic() - started:.0f} s", flush=True)
    assert results.exists(), "the pair simulation wrote no results"
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{failed} of {total} gate-level pair tests failed"
