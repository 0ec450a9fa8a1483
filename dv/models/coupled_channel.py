#!/usr/bin/env python3
# Coupled channel of the neighbor gain

import argparse
import math
import sys
import time
from pathlib import Path
from statistics import NormalDist

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ldpc_numpy as yardstick  # noqa: E402

Z = yardstick.Z

# Coupling of a cell to the neighbor on the next wordline
COUPLING = 0.05
STATE_SPACING = 2.0
NEIGHBOR_STATES = 8
MIDDLE_BOUNDARY = 4

# Neighbor classes as the neighbor plane gives them
NEIGHBOR_LOW = 1
NEIGHBOR_HIGH = 0

# A page of one read threshold has a parity plane of ones
ONE_THRESHOLD_PARITY = 1

# Read offsets tried for the best one, from 0 to the largest raise
OFFSET_STEP = 0.005

# Spawn key beside the codeword's own stream, so that the payload and noise of a codeword are those of
# soft-gain and no existing stream is drawn further
NEIGHBOR_STREAM = 1

BINS = yardstick.BINS
ENTRIES = 2 * BINS

# Bins of a 3-level read that no cell can produce, and the bin whose entry each takes
UNREAD_BINS = {0b100: 0b110, 0b101: 0b111}

# Soft codes {s3 s2 s1} that a 4-level read gives
BINS_4 = yardstick.BINS_4
READ_SOFT_CODES_4 = (0b000, 0b001, 0b011, 0b111)

normal = NormalDist()


def neighbor_raises(coupling=COUPLING):
    """Raise of a cell for each state of its neighbor, in units of the signal amplitude."""
    return coupling * STATE_SPACING * np.arange(NEIGHBOR_STATES)


def neighbor_class(states):
    return np.where(np.asarray(states) < MIDDLE_BOUNDARY, NEIGHBOR_LOW, NEIGHBOR_HIGH)


def table_index(classes, bins, parity=ONE_THRESHOLD_PARITY):
    """Neighbor table entry of each cell, the class XOR parity on top of the bin."""
    return ((np.asarray(classes) ^ parity) << 3) | np.asarray(bins)


def _cdf(values):
    return np.vectorize(normal.cdf)(values)


def mixture_error(offset, sigma, coupling=COUPLING):
    """Hard error rate of the mixture read at the given offset."""
    raises = neighbor_raises(coupling)
    zero_low = _cdf((offset - 1.0 - raises) / sigma)
    one_high = _cdf((raises - 1.0 - offset) / sigma)
    return float(np.mean(0.5 * (zero_low + one_high)))


def offset_grid(coupling=COUPLING):
    steps = int(round(neighbor_raises(coupling)[-1] / OFFSET_STEP))
    return np.arange(steps + 1) * OFFSET_STEP


def best_offset(sigma, coupling=COUPLING):
    """Offset of the grid with the lowest hard error rate of the mixture, the lowest on a tie."""
    grid = offset_grid(coupling)
    errors = np.array([mixture_error(offset, sigma, coupling) for offset in grid])
    return float(grid[int(np.argmin(errors))])


def raw_ber(sigma, coupling=COUPLING):
    return mixture_error(best_offset(sigma, coupling), sigma, coupling)


def noise_sigma(p, coupling=COUPLING):
    """Noise deviation at which the mixture read at its best offset has hard error rate p."""
    low, high = 1e-3, 10.0
    for _ in range(200):
        middle = 0.5 * (low + high)
        if raw_ber(middle, coupling) < p:
            low = middle
        else:
            high = middle
        if high - low < 1e-13:
            break
    return 0.5 * (low + high)


def bin_probabilities(sigma, offset, coupling=COUPLING):
    """P(bin | bit, neighbor state) of a 3-level read around the offset, as a (2, 8, 8) array."""
    raises = neighbor_raises(coupling)
    edges = [-math.inf, -yardstick.WINDOW_2, -yardstick.WINDOW_1, 0.0, yardstick.WINDOW_1, yardstick.WINDOW_2,
             math.inf]
    cell_bins = [0b111, 0b011, 0b001, 0b000, 0b010, 0b110]
    table = np.zeros((2, NEIGHBOR_STATES, BINS))
    for bit, level in ((0, 1.0), (1, -1.0)):
        centre = level + raises - offset
        for low, high, cell in zip(edges[:-1], edges[1:], cell_bins):
            table[bit, :, cell] = _cdf((high - centre) / sigma) - _cdf((low - centre) / sigma)
    return table


