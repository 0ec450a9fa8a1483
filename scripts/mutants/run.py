#!/usr/bin/env python3
"""Run mutants on copies of the repository"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import table  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SIMULATOR = "verilator"
RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+(\S+)\s+([\d.]+) s(?:\s+(.*))?$")
LOG_NOTE = re.compile(r"\(log (\S+)\)\s*$")
CHECK_FAILED = re.compile(r"TEST FAILED|Assertion failed|%Error|%Fatal|\$fatal")
GUARD_SECONDS = 3600


def copy_tree(destination, build_dir):
    """Copy the repository without its history and build folders."""
    build_abs = os.path.abspath(build_dir)

    def ignore(folder, names):
        skipped = {".git", "__pycache__"}
        return [name for name in names
                if name in skipped or os.path.abspath(os.path.join(folder, name)) == build_abs]

    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def test_line(name):
    """The test's own line of the test list, run in Verilator only."""
    with open(os.path.join(ROOT, "dv/tests.list"), encoding="utf-8") as handle:
        for raw in handle:
            words = raw.split("#", 1)[0].split()
            if words and words[0] == name:
                kept = [word for word in words if word != "known_issue"
                        and not word.startswith("only=")]
                return "  ".join(kept + [f"only={SIMULATOR}"])
    return None


def run_test(copy, name, out, jobs):
    """Run one test in a copy through make; return (status, reason, log path)."""
    line = test_line(name)
    if line is None:
        return "error", f"test {name} is not in dv/tests.list", None
    os.makedirs(out, exist_ok=True)
    list_path = os.path.join(out, "mutant.list")
    with open(list_path, "w", encoding="utf-8") as handle:
        handle.write(line + "\n")
    command = ["make", "--no-print-directory", "test", f"TEST_LIST={list_path}",
               f"TESTS={name}", f"BUILD_DIR={out}", f"JOBS={jobs}"]
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(os.path.dirname(out)),
                                                      "ccache"))
    with open(os.path.join(out, "make.log"), "w", encoding="utf-8") as log:
        try:
            process = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE,
                                     stderr=subprocess.STDOUT, text=True, env=environment,
                                     timeout=GUARD_SECONDS, stdin=subprocess.DEVNULL)
        except subprocess.TimeoutExpired:
            return "timeout", f"make passed {GUARD_SECONDS} s", None
        log.write(process.stdout)
    status, reason, log_path = None, "", None
    for text in process.stdout.splitlines():
        match = RESULT_LINE.match(text.strip())
        if match and match.group(2) == name and match.group(3) == SIMULATOR:
            status, reason = match.group(1), match.group(5) or ""
        note = LOG_NOTE.search(text)
        if note and text.startswith("failed:"):
            log_path = note.group(1)
    if status is None:
        return "error", "the test runner printed no result", os.path.join(out, "make.log")
    if status == "PASS":
        return "pass", "", None
    if reason.startswith("build failed") or reason.startswith("build warning"):
        return "no-build", reason, log_path
    if "limit" in reason and ("build passed" in reason or "run passed" in reason):
        return "timeout", reason, log_path
    if "TEST FAILED" in reason:
        return "fail", reason, log_path
    if reason.startswith("exit") and log_path and os.path.isfile(log_path):
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            found = CHECK_FAILED.search(handle.read())
        if found:
            return "fail", f"{reason}, {found.group(0)}", log_path
        return "crash", reason, log_path
    return "crash", reason, log_path


def apply_mutant(copy, row):
    """Put the row's new text in place of its old text in the copy; return a note or None."""
    path = os.path.join(copy, row["file"])
    if not os.path.isfile(path):
        return None, "file is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = row["line"]
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if not places:
            return None, "line is gone"
        number = min(places, key=lambda place: abs(place - row["line"]))
    lines[number - 1] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return number, ""


