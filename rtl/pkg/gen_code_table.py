#!/usr/bin/env python3
# Code table generator

import argparse
import difflib
import sys
import time
from fractions import Fraction
from pathlib import Path

SEED = 0x4E44_4201
SEED_2K = 0x4E44_4202

Z = 256
Z_2K = 128
LAYERS = 13
COLUMNS = 145
INFO_COLUMNS = 132
WEIGHT3_COLUMN = 132
CIRCULANTS = 555
LAYER_GAPS = (0, 3, 6, 9)
HEAVY_WEIGHT = 43
LIGHT_WEIGHT = 42
LIGHT_LAYERS = 4
WEIGHT3_LAYERS = (0, 6, 12)

# Sharpness of each annealing pass of the 2 KiB code's information shifts
SHARPNESS_2K = (1,) * 30 + (2,) * 30 + (3,) * 10 + (4,) * 10

REPO = Path(__file__).resolve().parents[2]
SV_PATH = Path("rtl/pkg/ndb_code_pkg.sv")
RST_PATH = Path("doc/code_table.rst")
TXT_PATH = Path("dv/tests/cases/base_matrix.txt")
TXT_PATH_2K = Path("dv/tests/cases/base_matrix_2k.txt")
SCRIPT_NAME = "rtl/pkg/gen_code_table.py"


class TableError(Exception):
    pass