def _llr(sent_zero, sent_one):
    """Natural-log LLR of each bin, the unread bins taking the entry of the outermost cell of their side."""
    llr = np.log(sent_zero / np.where(sent_one > 0, sent_one, 1.0))
    for unread, outer in UNREAD_BINS.items():
        llr[unread] = llr[outer]
    return llr


def bin_probabilities4(sigma, offset, coupling=COUPLING):
    """P(bin | bit, neighbor state) of a 4-level read around the offset, as a (2, 8, 16) array."""
    raises = neighbor_raises(coupling)
    windows = yardstick.WINDOWS_4
    edges = [-math.inf] + [-w for w in reversed(windows)] + [0.0] + list(windows) + [math.inf]
    cell_bins = [0b1111, 0b0111, 0b0011, 0b0001, 0b0000, 0b0010, 0b0110, 0b1110]
    table = np.zeros((2, NEIGHBOR_STATES, BINS_4))
    for bit, level in ((0, 1.0), (1, -1.0)):
        centre = level + raises - offset
        for low, high, cell in zip(edges[:-1], edges[1:], cell_bins):
            table[bit, :, cell] = _cdf((high - centre) / sigma) - _cdf((low - centre) / sigma)
    return table


def _llr4(sent_zero, sent_one):
    """Natural-log LLR of each 4-level bin, a bin that no cell gives taking the entry of its outermost cell."""
    llr = np.log(sent_zero / np.where(sent_one > 0, sent_one, 1.0))
    for cell in range(BINS_4):
        if (cell >> 1) not in READ_SOFT_CODES_4:
            llr[cell] = llr[(cell & 1) | 0b1110]
    return llr


def neighbor_llr4(sigma, offset, coupling=COUPLING):
    """Exact LLR of each of the 32 entries of a 4-level neighbor table of a page of one read threshold."""
    probabilities = bin_probabilities4(sigma, offset, coupling)
    classes = neighbor_class(np.arange(NEIGHBOR_STATES))
    table = np.zeros(2 * BINS_4)
    for cls in (NEIGHBOR_LOW, NEIGHBOR_HIGH):
        member = classes == cls
        with np.errstate(divide="ignore", invalid="ignore"):
            llr = _llr4(probabilities[0, member].sum(axis=0), probabilities[1, member].sum(axis=0))
        table[((cls ^ ONE_THRESHOLD_PARITY) << 4) + np.arange(BINS_4)] = llr
    return table


def plain_llr(sigma, offset, coupling=COUPLING):
    """Exact LLR of each bin over the whole mixture."""
    probabilities = bin_probabilities(sigma, offset, coupling)
    with np.errstate(divide="ignore", invalid="ignore"):
        return _llr(probabilities[0].mean(axis=0), probabilities[1].mean(axis=0))


def neighbor_llr(sigma, offset, coupling=COUPLING):
    """Exact LLR of each entry of the neighbor table of a page of one read threshold."""
    probabilities = bin_probabilities(sigma, offset, coupling)
    classes = neighbor_class(np.arange(NEIGHBOR_STATES))
    table = np.zeros(ENTRIES)
    for cls in (NEIGHBOR_LOW, NEIGHBOR_HIGH):
        member = classes == cls
        with np.errstate(divide="ignore", invalid="ignore"):
            llr = _llr(probabilities[0, member].sum(axis=0), probabilities[1, member].sum(axis=0))
        entries = table_index(cls, np.arange(BINS))
        table[entries] = llr
    return table


def point(p, coupling=COUPLING):
    """Noise, read offset and exact tables of raw error rate p."""
    sigma = noise_sigma(p, coupling)
    offset = best_offset(sigma, coupling)
    return sigma, offset, plain_llr(sigma, offset, coupling), neighbor_llr(sigma, offset, coupling)


def harness_tables(p, coupling=COUPLING):
    """5-bit plain and neighbor tables of rate p, the plain one repeated over both classes."""
    _, _, plain, neighbor = point(p, coupling)
    plain = yardstick.quantize_llr(plain)
    return np.tile(plain, 2), yardstick.quantize_llr(neighbor)


