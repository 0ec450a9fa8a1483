#!/usr/bin/env python3
# Decoder core accuracy and soft-gain runs

import argparse
import math
import queue
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "models"))
import ldpc_fixed as model  # noqa: E402
import ldpc_numpy as yardstick  # noqa: E402
import coupled_channel as coupled  # noqa: E402
from runner_command import fill_command  # noqa: E402

TOP = "tb_acc_core"
FILE_LIST = ROOT / "dv" / "acc" / "acc_core.f"
GENERATOR = ROOT / "dv" / "models" / "ldpc_numpy.py"
COUPLED_GENERATOR = ROOT / "dv" / "models" / "coupled_channel.py"

# Customer targets
ACCURACY_SHARE = 0.98
GAIN_SHARE = 0.95
GAIN_RATIO = 1.4
NEIGHBOR_RATIO = 1.2

# Measurement settings
CODEWORDS = 500
QUICK_CODEWORDS = 50
SEED = 1
CAP = 32
PROGRESS_EVERY = 50

# Floor run: a seed that neither the targets, the study nor the cross-check use
FLOOR_SEED = 5
FLOOR_CODEWORDS = 1000
FLOOR_RATES = [0.0120, 0.0100]

# Offsets and tables of the accuracy study's choice, beta and beta_c being the OFFSETS reset value
UNIT = model.STUDY_CHOICE[model.OFFSET_MIN_SUM].unit
BETA = model.STUDY_CHOICE[model.OFFSET_MIN_SUM].offset
BETA_C = model.STUDY_CHOICE["corrected"].offset
OFFSET_MIN_SUM = 0
CORRECTED = 1
MODE_NAMES = {OFFSET_MIN_SUM: "offset min-sum", CORRECTED: "corrected mode"}
SOFT_INPUTS = ["3-level", "4-level"]
INPUTS = ["hard"] + SOFT_INPUTS
NEIGHBOR_TABLES = ["plain", "neighbor"]


def input_table(kind):
    """Reset table of an input at the chosen unit, from the exact bin LLRs at the reference rate."""
    if kind == "hard":
        return model.hard_table(yardstick.REFERENCE_BER, UNIT).tolist()
    return model.soft_table(yardstick.REFERENCE_BER, UNIT, int(kind[0])).tolist()


def input_levels(kind):
    """Sense count of the words an input is mapped from; hard input maps 3-level words by their hard bit."""
    return 4 if kind == "4-level" else 3

WORD_LINE = re.compile(r"^word (\d+): converged (\d) iterations (\d+) synd_weight (\d+) "
                       r"wrong_columns (\d+) corrected (\d)")


class RunError(Exception):
    pass


def listed_files(file_list):
    """Every source named by a file list, following -F lists."""
    files = [file_list]
    for raw in file_list.read_text().splitlines():
        word = raw.split("//", 1)[0].strip()
        if not word or word.startswith("+"):
            continue
        if word.startswith("-F "):
            files += listed_files((file_list.parent / word[3:].strip()).resolve())
        else:
            files.append((file_list.parent / word).resolve())
    return files


def build(args):
    obj = args.build_dir / "obj"
    binary = obj / f"V{TOP}"
    try:
        command = fill_command(args.build_cmd, list=FILE_LIST, top=TOP, build_dir=args.build_dir)
    except ValueError as error:
        raise RunError(str(error)) from error
    args.build_dir.mkdir(parents=True, exist_ok=True)
    log = args.build_dir / "build.log"
    stamp = args.build_dir / "build_command.txt"

    # Reuse a binary newer than every source and built by the same command
    sources = listed_files(FILE_LIST)
    if (binary.exists() and stamp.exists() and stamp.read_text() == command
            and all(path.stat().st_mtime < binary.stat().st_mtime for path in sources)):
        print(f"{args.name}: {binary} is up to date", flush=True)
        return binary
    stamp.unlink(missing_ok=True)
    print(f"{args.name}: building {TOP} in Verilator, log in {log}", flush=True)
    begin = time.monotonic()
    with open(log, "w") as handle:
        status = subprocess.run(["bash", "-c", command], stdout=handle, stderr=subprocess.STDOUT)
    if status.returncode != 0:
        print(log.read_text()[-3000:])
        raise RunError(f"build failed with status {status.returncode}")
    stamp.write_text(command)
    print(f"{args.name}: built in {time.monotonic() - begin:.0f} s", flush=True)
    return binary


