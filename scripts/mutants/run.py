#!/usr/bin/env python3
"""Run mutants, each on a copy of its file against its own test"""

import argparse
import filecmp
import hashlib
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import table  # noqa: E402

ROOT = table.ROOT
sys.path.insert(0, os.path.join(ROOT, "dv"))
from runner_command import fill_command, wait_with_usage  # noqa: E402

KILL = re.compile(r"TEST FAILED|Assertion failed|%Error|%Fatal|watchdog", re.IGNORECASE)
PROVED = {True: "equivalent", False: "not proved equivalent"}

# CPU seconds of the commands run by each thread
CPU = {}

# Names that a build's model step wrote, kept beside the unmutated build
MODEL_FILES = "model_files.txt"


def test_entry(name):
    """File list, top, seed, plusargs and time limit of a test."""
    for raw in open(os.path.join(ROOT, "dv/tests.list"), encoding="utf-8"):
        words = raw.split("#", 1)[0].split()
        if words and words[0] == name:
            limit = [int(w[8:]) for w in words[4:] if w.startswith("timeout=")] + [1800]
            return words[1], words[2], words[3], [w for w in words[4:] if w[0] == "+"], limit[0]
    raise SystemExit(f"ERROR: test {name} is not in dv/tests.list")


def flatten(path):
    """Lines of a file list with its -F lists expanded and every path made absolute."""
    folder, lines = os.path.dirname(path), []
    for raw in open(path, encoding="utf-8"):
        line = raw.split("//", 1)[0].strip()
        if line.startswith("-F "):
            lines += flatten(os.path.join(folder, line[3:].strip()))
        elif line.startswith("+incdir+"):
            lines.append("+incdir+" + os.path.normpath(os.path.join(folder, line[8:])))
        elif line:
            lines.append(line if line[0] in "+-" else os.path.normpath(os.path.join(folder, line)))
    return lines


def mutated_copy(row, folder):
    """Write the row's file with the old line nearest its number replaced; return the path."""
    lines = open(os.path.join(ROOT, row["file"]), encoding="utf-8").read().split("\n")
    places = [index for index, line in enumerate(lines) if line == row["old"]]
    if not places:
        return None
    lines[min(places, key=lambda index: abs(index + 1 - row["line"]))] = row["new"]
    copy = os.path.join(folder, "src", os.path.basename(row["file"]))
    os.makedirs(os.path.dirname(copy), exist_ok=True)
    open(copy, "w", encoding="utf-8").write("\n".join(lines))
    return copy


def shell(command, folder, log, limit, jobserver="", mode="w"):
    """Run a command; return its exit code (None after the limit) and output."""
    environment = dict(os.environ, CCACHE_SLOPPINESS="pch_defines,time_macros",
                       MAKEFLAGS=jobserver)
    start = time.monotonic()
    with open(log, mode, encoding="utf-8") as handle:
        # A process group in the caller's session, so that nice reaches it
        process = subprocess.Popen(["bash", "-c", command], cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   env=environment, process_group=0)
    code, cpu = wait_with_usage(process, start, limit)
    CPU[threading.get_ident()] = CPU.get(threading.get_ident(), 0.0) + cpu
    return code, open(log, encoding="utf-8", errors="replace").read()


def thread_cpu():
    usage = resource.getrusage(resource.RUSAGE_THREAD)
    return usage.ru_utime + usage.ru_stime


def merge_model(model, reference, target):
    """Copy the unmutated build to target, then the model files whose contents differ; return
    their count and the model's file count.

    Unchanged files keep the unmutated build's times, so make rebuilds only the objects of
    the files copied over them.
    """
    began = thread_cpu()
    shutil.copytree(os.path.join(reference, "obj"), target, symlinks=True)
    names = sorted(os.listdir(os.path.join(model, "obj")))
    stem = lambda name: os.path.splitext(name)[0]  # noqa: E731
    gone = set(open(os.path.join(reference, MODEL_FILES), encoding="utf-8").read().split())
    for name in gone - set(names):
        for path in (name, stem(name) + ".o", stem(name) + ".d"):
            if os.path.isfile(os.path.join(target, path)):
                os.remove(os.path.join(target, path))
    changed = 0
    for name in names:
        path = os.path.join(target, name)
        if not os.path.isfile(path) or not filecmp.cmp(os.path.join(model, "obj", name), path,
                                                       shallow=False):
            shutil.copyfile(os.path.join(model, "obj", name), path)
            changed += 1
    shutil.rmtree(model)
    CPU[threading.get_ident()] = CPU.get(threading.get_ident(), 0.0) + thread_cpu() - began
    return changed, len(names)


