#!/usr/bin/env python3
"""Test runner"""

import argparse
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import deque
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
KNOWN_MARK = "known_issue"
ONLY_PREFIX = "only="
TIMEOUT_PREFIX = "timeout="


class Entry:
    def __init__(self, line_number, name):
        self.line_number = line_number
        self.name = name
        self.flist = None
        self.top = None
        self.seed = None
        self.plusargs = []
        self.only = None
        self.known = False
        self.timeout = None
        self.error = None


class Simulator:
    def __init__(self, name, build, run, reject, first_run_builds):
        self.name = name
        self.build = build
        self.run = run
        self.reject = re.compile(reject, re.MULTILINE) if reject else None
        self.first_run_builds = first_run_builds

    def shares_builds(self):
        return bool(self.build) or self.first_run_builds


class Result:
    def __init__(self, ok, reason, seconds, log):
        self.ok = ok
        self.reason = reason
        self.seconds = seconds
        self.log = log


def parse_list(path, sim_names):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            words = raw.split("#", 1)[0].split()
            if not words:
                continue
            entry = Entry(number, words[0])
            entries.append(entry)
            if len(words) < 4:
                entry.error = "needs name, list, top module and seed"
                continue
            entry.flist, entry.top = words[1], words[2]
            if not re.fullmatch(r"\d+", words[3]):
                entry.error = f"seed '{words[3]}' is not a number"
                continue
            entry.seed = int(words[3])
            for word in words[4:]:
                if word.startswith(TIMEOUT_PREFIX):
                    text = word[len(TIMEOUT_PREFIX):]
                    if re.fullmatch(r"\d+", text):
                        entry.timeout = float(text)
                    else:
                        entry.error = f"bad time limit in '{word}'"
                elif word.startswith(ONLY_PREFIX):
                    entry.only = word[len(ONLY_PREFIX):]
                    if entry.only not in sim_names:
                        entry.error = f"unknown simulator in '{word}'"
                elif word == KNOWN_MARK:
                    entry.known = True
                else:
                    entry.plusargs.append(word)
    return entries


def list_bytes(path, seen=None):
    """Size of the sources a file list names, through its -F and -f lists."""
    seen = set() if seen is None else seen
    path = os.path.abspath(path)
    if path in seen or not os.path.isfile(path):
        return 0
    seen.add(path)
    total = 0
    with open(path, encoding="utf-8", errors="replace") as handle:
        words = handle.read().split()
    for index, word in enumerate(words):
        if word in ("-F", "-f") and index + 1 < len(words):
            base = os.path.dirname(path) if word == "-F" else os.getcwd()
            total += list_bytes(os.path.join(base, words[index + 1]), seen)
        elif not word.startswith(("-", "+")):
            source = os.path.abspath(os.path.join(os.path.dirname(path), word))
            if source not in seen and os.path.isfile(source):
                seen.add(source)
                total += os.path.getsize(source)
    return total


def fill(template, values):
    return re.sub(r"\{(\w+)\}", lambda m: values.get(m.group(1), m.group(0)), template)


def open_jobserver(out_dir, tokens):
    """Make a job server that every make below the runner shares."""
    path = os.path.abspath(os.path.join(out_dir, "jobserver.fifo"))
    if os.path.exists(path):
        os.remove(path)
    os.mkfifo(path)
    handle = os.open(path, os.O_RDWR)
    os.write(handle, b"+" * tokens)
    return path, handle


