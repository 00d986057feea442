#!/usr/bin/env python3
"""Second, NumPy implementation of rate recovery and the fixed-point decoder
of the decoder arithmetic chapter, for cross-checking the SystemVerilog model.

For every case folder listed in <cases>/decode_list.txt it reads params.txt
and llr.hex, decodes every block with the schedule image, and writes
dec_ref.txt (one line per block: iterations, converged, the total and
last failed-check counts, then the count of every iteration) and hard.hex
(the K information decisions of each block, packed as info.hex is).
"""

import argparse
import os

import numpy as np

import mnc_vectors as mv

NO_EXT_COL = 127
DEFAULT_ALPHA0 = 0xCDEEDEFF
DEFAULT_ALPHA1 = 0xDEFFDEFF
DEFAULT_THRESH = 0x00602008


def read_hex_bytes(path):
    data = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            word = int(line, 16)
            data.extend((word >> (8 * b)) & 0xFF for b in range(16))
    return np.array(data, dtype=np.uint8)


def read_params(path):
    params = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and not fields[0].startswith("//"):
                params[fields[0]] = float(fields[1]) if "." in fields[1] else int(fields[1])
    return params


def read_schedule(path):
    """Layers per base graph as (row, degree class, extension column, [(col, V[8])])."""
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("//"):
                words.append(int(line, 16))
    header = words[0]
    if header & 0xFFFFFFFF != 0x53434E4D:
        raise ValueError("schedule image magic")
    counts = [(header >> 64) & 0xFF, (header >> 72) & 0xFF]
    edges = [(header >> 80) & 0xFFFF, (header >> 96) & 0xFFFF]
    graphs = []
    base = 1
    for bg in range(2):
        layers = []
        for l in range(counts[bg]):
            word = words[base + l]
            degree = (word >> 8) & 0xFF
            first = (word >> 32) & 0xFFFF
            layer_edges = []
            for e in range(degree):
                edge = words[base + counts[bg] + first + e]
                layer_edges.append((edge & 0xFF, [(edge >> (32 + 12 * i)) & 0xFFF for i in range(8)]))
            layers.append((word & 0xFF, (word >> 16) & 0xFF, (word >> 24) & 0xFF, layer_edges))
        graphs.append(layers)
        base += counts[bg] + edges[bg]
    return graphs