def build(args, flist, top, folder, limit, replaced=None, reference=None):
    """Build a file list with one file replaced, on a copy of the reference build where one is
    given; return a failure (result, note) or None, and a note on the files changed."""
    os.makedirs(folder, exist_ok=True)
    lines = [replaced[1] if replaced and line == replaced[0] else line
             for line in flatten(os.path.join(ROOT, flist))]
    open(os.path.join(folder, "files.f"), "w", encoding="utf-8").write("\n".join(lines) + "\n")
    start, log, note = time.monotonic(), os.path.join(folder, "build.log"), ""
    model = os.path.join(folder, "model") if reference else folder
    os.makedirs(model, exist_ok=True)
    command = fill_command(args.model_cmd, list=os.path.join(folder, "files.f"), top=top,
                           build_dir=model)
    code, _ = shell(command, folder, log, limit, args.jobserver)
    if code is None:
        return ("timeout", f"build passed {limit} s"), note
    if code:
        return ("no-build", f"log {log}"), note

    # Keep the unmutated build's objects for its rows, or set the row's changes over them
    obj = os.path.join(folder, "obj")
    if reference:
        changed, total = merge_model(model, reference, obj)
        note = f", {changed} of {total} model files changed"
    else:
        open(os.path.join(folder, MODEL_FILES), "w", encoding="utf-8").write(
            "\n".join(sorted(os.listdir(obj))) + "\n")
    command = fill_command(args.compile_cmd, top=top, build_dir=folder)
    code, _ = shell(command, folder, log, limit - (time.monotonic() - start), args.jobserver,
                    mode="a")
    if code is None:
        return ("timeout", f"build passed {limit} s"), note
    if code:
        return ("no-build", f"log {log}"), note
    if reference:
        remove_objects(obj, top)
    return None, note


def remove_objects(obj, top):
    """Delete all of a build but its executable."""
    began = thread_cpu()
    for entry in os.scandir(obj):
        if entry.name != f"V{top}":
            shutil.rmtree(entry.path) if entry.is_dir() else os.remove(entry.path)
    CPU[threading.get_ident()] = CPU.get(threading.get_ident(), 0.0) + thread_cpu() - began


def run(args, test, folder, build_dir):
    """Run a test on a build; return (result, note)."""
    _, top, seed, plusargs, limit = test_entry(test)
    os.makedirs(folder, exist_ok=True)
    command = fill_command(args.run_cmd, top=top, seed=seed, plusargs=plusargs,
                           build_dir=build_dir, dir=folder)
    code, text = shell(command, folder, os.path.join(folder, "run.log"), limit, args.jobserver)
    if code is None:
        return "timeout", f"run passed {limit} s"
    found = KILL.search(text)
    if found or (code == 0 and "TEST PASSED" in text):
        return ("killed", found[0]) if found else ("survived", "")
    return "crash", f"exit {code} with no failed check, log {folder}/run.log"


def build_and_run(args, test, folder, replaced, reference):
    """Build the test with one file replaced and run it; return (result, note) and a note on
    the build."""
    flist, top, _, _, limit = test_entry(test)
    failure, note = build(args, flist, top, folder, limit, replaced, reference)
    return failure or run(args, test, folder, folder), note