def coupled_stream(code, index, seed):
    """Payload and unit-deviation noise of codeword index of the seed, and neighbor states of its own."""
    info, noise = yardstick.codeword_stream(code, index, seed)
    rng = np.random.default_rng(np.random.SeedSequence(seed, spawn_key=(index, NEIGHBOR_STREAM)))
    states = rng.integers(0, NEIGHBOR_STATES, size=code.n)
    return info, noise, states


def read_cells(sent, noise, states, sigma, offset, coupling=COUPLING):
    """3-level bins and neighbor classes of the cells read around the offset."""
    received = 1.0 - 2.0 * sent.astype(np.float64) + neighbor_raises(coupling)[states] + sigma * noise - offset
    magnitude = np.abs(received)
    bins = (received < 0).astype(np.uint8)
    bins |= (magnitude > yardstick.WINDOW_1).astype(np.uint8) << 1
    bins |= (magnitude > yardstick.WINDOW_2).astype(np.uint8) << 2
    return bins, neighbor_class(states).astype(np.uint8)


def information(sent_zero, sent_one):
    """Mutual information in bits of equiprobable bits read through the given output probabilities."""
    mean = 0.5 * (sent_zero + sent_one)
    total = 0.0
    for probability in (sent_zero, sent_one):
        keep = probability > 0
        total += 0.5 * float(np.sum(probability[keep] * np.log2(probability[keep] / mean[keep])))
    return total


def print_tables(p, sigma, coupling):
    offset = best_offset(sigma, coupling)
    plain = plain_llr(sigma, offset, coupling)
    neighbor = neighbor_llr(sigma, offset, coupling)
    probabilities = bin_probabilities(sigma, offset, coupling)
    classes = neighbor_class(np.arange(NEIGHBOR_STATES))
    split = [np.concatenate([probabilities[bit, classes == cls].sum(axis=0) / NEIGHBOR_STATES
                             for cls in (NEIGHBOR_LOW, NEIGHBOR_HIGH)]) for bit in (0, 1)]
    asked = f" (asked {p:.4f})" if p is not None else ""
    print(f"tables: coupling {coupling}, sigma {sigma:.6f}, best offset {offset:.3f}, "
          f"raw BER {raw_ber(sigma, coupling):.5f}{asked}")
    alone = information(probabilities[0].mean(axis=0), probabilities[1].mean(axis=0))
    print(f"tables: mutual information {alone:.5f} bit with the bin alone, "
          f"{information(split[0], split[1]):.5f} bit with the class and the bin")
    print(f"tables: plain exact {' '.join(f'{v:+.3f}' for v in plain)}")
    print(f"tables: plain 5-bit {' '.join(str(v) for v in yardstick.quantize_llr(plain))}")
    for half in (0, 1):
        entries = slice(half * BINS, (half + 1) * BINS)
        print(f"tables: neighbor entries {half * BINS} to {half * BINS + BINS - 1} exact "
              f"{' '.join(f'{v:+.3f}' for v in neighbor[entries])}")
        print(f"tables: neighbor entries {half * BINS} to {half * BINS + BINS - 1} 5-bit "
              f"{' '.join(str(v) for v in yardstick.quantize_llr(neighbor[entries]))}")
    neighbor4 = neighbor_llr4(sigma, offset, coupling)
    for half in (0, 1):
        entries = slice(half * BINS_4, (half + 1) * BINS_4)
        print(f"tables: 4-level neighbor entries {half * BINS_4} to {half * BINS_4 + BINS_4 - 1} exact "
              f"{' '.join(f'{v:+.3f}' for v in neighbor4[entries])}")
        print(f"tables: 4-level neighbor entries {half * BINS_4} to {half * BINS_4 + BINS_4 - 1} 5-bit "
              f"{' '.join(str(v) for v in yardstick.quantize_llr(neighbor4[entries]))}")


