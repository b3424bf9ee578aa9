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


def patch(wrapper, models, only):
    text = wrapper.read_text()
    assert "`ifdef SYNTHESIS" in text and MACRO_RULE in text and SMALL_RULE in text, \
        f"{wrapper.name} no longer has the lines this script switches"

    # Take the macro branch without SYNTHESIS, which would also change other files
    text = text.replace("`ifdef SYNTHESIS", "`ifndef AFA_BEHAVIOURAL_RAM", 1)
    if only:
        text = text.replace(MACRO_RULE, MACRO_RULE.replace("= (", f"= ({only}) && (", 1), 1)
        text = text.replace(SMALL_RULE, f"|| ({only}) && " + SMALL_RULE[3:], 1)

    # Append the macro models, because the unit file lists name only the wrapper
    text += "".join("\n" + path.read_text() for path in models)
    wrapper.write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="+", help="pytest paths of unit tests")
    parser.add_argument("--only", default="",
                        help="SystemVerilog condition on DEPTH and WIDTH; other sizes stay "
                             "behavioural, for example 'DEPTH == 512'")
    parser.add_argument("--kind", choices=("both", "1r1w", "1rw"), default="both",
                        help="wrapper to switch")
    parser.add_argument("--jobs", default="2")
    arguments = parser.parse_args()

    copy = ROOT / "build" / "rtl_synth_ram"
    print(f"copying rtl to {copy}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    library = copy / "rtl" / "lib"
    if arguments.kind in ("both", "1r1w"):
        patch(library / "afa_ram_1r1w.sv", [MACROS / "fakeregfile_128x64.sv"], arguments.only)
    if arguments.kind in ("both", "1rw"):
        patch(library / "afa_ram_1rw.sv",
              [MACROS / "afa_tb_fakeram.sv"] + sorted(MACROS.glob("fakeram7_*.sv")),
              arguments.only)

    environment = dict(os.environ, AFA_RTL_ROOT=str(copy), AFA_BUILD_TAG="_synth_ram")
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               "-n", arguments.jobs] + arguments.tests
    print(f"running {' '.join(arguments.tests)} with {arguments.kind} wrappers synthesized"
          + (f" where {arguments.only}" if arguments.only else ""))
    return subprocess.run(command, cwd=ROOT, env=environment).returncode


if __name__ == "__main__":
    sys.exit(main())
