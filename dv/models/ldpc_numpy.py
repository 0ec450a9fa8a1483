#!/usr/bin/env python3
# Floating-point LDPC yardstick

import argparse
import multiprocessing
import os
import sys
import time
from pathlib import Path

import numpy as np

Z = 256
DEFAULT_MATRIX = Path(__file__).resolve().parents[1] / "tests" / "cases" / "base_matrix.txt"
MAX_ITERATIONS = 32
FIND_CODEWORDS = 500
FIND_SEED = 1

# Decode in small batches so that a failing grid point stops early
BATCH_WORDS = 8

# Raw bit error rates tried by --find-ber, 0.0001 to 0.0300
BER_GRID = [round(k * 1e-4, 4) for k in range(1, 301)]

# Keep phi finite: inputs below PHI_MIN would give infinity
PHI_MIN = 1e-12
PHI_MAX = 60.0


def load_base_matrix(path=DEFAULT_MATRIX):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            rows.append([int(word) for word in line.split()])
    base = np.array(rows, dtype=np.int64)
    if base.ndim != 2:
        raise ValueError(f"{path}: rows of unequal length")
    if ((base < -1) | (base >= Z)).any():
        raise ValueError(f"{path}: shift out of range")
    return base


class Code:
    """Quasi-cyclic code with a dual-diagonal parity part, from its base matrix."""

    def __init__(self, base):
        self.base = base
        self.layers, self.columns = base.shape
        self.info_columns = self.columns - self.layers
        self.n = self.columns * Z
        self.k = self.info_columns * Z
        self.weight3_column = self.info_columns

        # Build the gather index of every layer: row k, lane r reads bit (r + s) of column c
        lanes = np.arange(Z)
        self.layer_columns = []
        self.layer_shifts = []
        self.gather = []
        for layer in range(self.layers):
            columns = np.flatnonzero(base[layer] >= 0)
            shifts = base[layer, columns]
            self.layer_columns.append(columns)
            self.layer_shifts.append(shifts)
            self.gather.append(columns[:, None] * Z + (lanes[None, :] + shifts[:, None]) % Z)
        self.circulants = sum(len(c) for c in self.layer_columns)
        self._check_parity_part()

    def _check_parity_part(self):
        """Require the structure that the back-substitution encoder relies on."""
        base = self.base
        for j in range(1, self.layers):
            column = self.weight3_column + j
            present = np.flatnonzero(base[:, column] >= 0).tolist()
            if present != [j - 1, j] or (base[[j - 1, j], column] != 0).any():
                raise ValueError(f"column {column} is not a dual-diagonal column with shift 0")

        # The weight-3 column must sum to the identity over all layers
        terms = {}
        for shift in base[:, self.weight3_column]:
            if shift >= 0:
                terms[int(shift)] = terms.get(int(shift), 0) ^ 1
        if [s for s, odd in terms.items() if odd] != [0]:
            raise ValueError("the weight-3 column does not sum to the identity circulant")

    def encode(self, info):
        """Systematic encoding of a (batch, k) array of information bits."""
        info = np.asarray(info, dtype=np.uint8)
        batch = info.shape[0]
        word = np.zeros((batch, self.n), dtype=np.uint8)
        word[:, : self.k] = info

        # Sum the information part of every layer
        partial = np.zeros((self.layers, batch, Z), dtype=np.uint8)
        for layer in range(self.layers):
            keep = self.layer_columns[layer] < self.info_columns
            gathered = word[:, self.gather[layer][keep]]
            partial[layer] = np.bitwise_xor.reduce(gathered, axis=1)

        # Solve the weight-3 column from the sum of all layers
        weight3 = np.bitwise_xor.reduce(partial, axis=0)
        word[:, self.weight3_column * Z : (self.weight3_column + 1) * Z] = weight3

        # Back-substitute down the dual diagonal
        for layer in range(self.layers - 1):
            rhs = partial[layer].copy()
            for column, shift in zip(self.layer_columns[layer], self.layer_shifts[layer]):
                if self.weight3_column <= column < self.weight3_column + 1 + layer:
                    rhs ^= np.roll(word[:, column * Z : (column + 1) * Z], -int(shift), axis=1)
            column = self.weight3_column + 1 + layer
            word[:, column * Z : (column + 1) * Z] = rhs
        return word

    def syndrome(self, word):
        """Check sums of a (batch, n) array of bits, in (batch, layers * Z) order."""
        word = np.asarray(word, dtype=np.uint8)
        out = np.empty((word.shape[0], self.layers * Z), dtype=np.uint8)
        for layer in range(self.layers):
            out[:, layer * Z : (layer + 1) * Z] = np.bitwise_xor.reduce(word[:, self.gather[layer]], axis=1)
        return out

    def decode(self, llr, max_iterations=MAX_ITERATIONS):
        """Layered sum-product decoding of (batch, n) channel LLRs, positive meaning bit 0.

        Returns the hard decisions, a converged flag and the iterations used per word.
        A word stops after the first full iteration that leaves a zero syndrome.
        """
        llr = np.asarray(llr, dtype=np.float64)
        batch = llr.shape[0]
        decided = (llr < 0).astype(np.uint8)
        converged = np.zeros(batch, dtype=bool)
        iterations = np.zeros(batch, dtype=np.int64)

        # Stop words whose channel decisions already satisfy every check
        active = np.flatnonzero(self.syndrome(decided).any(axis=1))
        converged[np.setdiff1d(np.arange(batch), active)] = True
        posterior = llr[active].copy()
        messages = [np.zeros((len(active), len(c), Z)) for c in self.layer_columns]

        for iteration in range(1, max_iterations + 1):
            if len(active) == 0:
                break
            for layer in range(self.layers):
                index = self.gather[layer]
                incoming = posterior[:, index] - messages[layer]
                outgoing = check_node(incoming)
                posterior[:, index] = incoming + outgoing
                messages[layer] = outgoing

            # Retire words with a zero syndrome
            hard = (posterior < 0).astype(np.uint8)
            done = ~self.syndrome(hard).any(axis=1)
            iterations[active] = iteration
            decided[active] = hard
            if done.any():
                converged[active[done]] = True
                keep = ~done
                active = active[keep]
                posterior = posterior[keep]
                messages = [m[keep] for m in messages]
        return decided, converged, iterations