def prove_equivalent(row, out, jobs):
    """Compare the mutated file with the original by the file's eqy job, or by its sby miter
    where the file has one; return whether the proof passed and its CPU seconds."""
    folder = os.path.join(out, f"m{row['id']}")
    shutil.rmtree(folder, ignore_errors=True)
    name = os.path.basename(row["file"])[:-3]
    copy = mutated_copy(row, folder)
    CPU[threading.get_ident()] = 0.0
    miter = os.path.join(ROOT, "formal/eqy", name + ".sby")
    if os.path.isfile(miter):
        # The miter holds both modules, so the mutated one takes another name
        text = open(copy, encoding="utf-8").read()
        renamed = re.sub(rf"^module {name}\b", f"module {name}_mutant", text, flags=re.MULTILINE)
        if renamed == text:
            return False, 0.0
        open(copy, "w", encoding="utf-8").write(renamed)
        filled = os.path.join(folder, "miter.sby")
        open(filled, "w", encoding="utf-8").write(
            open(miter, encoding="utf-8").read().format(root=ROOT, mutant=copy))
        print(f"row {row['id']}: sby miter started, log in {folder}/sby.log", flush=True)
        code, text = shell(f"sby -f -d {folder}/sby {filled}", folder, f"{folder}/sby.log", 7200)
        return code == 0 and "DONE (PASS, rc=0)" in text, CPU[threading.get_ident()]
    job = open(os.path.join(ROOT, "formal/eqy", name + ".eqy"), encoding="utf-8")
    filled = os.path.join(folder, "equivalence.eqy")
    open(filled, "w", encoding="utf-8").write(job.read().format(root=ROOT, mutant=copy))
    print(f"row {row['id']}: eqy started, log in {folder}/eqy.log", flush=True)
    code, text = shell(f"eqy -f -j {jobs} -d {folder}/eqy {filled}", folder, f"{folder}/eqy.log",
                       7200)
    return code == 0 and "Successfully proved designs equivalent" in text, \
        CPU[threading.get_ident()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", type=int, action="append", default=[])
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--ci", action="store_true", help="the rows marked for CI")
    parser.add_argument("--eqy", action="store_true", help="prove the rows said to be equivalent")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--model-cmd", required=True,
                        help="writes the C++ model of {list} and {top} to {build_dir}/obj")
    parser.add_argument("--compile-cmd", required=True,
                        help="compiles the model of {top} in {build_dir}/obj")
    parser.add_argument("--run-cmd", required=True)
    args = parser.parse_args()

    rows = table.read()
    chosen = [row for row in rows if (row["result"] not in table.REMOVED or row["id"] in args.id)
              and (not args.id or row["id"] in args.id)
              and (not args.unit or row["unit"] in args.unit)
              and (not args.ci or row["ci"] == "yes")]
    # Count the waivers of rows still in the table, as the table page does
    waived = sum(row["disposition"].startswith("waived") for row in rows
                 if row["result"] not in table.REMOVED)
    if not chosen or waived > table.MAX_WAIVED:
        print(f"ERROR: {len(chosen)} rows chosen, {waived} waived")
        return 1
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # Prove the rows said to be equivalent, and record the outcome
    if args.eqy:
        claimed = [row for row in chosen if row["disposition"].split(":")[0] in PROVED.values()]
        proved, cpu = {}, {}
        for row in claimed:
            proved[row["id"]], cpu[row["id"]] = prove_equivalent(row, out, args.jobs)
            print(f"row {row['id']}: {PROVED[proved[row['id']]]}, cpu {cpu[row['id']]:.0f} s",
                  flush=True)
        table.update({row["id"]: {"disposition": PROVED[proved[row["id"]]] + ":"
                                  + row["disposition"].split(":", 1)[1]} for row in claimed})
        return 0 if proved and all(proved.values()) else 1

    # Share the cores between the C++ compiles through one make job server
    fifo = os.path.join(out, "jobserver")
    if os.path.exists(fifo):
        os.remove(fifo)
    os.mkfifo(fifo)
    tokens = os.open(fifo, os.O_RDWR)
    os.write(tokens, b"+" * max(0, args.jobs - 1))
    args.jobserver = f"-j{args.jobs} --jobserver-auth=fifo:{fifo}"

    # Build each file list and top once unmutated and run its tests on it, then run their
    # rows, the longest tests first
    times_path = os.path.join(out, "times.json")
    times = json.load(open(times_path)) if os.path.isfile(times_path) else {}
    tests = sorted({row["test"] for row in chosen})
    builds = {}
    for test in tests:
        builds.setdefault(test_entry(test)[:2], []).append(test)
    for test in set(tests) - set(times):
        # Guess a second for every 10 kB of source until a run has timed it
        sources = flatten(os.path.join(ROOT, test_entry(test)[0]))
        times[test] = sum(os.path.getsize(f) for f in sources if os.path.isfile(f)) / 1e4
    print(f"mutants: {len(chosen)} rows on {len(tests)} tests of {len(builds)} builds, "
          f"{args.jobs} at a time", flush=True)
    started, results, running = time.monotonic(), {}, {}
    pending = [("ref", key) for key in builds]
    spent = {"ref": [0, 0.0], "row": [0, 0.0]}

    def reference(key):
        return f"{out}/ref/{key[1]}-{hashlib.sha1(key[0].encode()).hexdigest()[:8]}"

    def task(kind, item):
        begin, note = time.monotonic(), ""
        CPU[threading.get_ident()] = 0.0
        if kind == "ref":
            folder = reference(item)
            shutil.rmtree(folder, ignore_errors=True)
            limit = max(test_entry(test)[4] for test in builds[item])
            failure, _ = build(args, *item, folder, limit)
            outcome = {test: failure or run(args, test, f"{out}/ref/{test}", folder)
                       for test in builds[item]}
        else:
            folder = f"{out}/m{item['id']}"
            shutil.rmtree(folder, ignore_errors=True)
            copy = mutated_copy(item, folder)
            original = os.path.normpath(os.path.join(ROOT, item["file"]))
            outcome, note = build_and_run(args, item["test"], folder, (original, copy),
                                          reference(test_entry(item["test"])[:2])) if copy \
                else (("line-gone", "old text not in the file"), "")
        return outcome, time.monotonic() - begin, CPU[threading.get_ident()], note

    # Keep an unmutated build's objects only while rows still need them
    left = {}

    def row_done(key):
        left[key] -= 1
        if not left[key] and os.path.isdir(f"{reference(key)}/obj"):
            remove_objects(f"{reference(key)}/obj", key[1])

    def length(entry):
        kind, item = entry
        return max(times[test] for test in builds[item]) if kind == "ref" else times[item["test"]]

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while pending or running:
            pending.sort(key=lambda entry: (-length(entry), entry[0] != "ref"))
            while pending and len(running) < args.jobs:
                kind, item = pending.pop(0)
                running[pool.submit(task, kind, item)] = (kind, item)
            for future in wait(running, return_when=FIRST_COMPLETED)[0]:
                kind, item = running.pop(future)
                outcome, seconds, cpu, note = future.result()
                spent[kind][0] += 1
                spent[kind][1] += cpu
                clock = f"[{time.monotonic() - started:5.0f} s]"
                if kind == "row":
                    results[item["id"]] = outcome
                    print(f"{clock} row {item['id']} {item['file']} {' '.join(outcome)}".rstrip()
                          + f" ({seconds:.0f} s, cpu {cpu:.0f} s{note})", flush=True)
                    row_done(test_entry(item["test"])[:2])
                    continue
                print(f"{clock} unmutated build of {item[1]} from {item[0]}: {seconds:.0f} s, "
                      f"cpu {cpu:.0f} s", flush=True)
                for test, (result, note) in outcome.items():
                    times[test] = seconds
                    print(f"{clock} unmutated {test}: "
                          + ("passes" if result == "survived" else f"FAILS, {result} {note}"),
                          flush=True)
                    for row in (row for row in chosen if row["test"] == test):
                        if result == "survived":
                            pending.append(("row", row))
                        else:
                            results[row["id"]] = ("error", f"test {test} fails unmutated")
                left[item] = sum(entry[0] == "row" and test_entry(entry[1]["test"])[:2] == item
                                 for entry in pending) + 1
                row_done(item)
    json.dump(times, open(times_path, "w"))

    # Record, then fail on any row that is neither killed, gone nor dispositioned
    table.update({key: {"result": value[0]} for key, value in results.items()})
    failed = [row for row in chosen if results[row["id"]][0] not in ("killed", *table.REMOVED)
              and not (results[row["id"]][0] == "survived"
                       and row["disposition"].startswith(("waived", "equivalent")))]
    for row in failed:
        print(f"not killed: row {row['id']} {' '.join(results[row['id']])}")
    for kind, (count, cpu) in spent.items():
        steps = "unmutated builds with their runs" if kind == "ref" else "rows"
        print(f"mutants: cpu {cpu:.0f} s in {count} {steps}")
    print(f"mutants: {len(chosen) - len(failed)} of {len(chosen)} rows killed, gone, waived or "
          f"equivalent in {time.monotonic() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
