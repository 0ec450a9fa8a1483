#!/usr/bin/env python3
"""Run the proofs of this folder in parallel and summarize them"""

import argparse
import glob
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))


def run_proof(path, out, timeout):
    """Run one proof; return its summary line and whether it passed."""
    name = os.path.basename(path)[:-4]
    text = open(path, encoding="utf-8").read()
    bounded = re.search(r"^mode bmc\s*$", text, re.MULTILINE)
    depth = re.search(r"^depth (\d+)", text, re.MULTILINE)
    kind = f"bounded, depth {depth.group(1) if depth else 20}" if bounded else "unbounded"
    log = os.path.join(out, f"{name}.log")
    print(f"formal: {name} ({kind}) started, log in {log}", flush=True)

    # Run in a process group of its own, so a time-out also ends the solvers
    start, reason = time.monotonic(), ""
    with open(log, "w", encoding="utf-8") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", os.path.join(out, name), path], cwd=HERE,
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, process_group=0)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code, reason = None, f"no answer within {timeout} s"
    text = open(log, encoding="utf-8", errors="replace").read()

    # Accept only a finished run that proved every assertion it was given
    model = os.path.join(out, name, "model", "design_prep.il")
    asserts = len(re.findall(r"^\s*cell \$assert ", open(model).read(), re.MULTILINE)) \
        if os.path.isfile(model) else 0
    if not reason and (code != 0 or "DONE (PASS, rc=0)" not in text):
        reason = "; ".join(re.findall(r"summary: (failed assertion .*|.*returned \w+)", text)) \
            or f"sby ended with code {code}"
    elif not reason and not asserts:
        reason = "no assertion reached the proof"
    line = (f"{'PASS' if not reason else 'FAIL'}  {name:<18} {kind:<18} {asserts:3} assertions "
            f"{time.monotonic() - start:7.1f} s  {reason}")
    print(line, flush=True)
    return line, not reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the proof runs")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each proof")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("proofs", nargs="*", help="proof names (default every .sby file)")
    args = parser.parse_args()

    files = [os.path.join(HERE, f"{name}.sby") for name in args.proofs] or \
        sorted(glob.glob(os.path.join(HERE, "*.sby")))
    missing = [path for path in files if not os.path.isfile(path)]
    if not files or missing:
        print(f"ERROR: no proof file {' '.join(missing)}")
        return 1
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda path: run_proof(path, out, args.timeout), files))

    # Repeat the results together at the end
    lines = [line for line, _ in results]
    with open(os.path.join(out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    passed = sum(ok for _, ok in results)
    print(f"formal: {passed} of {len(files)} proofs passed")
    print("\n".join(lines))
    return 0 if passed == len(files) else 1


if __name__ == "__main__":
    sys.exit(main())
