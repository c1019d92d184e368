#!/usr/bin/env python3
"""Generate the LDPC code tables of codes A and B: base matrix, layer order and column order.

Writes rtl/include/mt_code.vh and dv/model/mtmodel/code_tables.py below the
output folder (the repository root by default).
"""

import argparse
import itertools
import os
import sys

import numpy as np

Z = 256
COLS = 144
INFO_WEIGHT = 3

SHIFT_TRIES = 400
PLACEMENT_SWEEPS = 20000
LAYER_ORDER_RESTARTS = 24
LAYER_ORDER_CANDIDATES = 6
COLUMN_SEARCH_STEPS = 1500

# layer pipeline model
MODEL_W = 9
MODEL_RAW = 1
MODEL_F = 6
MODEL_ITERATIONS = 10
MODEL_WARMUP = 3
ROBUST_EXTRA_W = 4

COL_W = 8
SHIFT_W = 8
CIRC_W = 9
ROW_W = 4
DEG_W = 6
ENTRIES_PER_LINE = 8


class Spec:
    def __init__(self, name, rows, info_cols, middle_row, seed, short_rows=()):
        self.name = name
        self.rows = rows
        self.info_cols = info_cols
        self.parity_cols = COLS - info_cols
        self.middle_row = middle_row
        self.seed = seed
        self.prefix = "CODE_" if name == "A" else "CODE_%s_" % name

        # information circulants of each row, one fewer in the short rows
        total = info_cols * INFO_WEIGHT
        full = (total + len(short_rows)) // rows
        self.info_per_row = [full - (r in short_rows) for r in range(rows)]
        if sum(self.info_per_row) != total:
            raise ValueError("row degrees of code %s do not add up" % name)
        self.circs = total + 2 * self.parity_cols + 1


CODE_A = Spec("A", rows=12, info_cols=132, middle_row=5, seed=20261220)

# the middle row is one of the short rows, so every row has 27 or 28 circulants
CODE_B = Spec("B", rows=15, info_cols=129, middle_row=7, seed=20261221, short_rows=(2, 7, 12))


# row placement of the information columns

def place_information_rows(spec, rng):
    slots = np.repeat(np.arange(spec.rows), spec.info_per_row)
    while True:
        rng.shuffle(slots)
        triples = slots.reshape(spec.info_cols, INFO_WEIGHT).copy()
        if repair_duplicates(triples, rng):
            break
    balance_pairs(spec, triples, rng)
    return [tuple(sorted(int(r) for r in t)) for t in triples]


def repair_duplicates(triples, rng):
    columns = len(triples)
    for _ in range(100000):
        bad = [c for c in range(columns) if len(set(triples[c])) < INFO_WEIGHT]
        if not bad:
            return True
        c = bad[0]
        i = next(i for i in range(INFO_WEIGHT) if list(triples[c]).count(triples[c][i]) > 1)
        d = int(rng.integers(columns))
        j = int(rng.integers(INFO_WEIGHT))
        a, b = triples[c][i], triples[d][j]
        if d == c or a in triples[d] or b in triples[c]:
            continue
        triples[c][i], triples[d][j] = b, a
    return False


def pair_counts(spec, triples):
    counts = np.zeros((spec.rows, spec.rows), dtype=np.int64)
    for t in triples:
        for a, b in itertools.combinations(t, 2):
            counts[a, b] += 1
            counts[b, a] += 1
    return counts


def balance_pairs(spec, triples, rng):
    # swap rows between columns to even out how many columns each row pair shares
    counts = pair_counts(spec, triples)
    for _ in range(PLACEMENT_SWEEPS):
        c, d = (int(x) for x in rng.choice(spec.info_cols, 2, replace=False))
        i, j = (int(x) for x in rng.integers(INFO_WEIGHT, size=2))
        a, b = int(triples[c][i]), int(triples[d][j])
        if a == b or a in triples[d] or b in triples[c]:
            continue
        rest_c = [int(r) for k, r in enumerate(triples[c]) if k != i]
        rest_d = [int(r) for k, r in enumerate(triples[d]) if k != j]
        delta = 0
        for r in rest_c:
            delta += 2 * (counts[b, r] - counts[a, r]) + 2
        for r in rest_d:
            delta += 2 * (counts[a, r] - counts[b, r]) + 2
        if delta <= 0:
            for r in rest_c:
                counts[a, r] -= 1
                counts[r, a] -= 1
                counts[b, r] += 1
                counts[r, b] += 1
            for r in rest_d:
                counts[b, r] -= 1
                counts[r, b] -= 1
                counts[a, r] += 1
                counts[r, a] += 1
            triples[c][i], triples[d][j] = b, a