def words_file(args, p, count, levels=3):
    """Generate the codewords and bins of rate p once, and again when the generator changes."""
    folder = args.build_dir / "words"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"seed{args.seed}_p{p:.4f}_n{count}_{levels}level.txt"
    if path.exists() and path.stat().st_mtime >= GENERATOR.stat().st_mtime:
        return path
    command = [sys.executable, str(GENERATOR), "--write-words", f"{p:.4f}", "--codewords", str(count),
               "--seed", str(args.seed), "--levels", str(levels), "--out", str(path)]
    status = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(status.stdout.rstrip().replace("write-words:", f"{args.name}: words:"), flush=True)
    if status.returncode != 0:
        path.unlink(missing_ok=True)
        raise RunError(f"word generation at p {p:.4f} failed")
    return path


def coupled_words_file(args, p, count):
    """Generate the codewords and neighbor table entries of rate p on the coupled channel once."""
    folder = args.build_dir / "words"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"coupled_seed{args.seed}_p{p:.4f}_n{count}.txt"
    newest = max(COUPLED_GENERATOR.stat().st_mtime, GENERATOR.stat().st_mtime)
    if path.exists() and path.stat().st_mtime >= newest:
        return path
    command = [sys.executable, str(COUPLED_GENERATOR), "--write-words", f"{p:.4f}", "--codewords", str(count),
               "--seed", str(args.seed), "--out", str(path)]
    status = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(status.stdout.rstrip().replace("write-words:", f"{args.name}: words:"), flush=True)
    if status.returncode != 0:
        path.unlink(missing_ok=True)
        raise RunError(f"coupled word generation at p {p:.4f} failed")
    return path


def _reader(process, log_path, lines):
    with open(log_path, "w") as log:
        for line in process.stdout:
            log.write(line)
            log.flush()
            lines.put((process.pid, line))
    lines.put((process.pid, None))


def run_point(args, binary, tag, p, kind, mode, count, decide=None, path=None, table=None):
    """Decode words 0 to count - 1 of rate p with one input over several processes.

    decide(corrected, failed) may return True or False to end the point early.
    A words file and a table given override those of the input kind.
    Returns the corrected count, the decoded count, the iteration histogram and
    the decision.
    """
    if path is None:
        path = words_file(args, p, count, input_levels(kind))
    if table is None:
        table = input_table(kind)
    jobs = max(1, min(args.jobs, count))
    logs = args.build_dir / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    table_args = [f"+entries={len(table)}"] + [f"+llr{b}={value}" for b, value in enumerate(table)]
    processes = {}
    lines = queue.Queue()
    threads = []
    begin = time.monotonic()
    for k in range(jobs):
        first = k * count // jobs
        last = (k + 1) * count // jobs
        command = [str(binary), f"+words={path}", f"+first={first}", f"+count={last - first}", f"+cap={CAP}",
                   f"+mode={mode}", f"+beta={BETA}", f"+beta_c={BETA_C}"] + table_args
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        processes[process.pid] = process
        thread = threading.Thread(target=_reader, args=(process, logs / f"{tag}_{k}.log", lines), daemon=True)
        thread.start()
        threads.append(thread)

    # End every harness process of this point, also when the run is stopped
    try:
        corrected = 0
        failed = 0
        iterations = {}
        passed_lines = set()
        open_streams = len(processes)
        decision = None
        stopped = False
        while open_streams:
            pid, line = lines.get()
            if line is None:
                open_streams -= 1
                continue
            if line.startswith("TEST PASSED"):
                passed_lines.add(pid)
            match = WORD_LINE.match(line)
            if not match:
                continue
            if match.group(6) == "1":
                corrected += 1
            else:
                failed += 1
            used = int(match.group(3))
            iterations[used] = iterations.get(used, 0) + 1
            done = corrected + failed
            if done % PROGRESS_EVERY == 0 or done == count:
                print(f"{args.name}:   {tag}: {done} of {count} words, {corrected} corrected, "
                      f"{time.monotonic() - begin:.0f} s", flush=True)
            if decide is not None and decision is None and not stopped:
                decision = decide(corrected, failed)
                if decision is not None and done < count:
                    print(f"{args.name}:   {tag}: decided after {done} words, stopping the other words", flush=True)
                    stopped = True
                    for process in processes.values():
                        process.terminate()
    finally:
        for process in processes.values():
            if process.poll() is None:
                process.terminate()

    for thread in threads:
        thread.join()
    for pid, process in processes.items():
        status = process.wait()
        if not stopped and (status != 0 or pid not in passed_lines):
            raise RunError(f"{tag}: harness process {pid} ended with status {status} without TEST PASSED, "
                           f"logs in {logs}")
    if not stopped and corrected + failed != count:
        raise RunError(f"{tag}: {corrected + failed} results for {count} words")
    return corrected, corrected + failed, iterations, decision