def write_words(args):
    """Write the sent information bits and neighbor table entries of each codeword at one raw error rate.

    The layout is that of ldpc_numpy.py --write-words, with the 4-bit neighbor
    table entry of each cell in place of its bin.
    """
    code = yardstick.Code(yardstick.load_base_matrix(args.matrix))
    sigma = noise_sigma(args.write_words)
    offset = best_offset(sigma)
    begin = time.monotonic()
    flips = 0
    with open(args.out, "wb") as handle:
        handle.write(f"# neighbor table entries of {args.codewords} codewords of seed {args.seed} at raw BER "
                     f"{args.write_words:.4f} (sigma {sigma:.6f}, offset {offset:.3f}, coupling {COUPLING}), "
                     f"written by coupled_channel.py --write-words\n".encode())
        for first in range(0, args.codewords, yardstick.BATCH_WORDS):
            indices = list(range(first, min(first + yardstick.BATCH_WORDS, args.codewords)))
            streams = [coupled_stream(code, i, args.seed) for i in indices]
            sent = code.encode(np.stack([stream[0] for stream in streams]))
            bins, classes = read_cells(sent, np.stack([stream[1] for stream in streams]),
                                       np.stack([stream[2] for stream in streams]), sigma, offset)
            flips += int(((bins & 1) != sent).sum())
            entries = table_index(classes, bins)
            for word, word_entries in zip(sent, entries):
                yardstick.write_word(handle, code, word, word_entries)
    print(f"write-words: {args.codewords} codewords at p {args.write_words:.4f} into {args.out}, measured raw BER "
          f"{flips / (args.codewords * code.n):.5f}, {time.monotonic() - begin:.1f} s", flush=True)
    return 0


def monte_carlo_llr(counts):
    """Counted LLR of each entry from a (2, entries) array of counts, with its standard error."""
    llr = np.log(counts[0] / counts[1])
    error = np.sqrt(1.0 / counts[0] + 1.0 / counts[1])
    return llr, error