class SplitMix64:
    """Small PRNG whose stream does not depend on the Python version."""

    MASK = (1 << 64) - 1

    def __init__(self, seed):
        self.state = seed & self.MASK

    def next64(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & self.MASK
        z = self.state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & self.MASK
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & self.MASK
        return z ^ (z >> 31)

    def below(self, n):
        # Reject the top of the range so that every value is equally likely
        limit = (1 << 64) - ((1 << 64) % n)
        while True:
            value = self.next64()
            if value < limit:
                return value % n

    def shuffle(self, items):
        for i in range(len(items) - 1, 0, -1):
            j = self.below(i + 1)
            items[i], items[j] = items[j], items[i]


def info_layers(start):
    return sorted((start + gap) % LAYERS for gap in LAYER_GAPS)


def parity_layers(column):
    if column == WEIGHT3_COLUMN:
        return list(WEIGHT3_LAYERS)
    j = column - WEIGHT3_COLUMN
    return [j - 1, j]


def parity_per_layer():
    count = [0] * LAYERS
    for column in range(INFO_COLUMNS, COLUMNS):
        for layer in parity_layers(column):
            count[layer] += 1
    return count


def solve_exact(matrix, rhs):
    """Gauss-Jordan elimination over the rationals."""
    n = len(rhs)
    rows = [[Fraction(v) for v in matrix[i]] + [Fraction(rhs[i])] for i in range(n)]
    for col in range(n):
        pivot = next((r for r in range(col, n) if rows[r][col] != 0), None)
        if pivot is None:
            return None
        rows[col], rows[pivot] = rows[pivot], rows[col]
        scale = rows[col][col]
        rows[col] = [v / scale for v in rows[col]]
        for r in range(n):
            if r != col and rows[r][col] != 0:
                factor = rows[r][col]
                rows[r] = [a - factor * b for a, b in zip(rows[r], rows[col])]
    return [rows[i][n] for i in range(n)]


def plan_layers(rng):
    """Pick the four 42-weight layers and the column count of every start layer."""
    # Map start-layer counts to information circulants per layer
    coverage = [[0] * LAYERS for _ in range(LAYERS)]
    for layer in range(LAYERS):
        for gap in LAYER_GAPS:
            coverage[layer][(layer - gap) % LAYERS] = 1
    parity = parity_per_layer()

    # Solve every choice of light layers and keep the most even ones
    candidates = []
    best_spread = None
    for mask in range(1 << LAYERS):
        if bin(mask).count("1") != LIGHT_LAYERS:
            continue
        weights = [LIGHT_WEIGHT if mask >> l & 1 else HEAVY_WEIGHT for l in range(LAYERS)]
        info = [weights[l] - parity[l] for l in range(LAYERS)]
        counts = solve_exact(coverage, info)
        if counts is None or any(c.denominator != 1 or c < 0 for c in counts):
            continue
        counts = [int(c) for c in counts]
        spread = max(counts) - min(counts)
        if best_spread is None or spread < best_spread:
            best_spread = spread
            candidates = []
        if spread == best_spread:
            candidates.append((weights, counts))
    if not candidates:
        raise TableError("no start-layer counts give the required layer weights")

    weights, counts = candidates[rng.below(len(candidates))]
    return weights, counts, len(candidates)


def assign_starts(rng, counts):
    starts = [start for start in range(LAYERS) for _ in range(counts[start])]
    if len(starts) != INFO_COLUMNS:
        raise TableError(f"start counts cover {len(starts)} columns, not {INFO_COLUMNS}")
    rng.shuffle(starts)
    return starts


class Table:
    def __init__(self, z=Z):
        self.z = z
        self.shift = [[None] * COLUMNS for _ in range(LAYERS)]
        self.layer_columns = [set() for _ in range(LAYERS)]
        self.column_layers = [set() for _ in range(COLUMNS)]

    def place(self, layer, column, shift):
        self.shift[layer][column] = shift % self.z
        self.layer_columns[layer].add(column)
        self.column_layers[column].add(layer)


def place_parity(rng, table):
    weight3_shift = 1 + rng.below(table.z - 1)
    table.place(WEIGHT3_LAYERS[0], WEIGHT3_COLUMN, weight3_shift)
    table.place(WEIGHT3_LAYERS[1], WEIGHT3_COLUMN, 0)
    table.place(WEIGHT3_LAYERS[2], WEIGHT3_COLUMN, weight3_shift)
    for column in range(WEIGHT3_COLUMN + 1, COLUMNS):
        for layer in parity_layers(column):
            table.place(layer, column, 0)
    return weight3_shift


def place_info(rng, table, starts):
    """Draw information shifts that close no 4-cycle and as few 6-cycles as possible."""
    z = table.z
    zero_cost_picks = 0
    for column in range(INFO_COLUMNS):
        layers = info_layers(starts[column])
        done = []
        for a in layers:
            forbidden, cost = shift_costs(table, a, column, done)
            allowed = [v for v in range(z) if v not in forbidden]
            if not allowed:
                raise TableError(f"no 4-cycle-free shift left for layer {a}, column {column}")
            lowest = min(cost[v] for v in allowed)
            if lowest == 0:
                zero_cost_picks += 1
            best = [v for v in allowed if cost[v] == lowest]
            table.place(a, column, best[rng.below(len(best))])
            done.append(a)
    return zero_cost_picks


def shift_costs(table, a, column, layers=None):
    """Forbidden shifts and 6-cycle counts of every shift of layer a in a column, against
    the column's edges in the given layers (by default every other layer of the column)."""
    shift = table.shift
    z = table.z
    forbidden = set()
    cost = [0] * z
    for b in table.column_layers[column] if layers is None else layers:
        if b == a:
            continue
        base = shift[b][column]
        for other in table.layer_columns[a] & table.layer_columns[b]:
            if other != column:
                forbidden.add((base - shift[b][other] + shift[a][other]) % z)
        for other in table.layer_columns[b]:
            if other == column:
                continue
            step = base - shift[b][other]
            for x in table.column_layers[other]:
                if x == a or x == b:
                    continue
                for third in table.layer_columns[x] & table.layer_columns[a]:
                    if third == column or third == other:
                        continue
                    cost[(step + shift[x][other] - shift[x][third] + shift[a][third]) % z] += 1
    return forbidden, cost


def anneal_info(rng, table, cycles, sharpness):
    """Redraw every information shift in turn, weighting a shift by 2 ** -(sharpness * cycles it adds).

    Integer weights keep the draw the same on every platform. The table that
    closed the fewest 6-cycles is kept, then every shift is improved in turn
    until no single change closes fewer.
    """
    best_cycles = cycles
    best_shift = [row[:] for row in table.shift]
    for step in sharpness:
        for column in range(INFO_COLUMNS):
            for a in sorted(table.column_layers[column]):
                forbidden, cost = shift_costs(table, a, column)
                current = table.shift[a][column]
                allowed = [v for v in range(table.z) if v not in forbidden]
                lowest = min(cost[v] for v in allowed)
                weights = [1 << max(0, 32 - step * (cost[v] - lowest)) for v in allowed]
                pick = rng.below(sum(weights))
                for value, weight in zip(allowed, weights):
                    if pick < weight:
                        break
                    pick -= weight
                cycles += cost[value] - cost[current]
                table.place(a, column, value)
        if cycles < best_cycles:
            best_cycles = cycles
            best_shift = [row[:] for row in table.shift]

    # Restore the best table and descend from it
    for layer in range(LAYERS):
        for column in range(INFO_COLUMNS):
            if best_shift[layer][column] is not None:
                table.place(layer, column, best_shift[layer][column])
    cycles = best_cycles
    moved = True
    while moved:
        moved = False
        for column in range(INFO_COLUMNS):
            for a in sorted(table.column_layers[column]):
                forbidden, cost = shift_costs(table, a, column)
                current = table.shift[a][column]
                allowed = [v for v in range(table.z) if v not in forbidden]
                lowest = min(cost[v] for v in allowed)
                if cost[current] > lowest:
                    best = [v for v in allowed if cost[v] == lowest]
                    table.place(a, column, best[rng.below(len(best))])
                    cycles += lowest - cost[current]
                    moved = True
    return cycles


def count_six_cycles(shift, z=Z):
    """Count base-graph 6-cycles whose shifts sum to zero (each lifts to Z cycles)."""
    present = [[c for c in range(COLUMNS) if shift[l][c] is not None] for l in range(LAYERS)]
    total = 0
    for a in range(LAYERS):
        for b in range(a + 1, LAYERS):
            for x in range(b + 1, LAYERS):
                ab = [c for c in present[a] if shift[b][c] is not None]
                bx = [c for c in present[b] if shift[x][c] is not None]
                xa = [c for c in present[x] if shift[a][c] is not None]
                if not (ab and bx and xa):
                    continue
                needed = {}
                for c3 in xa:
                    key = (shift[x][c3] - shift[a][c3]) % z
                    needed.setdefault(key, []).append(c3)
                for c1 in ab:
                    for c2 in bx:
                        if c2 == c1:
                            continue
                        partial = shift[a][c1] - shift[b][c1] + shift[b][c2] - shift[x][c2]
                        for c3 in needed.get((-partial) % z, ()):
                            if c3 != c1 and c3 != c2:
                                total += 1
    return total


def build_schedule(table):
    """Order every layer: the column shared with the next layer first, the one shared with the previous last."""
    z = table.z
    schedule = []
    for layer in range(LAYERS):
        after = (layer + 1) % LAYERS
        before = (layer - 1) % LAYERS
        columns = sorted(table.layer_columns[layer])
        first = [c for c in columns if c >= INFO_COLUMNS and after in table.column_layers[c]]
        last = [c for c in columns if c >= INFO_COLUMNS and before in table.column_layers[c]]
        middle = [c for c in columns if c not in first and c not in last]
        order = first + middle + last
        for position, column in enumerate(order):
            layers = sorted(table.column_layers[column])
            shift = table.shift[layer][column]
            index = layers.index(layer)
            previous = layers[index - 1]
            highest = layers[-1]
            schedule.append(
                {
                    "layer": layer,
                    "column": column,
                    "shift": shift,
                    "shift_rel": (shift - table.shift[previous][column]) % z,
                    "shift_check": (shift - table.shift[highest][column]) % z,
                    "first_in_iter": int(layer == layers[0]),
                    "last_in_iter": int(layer == highest),
                    "layer_last": int(position == len(order) - 1),
                }
            )
    return schedule


def check_table(shift, schedule, weight3_shift, z=Z):
    """Check the table against the code's rules and raise on the first failure."""
    present = [[shift[l][c] is not None for c in range(COLUMNS)] for l in range(LAYERS)]
    column_layers = [[l for l in range(LAYERS) if present[l][c]] for c in range(COLUMNS)]

    # Check column weights
    for column in range(COLUMNS):
        expected = 4 if column < INFO_COLUMNS else 3 if column == WEIGHT3_COLUMN else 2
        if len(column_layers[column]) != expected:
            raise TableError(f"column {column} has weight {len(column_layers[column])}, not {expected}")

    # Check the parity part
    if weight3_shift % z == 0:
        raise TableError("the weight-3 column has a zero outer shift")
    wanted = [weight3_shift, 0, weight3_shift]
    got = [shift[l][WEIGHT3_COLUMN] for l in WEIGHT3_LAYERS]
    if column_layers[WEIGHT3_COLUMN] != list(WEIGHT3_LAYERS) or got != wanted:
        raise TableError(f"column {WEIGHT3_COLUMN} is at layers {column_layers[WEIGHT3_COLUMN]} with shifts {got}")
    for j in range(1, LAYERS):
        column = WEIGHT3_COLUMN + j
        if column_layers[column] != [j - 1, j] or any(shift[l][column] != 0 for l in (j - 1, j)):
            raise TableError(f"dual-diagonal column {column} is not at layers {j - 1} and {j} with shift 0")

    # Check information column spacing
    for column in range(INFO_COLUMNS):
        layers = column_layers[column]
        for i, a in enumerate(layers):
            for b in layers[i + 1:]:
                if min((b - a) % LAYERS, (a - b) % LAYERS) < 3:
                    raise TableError(f"column {column} has layers {a} and {b} fewer than three apart")

    # Check layer weights
    weights = [sum(present[l]) for l in range(LAYERS)]
    if sum(weights) != CIRCULANTS:
        raise TableError(f"{sum(weights)} circulants, not {CIRCULANTS}")
    if weights.count(HEAVY_WEIGHT) != LAYERS - LIGHT_LAYERS or weights.count(LIGHT_WEIGHT) != LIGHT_LAYERS:
        raise TableError(f"layer weights {weights} are not nine of 43 and four of 42")

    # Check that no 4-cycle exists
    for c1 in range(COLUMNS):
        for c2 in range(c1 + 1, COLUMNS):
            shared = [l for l in column_layers[c1] if present[l][c2]]
            for i, a in enumerate(shared):
                for b in shared[i + 1:]:
                    if (shift[a][c1] - shift[a][c2] + shift[b][c2] - shift[b][c1]) % z == 0:
                        raise TableError(f"4-cycle through columns {c1}, {c2} and layers {a}, {b}")

    # Check encodability by summing all layers over GF(2)
    for column in range(INFO_COLUMNS, COLUMNS):
        terms = {}
        for layer in column_layers[column]:
            terms[shift[layer][column]] = terms.get(shift[layer][column], 0) ^ 1
        weight = sum(terms.values())
        if column == WEIGHT3_COLUMN:
            # For a power-of-two z, a circulant sum is invertible modulo x^z + 1 exactly when its weight is odd
            if weight % 2 == 0:
                raise TableError(f"column {column} sums to a singular circulant")
        elif weight != 0:
            raise TableError(f"column {column} is left over in the sum of all layers")

    # Check the schedule order and its fields
    if len(schedule) != CIRCULANTS:
        raise TableError(f"schedule has {len(schedule)} entries, not {CIRCULANTS}")
    position = 0
    for layer in range(LAYERS):
        entries = schedule[position:position + weights[layer]]
        position += weights[layer]
        columns = [e["column"] for e in entries]
        if any(e["layer"] != layer for e in entries) or sorted(columns) != [c for c in range(COLUMNS) if present[layer][c]]:
            raise TableError(f"schedule of layer {layer} does not hold exactly its circulants")
        first = 133 + layer if layer < LAYERS - 1 else WEIGHT3_COLUMN
        last = 132 + layer if layer > 0 else WEIGHT3_COLUMN
        if columns[0] != first or columns[-1] != last or columns[1:-1] != sorted(columns[1:-1]):
            raise TableError(f"schedule of layer {layer} breaks the order rule: {columns}")
        for i, entry in enumerate(entries):
            if entry["layer_last"] != int(i == len(entries) - 1):
                raise TableError(f"layer {layer} entry {i} has a wrong layer_last flag")
            if entry["shift"] != shift[layer][entry["column"]]:
                raise TableError(f"layer {layer} entry {i} has a wrong shift")
    return weights


def generate():
    rng = SplitMix64(SEED)
    started = time.monotonic()

    print(f"gen_code_table: seed {SEED:#x}")
    weights, counts, choices = plan_layers(rng)
    print(f"gen_code_table: {choices} even layer plans, start-layer counts {counts}")
    starts = assign_starts(rng, counts)

    table = Table()
    weight3_shift = place_parity(rng, table)
    print(f"gen_code_table: weight-3 column shift {weight3_shift}")
    zero_cost = place_info(rng, table, starts)
    print(f"gen_code_table: {zero_cost} of {4 * INFO_COLUMNS} information shifts closed no 6-cycle")

    schedule = build_schedule(table)
    checked = check_table(table.shift, schedule, weight3_shift)
    if checked != weights:
        raise TableError(f"layer weights {checked} differ from the plan {weights}")
    six_cycles = count_six_cycles(table.shift)
    print(f"gen_code_table: checks passed, layer weights {checked}")
    print(f"gen_code_table: {six_cycles} base-graph 6-cycles close (each lifts to {Z} cycles of length 6)")

    info = {
        "weights": checked,
        "weight3_shift": weight3_shift,
        "six_cycles": six_cycles,
        "girth": girth(six_cycles),
    }
    half, half_schedule, half_info = generate_2k(table, starts, weights)
    outputs = {
        SV_PATH: render_sv(table.shift, schedule, checked, (half.shift, half_schedule)),
        RST_PATH: render_rst(table.shift, schedule, checked, info) + render_rst_2k(half_schedule, half_info, info),
        TXT_PATH: render_txt(table.shift),
        TXT_PATH_2K: render_txt(half.shift, SEED_2K),
    }
    print(f"gen_code_table: generated in {time.monotonic() - started:.1f} s")
    return outputs


def girth(six_cycles):
    """Girth of a lifted graph without 4-cycles, from its count of closed base-graph 6-cycles."""
    return "6" if six_cycles else "at least 8"


def generate_2k(full, starts, weights):
    """Draw the 2 KiB code's shifts on the support of the first code."""
    rng = SplitMix64(SEED_2K)
    print(f"gen_code_table: 2 KiB code, seed {SEED_2K:#x}, Z = {Z_2K}")
    table = Table(Z_2K)
    weight3_shift = place_parity(rng, table)
    print(f"gen_code_table: 2 KiB weight-3 column shift {weight3_shift}")
    zero_cost = place_info(rng, table, starts)
    drawn = count_six_cycles(table.shift, Z_2K)
    print(f"gen_code_table: 2 KiB {zero_cost} of {4 * INFO_COLUMNS} information shifts closed no 6-cycle, "
          f"{drawn} 6-cycles after the first draw")
    annealed = anneal_info(rng, table, drawn, SHARPNESS_2K)
    print(f"gen_code_table: 2 KiB {annealed} 6-cycles after {len(SHARPNESS_2K)} annealing passes and descent")

    # Require the support of the first code
    for layer in range(LAYERS):
        if table.layer_columns[layer] != full.layer_columns[layer]:
            raise TableError(f"2 KiB layer {layer} has columns other than the first code's")
    schedule = build_schedule(table)
    checked = check_table(table.shift, schedule, weight3_shift, Z_2K)
    if checked != weights:
        raise TableError(f"2 KiB layer weights {checked} differ from the plan {weights}")
    six_cycles = count_six_cycles(table.shift, Z_2K)
    if six_cycles != annealed:
        raise TableError(f"2 KiB 6-cycle count {six_cycles} differs from the search's {annealed}")
    print(f"gen_code_table: 2 KiB checks passed, {six_cycles} base-graph 6-cycles close "
          f"(each lifts to {Z_2K} cycles of length 6)")
    info = {
        "weights": checked,
        "weight3_shift": weight3_shift,
        "six_cycles": six_cycles,
        "drawn_six_cycles": drawn,
        "girth": girth(six_cycles),
    }
    return table, schedule, info


def render_schedule(table_name, schedule, starts):
    lines = [f"  localparam sched_entry_t {table_name}[CODE_CIRCULANTS] = '{{"]
    for index, entry in enumerate(schedule):
        if index == starts[entry["layer"]]:
            lines.append(f"      // layer {entry['layer']}")
        separator = "," if index < len(schedule) - 1 else ""
        fields = [f"8'd{entry[name]}," for name in ("column", "shift", "shift_rel", "shift_check")]
        flags = [f"1'b{entry[name]}" for name in ("first_in_iter", "last_in_iter", "layer_last")]
        body = "".join(f"{field:<8} " for field in fields) + ", ".join(flags)
        lines.append(f"      '{{{body}}}{separator:<1}  // {index}")
    lines.append("  };")
    return lines


def render_matrix(name, kind, shift, cell):
    """Write a base matrix a layer at a time, 16 columns a line."""
    out = [f"  localparam {kind} {name}[CODE_LAYERS][CODE_COLUMNS] = '{{"]
    for layer in range(LAYERS):
        out.append(f"      // layer {layer}")
        out.append("      '{")
        cells = [cell(shift[layer][c]) for c in range(COLUMNS)]
        for begin in range(0, COLUMNS, 16):
            chunk = ", ".join(cells[begin:begin + 16])
            tail = "," if begin + 16 < COLUMNS else ""
            out.append(f"          {chunk}{tail}")
        out.append("      }" + ("," if layer < LAYERS - 1 else ""))
    out.append("  };")
    return out


def render_sv(shift, schedule, weights, half):
    half_shift, half_schedule = half
    starts = [sum(weights[:l]) for l in range(LAYERS)]
    lines = [
        "// Nouadhibou-LDPC code table",
        f"// Generated by {SCRIPT_NAME} with seed {SEED:#x}. Do not edit.",
        f"// The 2 KiB code's shifts are drawn with seed {SEED_2K:#x}.",
        "",
        "package ndb_code_pkg;",
        "",
        "  /* verilator lint_off UNUSEDPARAM */  // the RTL reads only part of this table",
        "",
        "  // Code dimensions",
        f"  localparam int unsigned CODE_Z = {Z};",
        f"  localparam int unsigned CODE_LAYERS = {LAYERS};",
        f"  localparam int unsigned CODE_COLUMNS = {COLUMNS};",
        f"  localparam int unsigned CODE_INFO_COLUMNS = {INFO_COLUMNS};",
        f"  localparam int unsigned CODE_CIRCULANTS = {CIRCULANTS};",
        f"  localparam int unsigned CODE_MAX_LAYER_WEIGHT = {max(weights)};",
        "",
        "  // 2 KiB code on the same support",
        f"  localparam int unsigned CODE_Z_2K = {Z_2K};",
        f"  localparam int unsigned CODE_MAX_LAYER_WEIGHT_2K = {max(weights)};",
        "",
        "  // verilog_format: off",
        "  // Layer sizes and schedule offsets",
        "  localparam int unsigned LAYER_WEIGHT[CODE_LAYERS] = '{" + ", ".join(str(w) for w in weights) + "};",
        "  localparam int unsigned LAYER_START[CODE_LAYERS] = '{" + ", ".join(str(s) for s in starts) + "};",
        "",
        "  typedef struct packed {",
        "    logic [7:0] column;",
        "    logic [7:0] shift;",
        "    logic [7:0] shift_rel;",
        "    logic [7:0] shift_check;",
        "    logic first_in_iter;",
        "    logic last_in_iter;",
        "    logic layer_last;",
        "  } sched_entry_t;",
        "",
        "  // Processing order, one circulant a cycle",
        "  // column, shift, shift_rel, shift_check, first_in_iter, last_in_iter, layer_last",
    ]
    lines += render_schedule("SCHEDULE", schedule, starts)
    lines.append("")

    lines.append("  // Base matrix for models and testbenches")
    lines += render_matrix("BASE_SHIFT", "logic [7:0]", shift, lambda s: f"8'd{0 if s is None else s}")
    lines.append("")
    lines += render_matrix("BASE_PRESENT", "logic", shift, lambda s: "1'b0" if s is None else "1'b1")
    lines.append("")

    # Give the 2 KiB code tables of the same form, shifts modulo 128
    lines += [
        "  // 2 KiB code: layer sizes and schedule offsets",
        "  localparam int unsigned LAYER_WEIGHT_2K[CODE_LAYERS] = '{" + ", ".join(str(w) for w in weights) + "};",
        "  localparam int unsigned LAYER_START_2K[CODE_LAYERS] = '{" + ", ".join(str(s) for s in starts) + "};",
        "",
        "  // 2 KiB code: processing order, shifts modulo CODE_Z_2K",
    ]
    lines += render_schedule("SCHEDULE_2K", half_schedule, starts)
    lines.append("")
    lines.append("  // 2 KiB code: base matrix for models and testbenches")
    lines += render_matrix("BASE_SHIFT_2K", "logic [7:0]", half_shift, lambda s: f"8'd{0 if s is None else s}")
    lines.append("")
    lines += render_matrix("BASE_PRESENT_2K", "logic", half_shift, lambda s: "1'b0" if s is None else "1'b1")
    lines.append("  // verilog_format: on")
    lines.append("")
    lines.append("  /* verilator lint_on UNUSEDPARAM */")
    lines.append("")
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def render_rst(shift, schedule, weights, info):
    a = info["weight3_shift"]
    lines = [
        f".. Generated by {SCRIPT_NAME} with seed {SEED:#x}. Do not edit.",
        "",
        "Code table",
        "==========",
        "",
        f"This page, the package ``ndb_code_pkg`` and the text table ``{TXT_PATH.as_posix()}``",
        f"are generated by ``{SCRIPT_NAME}`` with seed {SEED:#x}. You regenerate all three",
        "by running the script, and ``--check`` reports any file that differs from a fresh run.",
        "",
        f"The base matrix has {LAYERS} layers and {COLUMNS} columns of {Z} x {Z} circulants,",
        f"{CIRCULANTS} in all. Columns 0 to {INFO_COLUMNS - 1} carry information and have weight 4.",
        "The four layers of an information column are at least three apart cyclically.",
        f"Column {WEIGHT3_COLUMN} has weight 3 at layers 0, 6 and 12 with shifts {a}, 0 and {a}.",
        f"Columns {WEIGHT3_COLUMN + 1} to {COLUMNS - 1} form the dual diagonal, with column 132 + j at",
        "layers j - 1 and j and shift 0. The sum of all layers leaves only column 132, with",
        "an identity circulant, so the parity part is encodable by back-substitution.",
        "",
        "The Tanner graph has no 4-cycle. The information shifts were drawn to close as",
        f"few 6-cycles as possible, and {info['six_cycles']} base-graph 6-cycles remain, each of which",
        f"lifts to {Z} cycles of length 6.",
        "",
        "Conventions",
        "-----------",
        "",
        f"A circulant of shift s connects check lane r of its layer to bit ``(r + s) mod {Z}``",
        f"of its column. Codeword bit n is in column ``n / {Z}``, at lane ``n mod {Z}`` of",
        "that column in natural order. A column vector v held in the alignment of shift s",
        f"is ``a[r] = v[(r + s) mod {Z}]``. It is rotated from alignment s1 to alignment s2",
        f"by ``out[r] = in[(r + d) mod {Z}]`` with ``d = (s2 - s1) mod {Z}``.",
        "",
        "Layers are processed in ascending order. Inside a layer, the parity column that",
        "the layer shares with the next layer (cyclically) comes first, the one it shares",
        "with the previous layer comes last, and the other columns are placed between them",
        "in ascending order. Layer l shares column 133 + l with layer l + 1 and column",
        "132 + l with layer l - 1, and column 132 links layers 12 and 0.",
        "",
        "A schedule entry holds these fields:",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - Field",
        "     - Meaning",
        "   * - ``column``",
        "     - Column of the circulant",
        "   * - ``shift``",
        "     - Absolute shift",
        "   * - ``shift_rel``",
        "     - Shift minus the shift of the same column in its previous layer, cyclically",
        f"       across the iteration boundary, mod {Z}",
        "   * - ``shift_check``",
        "     - Shift minus the shift of the same column in its highest-numbered layer,",
        f"       mod {Z}",
        "   * - ``first_in_iter``",
        "     - The layer is the lowest-numbered layer of the column",
        "   * - ``last_in_iter``",
        "     - The layer is the highest-numbered layer of the column",
        "   * - ``layer_last``",
        "     - Last entry of the layer",
        "",
        "Layers",
        "------",
        "",
        "Nine layers hold 43 circulants and four hold 42.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - Layer",
        "     - Weight",
        "     - First schedule entry",
    ]
    start = 0
    for layer in range(LAYERS):
        lines += [f"   * - {layer}", f"     - {weights[layer]}", f"     - {start}"]
        start += weights[layer]
    lines += ["", "The circulants of every layer follow in schedule order as column:shift.", ""]
    position = 0
    for layer in range(LAYERS):
        entries = schedule[position:position + weights[layer]]
        position += weights[layer]
        lines += [f"Layer {layer} (weight {weights[layer]})::", ""]
        cells = [f"{e['column']}:{e['shift']}" for e in entries]
        for begin in range(0, len(cells), 8):
            lines.append("    " + " ".join(f"{c:<8}" for c in cells[begin:begin + 8]).rstrip())
        lines.append("")
    return "\n".join(lines)


def render_rst_2k(schedule, info, full_info):
    a = info["weight3_shift"]
    weights = info["weights"]
    lines = [
        "",
        "2 KiB code",
        "----------",
        "",
        f"The 2 KiB code keeps the base matrix above, its support and its schedule order, and lifts it",
        f"by Z = {Z_2K}. Its shifts are drawn by the same script with seed {SEED_2K:#x}, and they are held",
        "in the package as ``LAYER_WEIGHT_2K``, ``LAYER_START_2K``, ``SCHEDULE_2K``, ``BASE_SHIFT_2K`` and",
        f"``BASE_PRESENT_2K`` and in the text table ``{TXT_PATH_2K.as_posix()}``, which ``--check`` also",
        f"covers. A codeword is {COLUMNS * Z_2K:,} bits, of which {INFO_COLUMNS * Z_2K:,} carry information.",
        "",
        f"Column {WEIGHT3_COLUMN} has shifts {a}, 0 and {a} at layers 0, 6 and 12, and the dual diagonal has",
        f"shift 0. The conventions above hold with {Z_2K} in place of 256: a circulant of shift s connects",
        f"check lane r to bit ``(r + s) mod {Z_2K}`` of its column, and codeword bit n is in column",
        f"``n / {Z_2K}`` at lane ``n mod {Z_2K}``. The schedule fields ``shift_rel`` and ``shift_check`` are taken",
        f"mod {Z_2K}.",
        "",
        "The Tanner graph has no 4-cycle. The information shifts were first drawn column by column as",
        f"for the first code, which left {info['drawn_six_cycles']:,} base-graph 6-cycles. Each shift was then",
        f"redrawn in turn over {len(SHARPNESS_2K)} passes, a value that closes k more 6-cycles than the best",
        "one being drawn with weight 2^(-k t), t rising from 1 to 4. The best table found was then",
        "improved one shift at a time until no single change closed fewer 6-cycles. That leaves",
        f"{info['six_cycles']:,} base-graph 6-cycles, each of which lifts to {Z_2K} cycles of length 6, so the",
        f"girth is {info['girth']}. The first code's girth is {full_info['girth']} as well.",
        "",
        "Layer weights and first schedule entries are those of the first code. The circulants of every",
        "layer follow in schedule order as column:shift.",
        "",
    ]
    position = 0
    for layer in range(LAYERS):
        entries = schedule[position:position + weights[layer]]
        position += weights[layer]
        lines += [f"Layer {layer} (weight {weights[layer]})::", ""]
        cells = [f"{e['column']}:{e['shift']}" for e in entries]
        for begin in range(0, len(cells), 8):
            lines.append("    " + " ".join(f"{c:<8}" for c in cells[begin:begin + 8]).rstrip())
        lines.append("")
    return "\n".join(lines)


def render_txt(shift, seed=SEED):
    lines = [
        f"# Generated by {SCRIPT_NAME} with seed {seed:#x}. Do not edit. "
        f"One line per layer, {COLUMNS} shifts, -1 where no circulant."
    ]
    for layer in range(LAYERS):
        lines.append(" ".join(str(-1 if s is None else s) for s in shift[layer]))
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Generate the base matrix, schedule and their views.")
    parser.add_argument("--check", action="store_true", help="fail if the committed files differ from a fresh run")
    args = parser.parse_args()

    try:
        outputs = generate()
    except TableError as error:
        print(f"gen_code_table: FAILED: {error}", file=sys.stderr)
        return 1

    # Compare with or write the three views
    stale = 0
    for relative, text in outputs.items():
        path = REPO / relative
        if args.check:
            old = path.read_text() if path.exists() else None
            if old != text:
                stale += 1
                print(f"gen_code_table: {relative} differs from a fresh run", file=sys.stderr)
                if old is not None:
                    diff = difflib.unified_diff(old.splitlines(), text.splitlines(), str(relative), "generated", lineterm="")
                    for line in list(diff)[:20]:
                        print(line[:160], file=sys.stderr)
            else:
                print(f"gen_code_table: {relative} is up to date")
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
            print(f"gen_code_table: wrote {relative}")
    if stale:
        print(f"gen_code_table: FAILED: {stale} file(s) out of date, rerun {SCRIPT_NAME}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