def share_text(corrected, count):
    return f"{corrected} of {count} ({100.0 * corrected / count:.1f}%)"


def verdict(passed):
    return "PASS" if passed else "FAIL"


def accuracy(args, binary, count, compare_modes):
    p = yardstick.REFERENCE_BER
    need = math.ceil(ACCURACY_SHARE * count - 1e-9)
    print(f"{args.name}: {count} codewords of seed {args.seed} at the reference raw BER {p:.4f}, cap {CAP}, "
          f"beta {BETA}, beta_c {BETA_C}", flush=True)
    for kind in SOFT_INPUTS:
        print(f"{args.name}: {kind} table {' '.join(str(v) for v in input_table(kind))}", flush=True)
    results = {}
    for kind in SOFT_INPUTS:
        for mode in (OFFSET_MIN_SUM, CORRECTED):
            begin = time.monotonic()
            corrected, decoded, iterations, _ = run_point(args, binary, f"{args.name}_{kind}_mode{mode}", p, kind,
                                                          mode, count)
            results[(kind, mode)] = corrected
            worst = max(iterations)
            print(f"{args.name}: {kind} input, {MODE_NAMES[mode]}: {share_text(corrected, decoded)} corrected, "
                  f"most iterations {worst}, {time.monotonic() - begin:.0f} s", flush=True)

    failures = 0
    for kind in SOFT_INPUTS:
        for mode in (OFFSET_MIN_SUM, CORRECTED):
            passed = results[(kind, mode)] >= need
            failures += not passed
            print(f"{args.name}: {verdict(passed)}: {kind} input, {MODE_NAMES[mode]} corrects "
                  f"{share_text(results[(kind, mode)], count)}, target at least {100 * ACCURACY_SHARE:.0f}% "
                  f"({need} of {count})")
    if compare_modes:
        for kind in SOFT_INPUTS:
            passed = results[(kind, CORRECTED)] >= results[(kind, OFFSET_MIN_SUM)]
            failures += not passed
            print(f"{args.name}: {verdict(passed)}: {kind} input, corrected mode {results[(kind, CORRECTED)]}, "
                  f"offset min-sum {results[(kind, OFFSET_MIN_SUM)]}, target corrected no fewer than offset min-sum")
        passed = results[("4-level", CORRECTED)] >= results[("3-level", CORRECTED)]
        failures += not passed
        print(f"{args.name}: {verdict(passed)}: corrected mode, 4-level input {results[('4-level', CORRECTED)]}, "
              f"3-level input {results[('3-level', CORRECTED)]}, target 4-level no fewer than 3-level")
    else:
        print(f"{args.name}: modes and inputs not compared on {count} codewords")
    return failures


