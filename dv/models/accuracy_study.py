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
# The first study's pruning left units below 0.5 and above 0.75, beta 0 and 3
# and beta_c above 1 well behind, so they are not tried again
UNITS = [0.5, 0.625, 0.75]
OFFSETS = [1, 2]
CORRECTED_OFFSETS = [0, 1]
FINE_BITS = [0, 1, 2]
ROUNDINGS = [model.NEAREST, model.FLOOR]
INPUTS = ["3-level", "4-level"]
PRUNE_CODEWORDS = 50
FLOOR_CODEWORDS = 500
# Prune after small rounds first, so that a hopeless candidate costs little
PRUNE_ROUNDS = [10, 20, 20]
ROUND_WORDS = 100
REFERENCE = yardstick.REFERENCE_BER
FINAL_RATES = [REFERENCE]

# Rates below the reference where the corrected mode must correct every training codeword
FLOOR_RATES = [0.0120, 0.0100]

_worker = {}


def _init():
    code = yardstick.Code(yardstick.load_base_matrix())
    _worker["code"] = code
    _worker["decoder"] = model.FixedDecoder(code, model.load_schedule())
    _worker["words"] = {}


def input_table(arithmetic, kind):
    """Table of an input at the candidate's unit, from the exact bin LLRs at the reference rate."""
    if kind == "hard":
        return model.hard_table(REFERENCE, arithmetic.unit)
    return model.soft_table(REFERENCE, arithmetic.unit, int(kind[0]))


def _decode(task):
    """Decode one round of codewords of a seed with one candidate, once for each input."""
    arithmetic, inputs, seed, first, count, p = task
    code = _worker["code"]
    key = (seed, first, count)
    if key not in _worker["words"]:
        _worker["words"] = {key: model.codewords(code, seed, list(range(first, first + count)))}
    sent, noise = _worker["words"][key]

    # Decode the inputs as one batch, since each codeword decodes on its own
    llr = []
    for kind in inputs:
        levels = 1 if kind == "hard" else int(kind[0])
        llr.append(input_table(arithmetic, kind)[yardstick.read_bins(sent, noise, yardstick.noise_sigma(p), levels)])
    hard, converged, _, _ = _worker["decoder"].decode(np.concatenate(llr), arithmetic, model.MAX_CAP)
    good = model.corrected(code, hard, converged, np.concatenate([sent] * len(inputs)))
    return {kind: int(good[k * count:(k + 1) * count].sum()) for k, kind in enumerate(inputs)}, count


def candidates():
    found = []
    for unit in UNITS:
        for offset in OFFSETS:
            found.append(model.Arithmetic(unit, 0, model.OFFSET_MIN_SUM, offset))
        for fine in FINE_BITS:
            for offset in CORRECTED_OFFSETS:
                # At F = 0 the table has a few entries of 1 at most, so only nearest rounding is tried
                for rounding in ROUNDINGS if fine else ROUNDINGS[:1]:
                    found.append(model.Arithmetic(unit, fine, model.CORRECTED_RUNNING, offset, rounding,
                                                  model.RUNNING_LIMIT))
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


def empty_result():
    return {"corrected": {kind: 0 for kind in INPUTS}, "decoded": 0}


def add_result(result, good, decoded):
    for kind, value in good.items():
        result["corrected"][kind] += value
    result["decoded"] += decoded


def failures(result):
    """Failures summed over both inputs."""
    return sum(result["decoded"] - value for value in result["corrected"].values())


def measure(pool, entries, codewords, p, prune, name):
    """Corrected counts of every candidate, with both inputs, over the training rounds at p.

    With prune, a candidate whose failures over both inputs exceed twice the
    best candidate's plus four is dropped after a round, and its count stays
    partial. Without it, every round is decoded in one pass over the pool.
    """
    results = {entry: empty_result() for entry in entries}
    begin = time.monotonic()
    if not prune:
        tasks = [(a, INPUTS, seed, first, count, p) for seed, first, count in rounds(codewords) for a in entries]
        for done, (task, (good, decoded)) in enumerate(zip(tasks, pool.imap(_decode, tasks, chunksize=1)), 1):
            add_result(results[task[0]], good, decoded)
            if done % len(entries) == 0:
                print(f"{name}: p {p:.4f} seed {task[2]} words {task[3]} to {task[3] + task[4] - 1} done, "
                      f"{time.monotonic() - begin:.0f} s", flush=True)
        return results

    alive = list(entries)
    for seed, first, count in rounds(codewords, PRUNE_ROUNDS):
        tasks = [(a, INPUTS, seed, first, count, p) for a in alive]
        for entry, (good, decoded) in zip(alive, pool.map(_decode, tasks, chunksize=1)):
            add_result(results[entry], good, decoded)
        counts = {entry: failures(results[entry]) for entry in alive}
        best = min(counts.values())
        alive = [entry for entry in alive if counts[entry] <= 2 * best + 4]
        print(f"{name}: p {p:.4f} seed {seed} words {first} to {first + count - 1}: {len(alive)} candidates left, "
              f"fewest failures {best}, {time.monotonic() - begin:.0f} s", flush=True)
        print(f"{name}:   left: {'; '.join(e.label() for e in alive)}", flush=True)
    return results


