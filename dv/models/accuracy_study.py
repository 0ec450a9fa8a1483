#!/usr/bin/env python3
# Accuracy study of the fixed-point arithmetic

import argparse
import json
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ldpc_fixed as model  # noqa: E402
import ldpc_numpy as yardstick  # noqa: E402

# Training seeds; seed 1 holds the codewords that the targets are measured on
TRAINING_SEEDS = [2, 3]
UNITS = [0.25, 0.375, 0.5, 0.625, 0.75, 1.0]
OFFSETS = [0, 1, 2, 3]
FINE_BITS = [0, 1, 2]
PRUNE_CODEWORDS = 200
FINAL_CODEWORDS = 500
# Prune after small rounds first, so that a hopeless candidate costs little
PRUNE_ROUNDS = [10, 20, 20, 50, 100]
ROUND_WORDS = 100
REFERENCE = yardstick.REFERENCE_BER
SIDE_RATES = [0.0150, 0.0162]
HARD_RATES = [0.0025, 0.0030, 0.0035, 0.0040, 0.0045]
SOFT_GAIN_RATES = [0.0150, 0.0153, 0.0156]
GAIN_CODEWORDS = 200

# Rate below the reference where the corrected finalists of the chosen unit are run again
FLOOR_RATE = 0.0120
GAIN_SHARE = 0.95

_worker = {}


def _init():
    code = yardstick.Code(yardstick.load_base_matrix())
    _worker["code"] = code
    _worker["decoder"] = model.FixedDecoder(code, model.load_schedule())
    _worker["words"] = {}


def _decode(task):
    """Decode one round of codewords of a seed with one candidate and input."""
    arithmetic, input_kind, seed, first, count, p = task
    code = _worker["code"]
    key = (seed, first, count)
    if key not in _worker["words"]:
        _worker["words"] = {key: model.codewords(code, seed, list(range(first, first + count)))}
    sent, noise = _worker["words"][key]
    if input_kind == "hard":
        table = model.hard_table(REFERENCE, arithmetic.unit)
    else:
        table = model.soft_table(REFERENCE, arithmetic.unit)
    llr = table[yardstick.read_bins(sent, noise, yardstick.noise_sigma(p))]
    hard, converged, iterations, _ = _worker["decoder"].decode(llr, arithmetic, model.MAX_CAP)
    good = model.corrected(code, hard, converged, sent)
    return int(good.sum()), count, int(iterations[good].max()) if good.any() else 0


def candidates():
    found = []
    for unit in UNITS:
        for offset in OFFSETS:
            found.append(model.Arithmetic(unit, 0, model.OFFSET_MIN_SUM, offset))
        for fine in FINE_BITS:
            for offset in OFFSETS:
                found.append(model.Arithmetic(unit, fine, model.CORRECTED_RUNNING, offset))
    return found


def rounds(codewords, sizes=()):
    """Rounds of codewords, alternating between the training seeds."""
    out = []
    first = 0
    sizes = list(sizes)
    while first < codewords:
        size = min(sizes.pop(0) if sizes else ROUND_WORDS, codewords - first)
        for seed in TRAINING_SEEDS:
            out.append((seed, first, size))
        first += size
    return out


def measure(pool, entries, codewords, p, prune, name):
    """Corrected counts of every (arithmetic, input) entry over the training rounds at p.

    With prune, an entry whose failures exceed twice the best entry's plus four
    is dropped after a round, and its count stays partial. Without it, every
    round is decoded in one pass over the pool.
    """
    results = {entry: [0, 0] for entry in entries}
    begin = time.monotonic()
    if not prune:
        tasks = [(a, kind, seed, first, count, p) for seed, first, count in rounds(codewords)
                 for a, kind in entries]
        for done, ((a, kind, seed, first, count, _), (good, decoded, _)) in enumerate(
                zip(tasks, pool.imap(_decode, tasks, chunksize=1)), 1):
            results[(a, kind)][0] += good
            results[(a, kind)][1] += decoded
            if done % len(entries) == 0:
                print(f"{name}: p {p:.4f} seed {seed} words {first} to {first + count - 1} done, "
                      f"{time.monotonic() - begin:.0f} s", flush=True)
        return results

    alive = list(entries)
    for seed, first, count in rounds(codewords, PRUNE_ROUNDS):
        tasks = [(a, kind, seed, first, count, p) for a, kind in alive]
        for entry, (good, decoded, _) in zip(alive, pool.map(_decode, tasks, chunksize=1)):
            results[entry][0] += good
            results[entry][1] += decoded
        failures = {entry: results[entry][1] - results[entry][0] for entry in alive}
        best = min(failures.values())
        alive = [entry for entry in alive if failures[entry] <= 2 * best + 4]
        print(f"{name}: p {p:.4f} seed {seed} words {first} to {first + count - 1}: {len(alive)} entries left, "
              f"fewest failures {best}, {time.monotonic() - begin:.0f} s", flush=True)
        print(f"{name}:   left: {'; '.join(entry_text(e) for e in alive)}", flush=True)
    return results