def floor(args, binary):
    """Both modes and both soft inputs on the floor seed's codewords below the reference rate."""
    print(f"{args.name}: {args.codewords} codewords of seed {args.seed} at "
          f"{' and '.join(f'{p:.4f}' for p in FLOOR_RATES)}, cap {CAP}, beta {BETA}, beta_c {BETA_C}", flush=True)
    failures = 0
    lines = []
    for p in FLOOR_RATES:
        for kind in SOFT_INPUTS:
            for mode in (OFFSET_MIN_SUM, CORRECTED):
                begin = time.monotonic()
                corrected, decoded, _, _ = run_point(args, binary, f"{args.name}_{kind}_p{p:.4f}_mode{mode}", p,
                                                     kind, mode, args.codewords)
                print(f"{args.name}: p {p:.4f}, {kind} input, {MODE_NAMES[mode]}: {corrected} of {decoded} "
                      f"corrected, {time.monotonic() - begin:.0f} s", flush=True)
                if mode == CORRECTED:
                    passed = corrected == decoded
                    failures += not passed
                    lines.append(f"{args.name}: {verdict(passed)}: p {p:.4f}, {kind} input, corrected mode corrects "
                                 f"{corrected} of {decoded}, target every codeword")
                else:
                    lines.append(f"{args.name}: p {p:.4f}, {kind} input, offset min-sum corrects {corrected} of "
                                 f"{decoded} (no target)")
    for line in lines:
        print(line)
    return failures


def largest_passing(args, binary, name, decode=None, label=None):
    """Bisect the grid for the largest rate with the gain share corrected.

    decode(p, decide), when given, decodes one rate in place of the input name.
    """
    label = label or f"{name} input"
    grid = yardstick.BER_GRID
    need = math.ceil(GAIN_SHARE * CODEWORDS - 1e-9)
    allowed = CODEWORDS - need

    def decide(corrected, failed):
        if corrected >= need:
            return True
        if failed > allowed:
            return False
        return None

    def trial(position):
        p = grid[position]
        begin = time.monotonic()
        if decode is None:
            corrected, decoded, _, decision = run_point(args, binary, f"{args.name}_{name}_{p:.4f}", p, name,
                                                        OFFSET_MIN_SUM, CODEWORDS, decide)
        else:
            corrected, decoded, _, decision = decode(p, decide)
        passed = bool(decision)
        print(f"{args.name}: {label}, p = {p:.4f}: {corrected} corrected of {decoded} decoded, "
              f"{'at least' if passed else 'under'} {need} of {CODEWORDS}, {time.monotonic() - begin:.0f} s",
              flush=True)
        return passed

    low, high = 0, len(grid) - 1
    if not trial(low):
        raise RunError(f"{label} misses {100 * GAIN_SHARE:.0f}% at the lowest grid point {grid[low]}")
    if trial(high):
        raise RunError(f"{label} reaches {100 * GAIN_SHARE:.0f}% at the highest grid point {grid[high]}")
    while high - low > 1:
        middle = (low + high) // 2
        if trial(middle):
            low = middle
        else:
            high = middle
    print(f"{args.name}: {label}: largest raw BER with at least {100 * GAIN_SHARE:.0f}% corrected "
          f"{grid[low]:.4f} (misses at {grid[high]:.4f})", flush=True)
    return grid[low]


def soft_gain(args, binary):
    print(f"{args.name}: {CODEWORDS} codewords of seed {args.seed}, offset min-sum, beta {BETA}, cap {CAP}, "
          f"grid {yardstick.BER_GRID[0]} to {yardstick.BER_GRID[-1]} bisected", flush=True)
    for kind in args.inputs:
        print(f"{args.name}: {kind} table {' '.join(str(v) for v in input_table(kind))}", flush=True)
    largest = {name: largest_passing(args, binary, name) for name in args.inputs}

    # Judge a ratio only when both of its inputs were measured
    failures = 0
    if "hard" in largest and "3-level" in largest:
        ratio = largest["3-level"] / largest["hard"]
        passed = ratio >= GAIN_RATIO
        failures += not passed
        print(f"{args.name}: {verdict(passed)}: 3-level {largest['3-level']:.4f} over hard {largest['hard']:.4f} "
              f"is {ratio:.3f}, target at least {GAIN_RATIO}")
    else:
        failures += 1
        print(f"{args.name}: FAIL: the 3-level soft gain is not known without hard and 3-level input")
    if "hard" in largest and "4-level" in largest and "3-level" in largest:
        ratio = largest["4-level"] / largest["hard"]
        passed = largest["4-level"] >= largest["3-level"]
        failures += not passed
        print(f"{args.name}: {verdict(passed)}: 4-level {largest['4-level']:.4f} over hard {largest['hard']:.4f} "
              f"is {ratio:.3f}, target no lower than the 3-level figure")
    else:
        failures += 1
        print(f"{args.name}: FAIL: the 4-level soft gain is not compared without hard, 3-level and 4-level input")
    return failures


