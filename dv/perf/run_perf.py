"""Run the throughput cases on the full-size build and print a table"""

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

CASES = json.loads((HERE.parent / "tests" / "cases" / "perf_cases.json").read_text())
OUT = full_build.ROOT / "build" / "perf"


def run_case(name, window, out):
    """Run one case in its own simulator process and return its result."""
    result = out / f"{name}.json"
    result.unlink(missing_ok=True)
    log = out / f"{name}.log"
    env = dict(os.environ, AFA_PERF_CASE=name, AFA_PERF_RESULT=str(result))
    if window:
        env["AFA_PERF_WINDOW"] = str(window)
    code = (f"import sys; sys.path.insert(0, {str(HERE)!r}); import test_perf; "
            f"test_perf.run('perf_{name}', ['throughput'])")
    with open(log, "w") as handle:
        subprocess.run([sys.executable, "-c", code], env=env, stdout=handle,
                       stderr=subprocess.STDOUT, check=False)
    if not result.exists():
        return {"case": name, "problems": [f"no result, see {log}"]}
    return json.loads(result.read_text())


def verdict(result):
    """pass, short (a shortened window that would pass) or FAIL."""
    if "ratio" not in result or result["problems"] or result["shortfalls"]:
        return "FAIL"
    return "pass" if result["window_meets_target"] else "short"


def row(result):
    if "ratio" not in result:
        return f"{result['case']:<22} not run to the end: {result['problems'][0]}"
    return (f"{result['case']:<22} {result['line_gbps']:>6.0f} {result['window_start']:>7} "
            f"{result['window_cycles']:>6} {result['in_0_gbps']:>6.1f} {result['in_1_gbps']:>6.1f} "
            f"{result['out_0_offered_gbps']:>6.1f} {result['out_0_gbps']:>6.1f} "
            f"{result['out_1_offered_gbps']:>6.1f} {result['out_1_gbps']:>6.1f} "
            f"{result['ratio']:>6.3f} {result['ratio_0']:>6.3f} {result['ratio_1']:>6.3f} "
            f"{result['ratio_edge_0']:>6.3f} {result['ratio_edge_1']:>6.3f} "
            f"{result['control_tx_0']:>6.3f} {result['control_rx_0']:>6.3f} {verdict(result)}")


def rst_table(results):
    """The Results table of doc/performance.rst, one row a case."""
    lines = [".. list-table::", "   :header-rows: 1", "   :widths: 22 10 14 14 8 12 20", ""]
    for heading in ("Case", "In A / B", "Out A", "Out B", "Ratio", "Window", "First problem"):
        lines.append(f"   {'*' if heading == 'Case' else ' '} - {heading}")
    for result in results:
        problems = result.get("problems", []) + result.get("shortfalls", [])
        lines.append(f"   * - ``{result['case']}``")
        if "ratio" not in result:
            lines += ["     - none"] * 5 + [f"     - {problems[0]}"]
            continue
        lines += [
            f"     - {result['in_0_gbps']:.0f} / {result['in_1_gbps']:.0f}",
            f"     - {result['out_0_offered_gbps']:.0f} / {result['out_0_gbps']:.0f}",
            f"     - {result['out_1_offered_gbps']:.0f} / {result['out_1_gbps']:.0f}",
            f"     - {result['ratio']:.3f}",
            f"     - {result['window_cycles']:,} from {result['window_start']:,}",
            f"     - {problems[0] if problems else 'none'}",
        ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="*", help="case names, every case when none is given")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--window", type=int, default=0, help="shorten every window to this")
    parser.add_argument("--out", type=pathlib.Path, default=OUT, help="folder of logs and results")
    parser.add_argument("--rst", action="store_true",
                        help="print the results of the last run in --out as the table of "
                             "doc/performance.rst, without running")
    args = parser.parse_args()
    names = args.cases or [case["name"] for case in CASES["throughput"]]
    out = args.out.resolve()
    if args.rst:
        print(rst_table(json.loads((out / "results.json").read_text())), end="")
        return 0
    out.mkdir(parents=True, exist_ok=True)
    full_build.build_once()
    print(f"running {len(names)} cases, {args.jobs} at a time, logs in {out}", flush=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(run_case, name, args.window, out): name for name in names}
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results[result["case"]] = result
            print(f"done {result['case']}: ratio {result.get('ratio', 'none')}", flush=True)
    (out / "results.json").write_text(json.dumps([results[n] for n in names], indent=1) + "\n")

    # Print the table in case order, rates in Gb/s and link loads in words per link and cycle
    print()
    print(f"{'case':<22} {'line':>6} {'start':>7} {'cycles':>6} {'A in':>6} {'B in':>6} "
          f"{'A want':>6} {'A out':>6} {'B want':>6} {'B out':>6} {'ratio':>6} {'to A':>6} "
          f"{'to B':>6} {'A edge':>6} {'B edge':>6} {'ctl tx':>6} {'ctl rx':>6}")
    for name in names:
        print(row(results[name]))
    for name in names:
        result = results[name]
        if "copies_offered" in result:
            sent = ", ".join(f"{label} {result[f'mc_cells_per_cycle_{adapter}']:.3f} cells a "
                             f"cycle on {result[f'mc_links_{adapter}']} links"
                             for label, adapter in (("A", 0), ("B", 1)))
            print(f"{name}: multicast {sent}, {result['copies_delivered']} of "
                  f"{result['copies_offered']} copies delivered")
        if "fail_at" in result:
            print(f"{name}: link {result['failed_link'][1]} of adapter "
                  f"{result['failed_link'][0]} failed at cycle {result['fail_at']}, "
                  f"{result['lost_packets']} packets lost in {result['streams']} streams")
    failed = [n for n in names if verdict(results[n]) != "pass"]
    print(f"\n{len(names) - len(failed)} of {len(names)} cases delivered at least 0.99 of what "
          f"was offered, overall and toward A and B, over at least 20,000 cycles with no loss or "
          f"counted drop")
    for name in failed:
        result = results[name]
        for problem in (result.get("problems", []) + result.get("shortfalls", []))[:2]:
            print(f"{name}: {problem}")
        if verdict(result) == "short":
            print(f"{name}: window of {result['window_cycles']} cycles is shorter than the target's")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
