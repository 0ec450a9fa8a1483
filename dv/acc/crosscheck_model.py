#!/usr/bin/env python3
# Decoder core against the fixed-point model

import argparse
import signal
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "acc"))
sys.path.insert(0, str(ROOT / "dv" / "models"))
import ldpc_fixed as model  # noqa: E402
import ldpc_numpy as yardstick  # noqa: E402
import run_acc  # noqa: E402

# Seed 1 holds the measured codewords and seeds 2 and 3 train the study
SEED = 4
CODEWORDS = 50
POINTS = ["0.0156:3-level", "0.0140:3-level", "0.0156:4-level", "0.0040:hard"]
HARNESS_MODES = {model.OFFSET_MIN_SUM: 0, "corrected": 1}


def harness_results(args, binary, path, count, table, mode, offset, tag):
    """Per-word converged flag, iteration count, syndrome weight and corrected flag of the core."""
    jobs = max(1, min(args.jobs, count))
    beta, beta_c = (offset, 0) if mode == model.OFFSET_MIN_SUM else (0, offset)
    # Run in the log folder, where a harness built with coverage leaves its data
    logs = args.build_dir / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    processes = []
    for k in range(jobs):
        first = k * count // jobs
        last = (k + 1) * count // jobs
        command = [str(binary), f"+words={path}", f"+first={first}", f"+count={last - first}",
                   f"+cap={model.MAX_CAP}", f"+mode={HARNESS_MODES[mode]}", f"+beta={beta}",
                   f"+beta_c={beta_c}", f"+entries={len(table)}"] + [f"+llr{b}={value}" for b, value in enumerate(table)]
        log = open(logs / f"{tag}_{k}.log", "w")
        processes.append((subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=logs), log))

    results = {}
    try:
        for process, log in processes:
            status = process.wait()
            log.close()
            text = Path(log.name).read_text()
            if status != 0 or "TEST PASSED" not in text:
                raise run_acc.RunError(f"{tag}: harness ended with status {status} without TEST PASSED, "
                                       f"log {log.name}")
            for line in text.splitlines():
                match = run_acc.WORD_LINE.match(line)
                if match:
                    values = [int(match.group(g)) for g in (2, 3, 4, 6)]
                    results[int(match.group(1))] = tuple(values)
    finally:
        for process, _ in processes:
            if process.poll() is None:
                process.terminate()
    if sorted(results) != list(range(count)):
        raise run_acc.RunError(f"{tag}: results for {len(results)} of {count} words")
    return results


def model_results(code, decoder, seed, p, count, table, arithmetic, levels):
    indices = list(range(count))
    sent, noise = model.codewords(code, seed, indices)
    llr = table[yardstick.read_bins(sent, noise, yardstick.noise_sigma(p), levels)]
    hard, converged, iterations, weights = decoder.decode(llr, arithmetic, model.MAX_CAP)
    good = model.corrected(code, hard, converged, sent)
    return {i: (int(converged[i]), int(iterations[i]), int(weights[i]), int(good[i])) for i in indices}


def main():
    parser = argparse.ArgumentParser(description="Compare the decoder core in Verilator with the fixed-point model.")
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--build-cmd", required=True, help="build command with {list}, {top} and {build_dir}")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--codewords", type=int, default=CODEWORDS)
    parser.add_argument("--points", nargs="+", default=POINTS, help="raw BER and input, as 0.0156:3-level or 0.0040:hard")
    parser.add_argument("--arithmetic", choices=["before-study", "study"], default="study",
                        help="arithmetic of the core: before the accuracy study, or the study's choice")
    args = parser.parse_args()
    args.name = "accuracy-crosscheck"
    args.build_dir = args.build_dir.resolve()
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(f"{args.name}: FAIL: stopped by a signal"))
    if args.seed in (1, 2, 3):
        print(f"{args.name}: FAIL: seed {args.seed} is kept for the targets or the study")
        return 1

    settings = model.BEFORE_STUDY if args.arithmetic == "before-study" else model.STUDY_CHOICE
    unit = settings[model.OFFSET_MIN_SUM].unit
    tables = {"3-level": model.soft_table(yardstick.REFERENCE_BER, unit).tolist(),
              "hard": model.hard_table(yardstick.REFERENCE_BER, unit).tolist()}
    if args.arithmetic == "study":
        tables["4-level"] = model.soft_table(yardstick.REFERENCE_BER, unit, 4).tolist()
    # A core built before the study takes no 4-level table
    if args.arithmetic == "before-study" and args.points == POINTS:
        args.points = [point for point in POINTS if not point.endswith("4-level")]
    points = []
    for point in args.points:
        rate, _, kind = point.partition(":")
        if kind not in tables:
            parser.error(f"point {point}: input must be one of {', '.join(tables)}")
        points.append((float(rate), kind))
    code = yardstick.Code(yardstick.load_base_matrix())
    decoder = model.FixedDecoder(code, model.load_schedule())
    begin = time.monotonic()
    print(f"{args.name}: {args.codewords} codewords of seed {args.seed} at "
          f"{', '.join(f'{p:.4f} with {kind} input' for p, kind in points)}, cap {model.MAX_CAP}, "
          f"arithmetic {args.arithmetic}", flush=True)
    for kind, table in tables.items():
        print(f"{args.name}: {kind} table {' '.join(str(v) for v in table)}", flush=True)

    mismatches = 0
    try:
        binary = run_acc.build(args)
        for p, kind in points:
            table = tables[kind]
            levels = run_acc.input_levels(kind)
            path = run_acc.words_file(args, p, args.codewords, levels)
            for mode, arithmetic in settings.items():
                tag = f"{args.name}_p{p:.4f}_{kind}_{mode}"
                start = time.monotonic()
                core = harness_results(args, binary, path, args.codewords, table, mode, arithmetic.offset, tag)
                expected = model_results(code, decoder, args.seed, p, args.codewords, np.array(table), arithmetic,
                                         levels)
                differ = [i for i in range(args.codewords) if core[i] != expected[i]]
                for i in differ[:10]:
                    print(f"{args.name}:   word {i}: core converged/iterations/weight/corrected {core[i]}, "
                          f"model {expected[i]}")
                mismatches += len(differ)
                print(f"{args.name}: p {p:.4f} {kind} {arithmetic.label()}: {len(differ)} of {args.codewords} words differ, "
                      f"core corrects {sum(r[3] for r in core.values())}, model "
                      f"{sum(r[3] for r in expected.values())}, {time.monotonic() - start:.0f} s", flush=True)
    except run_acc.RunError as error:
        print(f"{args.name}: FAIL: {error}")
        return 1
    if mismatches:
        print(f"{args.name}: FAIL: {mismatches} word results differ, finished in {time.monotonic() - begin:.0f} s")
        return 1
    print(f"{args.name}: PASS: every word agrees in converged flag, iterations, syndrome weight and correction, "
          f"finished in {time.monotonic() - begin:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