def main():
    parser = argparse.ArgumentParser(description="Apply mutants of the mutant table to copies "
                                     "of the repository and run each against its test.")
    parser.add_argument("--unit", action="append", default=[], help="rows of this unit")
    parser.add_argument("--id", action="append", type=int, default=[], help="this row")
    parser.add_argument("--ci", action="store_true", help="rows marked as in CI")
    parser.add_argument("--build-dir", default="build", help="build folder (default build)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores to use in all")
    parser.add_argument("--no-record", action="store_true",
                        help="leave the table as it is")
    args = parser.parse_args()

    rows = table.read_rows(ROOT)
    live = [row for row in rows if not table.is_removed(row)]
    chosen = [row for row in live
              if (not args.unit or row["unit"] in args.unit)
              and (not args.id or row["id"] in args.id)
              and (not args.ci or row["ci"] == "yes")]
    if not chosen:
        print("ERROR: no mutant row matches")
        print("0 passed, 1 failed")
        return 1
    waivers = [row for row in live if table.waived(row)]
    if len(waivers) > table.MAX_WAIVED:
        print(f"ERROR: {len(waivers)} rows are waived, at most {table.MAX_WAIVED} may be")
        print("0 passed, 1 failed")
        return 1

    work = os.path.join(os.path.abspath(args.build_dir), "mutants")
    os.makedirs(work, exist_ok=True)
    workers = max(1, min(len(chosen), args.jobs // 2))
    jobs = max(1, args.jobs // workers)
    tests = sorted({row["test"] for row in chosen})
    print(f"mutants: {len(chosen)} rows, {len(tests)} tests, {workers} at a time, "
          f"work in {work}", flush=True)

    # Run each test unmutated first, since a failing test would kill every mutant
    print("mutants: copying the repository for the unmutated runs", flush=True)
    clean = os.path.join(work, "clean", "src")
    copy_tree(clean, args.build_dir)
    baseline = {}
    with ThreadPoolExecutor(max_workers=workers) as pool:
        futures = {pool.submit(run_test, clean, name, os.path.join(work, "clean", name), jobs):
                   name for name in tests}
        for future in as_completed(futures):
            name = futures[future]
            status, reason, log = future.result()
            baseline[name] = status == "pass"
            print(f"unmutated {name}: {'passes' if baseline[name] else 'FAILS ' + reason}"
                  + (f" (log {log})" if log else ""), flush=True)

    lock = threading.Lock()
    outcome = {}

    def one(row):
        name = f"m{row['id']}"
        if not baseline.get(row["test"]):
            return row, "error", f"test {row['test']} fails without the mutant", None
        copy = os.path.join(work, name, "src")
        copy_tree(copy, args.build_dir)
        number, note = apply_mutant(copy, row)
        if number is None:
            return row, "line-gone", note, None
        status, reason, log = run_test(copy, row["test"], os.path.join(work, name, "out"), jobs)
        result = {"pass": "survived", "fail": "killed"}.get(status, status)
        if number != row["line"]:
            reason = f"line moved to {number}; {reason}"
        return row, result, reason, log

    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(one, row) for row in chosen]
        for done, future in enumerate(as_completed(futures), start=1):
            row, result, reason, log = future.result()
            with lock:
                outcome[row["id"]] = (result, reason)
            print(f"[{done}/{len(chosen)} {time.monotonic() - started:6.0f} s] "
                  f"{result:<9} row {row['id']:<3} {row['unit']:<10} {row['file']}:{row['line']}"
                  + (f"  {reason}" if reason else "") + (f" (log {log})" if log else ""),
                  flush=True)

    # Sort the results
    killed, failed, excused, removed = [], [], [], []
    for row in chosen:
        result, reason = outcome[row["id"]]
        if result == "killed":
            killed.append(row)
        elif result in table.REMOVED:
            removed.append(row)
        elif result == "survived" and (table.waived(row) or table.equivalent(row)):
            excused.append(row)
        else:
            failed.append((row, result, reason))

    if not args.no_record:
        for row in rows:
            if row["id"] in outcome:
                row["result"] = outcome[row["id"]][0]
        table.write_rows(ROOT, rows)
        print(f"mutants: results written to {table.TABLE_CSV} and {table.TABLE_RST}")

    for row in removed:
        print(f"left the table: row {row['id']} ({table.REMOVED[outcome[row['id']][0]]}); "
              f"draw a replacement with draw.py --unit {row['unit']} --refill")
    for row in excused:
        print(f"survived, {row['disposition'].split(':', 1)[0]}: row {row['id']}: "
              f"{row['disposition'].split(':', 1)[1].strip()}")
    for row, result, reason in failed:
        print(f"not killed: row {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{result}" + (f" ({reason})" if reason else ""))
    print(f"{len(killed)} passed, {len(failed)} failed, {len(excused) + len(removed)} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