# shifts

def parity_part(spec, base, s_p):
    first = spec.info_cols
    base[0, first] = s_p
    base[spec.middle_row, first] = 0
    base[spec.rows - 1, first] = s_p
    for j in range(1, spec.parity_cols):
        base[j - 1, first + j] = 0
        base[j, first + j] = 0


def assign_shifts(spec, rows_of_col, rng):
    rows_total = spec.rows
    base = -np.ones((rows_total, COLS), dtype=np.int64)
    s_p = int(rng.integers(1, Z))
    parity_part(spec, base, s_p)

    # diff[x][y]: s(x,c) - s(y,c) of every assigned column c on rows x and y
    diff = [[set() for _ in range(rows_total)] for _ in range(rows_total)]

    def add_column(c):
        rows = [r for r in range(rows_total) if base[r, c] >= 0]
        for x, y in itertools.permutations(rows, 2):
            diff[x][y].add(int(base[x, c] - base[y, c]) % Z)

    for c in range(spec.info_cols, COLS):
        add_column(c)

    for c in range(spec.info_cols):
        rows = rows_of_col[c]

        # two-column paths y -> z -> x closing a 6-cycle with this column
        closing = {}
        for x, y in itertools.permutations(rows, 2):
            sums = set()
            for z in range(rows_total):
                if z in (x, y):
                    continue
                for u in diff[y][z]:
                    for v in diff[z][x]:
                        sums.add((u + v) % Z)
            closing[(x, y)] = sums

        best = None
        for _ in range(SHIFT_TRIES):
            shifts = [int(s) for s in rng.integers(Z, size=INFO_WEIGHT)]
            s_of = dict(zip(rows, shifts))
            four = False
            six = 0
            for x, y in itertools.permutations(rows, 2):
                d = (s_of[x] - s_of[y]) % Z
                if d in diff[x][y]:
                    four = True
                    break
                if (-d) % Z in closing[(x, y)]:
                    six += 1
            if four:
                continue
            if best is None or six < best[0]:
                best = (six, s_of)
            if six == 0:
                break
        if best is None:
            sys.exit("no 4-cycle-free shift found for column %d" % c)
        for r, s in best[1].items():
            base[r, c] = s
        add_column(c)
    return base, s_p


# girth checks

def four_cycles(base):
    found = []
    for r1, r2 in itertools.combinations(range(base.shape[0]), 2):
        cols = [c for c in range(COLS) if base[r1, c] >= 0 and base[r2, c] >= 0]
        for c1, c2 in itertools.combinations(cols, 2):
            d1 = (base[r1, c1] - base[r2, c1]) % Z
            d2 = (base[r1, c2] - base[r2, c2]) % Z
            if d1 == d2:
                found.append((r1, r2, c1, c2))
    return found


def six_cycles(base):
    count = 0
    for r1, r2, r3 in itertools.combinations(range(base.shape[0]), 3):
        def links(x, y):
            return [(c, int(base[x, c] - base[y, c]))
                    for c in range(COLS) if base[x, c] >= 0 and base[y, c] >= 0]
        for c1, d1 in links(r1, r2):
            for c2, d2 in links(r2, r3):
                if c2 == c1:
                    continue
                for c3, d3 in links(r3, r1):
                    if c3 in (c1, c2):
                        continue
                    if (d1 + d2 + d3) % Z == 0:
                        count += 1
    return count


# layer pipeline model