def recover(p, llr):
    """Channel slot ch[c][j] of one block, the rules of the rate-recovery chapter."""
    bg, zc, kprime, filler, ncb, qm, e = p["bg"], p["zc"], p["kprime"], p["filler"], p["ncb"], p["qm"], p["e"]
    n = mv.COLS[bg] * zc
    k_bits = kprime + filler
    k0 = mv.k0_of(bg, p["rv"], ncb, zc)
    is_filler = lambda k: kprime <= k + 2 * zc < k_bits
    pos = []
    k = k0
    while len(pos) < e:
        if not is_filler(k):
            pos.append(k)
        k = 0 if k + 1 == ncb else k + 1
    circ = np.zeros(n, dtype=np.int64)
    for idx in range(e):
        index = (idx % qm) * (e // qm) + idx // qm
        y = int(np.clip(int(np.int8(llr[idx])), -31, 31))
        circ[pos[index]] = np.clip(circ[pos[index]] + y, -127, 127)
    for k in range(n):
        if is_filler(k):
            circ[k] = 127
    ch = np.zeros((mv.COLS[bg] + 2, zc), dtype=np.int64)
    ch[2:, :] = circ.reshape(-1, zc)
    return ch


FRESH, FORWARD, RESIDUE, STALL = range(4)
CLASS_NAMES = ("fresh", "forward", "residue", "stalled")


def classify(t, k, last_edge, newest, before, split=False):
    """Class of a read at candidate cycle t, the decoder chapter's rules in their order.

    split is set when the newest write's layer is active in one half only of a dual-mode pair.
    """
    if before is not None and before > t:
        return STALL
    if newest is None or newest <= t:
        return FRESH
    if newest == t + 1 and split:
        return STALL
    if newest <= t + 2:
        return FORWARD
    if not last_edge or t >= newest - k:
        return RESIDUE
    return STALL


def stream_timing(stream, iterations, one_half=None, core_end=-1):
    """Issue cycle and read class of every edge of a stream of layers repeated per iteration.

    stream holds the columns of every layer in processing order. Edges are at the head of the
    buffer in every cycle and the first edge issues at cycle 0. Returns, per iteration, the
    classes and stall flags per layer and edge, and the counts of the iteration. one_half marks
    the layers of a dual-mode stream that are active in one half only. core_end is the
    position of the last core layer, after which the iteration rule holds the next layer too.
    """
    one_half = one_half or [False] * len(stream)
    landing = {}
    issue = -1
    prev_last = None
    prev_degree = 0
    prev_ends_iteration = False
    start = 0
    result = []
    for _ in range(iterations):
        classes = []
        stalls = []
        counts = {"fresh": 0, "forward": 0, "residue": 0, "stalled": 0}
        for index, cols in enumerate(stream):
            d = len(cols)
            layer_classes = []
            layer_stalls = []
            need = 0
            if prev_last is not None:
                need = prev_last + prev_degree + (2 if prev_ends_iteration else 0)
            for k, c in enumerate(cols):
                newest, before, split = landing.get(c, (None, None, False))
                t = issue + 1
                stalled = False
                while True:
                    kind = classify(t, k, k == d - 1, newest, before, split)
                    if kind == STALL:
                        stalled = True
                    elif k == d - 1 and t < need:
                        pass
                    else:
                        break
                    t += 1
                if kind == RESIDUE:
                    need = max(need, newest - k)
                issue = t
                layer_classes.append(kind)
                layer_stalls.append(stalled)
                counts[CLASS_NAMES[kind]] += 1
                if stalled:
                    counts["stalled"] += 1
            for k, c in enumerate(cols):
                landing[c] = (issue + 4 + k, landing.get(c, (None, None, False))[0], one_half[index])
            prev_last = issue
            prev_degree = d
            prev_ends_iteration = index in (len(stream) - 1, core_end)
            classes.append(layer_classes)
            stalls.append(layer_stalls)
        counts["cycles"] = issue - start
        start = issue
        result.append((classes, stalls, counts))
    return result


# chapter arithmetic; the loss study varies these, and frac is the fractional bits that the decoder
# adds to a channel-slot value as it reads it
ARITHMETIC = dict(frac=1, mag=63, soft=255, offset=2, shift=4, codes=None, classes=None)


def decode(layers, ch, zc, alpha, thresh, max_iter, early_term):
    """One block, as decode_batch."""
    iters, conv, fails, hard = decode_batch(layers, ch[:, :, None], zc, alpha, thresh, max_iter, early_term)
    return int(iters[0]), bool(conv[0]), [int(f) for f in fails[0, :iters[0]]], hard[:, 0].astype(np.uint8)


def block_stream(layers, ch):
    """Active layers of a block and the columns of each, in processing order."""
    active = [ext == NO_EXT_COL or bool(np.any(ch[ext] != 0)) for (_, _, ext, _) in layers]
    order = [l for l in range(len(layers)) if active[l]]
    return [[c for c, _ in layers[l][3]] for l in order], order


def decode_batch(layers, ch, zc, alpha, thresh, max_iter, early_term, arith=None):
    """Blocks (cols, zc, B) of channel-slot values decoded side by side, each as the chapter
    decodes it alone.

    Blocks are grouped by their active layers, since the read classes follow the stream.
    Returns the iterations, converged flags, failed-check counts per iteration (B, max_iter)
    and the information decisions (K, B).
    """
    arith = dict(ARITHMETIC, **(arith or {}))
    ch = ch.astype(np.int64) << arith["frac"]
    blocks = ch.shape[2]
    iters = np.zeros(blocks, dtype=np.int64)
    conv = np.zeros(blocks, dtype=bool)
    fails = np.zeros((blocks, max_iter), dtype=np.int64)
    info = mv.INFO_COLS[1 if ch.shape[0] == 68 else 2]
    hard = np.zeros((info * zc, blocks), dtype=bool)
    groups = {}
    for b in range(blocks):
        groups.setdefault(tuple(block_stream(layers, ch[:, :, b])[1]), []).append(b)
    for order, members in groups.items():
        members = np.array(members)
        result = decode_group(layers, list(order), ch[:, :, members], zc, alpha, thresh, max_iter, early_term, arith)
        iters[members], conv[members], fails[members], hard[:, members] = result
    return iters, conv, fails, hard


def decode_group(layers, stream, ch, zc, alpha, thresh, max_iter, early_term, arith):
    ils = mv.lift_set(zc)
    cols, _, blocks = ch.shape
    info = mv.INFO_COLS[1 if cols == 68 else 2]
    core_cols = info + 4
    mag_limit, soft, offset, shift = arith["mag"], arith["soft"], arith["offset"], arith["shift"]
    codes = arith["codes"]
    if codes is None:
        codes = [[(alpha >> (4 * (4 * d + b))) & 0xF for b in range(4)] for d in range(4)]
    codes = np.array(codes)
    classes = arith["classes"] or {}
    total = len(stream) * zc
    core_end = -1
    for position, l in enumerate(stream):
        if layers[l][2] != NO_EXT_COL:
            break
        core_end = position
    timing = stream_timing([[c for c, _ in layers[l][3]] for l in stream], max_iter, core_end=core_end)
    lanes = np.arange(zc)
    tables = []
    for l in stream:
        row, deg_class, ext, edges = layers[l]
        col = np.array([c for c, _ in edges])
        pos = (lanes[None, :] + np.array([v[ils] % zc for _, v in edges])[:, None]) % zc
        tables.append((classes.get(len(edges), deg_class), ext, col, pos))

    # written flags and writers are shared, because the live blocks take the same stream
    values = ch.astype(np.int64)
    written = np.zeros(cols, dtype=bool)
    before_values = values.copy()
    before_written = np.zeros(cols, dtype=bool)
    residue = np.zeros_like(values)
    writer = np.full(cols, -1)
    step = 0

    live = np.arange(blocks)
    iters = np.zeros(blocks, dtype=np.int64)
    conv = np.zeros(blocks, dtype=bool)
    fails = np.zeros((blocks, max_iter), dtype=np.int64)
    hard = np.zeros((info * zc, blocks), dtype=bool)
    records = {}
    bins = np.full(blocks, 3)
    ext_clean = np.zeros(blocks, dtype=bool)
    for t in range(1, max_iter + 1):
        n = len(live)
        failed = np.zeros(n, dtype=np.int64)
        core_failed = np.zeros(n, dtype=np.int64)
        core_flipped = np.zeros(n, dtype=bool)
        ext_failed = np.zeros(n, dtype=bool)
        ext_flipped = np.zeros(n, dtype=bool)
        stop = np.zeros(n, dtype=bool)
        classes_t = timing[t - 1][0]
        for position, (deg_class, ext, col, pos) in enumerate(tables):
            d = len(col)
            current = np.where(written[col][:, None, None], values[col[:, None], pos], ch[col[:, None], pos])
            read = current.copy()
            extra = np.zeros_like(read)
            for e in np.flatnonzero(np.array(classes_t[position]) == RESIDUE):
                c = col[e]
                if writer[c] != step - 1:
                    raise RuntimeError(f"residue read of column {c} without a write by the layer before")
                read[e] = (before_values[c] if before_written[c] else ch[c])[pos[e]]
                extra[e] = residue[c, pos[e]]
            edge = np.arange(d)[:, None, None]
            if t == 1:
                old = np.zeros_like(read)
            else:
                n1, n2, idx, g = records[position]
                old = np.where(edge == idx[None], n2[None], n1[None])
                old = np.where(g, -old, old)
            q = np.clip(read - old, -soft, soft)
            mags = np.minimum(np.abs(q), mag_limit)
            idx = np.argmin(mags, axis=0)
            m1 = np.take_along_axis(mags, idx[None], axis=0)[0]
            others = mags.copy()
            np.put_along_axis(others, idx[None], 1 << 20, axis=0)
            m2 = others.min(axis=0)
            signs = q < 0
            a = codes[deg_class][bins[live]][None, :]
            n1 = np.maximum((m1 * a >> shift) - offset, 0)
            n2 = np.maximum((m2 * a >> shift) - offset, 0)
            g = np.logical_xor(np.logical_xor.reduce(signs, axis=0)[None], signs)
            magnitude = np.where(edge == idx[None], n2[None], n1[None])
            new = np.where(g, -magnitude, magnitude)
            result = np.clip(q + new + extra, -soft, soft)

            # a lane whose extension column got the layer's largest message takes its bit from the
            # core, and flips count on core columns only
            top = np.maximum((mag_limit * a >> shift) - offset, 0)
            sure = np.any((col[:, None, None] >= core_cols) & (magnitude == top[None]), axis=0)
            core_edges = col < core_cols
            layer_flipped = np.any((result[core_edges] < 0) != (current[core_edges] < 0), axis=(0, 1))
            before_values[col] = values[col]
            before_written[col] = written[col]
            values[col[:, None], pos] = result
            residue[col[:, None], pos] = new - old
            writer[col] = step
            parity = np.logical_xor.reduce(result < 0, axis=0)
            layer_failed = parity.sum(axis=0)
            failed += layer_failed
            if ext == NO_EXT_COL:
                core_failed += layer_failed
                core_flipped |= layer_flipped
            else:
                ext_failed |= np.any(parity & ~sure, axis=0)
                ext_flipped |= layer_flipped
            written[col] = True
            records[position] = (n1, n2, idx, g)
            step += 1
            if position == core_end:
                stop = (core_failed == 0) & ~core_flipped & ext_clean[live]
                conv[live] = stop
                if not (early_term or t == max_iter):
                    stop[:] = False
                if stop.all():
                    break
                if stop.any():
                    # stopped blocks leave the batch
                    fails[live[stop], t - 1] = failed[stop]
                    iters[live[stop]] = t
                    hard[:, live[stop]] = info_bits(values, ch, written, info, stop)
                    keep = ~stop
                    live = live[keep]
                    values, before_values, residue = values[:, :, keep], before_values[:, :, keep], residue[:, :, keep]
                    ch = ch[:, :, keep]
                    records = {k: tuple(v[..., keep] for v in r) for k, r in records.items()}
                    failed, core_failed, core_flipped = failed[keep], core_failed[keep], core_flipped[keep]
                    ext_failed, ext_flipped = ext_failed[keep], ext_flipped[keep]
                    stop = stop[keep]
        fails[live, t - 1] = failed
        iters[live] = t
        if not stop.all():
            done = (core_failed == 0) & ~core_flipped & ~ext_failed & ~ext_flipped
            conv[live] = done
            ext_clean[live] = ~ext_failed & ~ext_flipped
            stop = np.full(len(live), t == max_iter) | (done & bool(early_term))
        hard[:, live[stop]] = info_bits(values, ch, written, info, stop)
        keep = ~stop
        live = live[keep]
        if len(live) == 0:
            break
        values, before_values, residue = values[:, :, keep], before_values[:, :, keep], residue[:, :, keep]
        ch = ch[:, :, keep]
        records = {k: tuple(v[..., keep] for v in r) for k, r in records.items()}
        failed = failed[keep]
        bins[live] = sum((256 * failed >= ((thresh >> (8 * b)) & 0xFF) * total).astype(int) for b in range(3))
    return iters, conv, fails, hard


def info_bits(values, ch, written, info, which):
    bits = np.where(written[:info, None, None], values[:info], ch[:info])[:, :, which] < 0
    return bits.reshape(info * values.shape[1], -1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--sched", default="dv/tests/cases/sched/sched_image.hex")
    args = parser.parse_args()
    graphs = read_schedule(args.sched)
    with open(os.path.join(args.cases, "decode_list.txt")) as handle:
        names = [w.split()[0] for w in handle if w.strip() and not w.startswith("//")]
    for name in names:
        folder = os.path.join(args.cases, name)
        p = read_params(os.path.join(folder, "params.txt"))
        llr = read_hex_bytes(os.path.join(folder, "llr.hex"))
        alpha = p.get("alpha0", DEFAULT_ALPHA0) | (p.get("alpha1", DEFAULT_ALPHA1) << 32)
        thresh = p.get("thresh", DEFAULT_THRESH)
        lines = []
        hard_all = []
        offset = 0
        for r in range(p["num_cb"]):
            block = dict(p, e=p["e0"] if r < p["e1_first"] else p["e1"])
            ch = recover(block, llr[offset:offset + block["e"]])
            offset += block["e"]
            iters, conv, fails, hard = decode(graphs[p["bg"] - 1], ch, p["zc"], alpha, thresh,
                                              p["max_iter"], p["early_term"])
            lines.append(f"{r} {iters} {int(conv)} {sum(fails)} {fails[-1]} " + " ".join(str(f) for f in fails))
            packed = mv.pack_bits(hard)
            pad = (-len(packed)) % mv.BYTES_PER_LINE
            hard_all.append(np.concatenate([packed, np.zeros(pad, dtype=np.uint8)]))
        with open(os.path.join(folder, "dec_ref.txt"), "w") as handle:
            handle.write("// block iterations converged failed-checks-total failed-checks-last per-iteration, "
                         "generated by dv/gen/gen_dec_ref.py\n")
            handle.write("\n".join(lines) + "\n")
        mv.write_hex(os.path.join(folder, "hard.hex"), np.concatenate(hard_all),
                     f"{name}, generated by dv/gen/gen_dec_ref.py")
        print(f"{name}: " + "; ".join(lines))


if __name__ == "__main__":
    main()
