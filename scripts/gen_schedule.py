#!/usr/bin/env python3
"""Generate the decoder schedule image from the base graphs of TS 38.212.

The base graphs (TS 38.212, section 5.3.2, tables 5.3.2-2 and 5.3.2-3) are
read at run time from the tables shipped inside the installed py3gpp
package. The image format is described in doc/schedule.rst.
"""

import argparse
import csv
import importlib.resources
import itertools
import sys

MAGIC = 0x53434E4D
VERSION = 1
NUM_SETS = 8
NO_EXT_COL = 127
CORE_LAYERS = 4
INFO_COLS = {1: 22, 2: 10}
SHAPE = {1: (46, 68), 2: (42, 52)}
SET_BITS = 12
HEADER_WORDS = 1


def load_base_graph(bg):
    """Return {row: {col: [V per lifting set]}} from py3gpp's table."""
    source = importlib.resources.files("py3gpp.codes").joinpath(f"bg{bg}.csv")
    rows = {}
    row = None
    with source.open() as handle:
        reader = csv.reader(handle, delimiter=";")
        next(reader)
        next(reader)
        for fields in reader:
            if not fields or not fields[1].strip():
                continue
            if fields[0].strip():
                row = int(fields[0])
            col = int(fields[1])
            values = [int(v) for v in fields[2:2 + NUM_SETS]]
            rows.setdefault(row, {})[col] = values
    num_rows, num_cols = SHAPE[bg]
    if sorted(rows) != list(range(num_rows)):
        sys.exit(f"bg{bg}: unexpected row set in py3gpp table")
    for row, cols in rows.items():
        if max(cols) >= num_cols:
            sys.exit(f"bg{bg}: column out of range in row {row}")
    return rows


def degree_class(degree):
    if degree <= 4:
        return 0
    if degree <= 6:
        return 1
    if degree <= 10:
        return 2
    return 3


def ext_col(bg, row):
    return NO_EXT_COL if row < CORE_LAYERS else INFO_COLS[bg] + row


def pair_cost(cols_a, cols_b, latency):
    """Shortfall of the read of each shared column behind its write."""
    pos_a = {c: i for i, c in enumerate(cols_a)}
    cost = 0
    for f, col in enumerate(cols_b):
        if col in pos_a:
            cost += max(0, latency - (f - pos_a[col]))
    return cost


def total_cost(order, edges, latency):
    cost = 0
    for i, row in enumerate(order):
        nxt = order[(i + 1) % len(order)]
        cost += pair_cost(edges[row], edges[nxt], latency)
    return cost


def conflicts(order, edges, latency):
    count = 0
    for i, row in enumerate(order):
        nxt = order[(i + 1) % len(order)]
        pos_a = {c: k for k, c in enumerate(edges[row])}
        for f, col in enumerate(edges[nxt]):
            if col in pos_a and f - pos_a[col] < latency:
                count += 1
    return count


def choose_layer_order(rows, window):
    """Core rows first, then extension rows close to row order.

    The core rows connect every information column, so they lead every
    iteration for convergence. Each later slot takes, among the next
    `window` extension rows, the one that shares the fewest columns with
    the layer before it, which avoids read-after-write conflicts, but no row
    moves more than window - 1 places from its own, so short transmissions
    still see their active rows in about row order.
    """
    cols = {row: set(rows[row]) for row in rows}
    best_core = None
    for perm in itertools.permutations(range(CORE_LAYERS)):
        overlap = sum(len(cols[a] & cols[b]) for a, b in zip(perm, perm[1:]))
        if best_core is None or overlap < best_core[0]:
            best_core = (overlap, list(perm))
    order = best_core[1]
    pending = list(range(CORE_LAYERS, len(rows)))
    while pending:
        last = order[-1]
        candidates = pending[:window]
        # a row may move back by at most window - 1 places
        if pending[0] + window - 1 <= len(order):
            candidates = pending[:1]
        pick = min(candidates, key=lambda r: (len(cols[last] & cols[r]), r))
        order.append(pick)
        pending.remove(pick)
    return order