def run_step(command, folder, log_path, limit, environment):
    """Run one shell command; return (exit code or None on time-out, output)."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=folder, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   env=environment, start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.wait()
            code = None
    with open(log_path, encoding="utf-8", errors="replace") as log:
        return code, log.read()


def fresh_folder(folder):
    # Start empty, since a killed build can leave broken files
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    return os.path.abspath(folder)


def build(sim, list_path, list_name, top, folder, values, limit, environment):
    start = time.monotonic()
    if not os.path.isfile(list_path):
        return Result(False, f"file list {list_name} not found", 0.0, None)
    log = os.path.join(folder, "build.log")
    code, text = run_step(fill(sim.build, values), folder, log, limit, environment)
    seconds = time.monotonic() - start
    if code is None:
        return Result(False, f"build passed the {limit:.0f} s limit", seconds, log)
    if code != 0:
        return Result(False, f"build failed (exit {code})", seconds, log)
    found = sim.reject.search(text) if sim.reject else None
    if found:
        return Result(False, f"build warning in the design: {found.group(0).strip()}", seconds,
                      log)
    return Result(True, "", seconds, log)


def run(sim, entry, list_path, folder, values, limit, environment):
    start = time.monotonic()
    if not os.path.isfile(list_path):
        return Result(False, f"file list {entry.flist} not found", 0.0, None)
    log = os.path.join(folder, "run.log")
    code, text = run_step(fill(sim.run, values), folder, log, limit, environment)
    seconds = time.monotonic() - start
    failed = [line for line in text.splitlines() if FAIL_LINE in line]
    if code is None:
        return Result(False, f"run passed the {limit:.0f} s limit", seconds, log)
    if failed:
        return Result(False, failed[0].strip(), seconds, log)
    if code != 0:
        return Result(False, f"exit {code}", seconds, log)
    if PASS_LINE not in text:
        return Result(False, f"no '{PASS_LINE}' line", seconds, log)
    return Result(True, "", seconds, log)


def main():
    parser = argparse.ArgumentParser(
        description="Run the tests of a test list in each simulator, in parallel. Tests with the "
        "same file list and top module share one build. Commands are templates in which "
        "{list}, {top}, {seed}, {plusargs}, {dir} (the run's folder), {build_dir} and {jobs} "
        "are filled in. A simulator that compiles as it runs can still share one build folder "
        "per file list and top: its shortest run goes first and fills the folder, and the "
        "others start when it ends.")
    parser.add_argument("--list", required=True, help="test list")
    parser.add_argument("--out", required=True, help="folder for build folders and logs")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=600.0,
                        help="wall-clock limit of one build or run, in seconds")
    parser.add_argument("--tests", default="", help="names of the tests to run, blank-separated")
    parser.add_argument("--sim", action="append", default=[], help="simulator name")
    parser.add_argument("--build", action="append", default=[],
                        help="build command of the simulator before it, or empty")
    parser.add_argument("--run", action="append", default=[], help="run command")
    parser.add_argument("--reject", action="append", default=[],
                        help="regular expression; a build log line that matches fails the build")
    parser.add_argument("--first-run-builds", action="append", default=[], choices=["yes", "no"],
                        help="yes or no for the simulator before it; with yes, a simulator "
                        "without a build command shares {build_dir} among the runs of one file "
                        "list and top, and the shortest of them fills it first")
    args = parser.parse_args()

    if not (len(args.sim) == len(args.build) == len(args.run) == len(args.reject)) or not args.sim:
        parser.error("give --sim, --build, --run and --reject once for each simulator")
    if args.first_run_builds and len(args.first_run_builds) != len(args.sim):
        parser.error("give --first-run-builds once for each simulator or not at all")
    first_run = [word == "yes" for word in args.first_run_builds] or [False] * len(args.sim)
    for name, command, flag in zip(args.sim, args.build, first_run):
        if flag and command:
            parser.error(f"simulator {name} has a build command, so its first run cannot build")
    sims = [Simulator(*fields)
            for fields in zip(args.sim, args.build, args.run, args.reject, first_run)]
    root = os.getcwd()

    def sim_of(key):
        return next(sim for sim in sims if sim.name == key[0])

    if not os.path.isfile(args.list):
        print(f"ERROR: test list {args.list} not found")
        print("0 passed, 1 failed")
        return 1
    entries = parse_list(args.list, [sim.name for sim in sims])

    # Pick the tests that were asked for
    wanted = args.tests.split()
    if wanted:
        missing = sorted(set(wanted) - {entry.name for entry in entries})
        if missing:
            print(f"ERROR: not in {args.list}: {' '.join(missing)}")
            print(f"0 passed, {len(missing)} failed")
            return 1
        entries = [entry for entry in entries if entry.name in wanted]
    if not entries:
        print(f"ERROR: no test to run in {args.list}")
        print("0 passed, 1 failed")
        return 1

    first_line = {}
    for entry in entries:
        if entry.name in first_line and not entry.error:
            entry.error = f"name also used on line {first_line[entry.name]}"
        first_line.setdefault(entry.name, entry.line_number)

    os.makedirs(args.out, exist_ok=True)
    times_path = os.path.join(args.out, "times.json")
    try:
        with open(times_path, encoding="utf-8") as handle:
            last_times = json.load(handle)
    except (OSError, ValueError):
        last_times = {}
    new_times = dict(last_times)

    # Group the runs by the build they need
    runs_of_build = {}
    plain_runs = []
    for entry in entries:
        if entry.error:
            continue
        for sim in sims:
            if entry.only not in (None, sim.name):
                continue
            if sim.shares_builds():
                list_path = os.path.abspath(os.path.join(root, entry.flist))
                runs_of_build.setdefault((sim.name, list_path, entry.top), []).append((entry, sim))
            else:
                plain_runs.append((entry, sim))
    run_count = len(plain_runs) + sum(len(runs) for runs in runs_of_build.values())
    build_count = sum(1 for key in runs_of_build if sim_of(key).build)

    lock = threading.Lock()
    outstanding = [build_count + run_count]
    workers = max(1, min(args.jobs, outstanding[0]))

    # Share the cores among the tasks still to finish
    def share():
        with lock:
            return max(1, args.jobs // max(1, min(workers, outstanding[0])))

    # Let the builds' make share spare cores, so the last large build gets them
    jobserver, jobserver_handle = open_jobserver(args.out, max(0, args.jobs - 1))
    environment = dict(os.environ)
    environment["MAKEFLAGS"] = f"-j{args.jobs} --jobserver-auth=fifo:{jobserver}"

    print(f"running {run_count} runs of {len(entries)} tests with {len(runs_of_build)} builds, "
          f"{len(runs_of_build) - build_count} of them by their first run, {workers} at a time",
          flush=True)
    summary = open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8")
    passed, failed, known_failed, known_passed = 0, [], [], []

    def report(entry, sim_name, result):
        nonlocal passed
        if result.ok:
            passed += 1
            status = "PASS"
            if entry.known:
                known_passed.append(entry.name)
        elif entry.known:
            status = "KNOWN"
            known_failed.append((entry.name, sim_name, result))
        else:
            status = "FAIL"
            failed.append((entry.name, sim_name, result))
        detail = f"  {result.reason}" if result.reason else ""
        line = f"{status:<5} {entry.name:<32} {sim_name:<10} {result.seconds:7.1f} s{detail}"
        print(line, flush=True)
        summary.write(line + "\n")

    for entry in entries:
        if entry.error:
            report(entry, "-", Result(False, f"line {entry.line_number}: {entry.error}", 0.0,
                                      None))

    def values_for(entry, run_folder, build_folder):
        return {
            "list": os.path.abspath(os.path.join(root, entry.flist)),
            "top": entry.top,
            "seed": str(entry.seed),
            "plusargs": " ".join(shlex.quote(word) for word in entry.plusargs),
            "dir": run_folder,
            "build_dir": build_folder,
            "jobs": str(share()),
        }

    def start_run(pool, entry, sim, build_folder):
        folder = fresh_folder(os.path.join(args.out, entry.name, sim.name))
        values = values_for(entry, folder, build_folder or folder)
        future = pool.submit(run, sim, entry, values["list"], folder, values,
                             entry.timeout or args.timeout, environment)
        return future, ("run", entry, sim)

    def build_folder_of(key):
        sim_name, list_path, top = key
        digest = hashlib.sha1(list_path.encode()).hexdigest()[:8]
        return fresh_folder(os.path.join(args.out, "builds", sim_name, f"{top}-{digest}"))

    def start_build(pool, key):
        sim_name, list_path, top = key
        sim = sim_of(key)
        runs = runs_of_build[key]
        folder = build_folder_of(key)
        values = values_for(runs[0][0], folder, folder)
        limit = max(entry.timeout or args.timeout for entry, _ in runs)
        future = pool.submit(build, sim, list_path, runs[0][0].flist, top, folder, values, limit,
                             environment)
        return future, ("build", key, folder)

    # Order by the last run's times, a time not yet known counting as long
    def known_time(name):
        return last_times.get(name, 1e9)

    def run_name(entry, sim):
        return f"{entry.name} {sim.name}"

    def build_name(key):
        return f"build {key[0]} {key[2]} {os.path.relpath(key[1], root)}"

    def longest_first(runs):
        return sorted(runs, key=lambda pair: -known_time(run_name(*pair)))

    # A build and its longest run end no sooner than this. Without times, as in
    # a fresh build folder, the build with the most source goes first.
    def chain_time(key):
        build_part = known_time(build_name(key)) if sim_of(key).build else 0.0
        return build_part + max(known_time(run_name(*pair)) for pair in runs_of_build[key])

    source_bytes = {key: list_bytes(key[1]) for key in runs_of_build}

    # Let the shortest run of a group fill the build folder for the others
    def start_first_run(pool, key):
        runs = runs_of_build[key]
        first = min(range(len(runs)), key=lambda index: known_time(run_name(*runs[index])))
        entry, sim = runs.pop(first)
        folder = build_folder_of(key)
        future, _ = start_run(pool, entry, sim, folder)
        return future, ("first run", key, folder, entry, sim)

    # Tasks wait here until a worker is free. The runs that a build or first run
    # frees go to the front, so a long build's runs do not wait behind every
    # build queued after it.
    waiting = deque()

    def queue_group_runs(pool, key, folder):
        runs = longest_first(runs_of_build[key])
        waiting.extendleft(reversed([
            lambda entry=entry, sim=sim: start_run(pool, entry, sim, folder)
            for entry, sim in runs]))

    # Start the builds and plain runs, the longest first
    with ThreadPoolExecutor(max_workers=workers) as pool:
        pending = {}
        for key in sorted(runs_of_build, key=lambda key: (-chain_time(key), -source_bytes[key])):
            if sim_of(key).build:
                waiting.append(lambda key=key: start_build(pool, key))
            else:
                waiting.append(lambda key=key: start_first_run(pool, key))
        for entry, sim in longest_first(plain_runs):
            waiting.append(lambda entry=entry, sim=sim: start_run(pool, entry, sim, None))

        while waiting or pending:
            while waiting and len(pending) < workers:
                future, task = waiting.popleft()()
                pending[future] = task
            done, _ = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                task = pending.pop(future)
                try:
                    result = future.result()
                except Exception as error:  # a runner fault fails the task too
                    result = Result(False, f"runner error: {error}", 0.0, None)
                with lock:
                    outstanding[0] -= 1
                if task[0] == "build":
                    key, folder = task[1], task[2]
                    new_times[build_name(key)] = round(result.seconds, 1)
                    state = "built" if result.ok else "build failed"
                    print(f"{state}: {key[2]} from {os.path.relpath(key[1], root)} [{key[0]}] "
                          f"{result.seconds:.1f} s", flush=True)
                    if result.ok:
                        queue_group_runs(pool, key, folder)
                    else:
                        for entry, sim in runs_of_build[key]:
                            with lock:
                                outstanding[0] -= 1
                            report(entry, sim.name, result)
                elif task[0] == "first run":
                    # The others compile for themselves if this run left nothing to share
                    key, folder, entry, sim = task[1], task[2], task[3], task[4]
                    new_times[run_name(entry, sim)] = round(result.seconds, 1)
                    report(entry, sim.name, result)
                    print(f"first run done: {key[2]} from {os.path.relpath(key[1], root)} "
                          f"[{key[0]}], {len(runs_of_build[key])} runs follow", flush=True)
                    queue_group_runs(pool, key, folder)
                else:
                    entry, sim = task[1], task[2]
                    new_times[run_name(entry, sim)] = round(result.seconds, 1)
                    report(entry, sim.name, result)

    summary.close()
    os.close(jobserver_handle)
    os.remove(jobserver)
    with open(times_path, "w", encoding="utf-8") as handle:
        json.dump(new_times, handle, indent=1, sort_keys=True)

    for name, sim_name, result in failed:
        print(f"failed: {name} [{sim_name}] {result.reason}"
              + (f" (log {result.log})" if result.log else ""))
    for name, sim_name, result in known_failed:
        print(f"known issue, still failing: {name} [{sim_name}] {result.reason}"
              + (f" (log {result.log})" if result.log else ""))
    for name in sorted(set(known_passed)):
        print(f"known issue now passes: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