def phi(x):
    x = np.clip(x, PHI_MIN, PHI_MAX)
    return np.log1p(2.0 / np.expm1(x))


def check_node(incoming):
    """Tanh rule in the phi domain over axis 1 of a (batch, weight, Z) array."""
    negative = incoming < 0
    parity = np.logical_xor.reduce(negative, axis=1, keepdims=True)
    transformed = phi(np.abs(incoming))
    total = transformed.sum(axis=1, keepdims=True)
    magnitude = phi(total - transformed)
    return np.where(negative ^ parity, -magnitude, magnitude)


def channel_llr(p):
    return float(np.log((1.0 - p) / p))


def codeword_stream(code, index, seed):
    """Information bits and channel uniforms of codeword index, drawn from the seed."""
    rng = np.random.default_rng(np.random.SeedSequence(seed, spawn_key=(index,)))
    info = rng.integers(0, 2, size=code.k, dtype=np.uint8)
    uniforms = rng.random(code.n, dtype=np.float32)
    return info, uniforms


# Worker state, filled once per process
_worker = {}


def _worker_init(matrix, seed, stop):
    code = Code(load_base_matrix(matrix))
    _worker["code"] = code
    _worker["seed"] = seed
    _worker["words"] = {}
    _worker["stop"] = stop


def _worker_batch(task):
    """Decode one batch at raw error rate p and count the words that come back exact."""
    indices, p, max_iterations = task
    if _worker["stop"].is_set():
        return 0, 0, 0, 0
    code = _worker["code"]
    words = _worker["words"]
    missing = [i for i in indices if i not in words]
    if missing:
        streams = [codeword_stream(code, i, _worker["seed"]) for i in missing]
        encoded = code.encode(np.stack([s[0] for s in streams]))
        for i, word, stream in zip(missing, encoded, streams):
            words[i] = (word, stream[1])
    sent = np.stack([words[i][0] for i in indices])
    flips = np.stack([words[i][1] for i in indices]) < p
    received = sent ^ flips.astype(np.uint8)
    magnitude = channel_llr(p)
    llr = np.where(received == 1, -magnitude, magnitude)
    decided, converged, iterations = code.decode(llr, max_iterations)
    correct = converged & (decided == sent).all(axis=1)
    return len(indices), int(correct.sum()), int(iterations.max()), int(flips.sum())


def run_point(pool, stop, batches, p, max_iterations):
    """Decode every batch at p, skipping the batches not yet started after a failure."""
    stop.clear()
    done = 0
    worst = 0
    flipped = 0
    passed = True
    for size, correct, iterations, flips in pool.imap_unordered(_worker_batch, [(b, p, max_iterations) for b in batches]):
        done += size
        worst = max(worst, iterations)
        flipped += flips
        if correct != size:
            passed = False
            stop.set()
    return passed, done, worst, flipped


