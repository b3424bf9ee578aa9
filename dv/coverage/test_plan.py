"""Test plan of the verification guide against the tests and the checkers"""

import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[2]
GUIDE = ROOT / "dv" / "README.rst"
NAME = re.compile(r"``([A-Za-z_][\w*]*)``")


def plan_rows():
    """Return the (first, tests, cover points) cells of every row of the test plan tables."""
    text = GUIDE.read_text()
    section = text[text.index("Test plan\n---------"):text.index("Formal proofs\n-------")]
    rows = []
    for block in section.split("   * - ")[1:]:
        cells = [cell.strip() for cell in block.split("\n     - ")]
        if len(cells) >= 3 and cells[0] not in ("Feature", "Corner case"):
            rows.append((cells[0], cells[1], cells[2].split("\n\n")[0]))
    return rows


def checker_labels():
    """Return the label of every cover property in rtl/check."""
    labels = set()
    for path in (ROOT / "rtl" / "check").glob("*.sv"):
        labels.update(re.findall(r"^\s*(c_\w+)\s*:\s*\n\s*cover property", path.read_text(), re.M))
    return labels


def test_plan_names_real_tests():
    sources = "".join(path.read_text() for path in (ROOT / "dv").rglob("*.py"))
    sources += "".join(path.read_text() for path in (ROOT / "dv" / "tests" / "cases").iterdir())
    rows = plan_rows()
    print(f"test plan: {len(rows)} rows", flush=True)
    assert len(rows) >= 20
    unknown = []
    for first, tests, _ in rows:
        names = NAME.findall(tests)
        assert names, f"row {first!r} names no test"
        unknown += [name for name in names if name.replace("*", "") not in sources]
    assert not unknown, f"tests named in the plan but not found under dv/: {unknown}"


def test_plan_names_every_cover_point():
    labels = checker_labels()
    named = set()
    for _, _, covers in plan_rows():
        named.update(name for name in NAME.findall(covers) if name.startswith("c_"))
    print(f"test plan: {len(named)} cover points named, {len(labels)} in rtl/check", flush=True)
    assert labels, "no labelled cover property found in rtl/check"
    assert not named - labels, f"cover points in the plan but not in rtl/check: {named - labels}"
    assert not labels - named, f"cover points in rtl/check but not in the plan: {labels - named}"
