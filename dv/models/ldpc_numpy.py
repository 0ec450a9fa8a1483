#!/usr/bin/env python3
# Floating-point LDPC yardstick

import argparse
import math
import multiprocessing
import os
import sys
import time
from pathlib import Path
from statistics import NormalDist

import numpy as np

Z = 256
Z_2K = 128
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
DEFAULT_MATRIX = CASES / "base_matrix.txt"
MATRIX_2K = CASES / "base_matrix_2k.txt"
MAX_ITERATIONS = 32
FIND_CODEWORDS = 500
FIND_SEED = 1
FIND_SEED_2K = 6

# Decode in small batches so that a failing grid point stops early
BATCH_WORDS = 8

# Reference raw bit error rates, fixed once by --find-ber
REFERENCE_BER = 0.0156
REFERENCE_BER_2K = 0.0141

# Raw bit error rates tried by --find-ber, 0.0001 to 0.0300
BER_GRID = [round(k * 1e-4, 4) for k in range(1, 301)]

# Read windows around the threshold, in units of the signal amplitude
WINDOW_1 = 0.22
WINDOW_2 = 0.53
WINDOW_STEP = 0.005
WINDOW_ROUNDING = 0.01

# Windows of a 4-level read, chosen together from the channel
WINDOWS_4 = (0.16, 0.35, 0.64)

# Bins of a read: bit 0 hard, bits 1 to 3 the soft bits of levels 1 to 3
BINS = 8
BINS_4 = 16

# One LLR unit in nats, the accuracy study's choice
LLR_UNIT = 0.625
LLR_LIMIT = 15

# Payload layout of each code, in bytes: user data, protection information,
# controller metadata and the CRC-32C over everything before it
PAYLOAD_LAYOUTS = {
    "4k": {"user": 4096, "protection": 8, "metadata": 116, "crc": 4},
    "2k": {"user": 2048, "protection": 8, "metadata": 52, "crc": 4},
}

# Codes by name: lifting size, base matrix, seed of the reference codewords and reference rate
CODES = {
    "4k": {"z": Z, "matrix": DEFAULT_MATRIX, "seed": FIND_SEED, "reference_ber": REFERENCE_BER},
    "2k": {"z": Z_2K, "matrix": MATRIX_2K, "seed": FIND_SEED_2K, "reference_ber": REFERENCE_BER_2K},
}

# Keep phi finite: inputs below PHI_MIN would give infinity
PHI_MIN = 1e-12
PHI_MAX = 60.0


def load_base_matrix(path=DEFAULT_MATRIX, z=Z):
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
    if ((base < -1) | (base >= z)).any():
        raise ValueError(f"{path}: shift out of range")
    return base


def load_code(name="4k", matrix=None):
    """Code of the given name, from its own base matrix unless another file is named."""
    spec = CODES[name]
    return Code(load_base_matrix(matrix or spec["matrix"], spec["z"]), spec["z"])


