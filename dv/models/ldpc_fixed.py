#!/usr/bin/env python3
# Fixed-point model of the decoder core

import argparse
import math
import re
import sys
import time
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ldpc_numpy as yardstick  # noqa: E402

Z = yardstick.Z
ROOT = Path(__file__).resolve().parents[2]
CODE_PACKAGE = ROOT / "rtl" / "pkg" / "ndb_code_pkg.sv"

MESSAGE_LIMIT = 15
# Largest |v| that the corrected mode's running sums take
RUNNING_LIMIT = 31
POSTERIOR_LIMIT = 127
STOP_LAYERS = 13
MAX_CAP = 32

# Check-node modes
OFFSET_MIN_SUM = "oms"
CORRECTED_MINIMA = "minima"
CORRECTED_RUNNING = "running"

# Rounding of the Jacobian table
NEAREST = "nearest"
FLOOR = "floor"

SCHEDULE_ENTRY = re.compile(r"'\{8'd(\d+),\s*8'd(\d+),\s*8'd(\d+),\s*8'd(\d+),\s*1'b([01]),\s*1'b([01]),\s*1'b([01])\}")


@dataclass(frozen=True)
class Arithmetic:
    """Settings of one decode.

    The unit is in nats. The fine bits, the rounding of the Jacobian table and
    the input limit of the running sums apply to the corrected mode only, and
    the offset is beta or beta_c.
    """

    unit: float = 0.25
    fine: int = 0
    mode: str = OFFSET_MIN_SUM
    offset: int = 1
    rounding: str = NEAREST
    limit: int = MESSAGE_LIMIT

    def label(self):
        if self.mode == OFFSET_MIN_SUM:
            return f"u {self.unit:g} oms beta {self.offset}"
        if self.mode == CORRECTED_MINIMA:
            return f"u {self.unit:g} minima beta_c {self.offset}"
        extra = "" if self.rounding == NEAREST else f" J {self.rounding}"
        extra += "" if self.limit == MESSAGE_LIMIT else f" input {self.limit}"
        return f"u {self.unit:g} running F {self.fine} beta_c {self.offset}{extra}"


# Arithmetic of the core before the accuracy study, with the OFFSETS reset value
BEFORE_STUDY = {
    OFFSET_MIN_SUM: Arithmetic(0.25, 0, OFFSET_MIN_SUM, 1),
    "corrected": Arithmetic(0.25, 0, CORRECTED_MINIMA, 0),
}


# Candidates of the accuracy study that lasted its pruning rounds on the training seeds
STUDY_FINALISTS = tuple(
    [Arithmetic(0.5, f, CORRECTED_RUNNING, 0, NEAREST, RUNNING_LIMIT) for f in (0, 1, 2)]
    + [Arithmetic(0.5, 1, CORRECTED_RUNNING, 1, FLOOR, RUNNING_LIMIT),
       Arithmetic(0.5, 2, CORRECTED_RUNNING, 0, FLOOR, RUNNING_LIMIT),
       Arithmetic(0.625, 0, OFFSET_MIN_SUM, 1)]
    + [Arithmetic(0.625, f, CORRECTED_RUNNING, 0, NEAREST, RUNNING_LIMIT) for f in (0, 1, 2)]
    + [Arithmetic(0.75, 2, CORRECTED_RUNNING, 0, NEAREST, RUNNING_LIMIT)]
)


# Arithmetic chosen by the accuracy study, with beta and beta_c as the OFFSETS reset value
STUDY_CHOICE = {
    OFFSET_MIN_SUM: Arithmetic(0.625, 0, OFFSET_MIN_SUM, 1),
    "corrected": Arithmetic(0.625, 2, CORRECTED_RUNNING, 0, NEAREST, RUNNING_LIMIT),
}


def jacobian_table(unit, fine, rounding=NEAREST, limit=MESSAGE_LIMIT):
    """J(x) = 2^F / u ln(1 + exp(-x u / 2^F)) for x from 0 to 2 limit 2^F, rounded halves up or down."""
    scale = 1 << fine
    x = np.arange(2 * limit * scale + 1, dtype=np.float64)
    exact = scale / unit * np.log1p(np.exp(-x * unit / scale))
    if rounding == FLOOR:
        return np.floor(exact).astype(np.int32)
    return np.floor(exact + 0.5).astype(np.int32)


def quantize(table, unit):
    """Natural-log LLRs in units of u, halves away from zero, clamped to +/-15."""
    scaled = np.asarray(table, dtype=np.float64) / unit
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, -MESSAGE_LIMIT, MESSAGE_LIMIT).astype(np.int64)


def soft_table(p, unit, levels=3):
    """Table of a read of the given sense count from the exact bin LLRs at raw error rate p."""
    return quantize(yardstick.bin_llr(yardstick.noise_sigma(p), levels), unit)


