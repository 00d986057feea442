#!/usr/bin/env python3
"""Block error rate of the fixed-point decoder model against a floating-point
layered sum-product decoder, QPSK over AWGN.

Both decoders take the layer order of the schedule image and the same
maximum iteration count. The floating-point decoder stops on a zero full
syndrome. The fixed-point decoder is the one of the decoder arithmetic
chapter, run on blocks in parallel, and is checked against the per-block
implementation of gen_dec_ref.py on the first blocks of every curve.
Codewords come from py3gpp's encoder and rate matcher.
"""

import argparse
import json
import os
import time
from multiprocessing import Pool

import numpy as np
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrSymbolModulate import nrSymbolModulate

import gen_dec_ref as ref
import mnc_vectors as mv

CURVES = {
    "bg1_z384_r13": dict(bg=1, zc=384, e=25344),
    "bg2_z52_r15": dict(bg=2, zc=52, e=2600),
}


def layer_tables(layers, zc):
    ils = mv.lift_set(zc)
    lanes = np.arange(zc)
    tables = []
    for _, deg_class, ext, edges in layers:
        col = np.array([c for c, _ in edges])
        shift = np.array([v[ils] % zc for _, v in edges])
        pos = (lanes[None, :] + shift[:, None]) % zc
        tables.append((deg_class, ext, col, pos))
    return tables