class Code:
    """Quasi-cyclic code with a dual-diagonal parity part, from its base matrix."""

    def __init__(self, base, z=Z):
        self.base = base
        self.z = z
        self.layers, self.columns = base.shape
        self.info_columns = self.columns - self.layers
        self.n = self.columns * z
        self.k = self.info_columns * z
        self.weight3_column = self.info_columns

        # Build the gather index of every layer: row k, lane r reads bit (r + s) of column c
        lanes = np.arange(z)
        self.layer_columns = []
        self.layer_shifts = []
        self.gather = []
        for layer in range(self.layers):
            columns = np.flatnonzero(base[layer] >= 0)
            shifts = base[layer, columns]
            self.layer_columns.append(columns)
            self.layer_shifts.append(shifts)
            self.gather.append(columns[:, None] * z + (lanes[None, :] + shifts[:, None]) % z)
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
        z = self.z
        info = np.asarray(info, dtype=np.uint8)
        batch = info.shape[0]
        word = np.zeros((batch, self.n), dtype=np.uint8)
        word[:, : self.k] = info

        # Sum the information part of every layer
        partial = np.zeros((self.layers, batch, z), dtype=np.uint8)
        for layer in range(self.layers):
            keep = self.layer_columns[layer] < self.info_columns
            gathered = word[:, self.gather[layer][keep]]
            partial[layer] = np.bitwise_xor.reduce(gathered, axis=1)

        # Solve the weight-3 column from the sum of all layers
        weight3 = np.bitwise_xor.reduce(partial, axis=0)
        word[:, self.weight3_column * z : (self.weight3_column + 1) * z] = weight3

        # Back-substitute down the dual diagonal
        for layer in range(self.layers - 1):
            rhs = partial[layer].copy()
            for column, shift in zip(self.layer_columns[layer], self.layer_shifts[layer]):
                if self.weight3_column <= column < self.weight3_column + 1 + layer:
                    rhs ^= np.roll(word[:, column * z : (column + 1) * z], -int(shift), axis=1)
            column = self.weight3_column + 1 + layer
            word[:, column * z : (column + 1) * z] = rhs
        return word

    def syndrome(self, word):
        """Check sums of a (batch, n) array of bits, in (batch, layers * z) order."""
        z = self.z
        word = np.asarray(word, dtype=np.uint8)
        out = np.empty((word.shape[0], self.layers * z), dtype=np.uint8)
        for layer in range(self.layers):
            out[:, layer * z : (layer + 1) * z] = np.bitwise_xor.reduce(word[:, self.gather[layer]], axis=1)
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
        messages = [np.zeros((len(active), len(c), self.z)) for c in self.layer_columns]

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


def noise_sigma(p):
    """Noise deviation of the Gaussian channel whose hard decisions have error rate p."""
    return 1.0 / NormalDist().inv_cdf(1.0 - p)


def read_windows(levels):
    """Windows of the soft levels of a read with the given sense count, innermost first."""
    if levels == 4:
        return list(WINDOWS_4)
    return [WINDOW_1, WINDOW_2][: levels - 1]


def window_edges(levels):
    """Non-negative edges of the read cells of a read with the given sense count."""
    return [0.0] + read_windows(levels) + [math.inf]


def cell_probabilities(sigma, levels):
    """Probabilities of the cells on the bit-0 side for a sent 0 and for a sent 1."""
    edges = window_edges(levels)
    normal = NormalDist()
    sent_zero = []
    sent_one = []
    for low, high in zip(edges[:-1], edges[1:]):
        sent_zero.append(normal.cdf((high - 1.0) / sigma) - normal.cdf((low - 1.0) / sigma))
        sent_one.append(normal.cdf((high + 1.0) / sigma) - normal.cdf((low + 1.0) / sigma))
    return np.array(sent_zero), np.array(sent_one)


def cell_soft_bits(levels):
    """Soft bits {s3, s2, s1} of each cell on one side, innermost first."""
    return [0b000, 0b001, 0b011, 0b111][:levels]


def bin_llr(sigma, levels):
    """Exact natural-log LLR of each bin, 8 bins up to sense count 3 and 16 at sense count 4.

    The cells of a side are, from the threshold out, {s3, s2, s1} = 000, 001,
    011 and 111. A bin that the read cannot produce takes the LLR of the
    outermost cell on its side, as the register defaults do.
    """
    sent_zero, sent_one = cell_probabilities(sigma, levels)
    cell_llr = np.log(sent_zero / sent_one)
    soft_bits = cell_soft_bits(levels)
    bins = BINS_4 if levels == 4 else BINS
    table = np.zeros(bins)
    for soft in range(bins // 2):
        if soft in soft_bits:
            magnitude = cell_llr[soft_bits.index(soft)]
        else:
            magnitude = cell_llr[-1]
        table[soft << 1] = magnitude
        table[(soft << 1) | 1] = -magnitude
    return table


def quantize_llr(table):
    """Round natural-log LLRs to LLR units, halves away from zero, and clamp to +/-15."""
    scaled = np.asarray(table) / LLR_UNIT
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -LLR_LIMIT, LLR_LIMIT).astype(np.int64)


def read_bins(sent, noise, sigma, levels=3):
    """Bins of the cells read for bits sent, with unit-deviation noise scaled by sigma."""
    received = 1.0 - 2.0 * sent.astype(np.float64) + sigma * noise
    magnitude = np.abs(received)
    bins = (received < 0).astype(np.uint8)
    for level, window in enumerate(read_windows(levels), 1):
        bins |= (magnitude > window).astype(np.uint8) << level
    return bins


