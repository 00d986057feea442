#!/usr/bin/env python3
"""Trace the lanes of the decoder unit test's limit schedule.

Every edge of the schedule has shift 0, so each lane decodes a small graph of
its own. For every lane the script prints the residue of each residue read
and the write-by-residue sum before saturation, from the rules of the decoder
arithmetic chapter, so that the channel values of the unit test can be chosen
to reach the limits. The testbench checks the same values on the model.
"""

import argparse

import gen_dec_ref as ref

# the arithmetic of the model, which the options can change
FRAC_BITS = ref.ARITHMETIC["frac"]
V_MAX = ref.ARITHMETIC["soft"]
M = ref.ARITHMETIC["mag"]
OFFSET = ref.ARITHMETIC["offset"]

# (columns in processing order, extension column or None), core layers first
LAYERS = [
    ([2, 3, 4], None),
    ([2, 0, 5], None),
    ([2, 6, 7], None),
    ([2, 8, 9], None),
    ([3, 10, 11, 14], 14),
    ([3, 12, 13, 15], 15),
    ([3, 6, 8, 16], 16),
    ([0, 10, 12, 17], 17),
    ([0, 11, 13, 18], 18),
]

# channel values of each lane by column; columns 0 and 1 are punctured
POSITIVE = {2: 127, 3: 40, 4: -127, 5: 127, 6: 127, 7: 127, 8: 127, 9: 127, 10: 127, 11: 127,
            12: 127, 13: 127, 14: -127, 15: -127, 16: -127, 17: 127, 18: 127}
NEGATIVE = {**POSITIVE, 2: -127, 4: 127, 5: -127, 7: -127, 9: -127}
LANES = {
    "saturated sum, positive": POSITIVE,
    "saturated sum, negative": NEGATIVE,
    "residue decides the sign, positive": {**POSITIVE, 2: -70},
    "residue decides the sign, negative": {**NEGATIVE, 2: 70},
}


def sat(value, limit):
    return max(-limit, min(limit, value))


def scaled_min(m, code):
    return max(((m * code) >> 4) - OFFSET, 0)


def lane_channel(spec):
    return [spec.get(c, 0) for c in range(1 + max(c for cols, _ in LAYERS for c in cols))]


def trace(ch, iterations, code):
    """Values of one lane, with the events at residue reads."""
    classes = ref.stream_timing([cols for cols, _ in LAYERS], iterations, core_end=3)
    u = [v * (1 << FRAC_BITS) for v in ch]
    value = list(u)
    before = list(u)
    residue = [0] * len(u)
    writer = [-1] * len(u)
    records = {}
    events = []
    peak = {"residue": 0, "sum": 0}
    step = 0
    for t in range(iterations):
        for index, (cols, _) in enumerate(LAYERS):
            kinds = classes[t][0][index]
            reads = []
            extra = []
            for e, c in enumerate(cols):
                stale = kinds[e] == ref.RESIDUE and writer[c] == step - 1
                reads.append(before[c] if stale else value[c])
                extra.append(residue[c] if stale else 0)
            old = [0] * len(cols)
            if index in records:
                n1, n2, idx, signs = records[index]
                old = [(-1 if signs[e] else 1) * (n2 if e == idx else n1) for e in range(len(cols))]
            q = [sat(r - o, V_MAX) for r, o in zip(reads, old)]
            mags = [min(abs(v), M) for v in q]
            idx = mags.index(min(mags))
            m1 = mags[idx]
            m2 = min(mags[e] for e in range(len(cols)) if e != idx)
            n1, n2 = scaled_min(m1, code), scaled_min(m2, code)
            product = sum(v < 0 for v in q) % 2
            signs = [product ^ (v < 0) for v in q]
            for e, c in enumerate(cols):
                new = (-1 if signs[e] else 1) * (n2 if e == idx else n1)
                total = q[e] + new + extra[e]
                if extra[e] or kinds[e] == ref.RESIDUE:
                    events.append((t + 1, index, c, q[e], new, extra[e], total))
                peak["residue"] = max(peak["residue"], abs(new - old[e]))
                peak["sum"] = max(peak["sum"], abs(total))
                before[c] = value[c]
                value[c] = sat(total, V_MAX)
                residue[c] = new - old[e]
                writer[c] = step
            records[index] = (n1, n2, idx, signs)
            step += 1
    return value, events, peak


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--iterations", type=int, default=2)
    parser.add_argument("--code", type=int, default=15, help="alpha code of every class and bin")
    parser.add_argument("--frac", type=int, default=FRAC_BITS)
    parser.add_argument("--soft", type=int, default=V_MAX, help="limit of P and Q")
    parser.add_argument("--mag", type=int, default=M, help="limit of a message magnitude")
    parser.add_argument("--offset", type=int, default=OFFSET)
    args = parser.parse_args()
    globals().update(FRAC_BITS=args.frac, V_MAX=args.soft, M=args.mag, OFFSET=args.offset)
    print(f"{FRAC_BITS} fractional bits, V_max {V_MAX}, M {M}, offset {OFFSET}, alpha code {args.code}: "
          f"limits residue {2 * scaled_min(M, args.code)}, sum {V_MAX + 3 * scaled_min(M, args.code)}")
    for name, spec in LANES.items():
        value, events, peak = trace(lane_channel(spec), args.iterations, args.code)
        print(f"{name}: largest residue {peak['residue']}, largest sum {peak['sum']}")
        for t, layer, c, q, new, extra, total in events:
            print(f"  iteration {t} layer {layer} column {c} residue read: Q {q} new {new} "
                  f"residue {extra} sum {total} written {sat(total, V_MAX)}")
        print("  final " + " ".join(f"{c}:{v}" for c, v in enumerate(value)))


if __name__ == "__main__":
    main()
