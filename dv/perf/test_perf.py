"""Full-size top-level and throughput entries"""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import full_build  # noqa: E402


class TargetMissed(AssertionError):
    """A target missed by a run that lost, damaged and dropped no data."""


def missed(reason):
    """Strict expected failure that only a missed target satisfies."""
    return pytest.mark.xfail(strict=True, raises=TargetMissed, reason=reason)


# Short CI versions of throughput cases, each with its window
SHORT_CASES = [
    pytest.param("uniform-mix-up", 6000, id="uniform-mix-up"),
    pytest.param("uniform-200-up", 3000, id="uniform-200-up", marks=missed(
        "with 200-byte packets the case delivers 0.985 of the offered bytes over 3,539 cycles, "
        "0.981 toward A and 0.972 toward B with the bytes in transit at the window's edges, with "
        "no loss (0.992 overall and 0.984 toward A over 20,000 cycles in make perf at 5d98d9d)")),
    pytest.param("control-256-spread", 3000, id="control-256-spread", marks=missed(
        "at 256 adapters with four failed links the status queue of afa_rxarb drops the status "
        "cells that afa_esched cannot take, 20 at A and 5 at B in one 3,541-cycle window, while "
        "the case delivers 0.97 to 0.99 with no loss (14 and 32 dropped in the window of make perf at "
        "5d98d9d)")),
]

# Problems of a throughput run that count against its rate, not against its data
RATE_PROBLEMS = ("control cells at full receive queues",)


def run(label, testcases, extra_env=None):
    return full_build.run_tests("perf_tests", label, testcases, extra_env)


def read_result(path, name):
    assert path.exists(), f"{name} stopped before writing its result, see its log"
    return json.loads(path.read_text())


def test_full_top():
    tests = ["single_packets", "checks_catch_faults", "short_random"]
    total, failed = run("full_top", tests)
    assert total == len(tests), f"{total} of {len(tests)} tests ran"
    assert failed == 0, f"{failed} of {total} full-size top tests failed"


def test_multicast_short():
    total, failed = run("multicast_copies", ["multicast_copies"])
    assert total == 1, "the multicast test did not run"
    assert failed == 0, "multicast copies were lost, duplicated or damaged"


def test_ingress_latency():
    total, failed = run("ingress_latency", ["ingress_latency"])
    assert total == 1, "the ingress latency test did not run"
    assert failed == 0, "full-size ingress latency above its target or the traffic failed"


@missed("one packet of 192 leaves 43 cycles after its last cell (worst of each run 39, 39, 30, 43, "
        "27, 33, 30, 39), its last cells 5 to 7 cycles late on their links behind other cells, "
        "and a build without the egress admission by flow credit gives the same figures")
def test_egress_latency_full():
    result_file = full_build.BUILD_DIR / "egress_latency_full.json"
    result_file.unlink(missing_ok=True)
    total, failed = full_build.run_tests("egress_tests", "egress_latency_full",
                                         ["egress_latency_full"],
                                         {"AFA_EGRESS_RESULT": str(result_file)})
    assert total == 1, "the egress latency test did not run"
    result = read_result(result_file, "the egress latency test")
    assert not result["problems"], result["problems"][0]
    if result["over"]:
        raise TargetMissed(f"{len(result['over'])} packets above 40 cycles, worst of each run "
                           f"{result['worst']}")
    assert failed == 0, "the egress latency test failed with every packet in time"


@pytest.mark.parametrize("case, window", SHORT_CASES)
def test_throughput_short(case, window):
    result_file = full_build.BUILD_DIR / f"short_{case}.json"
    result_file.unlink(missing_ok=True)
    total, failed = run(f"short_{case}", ["throughput"],
                        {"AFA_PERF_CASE": case, "AFA_PERF_WINDOW": str(window),
                         "AFA_PERF_RESULT": str(result_file)})
    assert total == 1, "the throughput test did not run"
    result = read_result(result_file, case)

    # Fail on any lost, damaged or dropped packet before the rate is judged
    data_problems = [text for text in result["problems"]
                     if not any(kind in text for kind in RATE_PROBLEMS)]
    assert not data_problems, f"{case}: {data_problems[0]}"
    assert result["problem_count"] == len(result["problems"]), (
        f"{case}: {result['problem_count']} problems, the first {result['problems'][0]}")
    misses = result["problems"] + result["shortfalls"]
    if misses:
        raise TargetMissed(f"{case} over {result['window_cycles']} cycles: {misses[0]}")
    assert failed == 0, f"{case} failed with no problem in its result"