def _information_terms(sent_zero, sent_one):
    """Mutual information in bits from the cell probabilities of one side, by symmetry."""
    mean = 0.5 * (sent_zero + sent_one)
    total = 0.0
    for p in (sent_zero, sent_one):
        safe = np.where(p > 0, p, 1.0)
        total = total + np.where(p > 0, p * np.log2(safe / np.where(p > 0, mean, 1.0)), 0.0)
    return total


def best_windows(sigma):
    """Windows that maximize the mutual information of a 3-level read, on a grid of 0.005."""
    grid = np.arange(1, int(round(1.0 / WINDOW_STEP))) * WINDOW_STEP
    normal = NormalDist()
    zero_cdf = np.array([normal.cdf((w - 1.0) / sigma) for w in grid])
    one_cdf = np.array([normal.cdf((w + 1.0) / sigma) for w in grid])
    zero_origin = normal.cdf(-1.0 / sigma)
    one_origin = normal.cdf(1.0 / sigma)

    # Sum the three cells for every pair of windows
    inner = _information_terms(zero_cdf - zero_origin, one_cdf - one_origin)[:, None]
    middle = _information_terms(zero_cdf[None, :] - zero_cdf[:, None], one_cdf[None, :] - one_cdf[:, None])
    outer = _information_terms(1.0 - zero_cdf, 1.0 - one_cdf)[None, :]
    information = inner + middle + outer
    information[np.tril_indices(len(grid))] = -1.0
    first, second = np.unravel_index(np.argmax(information), information.shape)
    return float(information[first, second]), float(grid[first]), float(grid[second])


def best_windows_4(sigma):
    """Three windows that together maximize the mutual information of a 4-level read, on a grid of 0.005."""
    grid = np.arange(1, int(round(1.0 / WINDOW_STEP))) * WINDOW_STEP
    normal = NormalDist()
    zero_cdf = np.array([normal.cdf((w - 1.0) / sigma) for w in grid])
    one_cdf = np.array([normal.cdf((w + 1.0) / sigma) for w in grid])

    # Sum the four cells for every ordered triple of windows
    inner = _information_terms(zero_cdf - normal.cdf(-1.0 / sigma), one_cdf - normal.cdf(1.0 / sigma))
    between = _information_terms(zero_cdf[None, :] - zero_cdf[:, None], one_cdf[None, :] - one_cdf[:, None])
    outer = _information_terms(1.0 - zero_cdf, 1.0 - one_cdf)
    information = (inner[:, None, None] + between[:, :, None] + between[None, :, :] + outer[None, None, :])
    index = np.arange(len(grid))
    ordered = (index[:, None, None] < index[None, :, None]) & (index[None, :, None] < index[None, None, :])
    information[~ordered] = -1.0
    first, second, third = np.unravel_index(np.argmax(information), information.shape)
    return float(information[first, second, third]), [float(grid[k]) for k in (first, second, third)]


def codeword_stream(code, index, seed):
    """Information bits and unit-deviation channel noise of codeword index, drawn from the seed."""
    rng = np.random.default_rng(np.random.SeedSequence(seed, spawn_key=(index,)))
    info = rng.integers(0, 2, size=code.k, dtype=np.uint8)
    noise = rng.standard_normal(code.n)
    return info, noise


# Worker state, filled once per process
_worker = {}