def simulate(layers, iterations=MODEL_ITERATIONS, model_w=MODEL_W):
    """Cycle model of the overlapped layer pipeline.

    layers is the list of column lists in processing order.  Returns, per
    iteration, (cycles, raw stall cycles, structural stall cycles), where an
    iteration ends with the issue of its last read.

    Reads issue one a cycle.  A read of a block waits until MODEL_RAW cycles
    after the write that the block's previous read set pending.  Layer L
    writes one a cycle in its read order, from MODEL_W cycles after its last
    read and after the last write of L-1.  Layer L+1 finalises MODEL_F cycles
    after its last read, and not before the last write of L, and the first
    read of L+2 waits until that finalise time minus MODEL_F plus 1.
    """
    write_at = {}
    next_read = 0
    last_read = []
    last_write = []
    finalise = []
    results = []
    iteration_end = -1
    position = 0
    for _ in range(iterations):
        raw = 0
        structural = 0
        for columns in layers:
            earliest = next_read
            if position >= 2:
                bound = finalise[position - 1] - MODEL_F + 1
                if bound > earliest:
                    structural += bound - earliest
                    earliest = bound
            t = earliest
            for c in columns:
                w = write_at.get(c)
                if w is not None and w + MODEL_RAW > t:
                    raw += w + MODEL_RAW - t
                    t = w + MODEL_RAW
                t += 1
            read_end = t - 1
            first_write = read_end + model_w
            if position >= 1:
                first_write = max(first_write, last_write[position - 1] + 1)
            for i, c in enumerate(columns):
                write_at[c] = first_write + i
            last_read.append(read_end)
            last_write.append(first_write + len(columns) - 1)
            fin = read_end + MODEL_F
            if position >= 1:
                fin = max(fin, last_write[position - 1])
            finalise.append(fin)
            next_read = read_end + 1
            position += 1
        results.append((read_end - iteration_end, raw, structural))
        iteration_end = read_end
    return results


def steady_cycles(layers):
    # ties go to fewer raw stalls, then to more margin against a longer write latency
    results = simulate(layers)
    tail = results[MODEL_WARMUP:]
    margin = simulate(layers, model_w=MODEL_W + ROBUST_EXTRA_W)[MODEL_WARMUP:]
    return (sum(r[0] for r in tail), sum(r[1] for r in tail), sum(r[0] for r in margin))


def layer_columns(base, row):
    return [c for c in range(COLS) if base[row, c] >= 0]


def heuristic_column_order(base, order, position):
    # columns shared with the next layers go early, those shared with the previous ones late
    n = len(order)
    row = order[position]
    keys = {}
    for c in layer_columns(base, row):
        back = next(k for k in range(1, n + 1) if base[order[(position - k) % n], c] >= 0)
        ahead = next(k for k in range(1, n + 1) if base[order[(position + k) % n], c] >= 0)
        keys[c] = (max(0, 3 - back) - max(0, 3 - ahead), c)
    return sorted(keys, key=lambda c: keys[c])


def order_proxy(base, order):
    n = len(order)
    cost = 0
    for p in range(n):
        a = base[order[p]] >= 0
        b = base[order[(p + 1) % n]] >= 0
        c = base[order[(p + 2) % n]] >= 0
        cost += 4 * int(np.sum(a & b)) + int(np.sum(a & c))
    return cost


def search_layer_orders(base, rng):
    rows = base.shape[0]
    candidates = []
    for _ in range(LAYER_ORDER_RESTARTS):
        order = [0] + [int(r) for r in rng.permutation(np.arange(1, rows))]
        cost = order_proxy(base, order)
        improved = True
        while improved:
            improved = False
            for i, j in itertools.combinations(range(1, rows), 2):
                trial = list(order)
                trial[i], trial[j] = trial[j], trial[i]
                t = order_proxy(base, trial)
                if t < cost:
                    order, cost, improved = trial, t, True
        if order not in [o for _, o in candidates]:
            candidates.append((cost, order))
    candidates.sort()
    return [o for _, o in candidates[:LAYER_ORDER_CANDIDATES]]