def entry_text(entry):
    arithmetic, kind = entry
    return arithmetic.label() + ("" if kind == "3-level" else f" {kind}")


def to_record(entry, result):
    arithmetic, kind = entry
    return {"unit": arithmetic.unit, "fine": arithmetic.fine, "mode": arithmetic.mode,
            "offset": arithmetic.offset, "input": kind, "corrected": result[0], "decoded": result[1]}


def write_json(path, records):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps(records, indent=1) + "\n")


def prune_sweep(args, pool):
    entries = [(a, "3-level") for a in candidates()]
    print(f"{args.name}: pruning {len(entries)} candidates on {args.prune_codewords} codewords of each of seeds "
          f"{' and '.join(str(s) for s in TRAINING_SEEDS)} at p {REFERENCE:.4f}", flush=True)
    results = measure(pool, entries, args.prune_codewords, REFERENCE, True, args.name)
    records = [to_record(e, results[e]) for e in entries]
    write_json(args.out / "prune.json", records)
    for entry in sorted(entries, key=lambda e: (results[e][1] - results[e][0], -results[e][1])):
        print(f"{args.name}: prune: {entry_text(entry):40s} {results[entry][0]} of {results[entry][1]}")
    return records


def from_record(record):
    return model.Arithmetic(record["unit"], record["fine"], record["mode"], record["offset"])


def final_comparison(args, pool, finalists):
    entries = [(a, "3-level") for a in finalists]
    table = {}
    for p in [REFERENCE] + SIDE_RATES:
        print(f"{args.name}: {len(entries)} finalists on {args.final_codewords} codewords of each training seed "
              f"at p {p:.4f}", flush=True)
        results = measure(pool, entries, args.final_codewords, p, False, args.name)
        for entry in entries:
            table.setdefault(entry, {})[f"{p:.4f}"] = results[entry]
            print(f"{args.name}: p {p:.4f}: {entry_text(entry):36s} {results[entry][0]} of {results[entry][1]}",
                  flush=True)
    records = []
    for entry in entries:
        record = to_record(entry, table[entry][f"{REFERENCE:.4f}"])
        record["rates"] = table[entry]
        records.append(record)
    write_json(args.out / "final.json", records)
    return records


def choose(records):
    """One unit for both modes; per mode the most codewords at the reference rate, ties at 0.0162."""
    def score(record):
        rates = record["rates"]
        return (rates[f"{REFERENCE:.4f}"][0], rates[f"{SIDE_RATES[-1]:.4f}"][0])

    best = {}
    for record in records:
        key = (record["unit"], record["mode"])
        if key not in best or score(record) > score(best[key]):
            best[key] = record
    units = sorted({unit for unit, mode in best if (unit, model.CORRECTED_RUNNING) in best
                    and (unit, model.OFFSET_MIN_SUM) in best})
    if not units:
        return None

    # Take the unit whose weaker mode corrects the most, then the larger sum
    def unit_score(unit):
        oms = score(best[(unit, model.OFFSET_MIN_SUM)])
        running = score(best[(unit, model.CORRECTED_RUNNING)])
        return (min(oms[0], running[0]), oms[0] + running[0], oms[1] + running[1])

    unit = max(units, key=unit_score)
    return best[(unit, model.OFFSET_MIN_SUM)], best[(unit, model.CORRECTED_RUNNING)]


def rate_counts(args, pool, arithmetic, kind, rates):
    """Corrected counts of one input at every rate of a list, on the gain word count of each seed."""
    tasks = [(arithmetic, kind, seed, first, count, p) for p in rates
             for seed, first, count in rounds(args.gain_codewords)]
    out = {f"{p:.4f}": [0, 0] for p in rates}
    begin = time.monotonic()
    for task, (good, decoded, _) in zip(tasks, pool.imap(_decode, tasks, chunksize=1)):
        counts = out[f"{task[5]:.4f}"]
        counts[0] += good
        counts[1] += decoded
        print(f"{args.name}: {kind} input, {arithmetic.label()}, p {task[5]:.4f} seed {task[2]}: {good} of {decoded}, "
              f"{time.monotonic() - begin:.0f} s", flush=True)
    return out


def largest_share(counts):
    """Largest listed rate with the gain share corrected, when every lower listed rate has it too."""
    largest = None
    for p, (good, decoded) in sorted(counts.items()):
        if good < GAIN_SHARE * decoded:
            break
        largest = float(p)
    return largest