def recover_map(bg, zc, e):
    """Column and lane of every received bit, rv 0, no fillers, Qm 2."""
    pos = []
    k = 0
    n = mv.COLS[bg] * zc
    while len(pos) < e:
        pos.append(k)
        k = 0 if k + 1 == n else k + 1
    idx = np.arange(e)
    index = (idx % 2) * (e // 2) + idx // 2
    return np.array(pos)[index] + 2 * zc


def recover_batch(values, target, cols, zc, limit, sat):
    """Channel slots (cols, zc, B) from received values (e, B)."""
    flat = np.zeros((cols * zc, values.shape[1]), dtype=values.dtype)
    if limit is not None:
        values = np.clip(values, -limit, limit)
    np.add.at(flat, target, values)
    if sat is not None:
        flat = np.clip(flat, -sat, sat)
    return flat.reshape(cols, zc, -1)


def decode_fixed(tables, ch, alpha, thresh, max_iter, mag_sat=31, soft_sat=127):
    """Fixed-point decoder of the arithmetic chapter on a batch (cols, zc, B).

    Returns the iteration count, the converged flag and the final values of
    every block. mag_sat and soft_sat other than 31 and 127 depart from the
    chapter and serve the width study only.
    """
    cols, zc, blocks = ch.shape
    values = ch.astype(np.int32)
    final = np.zeros_like(values)
    active = np.array([[ext == ref.NO_EXT_COL or bool(np.any(ch[ext, :, b] != 0)) for b in range(blocks)]
                       for (_, ext, _, _) in tables])
    total = active.sum(axis=0) * zc
    alpha_codes = np.array([[(alpha >> (4 * (4 * d + b))) & 0xF for b in range(4)] for d in range(4)])
    bounds = np.array([(thresh >> (8 * b)) & 0xFF for b in range(3)])
    bins = np.full(blocks, 3)
    records = [None] * len(tables)
    live = np.arange(blocks)
    iters = np.zeros(blocks, dtype=int)
    converged = np.zeros(blocks, dtype=bool)
    for t in range(1, max_iter + 1):
        failed = np.zeros(len(live), dtype=np.int64)
        core_failed = np.zeros(len(live), dtype=np.int64)
        flipped = np.zeros(len(live), dtype=bool)
        for l, (deg_class, ext, col, pos) in enumerate(tables):
            act = active[l, live]
            if not act.any():
                continue
            d = len(col)
            edge = np.arange(d)[:, None, None]
            read = values[col[:, None], pos]
            if t == 1:
                old = np.zeros_like(read)
            else:
                n1, n2, idx, g = records[l]
                mag = np.where(edge == idx[None], n2[None], n1[None])
                old = np.where(g, -mag, mag)
            q = np.clip(read - old, -soft_sat, soft_sat)
            mags = np.minimum(np.abs(q), mag_sat)
            idx = np.argmin(mags, axis=0)
            first = np.take_along_axis(mags, idx[None], axis=0)[0]
            others = mags.copy()
            np.put_along_axis(others, idx[None], mag_sat + 1, axis=0)
            second = others.min(axis=0)
            signs = q < 0
            s = np.logical_xor.reduce(signs, axis=0)
            a = alpha_codes[deg_class][bins[live]]
            n1 = (first * a[None, :] + 8) >> 4
            n2 = (second * a[None, :] + 8) >> 4
            g = np.logical_xor(s[None], signs)
            new = np.where(edge == idx[None], n2[None], n1[None])
            new = np.where(g, -new, new)
            result = np.clip(q + new, -soft_sat, soft_sat)

            # an inactive layer of a block writes nothing and counts nothing
            result = np.where(act[None, None, :], result, read)
            values[col[:, None], pos] = result
            lane_fail = np.logical_xor.reduce(result < 0, axis=0).sum(axis=0) * act
            failed += lane_fail
            if ext == ref.NO_EXT_COL:
                core_failed += lane_fail
            flipped |= np.any((result < 0) != (read < 0), axis=(0, 1))
            records[l] = (n1, n2, idx, g)

        conv = (core_failed == 0) & ~flipped
        iters[live] = t
        converged[live] = conv
        bins[live] = (256 * failed[:, None] >= bounds[None, :] * total[live][:, None]).sum(axis=1)
        stop = conv if t < max_iter else np.ones(len(live), dtype=bool)
        if stop.any():
            final[:, :, live[stop]] = values[:, :, stop]
            keep = ~stop
            live = live[keep]
            values = values[:, :, keep]
            records = [None if r is None else (r[0][:, keep], r[1][:, keep], r[2][:, keep], r[3][:, :, keep])
                       for r in records]
            if len(live) == 0:
                break
    return iters, converged, final


def phi(x):
    x = np.clip(x, 1e-12, 50.0)
    return -np.log(np.tanh(x / 2))


def decode_float(tables, ch, max_iter):
    """Layered sum-product decoder on a batch (cols, zc, B), full-syndrome stop."""
    cols, zc, blocks = ch.shape
    values = ch.astype(np.float64)
    messages = [None] * len(tables)
    live = np.arange(blocks)
    done = np.zeros((cols, zc, blocks))
    iters = np.zeros(blocks, dtype=int)
    for t in range(1, max_iter + 1):
        for l, (_, _, col, pos) in enumerate(tables):
            read = values[col[:, None], pos]
            old = 0.0 if messages[l] is None else messages[l]
            q = read - old
            p = phi(np.abs(q))
            total = p.sum(axis=0)
            sign = np.where(q < 0, -1.0, 1.0)
            prod = np.prod(sign, axis=0)
            new = prod[None] * sign * phi(total[None] - p)
            values[col[:, None], pos] = q + new
            messages[l] = new
        hard = values < 0
        syndrome = np.zeros(len(live), dtype=bool)
        for (_, _, col, pos) in tables:
            syndrome |= np.logical_xor.reduce(hard[col[:, None], pos], axis=0).any(axis=0)
        iters[live] = t
        stop = ~syndrome if t < max_iter else np.ones(len(live), dtype=bool)
        if stop.any():
            done[:, :, live[stop]] = values[:, :, stop]
            keep = ~stop
            live = live[keep]
            values = values[:, :, keep]
            messages = [None if m is None else m[:, :, keep] for m in messages]
            if len(live) == 0:
                break
    return iters, done


def run_batch(job):
    name, esn0, seed, blocks, opts = job
    curve = CURVES[name]
    bg, zc, e = curve["bg"], curve["zc"], curve["e"]
    rng = np.random.default_rng(seed)
    layers = ref.read_schedule(opts["sched"])[bg - 1]
    tables = layer_tables(layers, zc)
    k_bits = mv.INFO_COLS[bg] * zc
    cols = mv.COLS[bg] + 2

    # codewords and rate matching by py3gpp
    info = rng.integers(0, 2, (k_bits, blocks)).astype(np.int8)
    coded = mv.encode_blocks(info, bg, zc)
    bits = np.stack([nrRateMatchLDPC(coded[:, b:b + 1], e, 0, "QPSK", 1) for b in range(blocks)], axis=1)

    # QPSK over AWGN at Es/N0, exact bit LLRs, positive for 0
    symbols = np.asarray(nrSymbolModulate(bits.T.reshape(-1).astype(int), "QPSK")).reshape(blocks, -1)
    n0 = 10.0 ** (-esn0 / 10.0)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape))
    received = symbols + noise
    llr = np.empty((blocks, e))
    llr[:, 0::2] = 2 * np.sqrt(2) * received.real / n0
    llr[:, 1::2] = 2 * np.sqrt(2) * received.imag / n0
    llr = llr.T

    target = recover_map(bg, zc, e)
    quant = np.clip(np.rint(llr * opts["scale"]), -127, 127).astype(np.int64)
    ch_fixed = recover_batch(quant, target, cols, zc, 31, opts["soft_sat"])
    ch_float = recover_batch(llr, target, cols, zc, None, None)

    checked = 0
    if opts["check"]:
        # the batched model against the per-block implementation
        fixed_iters, fixed_conv, fixed_values = decode_fixed(tables, ch_fixed, opts["alpha"], opts["thresh"],
                                                             opts["max_iter"], opts["mag_sat"], opts["soft_sat"])
        for b in range(min(opts["check"], blocks)):
            block = dict(bg=bg, zc=zc, kprime=k_bits, filler=0, ncb=(cols - 2) * zc, qm=2, e=e, rv=0)
            slot = ref.recover(block, quant[:, b].astype(np.int8).view(np.uint8))
            if not np.array_equal(slot, ch_fixed[:, :, b]):
                raise RuntimeError(f"{name}: batched rate recovery differs from gen_dec_ref.py")
            it, conv, _, hard = ref.decode(layers, slot, zc, opts["alpha"], opts["thresh"], opts["max_iter"], True)
            mine = (fixed_values[:mv.INFO_COLS[bg], :, b].reshape(-1) < 0).astype(np.uint8)
            if fixed_iters[b] != it or bool(fixed_conv[b]) != bool(conv) or not np.array_equal(mine, hard):
                raise RuntimeError(f"{name}: batched decoder differs from gen_dec_ref.py")
            checked += 1
    else:
        fixed_iters, fixed_conv, fixed_values = decode_fixed(tables, ch_fixed, opts["alpha"], opts["thresh"],
                                                             opts["max_iter"], opts["mag_sat"], opts["soft_sat"])
    float_iters, float_values = decode_float(tables, ch_float, opts["max_iter"])

    ref_bits = info.astype(bool)
    fixed_hard = fixed_values[:mv.INFO_COLS[bg]].reshape(k_bits, blocks) < 0
    fixed_err = np.any(fixed_hard != ref_bits, axis=0)
    float_hard = float_values[:mv.INFO_COLS[bg]].reshape(k_bits, blocks) < 0
    float_err = np.any(float_hard != ref_bits, axis=0)
    return dict(curve=name, esn0=esn0, blocks=blocks, fixed_errors=int(fixed_err.sum()),
                float_errors=int(float_err.sum()), fixed_iters=int(fixed_iters.sum()),
                float_iters=int(float_iters.sum()),
                fixed_wrong_converged=int((fixed_conv & fixed_err).sum()),
                fixed_right_unconverged=int((~fixed_conv & ~fixed_err).sum()), checked=checked)