def improve_column_orders(layers, rng, steps):
    best = steady_cycles(layers)
    for _ in range(steps):
        p = int(rng.integers(len(layers)))
        i, j = (int(x) for x in rng.choice(len(layers[p]), 2, replace=False))
        layers[p][i], layers[p][j] = layers[p][j], layers[p][i]
        t = steady_cycles(layers)
        if t <= best:
            best = t
        else:
            layers[p][i], layers[p][j] = layers[p][j], layers[p][i]
    return best


def choose_orders(base, rng):
    best = None
    for order in search_layer_orders(base, rng):
        layers = [heuristic_column_order(base, order, p) for p in range(len(order))]
        cycles = improve_column_orders(layers, rng, COLUMN_SEARCH_STEPS // 4)
        if best is None or cycles < best[0]:
            best = (cycles, order, layers)
    _, order, layers = best
    improve_column_orders(layers, rng, COLUMN_SEARCH_STEPS)
    return order, layers


# derived tables

def derive(base, order, layers):
    circ_col = []
    circ_shift = []
    circ_layer = []
    for p, columns in enumerate(layers):
        for c in columns:
            circ_col.append(c)
            circ_shift.append(int(base[order[p], c]))
            circ_layer.append(p)
    last_circ = {}
    for k, c in enumerate(circ_col):
        last_circ[c] = k
    previous = {c: circ_shift[last_circ[c]] for c in range(COLS)}
    rel_shift = []
    for k, c in enumerate(circ_col):
        rel_shift.append((circ_shift[k] - previous[c]) % Z)
        previous[c] = circ_shift[k]
    sweep_shift = [(circ_shift[k] - circ_shift[last_circ[c]]) % Z for k, c in enumerate(circ_col)]
    layer_start = []
    k = 0
    for columns in layers:
        layer_start.append(k)
        k += len(columns)
    return {
        "circ_col": circ_col,
        "circ_shift": circ_shift,
        "circ_layer": circ_layer,
        "rel_shift": rel_shift,
        "sweep_shift": sweep_shift,
        "layer_start": layer_start,
        "layer_deg": [len(columns) for columns in layers],
        "col_pre_rot": [circ_shift[last_circ[c]] for c in range(COLS)],
        "col_last_circ": [last_circ[c] for c in range(COLS)],
    }


# writers

def vector(name, count_name, width_name, width, values):
    lines = ["localparam [%s*%s-1:0] %s = {" % (count_name, width_name, name)]
    entries = ["%d'd%d" % (width, v) for v in reversed(values)]
    for i in range(0, len(entries), ENTRIES_PER_LINE):
        chunk = ", ".join(entries[i:i + ENTRIES_PER_LINE])
        tail = "," if i + ENTRIES_PER_LINE < len(entries) else ""
        lines.append("  " + chunk + tail)
    lines.append("};")
    return lines


def encoder_tables(spec, base):
    enc_col = []
    enc_shift = []
    row_start = []
    row_deg = []
    for r in range(spec.rows):
        row_start.append(len(enc_col))
        for c in range(spec.info_cols):
            if base[r, c] >= 0:
                enc_col.append(c)
                enc_shift.append(int(base[r, c]))
        row_deg.append(len(enc_col) - row_start[-1])
    return enc_col, enc_shift, row_start, row_deg


def prediction_lines(report):
    return ["// predicted %.1f cycles per iteration in steady state (%.1f raw and" % report[:2],
            "// %.1f structural stall cycles) and %d in the first iteration" % report[2:]]


def code_a_lines(a):
    spec = a["spec"]
    tables = a["tables"]
    enc_col, enc_shift, _, _ = encoder_tables(spec, a["base"])
    out = []
    out.append("// generated by scripts/gen_code_tables.py, do not edit by hand")
    out.append("")
    out.append("// circulant convention")
    out.append("// a circulant with shift s at (row r, column c) connects check j of layer r")
    out.append("// to bit (j + s) mod 256 of column block c. a block in the orientation of")
    out.append("// layer r holds bit (j + s(r,c)) mod 256 in lane j. rotating by d gives")
    out.append("// out[j] = in[(j + d) mod 256], with d = (s_to - s_from) mod 256.")
    out.append("")
    out.append("// every table below packs entry i at bits [i*W +: W]")
    out.append("")
    out.append("// every unit reads only a few of these tables, so unused ones are waived")
    out.append("// verilator lint_off UNUSEDPARAM")
    out.append("")
    out.append("// code size")
    for name, value in (
        ("CODE_Z", Z),
        ("CODE_ROWS", spec.rows),
        ("CODE_COLS", COLS),
        ("CODE_INFO_COLS", spec.info_cols),
        ("CODE_PARITY_COLS", spec.parity_cols),
        ("CODE_CIRCS", spec.circs),
        ("CODE_MAX_DEG", max(tables["layer_deg"])),
        ("CODE_INFO_WEIGHT", INFO_WEIGHT),
        ("CODE_ENC_ROW_CIRCS", spec.info_per_row[0]),
        ("CODE_ENC_CIRCS", spec.info_cols * INFO_WEIGHT),
    ):
        out.append("localparam integer %s = %d;" % (name, value))
    out.append("")
    out.append("// field widths")
    for name, value in (
        ("CODE_COL_W", COL_W),
        ("CODE_SHIFT_W", SHIFT_W),
        ("CODE_CIRC_W", CIRC_W),
        ("CODE_ROW_W", ROW_W),
        ("CODE_DEG_W", DEG_W),
    ):
        out.append("localparam integer %s = %d;" % (name, value))
    out.append("")
    out.append("// parity part")
    out.append("localparam [CODE_SHIFT_W-1:0] CODE_SP = %d'd%d;" % (SHIFT_W, a["s_p"]))
    out.append("localparam [CODE_ROW_W-1:0] CODE_MIDDLE_ROW = %d'd%d;" % (ROW_W, spec.middle_row))
    out.append("")
    out.append("// layer pipeline model")
    out += prediction_lines(a["report"])
    out.append("localparam integer CODE_MODEL_W = %d;" % MODEL_W)
    out.append("localparam integer CODE_MODEL_RAW = %d;" % MODEL_RAW)
    out.append("localparam integer CODE_MODEL_F = %d;" % MODEL_F)
    out.append("")
    out += table_lines(a, "CODE_ROWS", "CODE_CIRCS")
    out.append("")
    out.append("// encoder, information circulants of row r at 33*r to 33*r+32, ascending column")
    out += vector("CODE_ENC_COL", "CODE_ENC_CIRCS", "CODE_COL_W", COL_W, enc_col)
    out += vector("CODE_ENC_SHIFT", "CODE_ENC_CIRCS", "CODE_SHIFT_W", SHIFT_W, enc_shift)
    out.append("")
    return out


def table_lines(code, rows_name, circs_name):
    prefix = code["spec"].prefix
    tables = code["tables"]
    out = []
    out.append("// layers, indexed by processing position")
    out += vector(prefix + "LAYER_ORDER", rows_name, "CODE_ROW_W", ROW_W, code["order"])
    out += vector(prefix + "LAYER_START", rows_name, "CODE_CIRC_W", CIRC_W, tables["layer_start"])
    out += vector(prefix + "LAYER_DEG", rows_name, "CODE_DEG_W", DEG_W, tables["layer_deg"])
    out.append("")
    out.append("// circulants, indexed by k in processing order")
    out += vector(prefix + "CIRC_COL", circs_name, "CODE_COL_W", COL_W, tables["circ_col"])
    out += vector(prefix + "CIRC_SHIFT", circs_name, "CODE_SHIFT_W", SHIFT_W, tables["circ_shift"])
    out.append("")
    out.append("// shift from the orientation of the previous layer holding the column")
    out += vector(prefix + "CIRC_REL_SHIFT", circs_name, "CODE_SHIFT_W", SHIFT_W, tables["rel_shift"])
    out.append("")
    out.append("// shift from the orientation of the last layer holding the column")
    out += vector(prefix + "CIRC_SWEEP_SHIFT", circs_name, "CODE_SHIFT_W", SHIFT_W,
                  tables["sweep_shift"])
    out.append("")
    out.append("// column blocks, indexed by column")
    out += vector(prefix + "COL_PRE_ROT", "CODE_COLS", "CODE_SHIFT_W", SHIFT_W, tables["col_pre_rot"])
    out += vector(prefix + "COL_LAST_CIRC", "CODE_COLS", "CODE_CIRC_W", CIRC_W, tables["col_last_circ"])
    return out


def code_b_lines(b):
    spec = b["spec"]
    tables = b["tables"]
    enc_col, enc_shift, row_start, row_deg = encoder_tables(spec, b["base"])
    out = []
    out.append("// code B, the recovery format, in the same packing and widths as code A")
    for name, value in (
        ("CODE_B_ROWS", spec.rows),
        ("CODE_B_INFO_COLS", spec.info_cols),
        ("CODE_B_PARITY_COLS", spec.parity_cols),
        ("CODE_B_CIRCS", spec.circs),
        ("CODE_B_MAX_DEG", max(tables["layer_deg"])),
        ("CODE_B_ENC_CIRCS", spec.info_cols * INFO_WEIGHT),
    ):
        out.append("localparam integer %s = %d;" % (name, value))
    out.append("")
    out.append("// parity part of code B")
    out.append("localparam [CODE_SHIFT_W-1:0] CODE_B_SP = %d'd%d;" % (SHIFT_W, b["s_p"]))
    out.append("localparam [CODE_ROW_W-1:0] CODE_B_MIDDLE_ROW = %d'd%d;" % (ROW_W, spec.middle_row))
    out.append("")
    out.append("// layer pipeline model of code B, same W, RAW and F")
    out += prediction_lines(b["report"])
    out.append("")
    out += table_lines(b, "CODE_B_ROWS", "CODE_B_CIRCS")
    out.append("")
    out.append("// encoder, information circulants of row r at CODE_B_ENC_ROW_START[r] to")
    out.append("// CODE_B_ENC_ROW_START[r]+CODE_B_ENC_ROW_DEG[r]-1, ascending column")
    out += vector("CODE_B_ENC_ROW_START", "CODE_B_ROWS", "CODE_CIRC_W", CIRC_W, row_start)
    out += vector("CODE_B_ENC_ROW_DEG", "CODE_B_ROWS", "CODE_DEG_W", DEG_W, row_deg)
    out += vector("CODE_B_ENC_COL", "CODE_B_ENC_CIRCS", "CODE_COL_W", COL_W, enc_col)
    out += vector("CODE_B_ENC_SHIFT", "CODE_B_ENC_CIRCS", "CODE_SHIFT_W", SHIFT_W, enc_shift)
    out.append("")
    return out


def write_vh(path, a, b):
    out = code_a_lines(a)
    out += code_b_lines(b)
    out.append("// sizes that cover both codes")
    for name, value in (
        ("CODE_ROWS_MAX", max(a["spec"].rows, b["spec"].rows)),
        ("CODE_CIRCS_MAX", max(a["spec"].circs, b["spec"].circs)),
        ("CODE_MAX_DEG_ALL", max(a["tables"]["layer_deg"] + b["tables"]["layer_deg"])),
    ):
        out.append("localparam integer %s = %d;" % (name, value))
    out.append("")
    out.append("// verilator lint_on UNUSEDPARAM")
    out.append("")
    write_text(path, "\n".join(out) + "\n")


def matrix_lines(name, base):
    out = ["%s = (" % name]
    for r in range(base.shape[0]):
        values = [int(v) for v in base[r]]
        out.append("    (")
        for i in range(0, COLS, 16):
            out.append("        " + ", ".join("%d" % v for v in values[i:i + 16]) + ",")
        out.append("    ),")
    out.append(")")
    return out


def column_order_lines(name, order, layers):
    by_row = {order[p]: layers[p] for p in range(len(order))}
    out = ["%s = (" % name]
    for r in range(len(order)):
        out.append("    (")
        columns = by_row[r]
        for i in range(0, len(columns), 16):
            out.append("        " + ", ".join("%d" % c for c in columns[i:i + 16]) + ",")
        out.append("    ),")
    out.append(")")
    return out


def write_py(path, a, b):
    out = []
    out.append("# generated by scripts/gen_code_tables.py, do not edit by hand")
    out.append("")
    out.append("Z = %d" % Z)
    out.append("")
    out.append("# base matrix of shifts, BASE[row][column], -1 for a zero block")
    out += matrix_lines("BASE", a["base"])
    out.append("")
    out.append("# base-matrix row of each processing position")
    out.append("LAYER_ORDER = (%s)" % ", ".join("%d" % r for r in a["order"]))
    out.append("")
    out.append("# column order of each base-matrix row, used for its reads and its writes")
    out += column_order_lines("COLUMN_ORDER", a["order"], a["layers"])
    out.append("")
    out.append("# code B")
    out += matrix_lines("BASE_B", b["base"])
    out.append("")
    out.append("LAYER_ORDER_B = (%s)" % ", ".join("%d" % r for r in b["order"]))
    out.append("")
    out += column_order_lines("COLUMN_ORDER_B", b["order"], b["layers"])
    out.append("")
    out.append("SP_B = %d" % b["s_p"])
    out.append("MIDDLE_ROW_B = %d" % b["spec"].middle_row)
    write_text(path, "\n".join(out) + "\n")


def write_text(path, text):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="\n") as f:
        f.write(text)