def neighbor_gain(args, binary):
    print(f"{args.name}: {CODEWORDS} codewords of seed {args.seed} on the coupled channel, coupling "
          f"{coupled.COUPLING}, 3-level reads, offset min-sum, beta {BETA}, cap {CAP}, grid {yardstick.BER_GRID[0]} "
          f"to {yardstick.BER_GRID[-1]} bisected", flush=True)

    # Show the reset values of the neighbor tables, as the specification gives them
    command = [sys.executable, str(COUPLED_GENERATOR), "--reference-tables"]
    status = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    for line in status.stdout.splitlines():
        print(line.replace("tables:", f"{args.name}: reference tables:"), flush=True)
    if status.returncode != 0:
        raise RunError("the coupled channel model did not print the reference tables")

    def decoder(which):
        def decode(p, decide):
            path = coupled_words_file(args, p, CODEWORDS)
            table = coupled.harness_tables(p)[NEIGHBOR_TABLES.index(which)].tolist()
            print(f"{args.name}:   {which} table at p {p:.4f}: {' '.join(str(v) for v in table)}", flush=True)
            return run_point(args, binary, f"{args.name}_{which}_{p:.4f}", p, None, OFFSET_MIN_SUM, CODEWORDS,
                             decide, path, table)
        return decode

    largest = {which: largest_passing(args, binary, which, decoder(which), f"{which} table")
               for which in NEIGHBOR_TABLES}
    ratio = largest["neighbor"] / largest["plain"]
    passed = ratio >= NEIGHBOR_RATIO
    print(f"{args.name}: {verdict(passed)}: neighbor table {largest['neighbor']:.4f} over plain table "
          f"{largest['plain']:.4f} is {ratio:.3f}, target at least {NEIGHBOR_RATIO}")
    return 0 if passed else 1


def main():
    parser = argparse.ArgumentParser(description="Decoder core accuracy runs in Verilator.")
    parser.add_argument("run", choices=["accuracy", "accuracy-quick", "soft-gain", "accuracy-floor", "neighbor-gain"])
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--build-cmd", required=True, help="build command with {list}, {top} and {build_dir}")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, help=f"seed of the codewords (the targets use seed {SEED} and the "
                        f"floor run seed {FLOOR_SEED})")
    parser.add_argument("--inputs", nargs="+", choices=INPUTS, default=INPUTS, help="inputs that soft-gain measures")
    parser.add_argument("--codewords", type=int, default=FLOOR_CODEWORDS, help="codewords of the floor run")
    args = parser.parse_args()
    if args.seed is None:
        args.seed = FLOOR_SEED if args.run == "accuracy-floor" else SEED
    args.name = args.run
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(f"{args.name}: FAIL: stopped by a signal"))
    args.build_dir = args.build_dir.resolve()
    begin = time.monotonic()
    try:
        binary = build(args)
        if args.run == "accuracy":
            failures = accuracy(args, binary, CODEWORDS, True)
        elif args.run == "accuracy-quick":
            failures = accuracy(args, binary, QUICK_CODEWORDS, False)
        elif args.run == "accuracy-floor":
            failures = floor(args, binary)
        elif args.run == "neighbor-gain":
            failures = neighbor_gain(args, binary)
        else:
            failures = soft_gain(args, binary)
    except RunError as error:
        print(f"{args.name}: FAIL: {error}")
        return 1
    print(f"{args.name}: finished in {time.monotonic() - begin:.0f} s, "
          f"{'every target met' if failures == 0 else f'{failures} target(s) missed'}")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
