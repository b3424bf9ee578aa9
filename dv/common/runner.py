"""Build and run one cocotb testbench on Verilator."""

import fcntl
import os
import pathlib
import shutil

from cocotb_tools.runner import Verilator

ROOT = pathlib.Path(__file__).resolve().parents[2]

# A mutant run points RTL paths at a patched copy and builds in its own folder
RTL_ROOT = pathlib.Path(os.environ.get("AFA_RTL_ROOT", ROOT))
BUILD_TAG = os.environ.get("AFA_BUILD_TAG", "")

# A coverage run builds into folders of its own and writes one data file per simulation
COVERAGE = os.environ.get("AFA_COVERAGE", "0") == "1"
COVERAGE_SUFFIX = "_cov" if COVERAGE else ""
COVERAGE_DIR = ROOT / "build" / "coverage"

# Compile through ccache where it is installed. Most builds compile the same Verilator runtime,
# and a mutant differs from the other mutants of its unit in one module only.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

BUILD_ARGS = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
              "--x-assign", "unique", "--x-initial", "unique", "-O2"]

# Optimize the model and its library at -O1 and leave the run-once code unoptimized, as Verilator
# does by default. At -O1 gcc spent over 20 CPU-minutes on each function that registers the
# coverage points of afa_top (21,104 in the pair build) and 12 seconds without optimization.
MAKE_ARGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]


def verilator_args(extra=()):
    """Return the Verilator options of every testbench build, with coverage when asked."""
    coverage = ["--coverage-line", "--coverage-user"] if COVERAGE else []
    return BUILD_ARGS + coverage + list(extra)


def test_args():
    """Return the simulator options, keeping cover points of generate loops apart."""
    return ["--coverage-per-instance"] if COVERAGE else []


# Seed of the random initial values of the full-size entries
RESET_SEED = 4242

# Initial values of the state that reset does not clear, as Verilator codes them
INITIAL_VALUES = {"zeros": 0, "ones": 1, "random": 2}


def plusargs(label, seed=None, initial="random"):
    """Return the simulation options, naming the coverage file of this run after label."""
    # Without a seed Verilator draws the random initial values from the system at every start
    options = [f"+verilator+rand+reset+{INITIAL_VALUES[initial]}"]
    if seed is not None:
        options.append(f"+verilator+seed+{seed}")
    if COVERAGE:
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        options.append(f"+verilator+coverage+file+{COVERAGE_DIR / (label + '.dat')}")
    return options


class TopLevelVerilator(Verilator):
    """Verilator runner that makes only the upper levels of the design visible to cocotb."""

    public_depth = 1

    def _build_command(self):
        # Replace the blanket --public-flat-rw, which multiplies the generated C++ of large designs
        commands = super()._build_command()
        verilate = commands[0]
        index = verilate.index("--public-flat-rw")
        commands[0] = (verilate[:index] + ["--public-depth", str(self.public_depth)]
                       + verilate[index + 1:])
        commands[1] = commands[1] + MAKE_ARGS
        return commands


def asap7_cell_models():
    """Return the ASAP7 RVT cell models of the flow, read where they lie."""
    flow_home = os.environ.get("FLOW_HOME")
    assert flow_home, "FLOW_HOME is not set"
    folder = pathlib.Path(flow_home) / "platforms/asap7/verilog/stdcell"
    models = sorted(folder.glob("*RVT*.v"))
    assert models, f"no ASAP7 cell models in {folder}"
    return models


def read_file_list(path):
    """Return the sources named in a .f file, relative to the repository root."""
    sources = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("-"):
            base = RTL_ROOT if line.startswith("rtl/") else ROOT
            sources.append(base / line)
    return sources


def run(name, file_lists, toplevel, test_module, test_dir, parameters=None,
        extra_sources=(), build_args=(), testcase=None, seed=None, timescale=("1ns", "1ps"),
        public_depth=1, build=None, initial="random"):
    """Build toplevel from file lists into build/<build or name> and run test_module against it.

    Entries that give the same build name must give the same sources and options. initial
    names the values that the state takes before reset (INITIAL_VALUES)."""
    sources = []
    for file_list in file_lists:
        sources += read_file_list(file_list)
    sources += [pathlib.Path(s) for s in extra_sources]
    build_dir = ROOT / "build" / ((build or name) + COVERAGE_SUFFIX + BUILD_TAG)
    runner = TopLevelVerilator()
    runner.public_depth = public_depth

    # Build under a lock, so that an entry sharing the build waits for it
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(build_dir.with_name(build_dir.name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            parameters=parameters or {},
            build_args=verilator_args(build_args),
            timescale=timescale,
            waves=False,
        )
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=test_dir,
        build_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=plusargs(name + BUILD_TAG, initial=initial),
        test_args=test_args(),
        results_xml=str(build_dir / f"results_{name}.xml"),
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(test_dir)])},
    )