def generate(spec):
    rng = np.random.default_rng(spec.seed)
    rows_of_col = place_information_rows(spec, rng)
    base, s_p = assign_shifts(spec, rows_of_col, rng)
    name = "code %s" % spec.name

    weights = (base >= 0).sum(axis=0)
    degrees = (base >= 0).sum(axis=1)
    if int((base >= 0).sum()) != spec.circs or any(weights[:spec.info_cols] != INFO_WEIGHT):
        sys.exit("%s: column weights wrong" % name)
    if any(degrees[r] != spec.info_per_row[r] + 2 + (r == spec.middle_row) for r in range(spec.rows)):
        sys.exit("%s: row degrees wrong" % name)

    cycles4 = four_cycles(base)
    cycles6 = six_cycles(base)
    print("%s girth: %d 4-cycles, %d 6-cycles in the base matrix lift" % (name, len(cycles4), cycles6))
    if cycles4:
        print("%s girth check failed: %s" % (name, cycles4[:8]))
        return None
    print("%s girth >= 6: pass" % name)
    print("%s girth >= 8: %s" % (name, "pass" if cycles6 == 0 else "not reached"))

    order, layers = choose_orders(base, rng)
    results = simulate(layers)
    print("%s layer order: %s" % (name, " ".join(str(r) for r in order)))
    print("iteration  cycles  raw_stall  structural_stall")
    for i, (cycles, raw, structural) in enumerate(results):
        print("%9d  %6d  %9d  %16d" % (i, cycles, raw, structural))
    tail = results[MODEL_WARMUP:]
    average = sum(r[0] for r in tail) / len(tail)
    raw_avg = sum(r[1] for r in tail) / len(tail)
    structural_avg = sum(r[2] for r in tail) / len(tail)
    report = (average, raw_avg, structural_avg, results[0][0])
    print("%s predicted with W %d, RAW %d, F %d: %.1f cycles per iteration in steady state "
          "(%.1f raw and %.1f structural stall cycles), %d in the first"
          % (name, MODEL_W, MODEL_RAW, MODEL_F, average, raw_avg, structural_avg, results[0][0]))

    return {
        "spec": spec,
        "base": base,
        "s_p": s_p,
        "order": order,
        "layers": layers,
        "tables": derive(base, order, layers),
        "report": report,
    }


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=root, help="output folder (default: repository root)")
    args = parser.parse_args()

    # each code draws from its own seed, so code A's tables do not depend on code B
    a = generate(CODE_A)
    b = generate(CODE_B)
    if a is None or b is None:
        return 1

    write_vh(os.path.join(args.out, "rtl", "include", "mt_code.vh"), a, b)
    write_py(os.path.join(args.out, "dv", "model", "mtmodel", "code_tables.py"), a, b)
    return 0


if __name__ == "__main__":
    sys.exit(main())
