#!/usr/bin/env python3
"""Test runner"""

import argparse
import hashlib
import itertools
import json
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

from runner_command import fill_command, wait_with_usage

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"


def parse_list(path, sim_names, default_sims):
    """Read name, file list, top, seed, then marks and plusargs; return tests and errors."""
    tests, errors, lines = [], [], {}
    for number, raw in enumerate(open(path, encoding="utf-8"), start=1):
        words = raw.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 4 or not words[3].isdigit():
            errors.append(f"line {number}: needs name, file list, top module and a numeric seed")
            continue
        if words[0] in lines:
            errors.append(f"line {number}: {words[0]} is also on line {lines[words[0]]}")
            continue
        lines[words[0]] = number
        test = {"name": words[0], "list": os.path.abspath(words[1]), "top": words[2],
                "seed": words[3], "sims": list(default_sims), "known": False, "timeout": None,
                "plusargs": [], "release": []}
        only = None
        for word in words[4:]:
            key, _, value = word.partition("=")
            if word in sim_names:
                test["sims"].append(word)
            elif key == "only" and value in sim_names:
                only = value
            elif key == "release" and value in sim_names:
                test["release"].append(value)
            elif key == "timeout" and value.isdigit():
                test["timeout"] = float(value)
            elif word == "known_issue":
                test["known"] = True
            elif word.startswith("+"):
                test["plusargs"].append(word)
            else:
                errors.append(f"line {number}: unknown word '{word}'")
        test["sims"] = [only] if only else sorted(set(test["sims"]))
        tests.append(test)
    return tests, errors


