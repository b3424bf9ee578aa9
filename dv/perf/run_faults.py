"""Run the link-fault and control-loss cases on the full-size build and print their figures"""

import argparse
import concurrent.futures
import json
import os
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import full_build  # noqa: E402

CASES = json.loads((HERE.parent / "tests" / "cases" / "fault_full_cases.json").read_text())
OUT = full_build.ROOT / "build" / "perf_faults"
CONTROL_TESTS = ["control_baseline", "status_lost", "credit_lost", "status_corrupted",
                 "credit_corrupted"]


def jobs():
    """Each job is one simulator process: its name, cocotb tests and case variable."""
    table = {case["name"]: (["link_fault_case"], case["name"]) for case in CASES["link"]}
    table["multicast-pinned"] = (["multicast_pinned_link"], "")
    table["control-loss"] = (CONTROL_TESTS, "")
    return table


def run_job(out, name, testcases, case):
    log = out / f"{name}.log"
    env = dict(os.environ, AFA_FAULT_CASE=case, AFA_FAULT_RESULTS=str(out))
    code = (f"import sys; sys.path.insert(0, {str(HERE)!r}); import test_fault_full; "
            f"print(test_fault_full.run('faults_{name}', {testcases!r}))")
    print(f"start {name}, log {log}", flush=True)
    with open(log, "w") as handle:
        subprocess.run([sys.executable, "-c", code], env=env, stdout=handle,
                       stderr=subprocess.STDOUT, check=False)
    return name


def load(out, name):
    path = out / f"{name}.json"
    return json.loads(path.read_text()) if path.exists() else None


def verdict(result):
    passed = result and not result.get("problems") and not result.get("slow_streams")
    return "pass" if passed else "FAIL"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="*", help="job names, every job when none is given")
    parser.add_argument("--jobs", dest="parallel", type=int, default=2)
    parser.add_argument("--out", type=pathlib.Path, default=OUT, help="folder of logs and results")
    args = parser.parse_args()
    out = args.out.resolve()
    table = jobs()
    names = args.jobs or list(table)
    out.mkdir(parents=True, exist_ok=True)
    for name in names:
        for result in CONTROL_TESTS if name == "control-loss" else [name]:
            (out / f"{result}.json").unlink(missing_ok=True)
    full_build.build_once()
    print(f"running {len(names)} jobs, {args.parallel} at a time, logs in {out}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        futures = [pool.submit(run_job, out, name, *table[name]) for name in names]
        for future in concurrent.futures.as_completed(futures):
            print(f"done {future.result()}", flush=True)

    # Link faults: exclusion, resume, loss and rejoin
    print()
    print(f"{'case':<22} {'mode':<8} {'fail at':>8} {'excl':>5} {'resume':>7} {'bound':>6} "
          f"{'streams':>7} {'lost':>5} {'rejoin':>6} {'share':>9} verdict")
    failures = []
    for case in CASES["link"] + [{"name": "multicast-pinned", "mode": "mcast"}]:
        if case["name"] not in names:
            continue
        result = load(out, case["name"])
        if result is None:
            print(f"{case['name']:<22} no result")
            failures.append(case["name"])
            continue
        bound = result.get("bound", "")
        if "exclusion" in result:
            exclusion = result["exclusion"]
            rejoin = result["rejoin_first"]
            share = f"{result['rejoin_share']}/{result['rejoin_mean']}"
        else:
            exclusion = "none" if not result["late_starts"] else "late"
            rejoin = result["first_on_new_link"]
            share = f"link {result['new_links']}"
        print(f"{case['name']:<22} {case['mode']:<8} {result['fail_at']:>8} {exclusion:>5} "
              f"{result['resume']:>7} {bound:>6} {result['streams']:>7} "
              f"{result['lost_packets']:>5} {str(rejoin):>6} {share:>9} {verdict(result)}")
        if verdict(result) != "pass":
            failures.append(case["name"])

    # Control loss: deficit of one backlogged VOQ against the run without loss
    if "control-loss" in names:
        print()
        print(f"{'run':<18} {'deficit':>8} {'allowed':>8} {'rate':>6} {'window':>12} verdict")
        for test in CONTROL_TESTS:
            result = load(out, test)
            if result is None:
                print(f"{test:<18} no result")
                failures.append(test)
                continue
            window = "{}-{}".format(*result["window"])
            if test == "control_baseline":
                print(f"{test:<18} {'':>8} {'':>8} {result['rate']:>6.2f} {window:>12} "
                      f"{verdict(result)}")
            else:
                ok = verdict(result) == "pass" and result["deficit"] <= result["allowed"]
                print(f"{test:<18} {result['deficit']:>8} {result['allowed']:>8} "
                      f"{result['rate']:>6.2f} {window:>12} {'pass' if ok else 'FAIL'}")
                if not ok:
                    failures.append(test)
    for name in failures:
        result = load(out, name)
        result = result or {}
        for problem in (result.get("problems", []) + result.get("slow_streams", []))[:3]:
            print(f"{name}: {problem}")
    print(f"\n{len(failures)} failing, logs in {out}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
