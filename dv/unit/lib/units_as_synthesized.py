#!/usr/bin/env python3
"""Run unit tests on a copy of the RTL whose RAM wrappers take their synthesized form."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
MACROS = ROOT / "dv" / "unit" / "lib" / "macros"
MACRO_RULE = "localparam bit USE_MACRO = ((DEPTH * WIDTH) > MACRO_MIN_BITS)"
SMALL_RULE = "|| ((DEPTH >= SMALL_MACRO_DEPTH) && ((DEPTH * WIDTH) >= SMALL_MACRO_BITS));"


def patch(wrapper, models, only, defines=()):
    text = wrapper.read_text()
    assert "`ifdef SYNTHESIS" in text and MACRO_RULE in text and SMALL_RULE in text, \
        f"{wrapper.name} no longer has the lines this script switches"

    # Take the macro branch without SYNTHESIS, which would also change other files
    text = text.replace("`ifdef SYNTHESIS", "`ifndef AFA_BEHAVIOURAL_RAM", 1)
    if only:
        text = text.replace(MACRO_RULE, MACRO_RULE.replace("= (", f"= ({only}) && (", 1), 1)
        text = text.replace(SMALL_RULE, f"|| ({only}) && " + SMALL_RULE[3:], 1)

    # Append the macro models, because the unit file lists name only the wrapper
    text += "".join(f"\n`define {name}\n" for name in defines)
    text += "".join("\n" + path.read_text() for path in models)
    wrapper.write_text(text)


def pytest_collection_finish(session):
    """Move a build folder that a testbench module names itself away from the normal build."""
    tag = os.environ.get("AFA_BUILD_TAG", "")

    # Take test modules and the helpers they import, such as dv/perf/full_build.py
    modules = [module for module in list(sys.modules.values())
               if str(getattr(module, "__file__", None) or "").startswith(str(ROOT / "dv"))]
    for module in modules:
        build = getattr(module, "BUILD_DIR", None)
        if tag and isinstance(build, pathlib.Path) and not build.name.endswith(tag):
            module.BUILD_DIR = build.with_name(build.name + tag)
            print(f"{module.__name__} builds into {module.BUILD_DIR}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="+", help="pytest paths, with any pytest options after --")
    parser.add_argument("--only", default="",
                        help="SystemVerilog condition on DEPTH and WIDTH; other sizes stay "
                             "behavioural, for example 'DEPTH == 512'")
    parser.add_argument("--kind", choices=("both", "1r1w", "1rw"), default="both",
                        help="wrapper to switch")
    parser.add_argument("--collision", choices=("old", "unknown"), default="old",
                        help="what a register file read returns in the cycle of a write to the "
                             "same address")
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--tag", default="synth_ram",
                        help="names the RTL copy and the build folders, so that two runs can go "
                             "side by side")
    arguments = parser.parse_args()

    copy = ROOT / "build" / f"rtl_{arguments.tag}"
    print(f"copying rtl to {copy}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    library = copy / "rtl" / "lib"
    if arguments.kind in ("both", "1r1w"):
        defines = ["AFA_TB_COLLISION_UNKNOWN"] if arguments.collision == "unknown" else []
        patch(library / "afa_ram_1r1w.sv", [MACROS / "fakeregfile_128x64.sv"], arguments.only,
              defines)
    if arguments.kind in ("both", "1rw"):
        patch(library / "afa_ram_1rw.sv",
              [MACROS / "afa_tb_fakeram.sv"] + sorted(MACROS.glob("fakeram7_*.sv")),
              arguments.only)

    # Load this file as a plugin too, for its build folder hook
    search_path = os.pathsep.join(filter(None, [str(MACROS.parent),
                                                os.environ.get("PYTHONPATH", "")]))
    environment = dict(os.environ, AFA_RTL_ROOT=str(copy), AFA_BUILD_TAG=f"_{arguments.tag}",
                       PYTHONPATH=search_path)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               "-p", "units_as_synthesized", "-n", arguments.jobs] + arguments.tests
    print(f"running {' '.join(arguments.tests)} with {arguments.kind} wrappers synthesized"
          + (f" where {arguments.only}" if arguments.only else "")
          + (", register file collisions unknown" if arguments.collision == "unknown" else ""))
    return subprocess.run(command, cwd=ROOT, env=environment).returncode


if __name__ == "__main__":
    sys.exit(main())