def find_ber(args):
    started = time.monotonic()
    jobs = args.jobs or min(8, os.cpu_count() or 1)
    indices = list(range(args.codewords))
    code_length = Code(load_base_matrix(args.matrix)).n
    batch_count = (args.codewords + BATCH_WORDS - 1) // BATCH_WORDS
    batches = [indices[b::batch_count] for b in range(batch_count) if indices[b::batch_count]]
    print(f"find-ber: {args.codewords} codewords from seed {args.seed}, {args.iterations} iterations, "
          f"{jobs} processes, grid {BER_GRID[0]} to {BER_GRID[-1]} in steps of {BER_GRID[1] - BER_GRID[0]:.4f}")
    context = multiprocessing.get_context("fork")
    stop = context.Event()
    with context.Pool(jobs, initializer=_worker_init, initargs=(str(args.matrix), args.seed, stop)) as pool:
        results = {}

        def trial(position):
            p = BER_GRID[position]
            begin = time.monotonic()
            passed, done, worst, flipped = run_point(pool, stop, batches, p, args.iterations)
            status = f"all {done} correct" if passed else f"a failure among {done} decoded"
            print(f"find-ber: p = {p:.4f}: {status}, measured raw BER {flipped / (done * code_length):.5f}, "
                  f"most iterations {worst}, {time.monotonic() - begin:.1f} s", flush=True)
            results[position] = passed
            return passed

        # Bracket the threshold by its grid ends, then bisect
        low, high = 0, len(BER_GRID) - 1
        if not trial(low):
            print(f"find-ber: FAILED: not every codeword is corrected at the lowest grid point {BER_GRID[low]}")
            return 1
        if trial(high):
            print(f"find-ber: FAILED: every codeword is corrected at the highest grid point {BER_GRID[high]}")
            return 1
        while high - low > 1:
            middle = (low + high) // 2
            if trial(middle):
                low = middle
            else:
                high = middle
    elapsed = time.monotonic() - started
    print(f"find-ber: largest raw BER with all {args.codewords} codewords corrected: {BER_GRID[low]:.4f} "
          f"(fails at {BER_GRID[high]:.4f})")
    print(f"find-ber: finished in {elapsed:.0f} s")
    return 0


def selftest(args):
    failures = 0
    code = Code(load_base_matrix(args.matrix))
    rng = np.random.default_rng(args.seed)
    print(f"selftest: code of {code.layers} layers, {code.columns} columns, {code.circulants} circulants, "
          f"n = {code.n}, k = {code.k}")

    # Check the encoder against the parity checks
    info = rng.integers(0, 2, size=(20, code.k), dtype=np.uint8)
    words = code.encode(info)
    weights = code.syndrome(words).sum(axis=1)
    systematic = (words[:, : code.k] == info).all()
    print(f"selftest: encoder, 20 random words, syndrome weights {weights.tolist()}, systematic {systematic}")
    if weights.any() or not systematic:
        print("selftest: FAILED: encoded words do not satisfy H x = 0")
        failures += 1

    # Check that the syndrome sees a single flipped bit
    probe = words[:1].copy()
    bit = int(rng.integers(0, code.n))
    probe[0, bit] ^= 1
    flipped = np.flatnonzero(code.syndrome(probe ^ words[:1])[0]).tolist()
    column, lane = divmod(bit, Z)
    expected = sorted(layer * Z + (lane - int(shift)) % Z for layer, shift in enumerate(code.base[:, column]) if shift >= 0)
    print(f"selftest: bit {bit} (column {column}, lane {lane}) reaches checks {flipped}")
    if flipped != expected:
        print(f"selftest: FAILED: expected checks {expected}")
        failures += 1

    # Correct a word with 20 random errors
    errors = 20
    sent = words[1:2]
    positions = rng.choice(code.n, size=errors, replace=False)
    received = sent.copy()
    received[0, positions] ^= 1
    p = errors / code.n
    magnitude = channel_llr(p)
    llr = np.where(received == 1, -magnitude, magnitude)
    begin = time.monotonic()
    decided, converged, iterations = code.decode(llr)
    exact = bool((decided == sent).all())
    print(f"selftest: decoder, {errors} errors, converged {bool(converged[0])} in {int(iterations[0])} iterations, "
          f"exact {exact}, {time.monotonic() - begin:.2f} s")
    if not (converged[0] and exact):
        print("selftest: FAILED: the decoder did not correct the word")
        failures += 1

    if failures:
        print(f"selftest: FAILED: {failures} check(s)")
        return 1
    print("selftest: PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Floating-point sum-product yardstick for the code table.")
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--selftest", action="store_true", help="check the encoder and the decoder")
    mode.add_argument("--find-ber", action="store_true", help="find the largest raw BER with every codeword corrected")
    parser.add_argument("--matrix", type=Path, default=DEFAULT_MATRIX, help="base matrix text file")
    parser.add_argument("--codewords", type=int, default=FIND_CODEWORDS)
    parser.add_argument("--seed", type=int, default=FIND_SEED)
    parser.add_argument("--iterations", type=int, default=MAX_ITERATIONS)
    parser.add_argument("--jobs", type=int, default=0, help="worker processes (default: up to 8)")
    args = parser.parse_args()
    if args.selftest:
        return selftest(args)
    return find_ber(args)


if __name__ == "__main__":
    sys.exit(main())