def crossing(points, key, target=1e-2):
    """Es/N0 where log BLER crosses the target, linear between the bracketing points."""
    rows = sorted((p["esn0"], p[key] / p["blocks"]) for p in points)
    for (x0, y0), (x1, y1) in zip(rows, rows[1:]):
        if y0 >= target > y1:
            if y1 == 0:
                return None
            return x0 + (np.log10(target) - np.log10(y0)) * (x1 - x0) / (np.log10(y1) - np.log10(y0))
    return None


def fitted(points, key, target=1e-2, top=0.3):
    """Es/N0 at the target from a straight line through log BLER of the points with 0 < BLER <= top."""
    rows = [(p["esn0"], p[key] / p["blocks"]) for p in points if 0 < p[key] <= top * p["blocks"]]
    if len(rows) < 2:
        return None
    slope, offset = np.polyfit([x for x, _ in rows], np.log10([y for _, y in rows]), 1)
    if slope >= 0:
        return None
    return (np.log10(target) - offset) / slope


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sched", default="dv/tests/cases/sched/sched_image.hex")
    parser.add_argument("--out", default="build/perf")
    parser.add_argument("--blocks", type=int, default=1000, help="blocks per Es/N0 point")
    parser.add_argument("--batch", type=int, default=50)
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--scale", type=float, default=4.0, help="int8 steps per unit of LLR")
    parser.add_argument("--alpha", type=lambda v: int(v, 0), default=0xCCCCCCCCCCCCCCCC)
    parser.add_argument("--thresh", type=lambda v: int(v, 0), default=0x00602008)
    parser.add_argument("--max-iter", type=int, default=8)
    parser.add_argument("--check", type=int, default=2, help="blocks per point checked against gen_dec_ref.py")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--summary-only", action="store_true", help="summarize the batches already written")
    parser.add_argument("--merge", nargs="*", default=[], help="batch files of other runs to add to the summary")
    parser.add_argument("--mag-sat", type=int, default=31, help="message magnitude limit, 31 in the decoder")
    parser.add_argument("--soft-sat", type=int, default=127, help="soft value limit, 127 in the decoder")
    parser.add_argument("--bg1-esn0", default="-0.95,-0.9,-0.85,-0.8,-0.35,-0.3,-0.25,-0.2,-0.1")
    parser.add_argument("--bg2-esn0", default="-3.2,-3.1,-3.0,-2.9,-2.8,-2.3,-2.15,-2.0,-1.85")
    args = parser.parse_args()
    opts = dict(sched=args.sched, scale=args.scale, alpha=args.alpha, thresh=args.thresh, max_iter=args.max_iter,
                mag_sat=args.mag_sat, soft_sat=args.soft_sat)
    if (args.mag_sat, args.soft_sat) != (31, 127):
        # the per-block implementation knows only the decoder's widths
        args.check = 0
    grids = {"bg1_z384_r13": args.bg1_esn0, "bg2_z52_r15": args.bg2_esn0}

    os.makedirs(args.out, exist_ok=True)
    batches = os.path.join(args.out, "batches.jsonl")
    jobs = []
    for name, grid in grids.items():
        for esn0 in (float(v) for v in grid.split(",") if v):
            done = 0
            while done < args.blocks:
                count = min(args.batch, args.blocks - done)
                jobs.append((done, name, esn0, count, dict(opts, check=args.check if done == 0 else 0)))
                done += count

    # every point gets its batches in turn, so that a run cut short stays balanced
    jobs.sort(key=lambda job: job[0])
    jobs = [(name, esn0, args.seed * 1000003 + i, count, job_opts)
            for i, (_, name, esn0, count, job_opts) in enumerate(jobs)]
    start = time.time()
    if not args.summary_only:
        with open(batches, "w") as handle, Pool(args.workers) as pool:
            for r in pool.imap_unordered(run_batch, jobs):
                handle.write(json.dumps(r) + "\n")
                handle.flush()
    results = []
    for path in [batches] + args.merge:
        with open(path) as handle:
            results += [json.loads(line) for line in handle if line.strip()]

    summary = {"settings": dict(vars(args), alpha=hex(args.alpha), thresh=hex(args.thresh)), "curves": {}}
    lines = []
    for name in grids:
        points = {}
        for r in results:
            if r["curve"] != name:
                continue
            point = points.setdefault(r["esn0"], dict(esn0=r["esn0"], blocks=0, fixed_errors=0, float_errors=0,
                                                      fixed_iters=0, float_iters=0, fixed_wrong_converged=0,
                                                      fixed_right_unconverged=0, checked=0))
            for key in point:
                if key != "esn0":
                    point[key] += r[key]
        if not points:
            continue
        points = [points[k] for k in sorted(points)]
        rate = mv.INFO_COLS[CURVES[name]["bg"]] * CURVES[name]["zc"] / CURVES[name]["e"]
        ebn0_offset = -10 * np.log10(2 * rate)
        fixed = crossing(points, "fixed_errors")
        ideal = crossing(points, "float_errors")
        fixed_fit = fitted(points, "fixed_errors")
        ideal_fit = fitted(points, "float_errors")
        gap = None if fixed is None or ideal is None else fixed - ideal
        gap_fit = None if fixed_fit is None or ideal_fit is None else fixed_fit - ideal_fit
        summary["curves"][name] = dict(points=points, rate=rate, ebn0_offset_db=ebn0_offset,
                                       float_esn0_db=ideal, fixed_esn0_db=fixed, gap_db=gap,
                                       float_fit_esn0_db=ideal_fit, fixed_fit_esn0_db=fixed_fit, gap_fit_db=gap_fit)
        lines.append(f"{name}: rate {rate:.4f}, Eb/N0 = Es/N0 + {ebn0_offset:.3f} dB")
        lines.append("  Es/N0 dB  blocks  float errors  fixed errors  float iters  fixed iters  checked")
        for p in points:
            lines.append(f"  {p['esn0']:7.2f}  {p['blocks']:6d}  {p['float_errors']:12d}  {p['fixed_errors']:12d}  "
                         f"{p['float_iters'] / p['blocks']:11.2f}  {p['fixed_iters'] / p['blocks']:11.2f}  "
                         f"{p['checked']:7d}")
        def show(v):
            return "not found" if v is None else f"Es/N0 {v:.3f} dB, Eb/N0 {v + ebn0_offset:.3f} dB"
        lines.append(f"  block errors over all points: floating point {sum(p['float_errors'] for p in points)}, "
                     f"fixed point {sum(p['fixed_errors'] for p in points)}, converged with errors "
                     f"{sum(p['fixed_wrong_converged'] for p in points)}, correct but not converged "
                     f"{sum(p['fixed_right_unconverged'] for p in points)}")
        lines.append(f"  BLER 1e-2 floating point: {show(ideal)}")
        lines.append(f"  BLER 1e-2 fixed point:    {show(fixed)}")
        lines.append(f"  BLER 1e-2 floating point, fit: {show(ideal_fit)}")
        lines.append(f"  BLER 1e-2 fixed point, fit:    {show(fixed_fit)}")
        for label, value in (("bracketing points", gap), ("fit", gap_fit)):
            verdict = "not measured" if value is None else ("met" if value <= 0.3 else "missed")
            lines.append(f"  gap from {label}: " + ("not measured" if value is None else f"{value:.3f} dB")
                         + f", target 0.3 dB, {verdict}")
    lines.append(f"{len(results)} batches summarized, {len(jobs)} planned in this run, {time.time() - start:.0f} s")
    with open(os.path.join(args.out, "perf.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    with open(os.path.join(args.out, "perf.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if any(c["gap_db"] is None or c["gap_fit_db"] is None for c in summary["curves"].values()):
        raise SystemExit("a curve does not bracket BLER 1e-2")


if __name__ == "__main__":
    main()