def run_step(command, log_path, limit, environment):
    """Run a shell command into a log; return its exit code (None past the limit), log, wall
    and CPU seconds."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"$ {command}\n")
        log.flush()
        # Keep the step in the caller's session, in a process group of its own.
        # Where Linux shares CPU time between sessions (autogroup), a session
        # per step gave every step one share whatever its threads, so a wide
        # build starved behind single-threaded runs and nice had no effect.
        process = subprocess.Popen(["bash", "-c", command], cwd=os.path.dirname(log_path),
                                   stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   process_group=0)

    code, cpu = wait_with_usage(process, start, limit)
    text = open(log_path, encoding="utf-8", errors="replace").read()
    return code, text, time.monotonic() - start, cpu


def judge(step, code, text, limit, reject):
    """Return the reason a build or run failed, or an empty string."""
    failed = [line.strip() for line in text.splitlines() if FAIL_LINE in line]
    found = reject.search(text) if reject else None
    if code is None:
        return f"{step} passed the {limit:.0f} s limit"
    if failed and step == "run":
        return failed[0]
    if code != 0:
        return f"exit {code}" if step == "run" else f"build failed (exit {code})"
    if found:
        return f"{step} warning in the design: {found.group(0).strip()}"
    if step == "run" and PASS_LINE not in text:
        return f"no '{PASS_LINE}' line"
    return ""


def fresh_folder(*parts):
    folder = os.path.abspath(os.path.join(*parts))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    return folder


def source_bytes(path, seen):
    """Size of the sources a file list names, through its -F and -f lists."""
    if path in seen or not os.path.isfile(path):
        return 0
    seen.add(path)
    words = iter(open(path, encoding="utf-8").read().split())
    total = 0
    for word in words:
        if word in ("-F", "-f"):
            base = os.path.dirname(path) if word == "-F" else "."
            total += source_bytes(os.path.abspath(os.path.join(base, next(words, ""))), seen)
        elif not word.startswith(("-", "+")):
            source = os.path.join(os.path.dirname(path), word)
            total += os.path.getsize(source) if os.path.isfile(source) else 0
    return total


def main():
    parser = argparse.ArgumentParser(description="Run a test list in each simulator, in "
                                     "parallel. The tests of one simulator, file list and top "
                                     "share one build. In the commands, {list}, {top}, {seed}, "
                                     "{plusargs}, {dir} and {build_dir} are filled in.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--out", required=True, help="folder for builds and logs")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="steps at a time (default the CPUs that this process may use)")
    parser.add_argument("--timeout", type=float, default=1800.0, help="seconds a run")
    parser.add_argument("--build-timeout", type=float, default=0.0,
                        help="seconds a build, if more than its tests' limit")
    parser.add_argument("--tests", default="", help="names of the tests to run")
    parser.add_argument("--sim", action="append", nargs=4, required=True,
                        metavar=("NAME", "BUILD", "RUN", "REJECT"),
                        help="a simulator; an empty BUILD compiles in each run")
    parser.add_argument("--default", action="append", required=True,
                        help="a simulator that runs every test, not only those that name it")
    parser.add_argument("--release", action="store_true",
                        help="run only the runs marked release=NAME, in those simulators")
    args = parser.parse_args()
    sims = {name: (build, run, re.compile(reject, re.M) if reject else None)
            for name, build, run, reject in args.sim}

    # Read the list and pick the tests
    tests, errors = parse_list(args.list, sims, args.default)
    wanted = args.tests.split()
    errors += [f"{name} is not in {args.list}" for name in
               sorted(set(wanted) - {test["name"] for test in tests})]
    tests = [test for test in tests if not wanted or test["name"] in wanted]
    if args.release:
        tests = [dict(test, sims=test["release"]) for test in tests if test["release"]]
    if errors or not tests:
        for error in errors or ["no test to run"]:
            print(f"ERROR: {args.list}: {error}")
        print(f"0 passed, {max(1, len(errors))} failed")
        return 1

    # Group the runs by build, and order them by their last times
    os.makedirs(args.out, exist_ok=True)
    times_path = os.path.join(args.out, "times.json")
    try:
        last = json.load(open(times_path, encoding="utf-8"))
    except (OSError, ValueError):
        last = {}
    times = dict(last)
    groups = {}
    for test in tests:
        for sim in test["sims"]:
            key = (sim, test["list"], test["top"]) if sims[sim][0] else (sim, test["name"])
            groups.setdefault(key, []).append((test, sim))
    runs = sum(len(group) for group in groups.values())
    print(f"running {runs} runs of {len(tests)} tests with "
          f"{sum(1 for key in groups if len(key) == 3)} builds, {args.jobs} at a time", flush=True)

    # Share one make job server among the builds, so the last build gets the idle cores
    fifo = os.path.abspath(os.path.join(args.out, "jobserver.fifo"))
    if os.path.exists(fifo):
        os.remove(fifo)
    os.mkfifo(fifo)
    fifo_handle = os.open(fifo, os.O_RDWR)
    os.write(fifo_handle, b"+" * max(0, args.jobs - 1))
    environment = dict(os.environ, MAKEFLAGS=f"-j{args.jobs} --jobserver-auth=fifo:{fifo}")

    tasks = queue.PriorityQueue()
    order = itertools.count()
    lock = threading.Lock()
    results = {"passed": 0, "failed": [], "known": [], "fixed": []}
    spent = {}
    started = time.monotonic()
    summary = open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8")
    left = [runs]

    def add_time(kind, seconds, cpu):
        with lock:
            count, wall, used = spent.get(kind, (0, 0.0, 0.0))
            spent[kind] = (count + 1, wall + seconds, used + cpu)

    def report(test, sim, reason, seconds, cpu, log):
        status = "FAIL" if reason and not test["known"] else "KNOWN" if reason else "PASS"
        line = f"{status:<5} {test['name']:<32} {sim:<10} {seconds:7.1f} s  {reason}".rstrip()
        with lock:
            left[0] -= 1
            results["passed"] += not reason
            if reason:
                results["failed" if status == "FAIL" else "known"].append(
                    f"{test['name']} [{sim}] {reason} (log {os.path.relpath(log)})")
            elif test["known"]:
                results["fixed"].append(test["name"])
            print(line, flush=True)
            summary.write(f"{line}  (cpu {cpu:.1f} s)\n")

    # Longest first. A build not yet timed counts by its source, at about 20 kB a second,
    # and a run not yet timed as 300 s. The untimed runs of a finished build go before
    # anything else, so that the long top-level runs start as soon as their build is done.
    def expected_run(test, sim, default=300.0):
        return last.get(f"{test['name']} {sim}", default)

    def queue_run(test, sim, build_dir):
        expected = expected_run(test, sim, 1e6 if build_dir else 300.0)
        tasks.put((-expected, next(order), "run", (test, sim, build_dir)))

    def do_run(test, sim, build_dir):
        folder = fresh_folder(args.out, test["name"], sim)
        limit = test["timeout"] or args.timeout
        command = fill_command(sims[sim][1], list=test["list"], top=test["top"],
                               seed=test["seed"], dir=folder, build_dir=build_dir or folder,
                               plusargs=test["plusargs"])
        code, text, seconds, cpu = run_step(command, os.path.join(folder, "run.log"), limit,
                                            environment)
        times[f"{test['name']} {sim}"] = round(seconds, 1)
        times[f"cpu {test['name']} {sim}"] = round(cpu, 1)
        add_time(f"{sim} runs", seconds, cpu)
        report(test, sim, judge("run", code, text, limit, sims[sim][2]), seconds, cpu,
               os.path.join(folder, "run.log"))

    def do_build(key):
        sim, list_path, top = key
        name = f"build {sim} {top} {os.path.relpath(list_path)}"
        folder = fresh_folder(args.out, "builds", sim,
                              f"{top}-{hashlib.sha1(list_path.encode()).hexdigest()[:8]}")
        limit = max([args.build_timeout] + [test["timeout"] or args.timeout
                                             for test, _ in groups[key]])
        command = fill_command(sims[sim][0], list=list_path, top=top, build_dir=folder)
        seconds = cpu = 0.0
        if os.path.isfile(list_path):
            code, text, seconds, cpu = run_step(command, os.path.join(folder, "build.log"), limit,
                                                environment)
            reason = judge("build", code, text, limit, sims[sim][2])
        else:
            reason = f"file list {os.path.relpath(list_path)} not found"
        times[name] = round(seconds, 1)
        times[f"cpu {name}"] = round(cpu, 1)
        add_time(f"{sim} builds", seconds, cpu)
        print(f"{'built' if not reason else 'build failed'}: {name} {seconds:.1f} s, "
              f"cpu {cpu:.1f} s", flush=True)
        for test, sim in groups[key]:
            if reason:
                report(test, sim, reason, seconds, cpu,
                       os.path.join(folder, "build.log"))
            else:
                queue_run(test, sim, folder)

    for key, group in groups.items():
        if len(key) == 3:
            expected = last.get(f"build {key[0]} {key[2]} {os.path.relpath(key[1])}")
            if expected is None:
                expected = source_bytes(key[1], set()) / 20e3
            expected += max(expected_run(test, sim) for test, sim in group)
            tasks.put((-expected, next(order), "build", key))
        else:
            queue_run(*group[0], None)

    def worker():
        while True:
            with lock:
                if left[0] <= 0:
                    return
            try:
                *_, kind, item = tasks.get(timeout=1)
            except queue.Empty:
                continue
            try:
                do_build(item) if kind == "build" else do_run(*item)
            except Exception as error:  # a fault of the runner fails the task too
                for test, sim in groups[item] if kind == "build" else [item[:2]]:
                    report(test, sim, f"runner error: {error}", 0.0, 0.0, "-")

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    summary.close()
    os.close(fifo_handle)
    os.remove(fifo)
    json.dump(times, open(times_path, "w"), indent=1, sort_keys=True)

    # Sum up, with the time that each kind of step took
    for kind, (count, wall, used) in sorted(spent.items()):
        print(f"time: {count} {kind}, {wall:.0f} s in all, cpu {used:.0f} s")
    print(f"time: {time.monotonic() - started:.0f} s from the first step to the last")
    for line in results["failed"]:
        print(f"failed: {line}")
    for line in results["known"]:
        print(f"known issue, still failing: {line}")
    for name in sorted(set(results["fixed"])):
        print(f"known issue now passes: {name}")
    print(f"{results['passed']} passed, {len(results['failed'])} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