def selftest(args):
    failures = 0

    def check(passed, text):
        nonlocal failures
        print(f"selftest: {'passed' if passed else 'FAILED'}: {text}", flush=True)
        failures += not passed

    code = yardstick.Code(yardstick.load_base_matrix(args.matrix))
    reference = yardstick.REFERENCE_BER

    # Coupling 0 gives back the Gaussian channel of the accuracy reference
    sigma = noise_sigma(reference, 0.0)
    offset = best_offset(sigma, 0.0)
    check(abs(sigma - yardstick.noise_sigma(reference)) < 1e-9,
          f"coupling 0, sigma {sigma:.9f} at {reference}, Gaussian channel {yardstick.noise_sigma(reference):.9f}")
    check(offset == 0.0 and abs(raw_ber(sigma, 0.0) - reference) < 1e-12,
          f"coupling 0, best offset {offset}, raw BER {raw_ber(sigma, 0.0):.9f}")
    exact = yardstick.bin_llr(yardstick.noise_sigma(reference), 3)
    plain = plain_llr(sigma, offset, 0.0)
    neighbor = neighbor_llr(sigma, offset, 0.0)
    check(np.abs(plain - exact).max() < 1e-9, f"coupling 0, plain table {np.round(plain, 3).tolist()} "
          f"against the 3-level bin LLRs {np.round(exact, 3).tolist()}")
    check(np.abs(neighbor - np.tile(exact, 2)).max() < 1e-9, "coupling 0, both halves of the neighbor table equal "
          "the 3-level bin LLRs")
    fixed = yardstick.quantize_llr(exact).tolist()
    check(harness_tables(reference, 0.0)[1].tolist() == fixed * 2, f"coupling 0, 5-bit tables {fixed} twice")

    # Coupling 0 reads the bins of ldpc_numpy.py --write-words
    indices = [0, 1]
    streams = [coupled_stream(code, i, args.seed) for i in indices]
    sent = code.encode(np.stack([stream[0] for stream in streams]))
    noise = np.stack([stream[1] for stream in streams])
    states = np.stack([stream[2] for stream in streams])
    bins, _ = read_cells(sent, noise, states, sigma, offset, 0.0)
    expected = yardstick.read_bins(sent, noise, yardstick.noise_sigma(reference), 3)
    check((bins == expected).all(), f"coupling 0, bins of codewords 0 and 1 of seed {args.seed} equal the "
          f"Gaussian channel's")
    check(np.bincount(states.ravel(), minlength=NEIGHBOR_STATES).min() > 0.12 * states.size,
          f"neighbor states of codewords 0 and 1 spread over every state "
          f"{np.bincount(states.ravel(), minlength=NEIGHBOR_STATES).tolist()}")
    _, own_noise = yardstick.codeword_stream(code, 0, args.seed)
    check((own_noise == noise[0]).all(), "codeword 0 keeps the noise of its own stream")

    # The best offset lies where the raise's symmetry puts it, its mean
    middle = float(np.mean(neighbor_raises()))
    for p in (0.005, reference, 0.025):
        sigma = noise_sigma(p)
        offset = best_offset(sigma)
        check(abs(offset - middle) < 1e-9 and abs(raw_ber(sigma) - p) < 1e-10,
              f"coupling {COUPLING}, p {p}: sigma {sigma:.6f}, best offset {offset:.3f} (mean raise {middle:.3f}), "
              f"raw BER {raw_ber(sigma):.9f}")
        plain = plain_llr(sigma, offset)
        neighbor = neighbor_llr(sigma, offset)
        check(np.abs(plain[0::2] + plain[1::2]).max() < 1e-9, f"p {p}: the plain table is odd in the hard bit")
        low = neighbor[table_index(NEIGHBOR_LOW, np.arange(BINS))]
        high = neighbor[table_index(NEIGHBOR_HIGH, np.arange(BINS) ^ 1)]
        check(np.abs(low + high).max() < 1e-9, f"p {p}: the high class mirrors the low class")

    # Count the tables on drawn cells at the reference noise
    sigma = yardstick.noise_sigma(reference)
    offset = best_offset(sigma)
    cells = args.cells
    rng = np.random.default_rng(np.random.SeedSequence(args.seed, spawn_key=(2 ** 20, NEIGHBOR_STREAM)))
    bits = rng.integers(0, 2, size=cells)
    states = rng.integers(0, NEIGHBOR_STATES, size=cells)
    bins, classes = read_cells(bits, rng.standard_normal(cells), states, sigma, offset)
    measured = float(((bins & 1) != bits).mean())
    expected_ber = raw_ber(sigma)
    spread = math.sqrt(expected_ber * (1.0 - expected_ber) / cells)
    check(abs(measured - expected_ber) < 4.0 * spread,
          f"{cells} drawn cells at sigma {sigma:.6f}: raw BER {measured:.5f}, exact {expected_ber:.5f}")
    check(not np.isin(bins, list(UNREAD_BINS)).any(), "no drawn cell reads an unread bin")
    entries = table_index(classes, bins)
    for name, index, exact, size in (("plain", bins, plain_llr(sigma, offset), BINS),
                                     ("neighbor", entries, neighbor_llr(sigma, offset), ENTRIES)):
        counts = np.stack([np.bincount(index[bits == bit], minlength=size) for bit in (0, 1)]).astype(float)
        read = counts.min(axis=0) > 0
        llr, error = monte_carlo_llr(counts[:, read])
        worst = np.abs(llr - exact[read]) / error
        check(worst.max() < 4.5, f"{name} table counted over {int(read.sum())} entries, largest distance "
              f"{worst.max():.2f} standard errors; counted {' '.join(f'{v:+.2f}' for v in llr)}")

    if failures:
        print(f"selftest: FAILED: {failures} check(s)")
        return 1
    print("selftest: PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Coupled channel of the neighbor gain.")
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--selftest", action="store_true", help="check the channel against coupling 0 and a count")
    mode.add_argument("--tables", type=float, metavar="P",
                      help="print the tables at raw BER P of the coupled channel")
    mode.add_argument("--reference-tables", action="store_true",
                      help="print the tables at the noise of the uncoupled reference rate")
    mode.add_argument("--write-words", type=float, metavar="P", help="write codewords and table entries at raw BER P")
    parser.add_argument("--out", type=Path, help="output file of --write-words")
    parser.add_argument("--matrix", type=Path, default=yardstick.DEFAULT_MATRIX, help="base matrix text file")
    parser.add_argument("--codewords", type=int, default=yardstick.FIND_CODEWORDS)
    parser.add_argument("--seed", type=int, default=yardstick.FIND_SEED)
    parser.add_argument("--cells", type=int, default=4_000_000, help="cells drawn by the self-test's count")
    args = parser.parse_args()
    if args.selftest:
        return selftest(args)
    if args.tables is not None:
        print_tables(args.tables, noise_sigma(args.tables), COUPLING)
        return 0
    if args.reference_tables:
        print_tables(None, yardstick.noise_sigma(yardstick.REFERENCE_BER), COUPLING)
        return 0
    if args.out is None:
        parser.error("--write-words needs --out")
    return write_words(args)


if __name__ == "__main__":
    sys.exit(main())
