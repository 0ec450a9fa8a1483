#!/usr/bin/env python3
"""Run the formal proofs of this folder and summarize them"""

import argparse
import glob
import os
import re
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
ENGINE_LINE = re.compile(r"summary: engine_\d+ \((.+)\) returned (\w+)")
CELL_LINE = re.compile(r"^\s*cell \$(assert|assume) ", re.MULTILINE)


def proof_files(names):
    """The .sby file of each named proof, or of every proof."""
    if not names:
        return sorted(glob.glob(os.path.join(HERE, "*.sby")))
    files = []
    for name in names:
        path = os.path.join(HERE, f"{name}.sby")
        if not os.path.isfile(path):
            sys.exit(f"ERROR: no proof {name} ({path} is missing)")
        files.append(path)
    return files


def sections(path):
    """The options and engines of a proof file."""
    text = open(path, encoding="utf-8").read()
    found = {}
    for match in re.finditer(r"^\[(\w+)\]\n(.*?)(?=^\[|\Z)", text, re.MULTILINE | re.DOTALL):
        lines = [line.strip() for line in match.group(2).splitlines()]
        found[match.group(1)] = [line for line in lines if line and not line.startswith("#")]
    return found


def depth_note(options, engines):
    """Say whether the proof is unbounded or up to which depth."""
    settings = dict(line.split(None, 1) for line in options if " " in line)
    mode = settings.get("mode", "")
    if mode == "prove":
        return "unbounded"
    return f"bounded, depth {settings.get('depth', '20')} ({mode}, {', '.join(engines)})"


def count_cells(work):
    """Count the assertions and assumptions that reached the proof."""
    model = os.path.join(work, "model", "design_prep.il")
    if not os.path.isfile(model):
        return None, None
    kinds = CELL_LINE.findall(open(model, encoding="utf-8").read())
    return kinds.count("assert"), kinds.count("assume")


def run_proof(path, out, timeout):
    """Run one proof; return its summary line and whether it passed."""
    name = os.path.splitext(os.path.basename(path))[0]
    work = os.path.join(out, name)
    log_path = os.path.join(out, f"{name}.log")
    found = sections(path)
    engines = found.get("engines", [])
    note = depth_note(found.get("options", []), engines)
    print(f"formal: {name} ({', '.join(engines)}, {note}), log in {log_path}", flush=True)

    # Run the proof from its own folder, so the file paths resolve
    start = time.monotonic()
    reason = ""
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            # Give the run a session of its own, so a time-out also ends the solvers
            process = subprocess.Popen(["sby", "-f", "-d", work, os.path.basename(path)],
                                       cwd=HERE, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
                reason = f"no answer within {timeout} s"
        except FileNotFoundError:
            code = None
            reason = "sby is not on PATH"
    seconds = time.monotonic() - start

    # Accept only a finished run whose every engine proved the properties
    text = open(log_path, encoding="utf-8", errors="replace").read()
    done = DONE_LINE.findall(text)
    engine_results = ENGINE_LINE.findall(text)
    asserts, assumes = count_cells(work)
    status = done[-1][0] if done else "ERROR"
    if not reason:
        if code != 0 or status != "PASS":
            reason = f"sby ended {status} with code {code}"
        elif not engine_results or any(result != "PASS" for _, result in engine_results):
            reason = "no engine reported a proof"
        elif not asserts:
            reason = "no assertion reached the proof"
    passed = not reason
    counts = f"{asserts} assertions, {assumes} assumptions" if asserts is not None else "no model"
    line = (f"{'PASS' if passed else 'FAIL'}  {name:<16} {', '.join(engines):<12} {note:<10} "
            f"{counts:<30} {seconds:7.1f} s")
    if reason:
        line += f"  {reason}"
        for failed in re.findall(r"summary:\s+(failed assertion .*)", text):
            line += f"\n      {failed}"
    print(line, flush=True)
    return line, passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the proof runs")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each proof")
    parser.add_argument("proofs", nargs="*", help="proof names (default every .sby file)")
    args = parser.parse_args()

    files = proof_files(args.proofs)
    if not files:
        sys.exit("ERROR: no proof files found")
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    lines = []
    failures = 0
    for path in files:
        line, passed = run_proof(path, out, args.timeout)
        lines.append(line)
        failures += 0 if passed else 1

    # Repeat the results together at the end
    summary = os.path.join(out, "summary.txt")
    with open(summary, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"formal: {len(files) - failures} of {len(files)} proofs passed, summary in {summary}")
    for line in lines:
        print(line)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