def hard_table(p, unit):
    """Table of a hard read from the exact channel LLR at raw error rate p."""
    magnitude = yardstick.channel_llr(p)
    return quantize(np.tile([magnitude, -magnitude], yardstick.BINS // 2), unit)


def refit_constant(unit):
    return int(round(256 * math.log(2) / unit))


def load_schedule(path=CODE_PACKAGE, name="SCHEDULE"):
    """Circulants of every layer in schedule order, as (column, shift) pairs, from a table of the code package."""
    text = Path(path).read_text()
    start = text.find(f" {name}[CODE_CIRCULANTS] = ")
    if start < 0:
        raise ValueError(f"{path}: no table {name}")
    table = text[start : text.index("};", start)]
    layers = [[]]
    for match in SCHEDULE_ENTRY.finditer(table):
        layers[-1].append((int(match.group(1)), int(match.group(2))))
        if match.group(7) == "1":
            layers.append([])
    if layers[-1]:
        raise ValueError(f"{path}: the last schedule entry does not end its layer")
    return layers[:-1]


class FixedDecoder:
    """Batched, bit-exact model of the layered decoding, stop rule and check pass."""

    def __init__(self, code, schedule):
        if len(schedule) != code.layers:
            raise ValueError(f"schedule has {len(schedule)} layers, the code {code.layers}")
        for layer, entries in enumerate(schedule):
            expected = {(int(c), int(s)) for c, s in zip(code.layer_columns[layer], code.layer_shifts[layer])}
            if set(entries) != expected or len(entries) != len(expected):
                raise ValueError(f"schedule of layer {layer} does not match the base matrix")
        self.code = code
        self.schedule = schedule
        lanes = np.arange(Z)
        self.gather = [np.array([c * Z + (lanes + s) % Z for c, s in entries]) for entries in schedule]
        self._tables = {}

    def _jacobian(self, arithmetic):
        key = (arithmetic.unit, arithmetic.fine, arithmetic.rounding, arithmetic.limit)
        if key not in self._tables:
            self._tables[key] = jacobian_table(*key)
        return self._tables[key]

    def _check_node(self, v, arithmetic):
        """New message magnitudes of a (batch, weight, Z) array of variable-to-check messages."""
        magnitude = np.minimum(np.abs(v), MESSAGE_LIMIT).astype(np.int32)
        index = np.argmin(magnitude, axis=1)
        min1 = np.take_along_axis(magnitude, index[:, None, :], axis=1)[:, 0, :]
        min2 = np.partition(magnitude, 1, axis=1)[:, 1, :]
        is_index = np.arange(magnitude.shape[1])[None, :, None] == index[:, None, :]
        offset = arithmetic.offset

        if arithmetic.mode == OFFSET_MIN_SUM:
            at_index = np.maximum(min2 - offset, 0)
            elsewhere = np.maximum(min1 - offset, 0)
        elif arithmetic.mode == CORRECTED_MINIMA:
            jacobian = self._jacobian(arithmetic)
            at_index = np.maximum(min2 - offset, 0)
            elsewhere = np.maximum(min1 + jacobian[min1 + min2] - jacobian[min2 - min1] - offset, 0)
        else:
            wide = np.minimum(np.abs(v), arithmetic.limit).astype(np.int32)
            total, others = self._running(magnitude, wide, arithmetic)
            at_index = np.clip(self._round(others, arithmetic.fine) - offset, 0, MESSAGE_LIMIT)
            elsewhere = np.clip(self._round(total, arithmetic.fine) - offset, 0, MESSAGE_LIMIT)
        return np.where(is_index, at_index[:, None, :], elsewhere[:, None, :])

    def _running(self, magnitude, wide, arithmetic):
        """Box-plus of every edge (T) and of every edge but idx (U), in schedule order, in fine units.

        The minimum and idx follow the clamped magnitudes, the sums the wide ones.
        """
        jacobian = self._jacobian(arithmetic)

        def box(x, y):
            return np.maximum(np.minimum(x, y) + jacobian[x + y] - jacobian[np.abs(x - y)], 0)

        fine = wide << arithmetic.fine
        total = fine[:, 0, :]
        smallest = magnitude[:, 0, :]
        others = None
        for edge in range(1, magnitude.shape[1]):
            value = fine[:, edge, :]
            new_minimum = magnitude[:, edge, :] < smallest
            combined = value if others is None else box(others, value)
            others = np.where(new_minimum, total, combined)
            total = box(total, value)
            smallest = np.minimum(smallest, magnitude[:, edge, :])
        return total, others

    @staticmethod
    def _round(value, fine):
        if fine == 0:
            return value
        return (value + (1 << (fine - 1))) >> fine

    def decode(self, llr, arithmetic, cap=MAX_CAP):
        """Decode (batch, n) channel LLRs.

        Returns the hard decisions, the converged flags, the iteration counts
        and the syndrome weights, as the core reports them.
        """
        code = self.code
        batch = llr.shape[0]
        hard = np.zeros((batch, code.n), dtype=np.uint8)
        converged = np.zeros(batch, dtype=bool)
        iterations = np.zeros(batch, dtype=np.int64)
        weights = np.zeros(batch, dtype=np.int64)

        active = np.arange(batch)
        posterior = np.asarray(llr, dtype=np.int16).copy()
        messages = [np.zeros((batch, len(g), Z), dtype=np.int8) for g in self.gather]
        clean_run = np.zeros(batch, dtype=np.int64)

        for iteration in range(1, cap + 1):
            for layer, gather in enumerate(self.gather):
                if len(active) == 0:
                    break

                # Read the posteriors and form the variable-to-check messages
                read = posterior[:, gather]
                v = np.clip(read - messages[layer], -POSTERIOR_LIMIT, POSTERIOR_LIMIT)

                # Update the messages and the posteriors
                negative = v < 0
                parity = np.logical_xor.reduce(negative, axis=1)
                magnitude = self._check_node(v, arithmetic).astype(np.int16)
                message = np.where(negative ^ parity[:, None, :], -magnitude, magnitude)
                written = np.clip(v + message, -POSTERIOR_LIMIT, POSTERIOR_LIMIT)
                posterior[:, gather] = written
                messages[layer] = message.astype(np.int8)

                # Count the layers with zero syndrome and no flip
                decided = written < 0
                syndrome = np.logical_xor.reduce(decided, axis=1).any(axis=1)
                flipped = (decided != (read < 0)).any(axis=(1, 2))
                clean_run = np.where(syndrome | flipped, 0, clean_run + 1)

                # Retire the codewords that meet the stop rule
                stop = clean_run >= STOP_LAYERS
                if stop.any():
                    done = active[stop]
                    converged[done] = True
                    iterations[done] = iteration
                    hard[done] = posterior[stop] < 0
                    keep = ~stop
                    active = active[keep]
                    posterior = posterior[keep]
                    messages = [m[keep] for m in messages]
                    clean_run = clean_run[keep]

        # Check pass over the stored hard decisions
        if len(active):
            decided = (posterior < 0).astype(np.uint8)
            remaining = code.syndrome(decided).sum(axis=1)
            hard[active] = decided
            converged[active] = remaining == 0
            iterations[active] = cap
            weights[active] = remaining
        return hard, converged, iterations, weights


def codewords(code, seed, indices):
    """Sent codewords and unit-deviation noise of the given codeword indices of a seed."""
    streams = [yardstick.codeword_stream(code, i, seed) for i in indices]
    sent = code.encode(np.stack([s[0] for s in streams]))
    return sent, np.stack([s[1] for s in streams])


def corrected(code, hard, converged, sent):
    """A codeword is corrected when it converged with the sent information bits."""
    return converged & (hard[:, : code.k] == sent[:, : code.k]).all(axis=1)


def lane_magnitudes(values, arithmetic, jacobian):
    """New magnitudes of one lane from its |v(e)|, edge by edge in schedule order, as the specification lists."""
    scale = 1 << arithmetic.fine
    offset = arithmetic.offset
    magnitudes = [min(x, MESSAGE_LIMIT) for x in values]
    wide = [min(x, arithmetic.limit) for x in values]
    index = magnitudes.index(min(magnitudes))
    min1 = magnitudes[index]
    min2 = min(m for e, m in enumerate(magnitudes) if e != index)
    if arithmetic.mode == OFFSET_MIN_SUM:
        return [max((min2 if e == index else min1) - offset, 0) for e in range(len(magnitudes))]
    if arithmetic.mode == CORRECTED_MINIMA:
        other = max(min1 + int(jacobian[min1 + min2]) - int(jacobian[min2 - min1]) - offset, 0)
        return [max(min2 - offset, 0) if e == index else other for e in range(len(magnitudes))]

    def box(x, y):
        return max(min(x, y) + int(jacobian[x + y]) - int(jacobian[abs(x - y)]), 0)

    def rounded(z):
        return z if arithmetic.fine == 0 else (z + scale // 2) // scale

    total = scale * wide[0]
    others = None
    smallest = magnitudes[0]
    for m, w in zip(magnitudes[1:], wide[1:]):
        a = scale * w
        if m < smallest:
            others = total
        elif others is None:
            others = a
        else:
            others = box(others, a)
        total = box(total, a)
        smallest = min(smallest, m)
    at_index = min(max(rounded(others) - offset, 0), MESSAGE_LIMIT)
    elsewhere = min(max(rounded(total) - offset, 0), MESSAGE_LIMIT)
    return [at_index if e == index else elsewhere for e in range(len(magnitudes))]


def selftest():
    """Compare the batched check node with the lane-by-lane steps on random and tied magnitudes."""
    code = yardstick.Code(yardstick.load_base_matrix())
    decoder = FixedDecoder(code, load_schedule())
    rng = np.random.default_rng(7)
    failures = 0
    settings = [Arithmetic(u, f, OFFSET_MIN_SUM, b) for u in (0.25, 0.5) for f in (0,) for b in (0, 1, 3)]
    settings += [Arithmetic(0.25, 0, CORRECTED_MINIMA, b) for b in (0, 2)]
    settings += [Arithmetic(u, f, CORRECTED_RUNNING, b) for u in (0.25, 0.5, 1.0) for f in (0, 1, 2) for b in (0, 1)]
    settings += [Arithmetic(0.5, f, CORRECTED_RUNNING, b, r, w) for f in (1, 2) for b in (0, 1)
                 for r in (NEAREST, FLOOR) for w in (MESSAGE_LIMIT, 31)]
    for arithmetic in settings:
        jacobian = jacobian_table(arithmetic.unit, arithmetic.fine, arithmetic.rounding, arithmetic.limit)
        v = rng.integers(-40, 41, size=(6, 43, Z))
        v[:3] = np.clip(v[:3], -4, 4)
        batched = decoder._check_node(v, arithmetic)
        wrong = 0
        for word in range(v.shape[0]):
            for lane in range(0, Z, 5):
                values = [abs(int(x)) for x in v[word, :, lane]]
                if lane_magnitudes(values, arithmetic, jacobian) != batched[word, :, lane].tolist():
                    wrong += 1
        print(f"ldpc_fixed: selftest: {arithmetic.label()}: {wrong} lanes differ from the lane-by-lane steps")
        failures += wrong != 0
    if failures:
        print(f"ldpc_fixed: selftest: FAILED: {failures} settings")
        return 1
    print("ldpc_fixed: selftest: PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Decode codewords of a seed with the fixed-point core model.")
    parser.add_argument("--selftest", action="store_true", help="check the batched check node lane by lane")
    parser.add_argument("--seed", type=int, default=4)
    parser.add_argument("--ber", type=float, default=yardstick.REFERENCE_BER)
    parser.add_argument("--codewords", type=int, default=50)
    parser.add_argument("--unit", type=float, default=STUDY_CHOICE[OFFSET_MIN_SUM].unit)
    parser.add_argument("--fine", type=int, default=STUDY_CHOICE["corrected"].fine)
    parser.add_argument("--mode", choices=[OFFSET_MIN_SUM, CORRECTED_MINIMA, CORRECTED_RUNNING],
                        default=OFFSET_MIN_SUM)
    parser.add_argument("--offset", type=int, default=1, help="beta or beta_c")
    parser.add_argument("--hard", action="store_true", help="hard input instead of 3-level")
    parser.add_argument("--cap", type=int, default=MAX_CAP)
    parser.add_argument("--batch", type=int, default=100)
    args = parser.parse_args()
    if args.selftest:
        return selftest()
    if args.seed == 1:
        print("ldpc_fixed: seed 1 holds the measured codewords, which the model does not decode")
        return 1

    code = yardstick.Code(yardstick.load_base_matrix())
    decoder = FixedDecoder(code, load_schedule())
    arithmetic = Arithmetic(args.unit, args.fine, args.mode, args.offset)
    table = (hard_table if args.hard else soft_table)(yardstick.REFERENCE_BER, args.unit)
    sigma = yardstick.noise_sigma(args.ber)
    print(f"ldpc_fixed: {args.codewords} codewords of seed {args.seed} at p {args.ber:.4f}, {arithmetic.label()}, "
          f"table {' '.join(str(v) for v in table)}", flush=True)
    total = 0
    begin = time.monotonic()
    for first in range(0, args.codewords, args.batch):
        indices = list(range(first, min(first + args.batch, args.codewords)))
        sent, noise = codewords(code, args.seed, indices)
        llr = table[yardstick.read_bins(sent, noise, sigma)]
        hard, converged, iterations, weights = decoder.decode(llr, arithmetic, args.cap)
        good = corrected(code, hard, converged, sent)
        total += int(good.sum())
        print(f"ldpc_fixed: {indices[-1] + 1} codewords, {total} corrected, {time.monotonic() - begin:.0f} s",
              flush=True)
    print(f"ldpc_fixed: {total} of {args.codewords} corrected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