def _worker_init(name, matrix, seed, stop):
    code = load_code(name, matrix)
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
    sigma = noise_sigma(p)
    bins = read_bins(sent, np.stack([words[i][1] for i in indices]), sigma)
    llr = bin_llr(sigma, 3)[bins]
    decided, converged, iterations = code.decode(llr, max_iterations)
    correct = converged & (decided == sent).all(axis=1)
    flips = int(((bins & 1) != sent).sum())
    return len(indices), int(correct.sum()), int(iterations.max()), flips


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
    code_length = load_code(args.code, args.matrix).n
    batch_count = (args.codewords + BATCH_WORDS - 1) // BATCH_WORDS
    batches = [indices[b::batch_count] for b in range(batch_count) if indices[b::batch_count]]
    print(f"find-ber: code {args.code}, {args.codewords} codewords from seed {args.seed}, {args.iterations} iterations, "
          f"{jobs} processes, grid {BER_GRID[0]} to {BER_GRID[-1]} in steps of {BER_GRID[1] - BER_GRID[0]:.4f}")
    print(f"find-ber: Gaussian channel read with windows {WINDOW_1} and {WINDOW_2}, "
          f"3-level bins given their exact LLRs")
    context = multiprocessing.get_context("fork")
    stop = context.Event()
    with context.Pool(jobs, initializer=_worker_init, initargs=(args.code, args.matrix and str(args.matrix), args.seed, stop)) as pool:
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
    cpu = time.process_time() + sum(os.times()[2:4])
    print(f"find-ber: code {args.code}: largest raw BER with all {args.codewords} codewords corrected: "
          f"{BER_GRID[low]:.4f} (fails at {BER_GRID[high]:.4f})")
    print(f"find-ber: finished in {elapsed:.0f} s, {cpu:.0f} CPU seconds")

    # Compare with the committed reference rate
    reference = CODES[args.code]["reference_ber"]
    if args.matrix or args.seed != CODES[args.code]["seed"] or args.codewords != FIND_CODEWORDS \
            or args.iterations != MAX_ITERATIONS:
        print("find-ber: not the reference settings, the committed rate is not compared")
    elif reference is None or abs(reference - BER_GRID[low]) > 1e-9:
        print(f"find-ber: FAILED: the model's reference rate for code {args.code} is {reference}")
        return 1
    else:
        print(f"find-ber: PASSED: the model's reference rate for code {args.code} is {reference:.4f}")
    return 0


def find_windows(args):
    """Derive the read windows at the noise where the best 3-level read carries the code rate."""
    code = load_code(args.code, args.matrix)
    rate = code.k / code.n
    low, high = 1e-3, 1e-1
    for _ in range(40):
        middle = math.sqrt(low * high)
        if best_windows(noise_sigma(middle))[0] > rate:
            low = middle
        else:
            high = middle
    p = math.sqrt(low * high)
    information, window_1, window_2 = best_windows(noise_sigma(p))
    rounded = [round(w / WINDOW_ROUNDING) * WINDOW_ROUNDING for w in (window_1, window_2)]
    print(f"windows: code rate {code.k}/{code.n} = {rate:.5f}, reached by the best 3-level read at raw BER "
          f"{p:.5f} (sigma {noise_sigma(p):.4f}), mutual information {information:.5f} bits")
    print(f"windows: best windows {window_1:.3f} and {window_2:.3f}, rounded {rounded[0]:.2f} and {rounded[1]:.2f}")
    failures = 0
    if abs(rounded[0] - WINDOW_1) > 1e-9 or abs(rounded[1] - WINDOW_2) > 1e-9:
        print(f"windows: FAILED: the model uses {WINDOW_1} and {WINDOW_2}")
        failures += 1
    else:
        print(f"windows: PASSED: the model uses {WINDOW_1} and {WINDOW_2}")

    # Choose the three windows of a 4-level read at the same noise
    information_4, windows_4 = best_windows_4(noise_sigma(p))
    rounded_4 = [round(w / WINDOW_ROUNDING) * WINDOW_ROUNDING for w in windows_4]
    print(f"windows: best 4-level windows at raw BER {p:.5f}: {' '.join(f'{w:.3f}' for w in windows_4)}, "
          f"mutual information {information_4:.5f} bits, rounded {' '.join(f'{w:.2f}' for w in rounded_4)}")
    if any(abs(a - b) > 1e-9 for a, b in zip(rounded_4, WINDOWS_4)):
        print(f"windows: FAILED: the model uses {' '.join(str(w) for w in WINDOWS_4)} for 4-level reads")
        failures += 1
    else:
        print(f"windows: PASSED: the model uses {' '.join(str(w) for w in WINDOWS_4)} for 4-level reads")
    return 1 if failures else 0


def llr_table(p, levels):
    """5-bit LLR table of a read of the given sense count at raw error rate p."""
    return quantize_llr(bin_llr(noise_sigma(p), levels))