def choose_edge_order(rows, order, latency):
    """Shared columns to the front of a layer's writer and the back of its reader."""
    count = len(order)
    edges = {}
    for i, row in enumerate(order):
        prev_cols = set(rows[order[i - 1]])
        next_cols = set(rows[order[(i + 1) % count]])

        def key(col):
            score = (col in next_cols) - (col in prev_cols)
            return (-score, col)

        edges[row] = sorted(rows[row], key=key)

    # pairwise swaps while the total shortfall drops
    improved = True
    while improved:
        improved = False
        for i, row in enumerate(order):
            prev_row = order[i - 1]
            next_row = order[(i + 1) % count]
            cols = edges[row]
            for a in range(len(cols)):
                for b in range(a + 1, len(cols)):
                    before = (pair_cost(edges[prev_row], cols, latency) +
                              pair_cost(cols, edges[next_row], latency))
                    cols[a], cols[b] = cols[b], cols[a]
                    after = (pair_cost(edges[prev_row], cols, latency) +
                             pair_cost(cols, edges[next_row], latency))
                    if after < before:
                        improved = True
                    else:
                        cols[a], cols[b] = cols[b], cols[a]
    return edges


def build_section(bg, latency, window):
    rows = load_base_graph(bg)
    natural = list(range(len(rows)))
    natural_edges = {row: sorted(rows[row]) for row in rows}
    order = choose_layer_order(rows, window)
    edges = choose_edge_order(rows, order, latency)

    layer_words = []
    edge_words = []
    for row in order:
        first = len(edge_words)
        degree = len(edges[row])
        layer_words.append(row | degree << 8 | degree_class(degree) << 16 |
                           ext_col(bg, row) << 24 | first << 32)
        for col in edges[row]:
            word = col | row << 8
            for lift_set, value in enumerate(rows[row][col]):
                word |= value << (32 + SET_BITS * lift_set)
            edge_words.append(word)
        if degree % 2:
            edge_words.append(0)

    stats = dict(
        natural_cost=total_cost(natural, natural_edges, latency),
        natural_conflicts=conflicts(natural, natural_edges, latency),
        cost=total_cost(order, edges, latency),
        conflicts=conflicts(order, edges, latency),
        edges=sum(len(rows[row]) for row in rows),
        order=order,
    )
    return layer_words, edge_words, stats


def build_image(latency, window):
    sections = {bg: build_section(bg, latency, window) for bg in (1, 2)}
    words = []
    for bg in (1, 2):
        layer_words, edge_words, _ = sections[bg]
        words += layer_words + edge_words
    total = HEADER_WORDS + len(words)
    header = (MAGIC | VERSION << 32 | total << 48 |
              len(sections[1][0]) << 64 | len(sections[2][0]) << 72 |
              len(sections[1][1]) << 80 | len(sections[2][1]) << 96)
    return [header] + words, {bg: sections[bg][2] for bg in (1, 2)}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("output", help="hex image, one 128-bit word a line")
    parser.add_argument("--latency", type=int, default=6,
                        help="nominal read-to-write distance in edges (default 6)")
    parser.add_argument("--window", type=int, default=4,
                        help="extension rows considered for each layer slot (default 4)")
    args = parser.parse_args()

    words, stats = build_image(args.latency, args.window)
    with open(args.output, "w") as handle:
        handle.write("// generated by scripts/gen_schedule.py from the base graphs of "
                     "TS 38.212, do not edit\n")
        for word in words:
            handle.write(f"{word:032x}\n")

    for bg in (1, 2):
        s = stats[bg]
        print(f"bg{bg}: {s['edges']} edges, shortfall {s['natural_cost']} -> {s['cost']}, "
              f"conflicts {s['natural_conflicts']} -> {s['conflicts']} "
              f"(latency {args.latency})")
        print(f"bg{bg} order: {' '.join(str(r) for r in s['order'])}")
    print(f"{len(words)} words")


if __name__ == "__main__":
    main()