def to_record(arithmetic, result):
    return {"unit": arithmetic.unit, "fine": arithmetic.fine, "mode": arithmetic.mode,
            "offset": arithmetic.offset, "rounding": arithmetic.rounding, "limit": arithmetic.limit,
            "corrected": result["corrected"], "decoded": result["decoded"]}


def from_record(record):
    return model.Arithmetic(record["unit"], record["fine"], record["mode"], record["offset"],
                            record["rounding"], record["limit"])


def count_text(result):
    return " + ".join(f"{result['corrected'][kind]}" for kind in INPUTS) + f" of {result['decoded']} each"


def write_json(path, records):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps(records, indent=1) + "\n")


def prune_sweep(args, pool):
    entries = candidates()
    print(f"{args.name}: pruning {len(entries)} candidates, each with {' and '.join(INPUTS)} input, on "
          f"{args.prune_codewords} codewords of each of seeds {' and '.join(str(s) for s in TRAINING_SEEDS)} "
          f"at p {REFERENCE:.4f}", flush=True)
    results = measure(pool, entries, args.prune_codewords, REFERENCE, True, args.name)
    records = [to_record(e, results[e]) for e in entries]
    write_json(args.out / "prune.json", records)
    for entry in sorted(entries, key=lambda e: (failures(results[e]), -results[e]["decoded"])):
        print(f"{args.name}: prune: {entry.label():44s} {count_text(results[entry])}")
    return records


def pick_finalists(records, per_mode):
    """The best candidates of each mode after pruning, and the best of the other mode at their units."""
    complete = max(r["decoded"] for r in records)

    def lost(record):
        return sum(record["decoded"] - value for value in record["corrected"].values())

    kept = sorted((r for r in records if r["decoded"] == complete), key=lost)
    chosen = []
    for mode in (model.OFFSET_MIN_SUM, model.CORRECTED_RUNNING):
        chosen += [r for r in kept if r["mode"] == mode][:per_mode]
    for unit in sorted({r["unit"] for r in chosen}):
        for mode in (model.OFFSET_MIN_SUM, model.CORRECTED_RUNNING):
            best = [r for r in kept if r["mode"] == mode and r["unit"] == unit][:1]
            chosen += [r for r in best if r not in chosen]
    return [from_record(r) for r in chosen]


def final_comparison(args, pool, finalists, pruning):
    table = {}
    for p in FINAL_RATES:
        print(f"{args.name}: {len(finalists)} finalists on {args.prune_codewords} codewords of each training seed "
              f"at p {p:.4f}", flush=True)
        results = measure(pool, finalists, args.prune_codewords, p, False, args.name)
        for entry in finalists:
            table.setdefault(entry, {})[f"{p:.4f}"] = results[entry]
            print(f"{args.name}: p {p:.4f}: {entry.label():44s} {count_text(results[entry])}", flush=True)
    records = []
    for entry in finalists:
        record = to_record(entry, table[entry][f"{REFERENCE:.4f}"])
        record["rates"] = {p: result["corrected"] for p, result in table[entry].items()}
        record["pruning"] = pruning.get(entry)
        records.append(record)
    write_json(args.out / "final.json", records)
    return records


def score(record):
    """Codewords corrected at the reference rate over both inputs, then the simpler arithmetic."""
    simpler = (-record["fine"], record["rounding"] == model.NEAREST, -record["offset"])
    return (sum(record["rates"][f"{REFERENCE:.4f}"].values()),) + simpler


def floor_check(args, pool, arithmetic, cache):
    """Whether a corrected-mode candidate corrects every training codeword at every floor rate."""
    if arithmetic in cache:
        return cache[arithmetic]["passed"]
    counts = {}
    passed = True
    for p in FLOOR_RATES:
        result = measure(pool, [arithmetic], args.floor_codewords, p, False, args.name)[arithmetic]
        counts[f"{p:.4f}"] = result["corrected"]
        print(f"{args.name}: floor p {p:.4f}: {arithmetic.label():44s} {count_text(result)}", flush=True)
        passed = passed and failures(result) == 0
    cache[arithmetic] = {"passed": passed, "counts": counts}
    return passed