def print_table(args):
    sigma = noise_sigma(args.table)
    for levels in (1, 2, 3, 4):
        exact = bin_llr(sigma, levels) if levels > 1 else np.tile([channel_llr(args.table), -channel_llr(args.table)], 4)
        table = quantize_llr(exact)
        print(f"table: p {args.table:.4f} sigma {sigma:.4f} sense count {levels}: "
              f"exact {' '.join(f'{v:+.3f}' for v in exact)}, 5-bit {' '.join(str(v) for v in table)}")
    return 0


def crc32c(data):
    """CRC-32C, reflected polynomial 0x82F63B78, initial value and final XOR 0xFFFFFFFF."""
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def crc16_t10dif(data):
    """CRC-16/T10-DIF, polynomial 0x8BB7 most significant bit first, initial value 0."""
    crc = 0
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x8BB7 if crc & 0x8000 else crc << 1) & 0xFFFF
    return crc


def build_payload(name, user, application_tag, reference_tag, metadata):
    """Payload bytes of a code: user data, guard and tags, metadata, then the CRC-32C of all before it."""
    layout = PAYLOAD_LAYOUTS[name]
    user = bytes(user)
    metadata = bytes(metadata)
    if len(user) != layout["user"] or len(metadata) != layout["metadata"]:
        raise ValueError(f"code {name} takes {layout['user']} user bytes and {layout['metadata']} metadata bytes")
    protection = crc16_t10dif(user).to_bytes(2, "big") + application_tag.to_bytes(2, "big") \
        + reference_tag.to_bytes(4, "big")
    if len(protection) != layout["protection"]:
        raise ValueError(f"code {name} takes {layout['protection']} bytes of protection information")
    body = user + protection + metadata
    return body + crc32c(body).to_bytes(layout["crc"], "little")


def payload_bits(payload):
    """Information bits of a payload: bit 8 k + i is bit i of byte k."""
    return np.unpackbits(np.frombuffer(bytes(payload), dtype=np.uint8), bitorder="little")


HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def write_word(handle, code, word, cells):
    """Write a codeword's cell values, a hex digit a lane, then its information bits as nibbles."""
    lanes = cells.reshape(code.columns, code.z)[:, ::-1]
    text = np.concatenate([HEX_DIGITS[lanes], np.full((code.columns, 1), ord("\n"), np.uint8)], axis=1)
    handle.write(text.tobytes())
    info = word[: code.k].reshape(code.info_columns, code.z // 4, 4)[:, ::-1, ::-1]
    nibbles = info[:, :, 0] * 8 + info[:, :, 1] * 4 + info[:, :, 2] * 2 + info[:, :, 3]
    text = np.concatenate([HEX_DIGITS[nibbles], np.full((code.info_columns, 1), ord("\n"), np.uint8)], axis=1)
    handle.write(text.tobytes())


def write_words(args):
    """Write the sent information bits and bins of each codeword at one raw error rate.

    A codeword is 145 lines of Z bins (lane Z - 1 first, one hex digit each)
    followed by 132 lines of sent information bits (lane Z - 1 first, Z / 4
    hex digits).
    """
    code = load_code(args.code, args.matrix)
    sigma = noise_sigma(args.write_words)
    begin = time.monotonic()
    flips = 0
    with open(args.out, "wb") as handle:
        handle.write(f"# {args.levels}-level bins of {args.codewords} codewords of seed {args.seed} at raw BER "
                     f"{args.write_words:.4f} (sigma {sigma:.6f}), written by ldpc_numpy.py --write-words\n".encode())
        for first in range(0, args.codewords, BATCH_WORDS):
            indices = list(range(first, min(first + BATCH_WORDS, args.codewords)))
            streams = [codeword_stream(code, i, args.seed) for i in indices]
            sent = code.encode(np.stack([stream[0] for stream in streams]))
            bins = read_bins(sent, np.stack([stream[1] for stream in streams]), sigma, args.levels)
            flips += int(((bins & 1) != sent).sum())
            for word, word_bins in zip(sent, bins):
                write_word(handle, code, word, word_bins)
    print(f"write-words: {args.codewords} codewords at p {args.write_words:.4f} into {args.out}, measured raw BER "
          f"{flips / (args.codewords * code.n):.5f}, {time.monotonic() - begin:.1f} s", flush=True)
    return 0


def selftest(args):
    failures = 0
    code = load_code(args.code, args.matrix)
    rng = np.random.default_rng(args.seed)
    print(f"selftest: code {args.code} of {code.layers} layers, {code.columns} columns, {code.circulants} "
          f"circulants of {code.z} x {code.z}, n = {code.n}, k = {code.k}")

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
    column, lane = divmod(bit, code.z)
    expected = sorted(layer * code.z + (lane - int(shift)) % code.z for layer, shift in enumerate(code.base[:, column]) if shift >= 0)
    print(f"selftest: bit {bit} (column {column}, lane {lane}) reaches checks {flipped}")
    if flipped != expected:
        print(f"selftest: FAILED: expected checks {expected}")
        failures += 1

    # Check the CRCs against their check values
    check_values = (crc32c(b"123456789"), crc16_t10dif(b"123456789"))
    print(f"selftest: CRC-32C check value {check_values[0]:#010x}, CRC-16/T10-DIF {check_values[1]:#06x}")
    if check_values != (0xE3069283, 0xD0DB):
        print("selftest: FAILED: expected 0xe3069283 and 0xd0db")
        failures += 1

    # Encode a payload of the code's layout
    layout = PAYLOAD_LAYOUTS[args.code]
    user = rng.integers(0, 256, size=layout["user"], dtype=np.uint8).tobytes()
    metadata = rng.integers(0, 256, size=layout["metadata"], dtype=np.uint8).tobytes()
    payload = build_payload(args.code, user, 0x1234, 0x89ABCDEF, metadata)
    bits = payload_bits(payload)
    print(f"selftest: payload of {len(payload)} bytes, {len(bits)} bits for k = {code.k}")
    if len(bits) != code.k:
        print("selftest: FAILED: the payload does not fill the information bits")
        failures += 1
        bits = np.resize(bits, code.k)
    words[1] = code.encode(bits[None, :])[0]

    # Correct the payload's word with 20 random errors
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

    # Check the decoded payload's CRC-32C and guard
    decoded = np.packbits(decided[0, : code.k], bitorder="little").tobytes()
    crc_end = len(decoded) - layout["crc"]
    crc_ok = crc32c(decoded[:crc_end]) == int.from_bytes(decoded[crc_end:], "little")
    guard = int.from_bytes(decoded[layout["user"] : layout["user"] + 2], "big")
    guard_ok = guard == crc16_t10dif(decoded[: layout["user"]])
    print(f"selftest: decoded payload CRC-32C {'matches' if crc_ok else 'differs'}, guard {guard:#06x} "
          f"{'matches' if guard_ok else 'differs'}")
    if not (crc_ok and guard_ok):
        print("selftest: FAILED: the decoded payload fails its checks")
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
    mode.add_argument("--windows", action="store_true", help="derive the read windows from the channel")
    mode.add_argument("--table", type=float, metavar="P", help="print the LLR tables at raw BER P")
    mode.add_argument("--write-words", type=float, metavar="P", help="write codewords and bins at raw BER P")
    parser.add_argument("--out", type=Path, help="output file of --write-words")
    parser.add_argument("--code", choices=sorted(CODES), default="4k", help="code: 4k (Z = 256) or 2k (Z = 128)")
    parser.add_argument("--matrix", type=Path, help="base matrix text file (default: that of the code)")
    parser.add_argument("--codewords", type=int, default=FIND_CODEWORDS)
    parser.add_argument("--seed", type=int, help="seed of the codewords (default: the code's reference seed)")
    parser.add_argument("--levels", type=int, choices=[1, 2, 3, 4], default=3, help="sense count of --write-words")
    parser.add_argument("--iterations", type=int, default=MAX_ITERATIONS)
    parser.add_argument("--jobs", type=int, default=0, help="worker processes (default: up to 8)")
    args = parser.parse_args()
    if args.seed is None:
        args.seed = CODES[args.code]["seed"]
    if args.selftest:
        return selftest(args)
    if args.windows:
        return find_windows(args)
    if args.table is not None:
        return print_table(args)
    if args.write_words is not None:
        if args.out is None:
            parser.error("--write-words needs --out")
        return write_words(args)
    return find_ber(args)


if __name__ == "__main__":
    sys.exit(main())
