"""Turn drawn lines into mutant table rows with a fault from the fixed operator list."""

import pathlib
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1", "- 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
]

UNIT_TESTS = {
    "csr": "dv/unit/csr",
    "ebuf": "dv/unit/ebuf/test_ebuf.py",
    "esched": "dv/unit/ebuf/test_esched.py",
    "ibuf": "dv/unit/ibuf",
    "isched": "dv/unit/isched/test_isched.py",
    "link": "dv/unit/link",
    "pkt_in": "dv/unit/pkt_in",
    "reach": "dv/unit/reorder/test_reorder.py::test_reach",
    "reorder": "dv/unit/reorder/test_reorder.py::test_reorder",
    "req": "dv/unit/req",
    "rxarb": "dv/unit/rxarb",
    "spray": "dv/unit/spray",
}


def unit_of(path):
    """Return the unit a file belongs to, from its afa_<unit>[_part].sv name."""
    stem = pathlib.Path(path).stem[len("afa_"):]
    for unit in sorted(UNIT_TESTS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem.split("_")[0]


def main():
    seed = sys.argv[1]
    table = pathlib.Path(__file__).with_name("mutants.tsv")
    existing = table.read_text().splitlines() if table.exists() else []
    # Number after the highest id, because rows whose line is gone leave the table
    ids = [int(r.split("\t", 1)[0][1:]) for r in existing if r and not r.startswith("#")]
    next_id = max(ids, default=0) + 1
    for index, line in enumerate(sys.stdin.read().splitlines()):
        kind, rest = line.split("\t", 1)
        path, number, text = rest.split(":", 2)
        for step in range(len(OPERATORS)):
            old, new = OPERATORS[(index + step) % len(OPERATORS)]
            if old in text:
                break
        else:
            continue
        mutated = text.replace(old, new, 1)
        unit = unit_of(path)
        test = UNIT_TESTS.get(unit, "dv/top")
        print("\t".join([f"m{next_id:02d}", seed, kind, path, number, text.strip(),
                         mutated.strip(), test]))
        next_id += 1


if __name__ == "__main__":
    main()