def report(args, records, oms, running, gain):
    unit = oms["unit"]
    fine = running["fine"]
    jacobian = model.jacobian_table(unit, fine)
    last = int(np.flatnonzero(jacobian)[-1]) if jacobian.any() else -1
    rates = [f"{p:.4f}" for p in [REFERENCE] + SIDE_RATES]
    lines = [f"finalists, corrected of {2 * args.final_codewords} training codewords at "
             f"{', '.join(rates)}:"]
    for record in records:
        counts = ", ".join(str(record["rates"][p][0]) for p in rates)
        lines.append(f"  {entry_text((from_record(record), '3-level')):36s} {counts}")
    lines += [f"choice: u {unit:g}, F {fine}, beta {oms['offset']}, beta_c {running['offset']}",
              f"J (x = 0 to {last}): {' '.join(str(v) for v in jacobian[:last + 1])}",
              f"3-level table: {' '.join(str(v) for v in model.soft_table(REFERENCE, unit, 3))}",
              f"2-level table: {' '.join(str(v) for v in model.soft_table(REFERENCE, unit, 2))}",
              f"hard table: {' '.join(str(v) for v in model.hard_table(REFERENCE, unit))}",
              f"refit constant {model.refit_constant(unit)}"]
    largest = {}
    for kind, counts in gain.items():
        text = ", ".join(f"p {p}: {c} of {n}" for p, (c, n) in sorted(counts.items()))
        largest[kind] = largest_share(counts)
        lines.append(f"{kind} input, offset min-sum: {text}; largest listed rate with "
                     f"{100 * GAIN_SHARE:.0f}% corrected: {largest[kind]}")
    if largest["3-level"] and largest["hard"]:
        lines.append(f"soft gain on the listed rates: {largest['3-level'] / largest['hard']:.3f}")
    else:
        lines.append("soft gain not known: an input misses the share at its lowest listed rate")
    for line in lines:
        print(f"{args.name}: {line}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Compare fixed-point candidates on the training seeds.")
    parser.add_argument("--out", type=Path, required=True, help="folder of the result files")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--sweep", action="store_true", help="rerun the whole sweep to pick the finalists")
    parser.add_argument("--prune-codewords", type=int, default=PRUNE_CODEWORDS)
    parser.add_argument("--final-codewords", type=int, default=FINAL_CODEWORDS)
    parser.add_argument("--gain-codewords", type=int, default=GAIN_CODEWORDS)
    parser.add_argument("--gain-only", action="store_true",
                        help="take the final comparison from the result folder and measure the gain rates only")
    parser.add_argument("--finalists", type=int, default=3, help="finalists per mode after pruning")
    parser.add_argument("--prune-only", action="store_true", help="stop after the pruning sweep")
    args = parser.parse_args()
    args.name = "accuracy-study"
    begin = time.monotonic()
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs, initializer=_init) as pool:
        if args.gain_only:
            records = json.loads((args.out / "final.json").read_text())
            print(f"{args.name}: final comparison taken from {args.out / 'final.json'}", flush=True)
        elif args.sweep:
            records = prune_sweep(args, pool)
            if args.prune_only:
                return 0
            finalists = pick_finalists(records, args.finalists)
        else:
            finalists = list(model.STUDY_FINALISTS)
            print(f"{args.name}: comparing the {len(finalists)} finalists kept in ldpc_fixed.py; --sweep reruns "
                  f"the pruning of every candidate", flush=True)
        if not args.gain_only:
            records = final_comparison(args, pool, finalists)
        chosen = choose(records)
        if chosen is None:
            print(f"{args.name}: FAIL: no unit has finalists of both modes")
            return 1
        oms, running = chosen
        oms_arithmetic = from_record(oms)
        gain = {"3-level": rate_counts(args, pool, oms_arithmetic, "3-level", SOFT_GAIN_RATES),
                "hard": rate_counts(args, pool, oms_arithmetic, "hard", HARD_RATES)}
        floor_entries = [(from_record(r), "3-level") for r in records
                         if r["unit"] == oms["unit"] and r["mode"] == model.CORRECTED_RUNNING]
        print(f"{args.name}: corrected finalists of u {oms['unit']:g} at p {FLOOR_RATE:.4f}", flush=True)
        floor = measure(pool, floor_entries, args.final_codewords, FLOOR_RATE, False, args.name)
    lines = report(args, records, oms, running, gain)
    for entry in floor_entries:
        lines.append(f"p {FLOOR_RATE:.4f}: {entry_text(entry)} corrects {floor[entry][0]} of {floor[entry][1]}")
        print(f"{args.name}: {lines[-1]}")
    (args.out / "choice.txt").write_text("\n".join(lines) + "\n")
    print(f"{args.name}: finished in {time.monotonic() - begin:.0f} s")
    return 0


def pick_finalists(records, per_mode):
    """The best candidates of each mode after pruning, and the best of the other mode at their units."""
    complete = max(r["decoded"] for r in records)
    kept = sorted((r for r in records if r["decoded"] == complete), key=lambda r: r["decoded"] - r["corrected"])
    chosen = []
    for mode in (model.OFFSET_MIN_SUM, model.CORRECTED_RUNNING):
        chosen += [r for r in kept if r["mode"] == mode][:per_mode]
    for unit in sorted({r["unit"] for r in chosen}):
        for mode in (model.OFFSET_MIN_SUM, model.CORRECTED_RUNNING):
            best = [r for r in kept if r["mode"] == mode and r["unit"] == unit][:1]
            chosen += [r for r in best if r not in chosen]
    return [from_record(r) for r in chosen]


if __name__ == "__main__":
    sys.exit(main())