def choose(args, pool, records, floor):
    """One unit for both modes, the corrected mode free of a floor on the training codewords.

    In each mode the candidate of a unit that corrects the most codewords at
    the reference rate, over both inputs, is taken, and a tie goes to fewer
    fine bits, then to nearest rounding, then to the smaller offset. In the corrected mode a candidate that misses a
    codeword at a floor rate is rejected and the next one of the unit is taken.
    The unit is the one whose weaker mode corrects more, then the one with the
    larger sum of both modes.
    """
    best = {}
    for unit in sorted({r["unit"] for r in records}):
        oms = sorted((r for r in records if r["unit"] == unit and r["mode"] == model.OFFSET_MIN_SUM),
                     key=score, reverse=True)
        running = sorted((r for r in records if r["unit"] == unit and r["mode"] == model.CORRECTED_RUNNING),
                         key=score, reverse=True)
        if not oms or not running:
            continue
        for record in running:
            if floor_check(args, pool, from_record(record), floor):
                best[unit] = (oms[0], record)
                break
        else:
            print(f"{args.name}: u {unit:g}: every corrected finalist misses a codeword at a floor rate", flush=True)
    if not best:
        return None

    def unit_score(unit):
        oms, running = (score(r)[0] for r in best[unit])
        return (min(oms, running), oms + running)

    return best[max(best, key=unit_score)]


def report(args, records, oms, running, floor):
    unit = oms["unit"]
    chosen = from_record(running)
    jacobian = model.jacobian_table(unit, chosen.fine, chosen.rounding, chosen.limit)
    last = int(np.flatnonzero(jacobian)[-1]) if jacobian.any() else -1
    rates = [f"{p:.4f}" for p in FINAL_RATES]
    compared = 2 * args.prune_codewords
    lines = [f"finalists, corrected of {compared} training codewords with "
             f"{' and '.join(INPUTS)} input at {' and '.join(rates)}:"]
    for record in records:
        counts = "; ".join(" + ".join(str(record["rates"][p][kind]) for kind in INPUTS) for p in rates)
        lines.append(f"  {from_record(record).label():44s} {counts}")
    for arithmetic, entry in floor.items():
        counts = "; ".join(" + ".join(str(c[kind]) for kind in INPUTS) for c in entry["counts"].values())
        lines.append(f"floor at {' and '.join(f'{p:.4f}' for p in FLOOR_RATES)}: {arithmetic.label()}: {counts}, "
                     f"{'no floor' if entry['passed'] else 'rejected'}")
    lines += [f"choice: u {unit:g}, F {chosen.fine}, beta {oms['offset']}, beta_c {chosen.offset}, "
              f"J rounding {chosen.rounding}, running sums take |v| up to {chosen.limit}",
              f"J (x = 0 to {last}): {' '.join(str(v) for v in jacobian[:last + 1])}",
              f"4-level table: {' '.join(str(v) for v in model.soft_table(REFERENCE, unit, 4))}",
              f"3-level table: {' '.join(str(v) for v in model.soft_table(REFERENCE, unit, 3))}",
              f"2-level table: {' '.join(str(v) for v in model.soft_table(REFERENCE, unit, 2))}",
              f"hard table: {' '.join(str(v) for v in model.hard_table(REFERENCE, unit))}",
              f"refit constant {model.refit_constant(unit)}"]
    for line in lines:
        print(f"{args.name}: {line}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Compare fixed-point candidates on the training seeds.")
    parser.add_argument("--out", type=Path, required=True, help="folder of the result files")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--sweep", action="store_true", help="rerun the whole sweep to pick the finalists")
    parser.add_argument("--prune-codewords", type=int, default=PRUNE_CODEWORDS)
    parser.add_argument("--floor-codewords", type=int, default=FLOOR_CODEWORDS)
    parser.add_argument("--finalists", type=int, default=2, help="finalists per mode after pruning")
    parser.add_argument("--prune-only", action="store_true", help="stop after the pruning sweep")
    args = parser.parse_args()
    args.name = "accuracy-study"
    begin = time.monotonic()
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs, initializer=_init) as pool:
        if args.sweep:
            records = prune_sweep(args, pool)
            if args.prune_only:
                return 0

            # Compare the candidates that lasted every pruning round on their counts
            complete = max(r["decoded"] for r in records)
            records = [dict(r, rates={f"{REFERENCE:.4f}": r["corrected"]}) for r in records
                       if r["decoded"] == complete]
            write_json(args.out / "final.json", records)
        else:
            finalists = list(model.STUDY_FINALISTS)
            print(f"{args.name}: comparing the {len(finalists)} finalists kept in ldpc_fixed.py; --sweep reruns "
                  f"the pruning of every candidate", flush=True)
            records = final_comparison(args, pool, finalists, {})
        floor = {}
        chosen = choose(args, pool, records, floor)
    if chosen is None:
        print(f"{args.name}: FAIL: no unit has an offset min-sum finalist and a corrected finalist free of a floor")
        return 1
    oms, running = chosen
    lines = report(args, records, oms, running, floor)
    (args.out / "choice.txt").write_text("\n".join(lines) + "\n")
    print(f"{args.name}: finished in {time.monotonic() - begin:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
