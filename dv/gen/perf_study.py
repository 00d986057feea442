#!/usr/bin/env python3
"""Block error rate of the fixed-point decoder against a floating-point
layered sum-product decoder, QPSK over AWGN.

The fixed-point curve is the decoder's Python reference (gen_dec_ref.py),
residue reads and all, decoding batches of blocks side by side. The
floating-point decoder and the settings of --ladder and --probe run on a
general layered decoder that decodes strictly in sequence. Both take the
layer order of the schedule image and the same maximum iteration count.
Codewords come from py3gpp's encoder and rate matcher.
"""

import argparse
import json
import os
import re
import time
from multiprocessing import Pool

import numpy as np
from py3gpp.nrLDPCEncode import _check_cw, _load_basegraph
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrSymbolModulate import nrSymbolModulate

import gen_dec_ref as ref
import mnc_vectors as mv

CURVES = {
    "bg1_z384_r13": dict(bg=1, zc=384, e=25344),
    "bg2_z52_r15": dict(bg=2, zc=52, e=2600),
}

# decoder settings, from sum-product to the fixed-point arithmetic
LADDER_ALPHA = 0xCCCCCCCCCCCCCCCC
LADDER_THRESH = 0x00602008
PROPOSED_ALPHA = 0xEEEEEEEEEEEEEEEE
PROPOSED_THRESH = 0x00602008

SUM_PRODUCT = dict(kind="spa", channel=False, mag_sat=None, soft_sat=None, alpha_mode="exact", rule="syndrome")
MIN_SUM = dict(SUM_PRODUCT, kind="nms")
CHANNEL = dict(MIN_SUM, channel=True)
MESSAGE = dict(CHANNEL, mag_sat=31)
P_LIMIT = dict(MESSAGE, soft_sat=127)
NEAREST = dict(P_LIMIT, alpha_mode="nearest")
CHAPTER = dict(NEAREST, rule="core")
FLOOR = dict(P_LIMIT, alpha_mode="floor", rule="core")
CORE_COLUMNS = dict(FLOOR, rule="core-columns")
OFFSET = dict(FLOOR, offset=1, alpha=PROPOSED_ALPHA, thresh=PROPOSED_THRESH)
CORE_EARLY = dict(OFFSET, rule="core-early")
PROPOSED = dict(OFFSET, rule="window")

# the decoder as built: gen_dec_ref.py, residue reads and all
REFERENCE = dict(kind="reference")

LADDER = [
    ("sum-product", "layered sum-product, floating point, zero-syndrome stop", SUM_PRODUCT),
    ("min-sum", "normalized min-sum, floating point, same α table and bins", MIN_SUM),
    ("min-sum-core", "as min-sum, stop on core checks and no sign flip", dict(MIN_SUM, rule="core")),
    ("channel", "+ channel scale and 6-bit saturation", CHANNEL),
    ("message", "+ message magnitude limit 31", MESSAGE),
    ("p-limit", "+ P limit 127", P_LIMIT),
    ("nearest", "+ α rounding to nearest, (m a + 8) >> 4", NEAREST),
    ("chapter", "+ core checks and no sign flip (the chapter)", CHAPTER),
    ("floor", "chapter with α rounding down, (m a) >> 4", FLOOR),
    ("core-columns", "+ flips counted on core columns only", CORE_COLUMNS),
    ("offset", "floor, minus 1 and at least 0, tuned α table", OFFSET),
    ("offset-syndrome", "offset with the zero-syndrome stop", dict(OFFSET, rule="syndrome")),
    ("core-early", "+ decision after the core layers of an iteration", CORE_EARLY),
    ("proposed", "+ extension checks in use, decisions after the core layers and at the end", PROPOSED),
]



def variant(spec):
    """Arithmetic of a spec such as "mag=63,soft=255,offset=2,frac=1,code=14,deg4=13".

    Terms left out take the chapter's values (mag 31, soft 127, offset 1, shift 4), not the
    reference's defaults, so that a spec means the same arithmetic whatever the reference
    is built for. code sets every α code, alpha and thresh give the whole α table and the
    bin thresholds in the layout of --alpha and --thresh, degN gives rows of degree N a
    class of their own with that code, shift is the α resolution in bits, scale and channel
    the LLR steps per unit and the channel limit, frac the fractional bits added to the
    received values after rate recovery.
    """
    out = dict(REFERENCE, arith=dict(mag=31, soft=127, offset=1, shift=4, frac=0), scale=None, channel=31, frac=0,
               spec=spec)
    codes = [[None] * 4 for _ in range(4)]
    degrees = {}
    for item in (v for v in spec.split(",") if v):
        key, value = item.split("=")
        if key in ("mag", "soft", "offset", "shift"):
            out["arith"][key] = int(value)
        elif key == "scale":
            out["scale"] = float(value)
        elif key in ("channel", "frac"):
            out[key] = int(value)
        elif key in ("alpha", "thresh"):
            out[key] = int(value, 0)
        elif key == "code":
            codes = [[int(value)] * 4 for _ in range(4)]
        elif key.startswith("deg"):
            degrees[int(key[3:])] = int(value)
        else:
            raise ValueError(f"unknown variant term {key}")
    if degrees or codes[0][0] is not None:
        out["codes"] = codes
        out["degrees"] = degrees
    return out


def variant_arith(setting, alpha):
    """The reference's arithmetic options of a setting, α codes in a table of classes.

    A variant scales its received values itself, so the reference gets no fractional bits.
    """
    arith = dict(setting.get("arith", {}))
    if "codes" in setting:
        base = [[(alpha >> (4 * (4 * d + b))) & 0xF for b in range(4)] for d in range(4)]
        table = [[c if c is not None else base[d][b] for b, c in enumerate(row)] for d, row in enumerate(setting["codes"])]
        classes = {}
        for degree, code in sorted(setting["degrees"].items()):
            classes[degree] = len(table)
            table.append([code] * 4)
        arith.update(codes=table, classes=classes)
    return arith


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


def phi(x):
    x = np.clip(x, 1e-12, 50.0)
    return -np.log(np.tanh(x / 2))


def decode(tables, ch, setting, alpha, thresh, max_iter, trace=None):
    """Layered decoder on a batch of channel slots (cols, zc, B).

    Returns the iteration count, the converged flag and the final values of
    every block, and counts of how often each limit changed a value. A trace
    dict holding the information bits "info" (k, B) gets, per iteration and
    block, the terms of the stop rule, the full syndrome weight and the
    block error at the end of the iteration (-1 where the block had stopped).
    """
    cols, zc, blocks = ch.shape
    spa = setting["kind"] == "spa"
    mag_sat = setting["mag_sat"]
    soft_sat = setting["soft_sat"]
    mode = setting["alpha_mode"]
    rule = setting["rule"]
    alpha = setting.get("alpha", alpha)
    thresh = setting.get("thresh", thresh)
    values = ch.astype(np.float64)
    final = np.zeros_like(values)
    active = np.array([[ext == ref.NO_EXT_COL or bool(np.any(ch[ext, :, b] != 0)) for b in range(blocks)]
                       for (_, ext, _, _) in tables])
    total = active.sum(axis=0) * zc
    codes = np.array([[(alpha >> (4 * (4 * d + b))) & 0xF for b in range(4)] for d in range(4)])
    bounds = np.array([(thresh >> (8 * b)) & 0xFF for b in range(3)])
    core_cols = np.zeros(cols, dtype=bool)
    for (_, ext, col, _) in tables:
        if ext == ref.NO_EXT_COL:
            core_cols[col] = True
    bins = np.full(blocks, 3)
    messages = [None] * len(tables)
    live = np.arange(blocks)
    iters = np.zeros(blocks, dtype=int)
    converged = np.zeros(blocks, dtype=bool)
    counts = dict(message_limit=0, q_limit=0, p_limit=0)
    core_layers = [l for l, (_, ext, _, _) in enumerate(tables) if ext == ref.NO_EXT_COL]
    early = rule in ("core-early", "window")
    if early and core_layers != list(range(len(core_layers))):
        raise ValueError("the core layers must lead the layer order")
    edges = np.cumsum([len(col) for (_, _, col, _) in tables])
    work = np.zeros(blocks)
    ext_clean = np.zeros(blocks, dtype=bool)
    for t in range(1, max_iter + 1):
        failed = np.zeros(len(live), dtype=np.int64)
        core_failed = np.zeros(len(live), dtype=np.int64)
        flipped = np.zeros(len(live), dtype=bool)
        ext_failed = np.zeros(len(live), dtype=bool)
        ext_flipped = np.zeros(len(live), dtype=bool)
        ext_lanes = np.zeros(len(live), dtype=np.int64)
        core_flips = np.zeros(len(live), dtype=np.int64)
        for l, (deg_class, ext, col, pos) in enumerate(tables):
            if early and l == len(core_layers):
                # the core layers wrote no flip and left no failed lane, so the core checks hold,
                # and under the window rule the extension layers before them held too
                stop = (core_failed == 0) & ~flipped
                if rule == "window":
                    stop &= ext_clean[live]
                if stop.any():
                    iters[live[stop]] = t
                    converged[live[stop]] = True
                    work[live[stop]] = t - 1 + edges[l - 1] / edges[-1]
                    final[:, :, live[stop]] = values[:, :, stop]
                    keep = ~stop
                    live = live[keep]
                    values = values[:, :, keep]
                    messages = [None if m is None else m[:, :, keep] for m in messages]
                    failed, core_failed, flipped = failed[keep], core_failed[keep], flipped[keep]
                    ext_failed, ext_flipped = ext_failed[keep], ext_flipped[keep]
                    ext_lanes, core_flips = ext_lanes[keep], core_flips[keep]
                    if len(live) == 0:
                        break
            act = active[l, live]
            if not act.any():
                continue
            d = len(col)
            read = values[col[:, None], pos]
            old = 0.0 if messages[l] is None else messages[l]
            q = read - old
            if soft_sat is not None:
                counts["q_limit"] += int(np.count_nonzero(np.abs(q) > soft_sat))
                q = np.clip(q, -soft_sat, soft_sat)
            signs = q < 0
            if spa:
                p = phi(np.abs(q))
                new = phi(p.sum(axis=0)[None] - p)
                new = np.where(np.logical_xor(np.logical_xor.reduce(signs, axis=0)[None], signs), -new, new)
            else:
                mags = np.abs(q)
                if mag_sat is not None:
                    # a limit that changes a message leaves at most one edge at or below it
                    counts["message_limit"] += int(np.count_nonzero((mags <= mag_sat).sum(axis=0) <= 1))
                    mags = np.minimum(mags, mag_sat)
                idx = np.argmin(mags, axis=0)
                first = np.take_along_axis(mags, idx[None], axis=0)[0]
                others = mags.copy()
                np.put_along_axis(others, idx[None], np.inf, axis=0)
                second = others.min(axis=0)
                a = codes[deg_class][bins[live]][None, :]
                if mode == "exact":
                    n1, n2 = first * a / 16, second * a / 16
                elif mode == "nearest":
                    n1, n2 = np.floor((first * a + 8) / 16), np.floor((second * a + 8) / 16)
                else:
                    n1, n2 = np.floor(first * a / 16), np.floor(second * a / 16)
                if setting.get("offset"):
                    n1, n2 = np.maximum(n1 - setting["offset"], 0), np.maximum(n2 - setting["offset"], 0)
                g = np.logical_xor(np.logical_xor.reduce(signs, axis=0)[None], signs)
                new = np.where(np.arange(d)[:, None, None] == idx[None], n2[None], n1[None])
                if rule == "window":
                    # largest message of the layer, which settles the bit of its extension column
                    top = np.floor(mag_sat * a / 16)
                    if setting.get("offset"):
                        top = np.maximum(top - setting["offset"], 0)
                    sure = np.any((new == top[None]) & ~core_cols[col][:, None, None], axis=0)
                new = np.where(g, -new, new)
            result = q + new
            if soft_sat is not None:
                counts["p_limit"] += int(np.count_nonzero(np.abs(result) > soft_sat))
                result = np.clip(result, -soft_sat, soft_sat)

            # an inactive layer of a block writes nothing and counts nothing
            result = np.where(act[None, None, :], result, read)
            values[col[:, None], pos] = result
            parity = np.logical_xor.reduce(result < 0, axis=0)
            lane_fail = parity.sum(axis=0) * act
            failed += lane_fail
            if ext == ref.NO_EXT_COL:
                core_failed += lane_fail
            flips = (result < 0) != (read < 0)
            if rule in ("core-columns", "window"):
                flips = flips[core_cols[col]]
            if rule == "window" and ext != ref.NO_EXT_COL:
                ext_failed |= np.any(parity & ~sure, axis=0) & act
                ext_lanes += (parity & ~sure).sum(axis=0) * act
                ext_flipped |= np.any(flips, axis=(0, 1))
            else:
                flipped |= np.any(flips, axis=(0, 1))
                core_flips += flips.sum(axis=(0, 1))
            messages[l] = np.where(act[None, None, :], new, 0.0 if messages[l] is None else messages[l])

        if len(live) == 0:
            break
        if trace is not None:
            record_trace(trace, t, live, tables, active[:, live], values, core_failed, core_flips, ext_lanes,
                         ext_flipped, max_iter)
        if rule == "syndrome":
            hard = values < 0
            syndrome = np.zeros(len(live), dtype=bool)
            for l, (_, _, col, pos) in enumerate(tables):
                lane = np.logical_xor.reduce(hard[col[:, None], pos], axis=0).any(axis=0)
                syndrome |= lane & active[l, live]
            conv = ~syndrome
        elif rule == "core-early":
            conv = np.zeros(len(live), dtype=bool)
        elif rule == "window":
            conv = (core_failed == 0) & ~flipped & ~ext_failed & ~ext_flipped
            ext_clean[live] = ~ext_failed & ~ext_flipped
        else:
            conv = (core_failed == 0) & ~flipped
        iters[live] = t
        work[live] = t
        converged[live] = conv
        bins[live] = (256 * failed[:, None] >= bounds[None, :] * total[live][:, None]).sum(axis=1)
        stop = conv if t < max_iter else np.ones(len(live), dtype=bool)
        if stop.any():
            final[:, :, live[stop]] = values[:, :, stop]
            keep = ~stop
            live = live[keep]
            values = values[:, :, keep]
            messages = [None if m is None else m[:, :, keep] for m in messages]
            if len(live) == 0:
                break
    counts["work"] = float(work.sum())
    return iters, converged, final, counts


def record_trace(trace, t, live, tables, active, values, core_failed, core_flips, ext_lanes, ext_flipped, max_iter):
    blocks = trace["info"].shape[1]
    for key in ("core_failed", "core_flips", "ext_lanes", "ext_flipped", "syndrome", "wrong"):
        trace.setdefault(key, np.full((max_iter + 1, blocks), -1, dtype=np.int64))
    hard = values < 0
    weight = np.zeros(len(live), dtype=np.int64)
    for l, (_, _, col, pos) in enumerate(tables):
        lane = np.logical_xor.reduce(hard[col[:, None], pos], axis=0)
        weight += lane.sum(axis=0) * active[l]
    k_bits = trace["info"].shape[0]
    info = hard.reshape(-1, len(live))[:k_bits]
    trace["core_failed"][t, live] = core_failed
    trace["core_flips"][t, live] = core_flips
    trace["ext_lanes"][t, live] = ext_lanes
    trace["ext_flipped"][t, live] = ext_flipped
    trace["syndrome"][t, live] = weight
    trace["wrong"][t, live] = np.any(info != trace["info"][:, live].astype(bool), axis=0)


def qpsk(bits):
    """QPSK symbols of TS 38.211, section 5.1.3, from bits (blocks, e)."""
    return ((1 - 2 * bits[:, 0::2]) + 1j * (1 - 2 * bits[:, 1::2])) / np.sqrt(2)


def make_batch(name, esn0, seed, blocks, opts):
    """Information bits, exact bit LLRs (e, B) and the received values of the fixed-point decoder."""
    curve = CURVES[name]
    bg, zc, e = curve["bg"], curve["zc"], curve["e"]
    rng = np.random.default_rng(seed)
    k_bits = mv.INFO_COLS[bg] * zc
    info = rng.integers(0, 2, (k_bits, blocks)).astype(np.int8)
    coded = encode_fast(info, bg, zc)

    # rate matching by py3gpp: a fixed permutation at rv 0 with the full buffer, checked on block 0
    n = coded.shape[0]
    perm = np.asarray(nrRateMatchLDPC(np.arange(n).reshape(-1, 1), e, 0, "QPSK", 1)).astype(np.int64).reshape(-1)
    bits = coded[perm]
    if not np.array_equal(bits[:, 0], np.asarray(nrRateMatchLDPC(coded[:, 0:1], e, 0, "QPSK", 1)).reshape(-1)):
        raise RuntimeError(f"{name}: rate matching permutation differs from py3gpp")

    # QPSK over AWGN at Es/N0, exact bit LLRs, positive for 0
    symbols = qpsk(bits.T.astype(np.int64))
    if not np.allclose(symbols[0, :64], np.asarray(nrSymbolModulate(bits[:128, 0].astype(int), "QPSK"))):
        raise RuntimeError(f"{name}: QPSK mapping differs from py3gpp")
    n0 = 10.0 ** (-esn0 / 10.0)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape))
    received = symbols + noise
    llr = np.empty((blocks, e))
    llr[:, 0::2] = 2 * np.sqrt(2) * received.real / n0
    llr[:, 1::2] = 2 * np.sqrt(2) * received.imag / n0
    llr = llr.T
    quant = np.clip(np.rint(llr * opts["scale"]), -127, 127).astype(np.int64)
    return info, llr, quant


_GENERATORS = {}


def encode_fast(info, bg, zc):
    """Codewords of py3gpp's encoder, H c = 0 checked on the first block only to save time.

    BG1 blocks go through nrLDPCEncode. BG2 blocks are sums of the codewords
    of the unit vectors, which py3gpp's encoder core gives once per process.
    """
    k_bits = info.shape[0]
    if bg == 1:
        from py3gpp.nrLDPCEncode import nrLDPCEncode
        coded = nrLDPCEncode(info.copy(), bg).astype(np.int8)
    else:
        if (bg, zc) not in _GENERATORS:
            _GENERATORS[(bg, zc)] = mv.encode_blocks(np.eye(k_bits, dtype=np.int8), bg, zc).astype(np.int32)
        coded = ((_GENERATORS[(bg, zc)] @ info.astype(np.int32)) % 2).astype(np.int8)
    base = _load_basegraph(mv.lift_set(zc), bg)
    full = np.concatenate([info[:2 * zc, 0], coded[:, 0]])
    if not _check_cw(base, zc, full) or not np.array_equal(coded[:k_bits - 2 * zc, 0], info[2 * zc:, 0]):
        raise RuntimeError("block 0: codeword fails H c = 0")
    return coded


def run_batch(job):
    name, esn0, seed, blocks, opts = job
    curve = CURVES[name]
    bg, zc, e = curve["bg"], curve["zc"], curve["e"]
    layers = ref.read_schedule(opts["sched"])[bg - 1]
    tables = layer_tables(layers, zc)
    k_bits = mv.INFO_COLS[bg] * zc
    cols = mv.COLS[bg] + 2
    info, llr, quant = make_batch(name, esn0, seed, blocks, opts)
    target = recover_map(bg, zc, e)
    ch_fixed = recover_batch(quant, target, cols, zc, 31, 127)
    ch_float = recover_batch(llr, target, cols, zc, None, None)
    ch_scaled = recover_batch(llr * opts["scale"], target, cols, zc, None, None)

    # the batched rate recovery against the chapter's, on the first block
    block = dict(bg=bg, zc=zc, kprime=k_bits, filler=0, ncb=(cols - 2) * zc, qm=2, e=e, rv=0)
    if not np.array_equal(ref.recover(block, quant[:, 0].astype(np.int8).view(np.uint8)), ch_fixed[:, :, 0]):
        raise RuntimeError(f"{name}: batched rate recovery differs from gen_dec_ref.py")

    out = dict(curve=name, esn0=esn0, seed=seed, blocks=blocks, channel_limit=int(np.count_nonzero(np.abs(quant) > 31)),
               results={}, failed={})
    ref_bits = info.astype(bool)
    for label, setting in opts["settings"]:
        counts = dict(message_limit=0, q_limit=0, p_limit=0)
        if setting["kind"] == "reference":
            ch = ch_fixed
            if setting.get("scale") is not None:
                scaled = np.clip(np.rint(llr * setting["scale"]), -127, 127).astype(np.int64)
                ch = recover_batch(scaled, target, cols, zc, setting["channel"], 127)
            ch = ch << setting.get("frac", 0)
            alpha = setting.get("alpha", opts["ref_alpha"])
            thresh = setting.get("thresh", opts["ref_thresh"])
            iters, conv, _, hard = ref.decode_batch(layers, ch, zc, alpha, thresh, opts["max_iter"], True,
                                                    variant_arith(setting, alpha))
        else:
            if setting["kind"] == "spa":
                ch = ch_float
            else:
                ch = ch_fixed if setting["channel"] else ch_scaled
            iters, conv, final, counts = decode(tables, ch, setting, opts["alpha"], opts["thresh"], opts["max_iter"])
            hard = final[:mv.INFO_COLS[bg]].reshape(k_bits, blocks) < 0
        err = np.any(hard != ref_bits, axis=0)
        out["failed"][label] = [int(b) for b in np.flatnonzero(err)]
        out["results"][label] = dict(blocks=blocks, errors=int(err.sum()), iters=int(iters.sum()),
                                     converged=int(conv.sum()), wrong_converged=int((conv & err).sum()),
                                     right_unconverged=int((~conv & ~err).sum()), **counts)
    return out


def crossing(points, target=1e-2):
    """Es/N0 where log BLER crosses the target, linear between the bracketing points."""
    rows = sorted((p["esn0"], p["errors"] / p["blocks"]) for p in points)
    for (x0, y0), (x1, y1) in zip(rows, rows[1:]):
        if y0 >= target > y1:
            if y1 == 0:
                return None, (x0, x1)
            return x0 + (np.log10(target) - np.log10(y0)) * (x1 - x0) / (np.log10(y1) - np.log10(y0)), (x0, x1)
    return None, None


def fitted(points, target=1e-2, top=0.3):
    """Es/N0 at the target from a straight line through log BLER of the points with 0 < BLER <= top."""
    rows = [(p["esn0"], p["errors"] / p["blocks"]) for p in points if 0 < p["errors"] <= top * p["blocks"]]
    if len(rows) < 2:
        return None
    slope, offset = np.polyfit([x for x, _ in rows], np.log10([y for _, y in rows]), 1)
    if slope >= 0:
        return None
    return (np.log10(target) - offset) / slope


def probe_batch(job):
    name, esn0, seed, blocks, opts = job
    curve = CURVES[name]
    bg, zc, e = curve["bg"], curve["zc"], curve["e"]
    tables = layer_tables(ref.read_schedule(opts["sched"])[bg - 1], zc)
    cols = mv.COLS[bg] + 2
    info, llr, quant = make_batch(name, esn0, seed, blocks, opts)
    target = recover_map(bg, zc, e)
    out = dict(curve=name, esn0=esn0, seed=seed, blocks=blocks, results={})
    for label, setting in opts["settings"]:
        if setting["kind"] == "spa":
            ch = recover_batch(llr, target, cols, zc, None, None)
        else:
            ch = recover_batch(quant, target, cols, zc, 31, 127)
        trace = dict(info=info)
        iters, conv, final, _ = decode(tables, ch, setting, opts["alpha"], opts["thresh"], opts["max_iter"], trace)
        hard = final[:mv.INFO_COLS[bg]].reshape(info.shape[0], -1) < 0
        err = np.any(hard != info.astype(bool), axis=0)
        rows = []
        for b in range(blocks):
            reached = trace["syndrome"][:, b] >= 0
            zero = np.flatnonzero(reached & (trace["syndrome"][:, b] == 0))
            right = np.flatnonzero(reached & (trace["wrong"][:, b] == 0))
            last = int(np.flatnonzero(reached)[-1]) if reached.any() else 0
            rows.append(dict(iters=int(iters[b]), converged=bool(conv[b]), error=bool(err[b]),
                             first_codeword=int(zero[0]) if len(zero) else 0,
                             first_right=int(right[0]) if len(right) else 0,
                             last=last, **{key: int(trace[key][last, b]) if last else -1
                                           for key in ("core_failed", "core_flips", "ext_lanes", "ext_flipped",
                                                       "syndrome")}))
        out["results"][label] = rows
    return out


def probe_summary(results, labels):
    lines = []
    points = sorted({(r["curve"], r["esn0"]) for r in results})
    for name, esn0 in points:
        lines.append(f"{name} at Es/N0 {esn0} dB")
        lines.append("  setting           blocks  errors  iterations  converged  right, not converged  "
                     "first codeword  converged lag  ending on a codeword")
        causes = []
        for label in labels:
            rows = [row for r in results if (r["curve"], r["esn0"]) == (name, esn0)
                    for row in r["results"].get(label, [])]
            if not rows:
                continue
            errors = sum(row["error"] for row in rows)
            conv = [row for row in rows if row["converged"]]
            open_right = [row for row in rows if not row["converged"] and not row["error"]]
            found = [row["first_codeword"] for row in rows if row["first_codeword"]]
            lag = [row["iters"] - row["first_codeword"] for row in conv if row["first_codeword"]]
            ending = sum(1 for row in open_right if row["syndrome"] == 0)
            lines.append(f"  {label:16s}  {len(rows):6d}  {errors:6d}  {np.mean([row['iters'] for row in rows]):10.2f}  "
                         f"{len(conv):9d}  {len(open_right):20d}  "
                         f"{(np.mean(found) if found else 0):14.2f}  {(np.mean(lag) if lag else 0):13.2f}  "
                         f"{ending:20d}")
            if open_right and label != "sum-product":
                tally = dict(core_lanes=sum(row["core_failed"] > 0 for row in open_right),
                             core_flip=sum(row["core_flips"] > 0 for row in open_right),
                             ext_lanes=sum(row["ext_lanes"] > 0 for row in open_right),
                             ext_flip=sum(row["ext_flipped"] > 0 for row in open_right),
                             flip_only=sum(row["core_failed"] == 0 and row["ext_lanes"] == 0 for row in open_right))
                causes.append(f"  {label}: of {len(open_right)} right blocks not converged, in the last iteration "
                              f"{tally['core_lanes']} failed core lanes, {tally['core_flip']} flipped a core sign, "
                              f"{tally['ext_lanes']} failed extension lanes, {tally['ext_flip']} flipped a sign in "
                              f"an extension layer, {tally['flip_only']} failed by flips alone; median core flips "
                              f"{np.median([row['core_flips'] for row in open_right]):.0f}, median failed "
                              f"extension lanes {np.median([row['ext_lanes'] for row in open_right]):.0f}")
        lines += causes
    return lines


def summarize(results, grids, labels, reference, lines):
    curves = {}
    for name in grids:
        rows = [r for r in results if r["curve"] == name]
        if not rows:
            continue
        curve = CURVES[name]
        rate = mv.INFO_COLS[curve["bg"]] * curve["zc"] / curve["e"]
        offset = -10 * np.log10(2 * rate)
        lines.append(f"{name}: rate {rate:.4f}, Eb/N0 = Es/N0 + {offset:.3f} dB")
        summary = dict(rate=rate, ebn0_offset_db=offset, decoders={})
        draws = {}
        for label in labels:
            points = {}
            for r in rows:
                res = r["results"].get(label)
                if res is None:
                    continue
                res = dict(res, work=res.get("work", res["iters"]))
                point = points.setdefault(r["esn0"], dict(esn0=r["esn0"], **{k: 0 for k in res}))
                for key, value in res.items():
                    point[key] += value
            points = [points[k] for k in sorted(points)]
            if not points:
                continue
            cross, bracket = crossing(points)
            summary["decoders"][label] = dict(points=points, esn0_db=cross, bracket=bracket, fit_esn0_db=fitted(points))
            if cross is not None:
                draws[label], interval, undecided = crossing_interval(points)
                summary["decoders"][label].update(interval=list(interval), undecided=undecided)
        lines.append("  decoder        Es/N0 dB  blocks  errors  iterations  work  converged  right, not converged  "
                     "message limit  Q limit  P limit")
        for label, dec in summary["decoders"].items():
            for p in dec["points"]:
                lines.append(f"  {label:13s}  {p['esn0']:8.3f}  {p['blocks']:6d}  {p['errors']:6d}  "
                             f"{p['iters'] / p['blocks']:10.2f}  {p.get('work', p['iters']) / p['blocks']:4.2f}  {p['converged']:9d}  {p['right_unconverged']:20d}  "
                             f"{p['message_limit']:13d}  {p['q_limit']:7d}  {p['p_limit']:7d}")
        lines += paired(rows, [label for label in labels if label in summary["decoders"]])
        base = summary["decoders"].get(reference)
        for label, dec in summary["decoders"].items():
            def show(v):
                return "not found" if v is None else f"{v:.3f} dB ({v + offset:.3f} dB Eb/N0)"
            text = f"  {label}: BLER 1e-2 at Es/N0 {show(dec['esn0_db'])}, fit {show(dec['fit_esn0_db'])}"
            if dec["bracket"] is not None:
                low, high = dec["bracket"]
                counts = [(p["blocks"], p["errors"]) for p in dec["points"] if p["esn0"] in (low, high)]
                text += f", bracketing points {low} and {high} dB with " + " and ".join(
                    f"{e} errors in {b} blocks" for b, e in counts)
            if "interval" in dec:
                low, high = dec["interval"]
                text += f", 95 % interval {low:.3f} to {high:.3f} dB"
            lines.append(text)
            if base is not None and label != reference:
                gap = None if dec["esn0_db"] is None or base["esn0_db"] is None else dec["esn0_db"] - base["esn0_db"]
                gap_fit = (None if dec["fit_esn0_db"] is None or base["fit_esn0_db"] is None
                           else dec["fit_esn0_db"] - base["fit_esn0_db"])
                dec["gap_db"], dec["gap_fit_db"] = gap, gap_fit
                if label in draws and reference in draws:
                    # the two curves drawn independently, which widens the interval where they share blocks
                    dec["gap_interval"] = list(np.nanpercentile(draws[label] - draws[reference], [2.5, 97.5]))
                    lines.append(f"    gap 95 % interval {dec['gap_interval'][0]:.3f} to {dec['gap_interval'][1]:.3f} dB")
                for kind, value in (("bracketing points", gap), ("fit", gap_fit)):
                    verdict = "not measured" if value is None else ("met" if value <= 0.3 else "missed")
                    lines.append(f"    gap to {reference} from {kind}: "
                                 + ("not measured" if value is None else f"{value:.3f} dB")
                                 + f", target 0.3 dB, {verdict}")
        curves[name] = summary
    return curves


def paired(rows, labels):
    """Blocks in error under one setting and not under the first, on the blocks that both decoded."""
    lines = []
    if len(labels) < 2:
        return lines
    first = labels[0]
    for esn0 in sorted({r["esn0"] for r in rows}):
        counts = {label: [0, 0] for label in labels[1:]}
        for r in rows:
            failed = r.get("failed", {})
            if r["esn0"] != esn0 or first not in failed:
                continue
            base = set(failed[first])
            for label in labels[1:]:
                if label in failed:
                    counts[label][0] += len(set(failed[label]) - base)
                    counts[label][1] += len(base - set(failed[label]))
        shown = [(label, c) for label, c in counts.items() if sum(c)]
        if shown:
            lines.append(f"  at {esn0} dB, blocks in error only under the setting and only under {first}:")
            lines += [f"    {label}: {c[0]} and {c[1]}" for label, c in shown]
    return lines


def plan_round(results, grids, labels, args):
    """Decoders per point for the next round: at the points that bracket their crossing while these lack
    errors, or at every point while there is no bracket."""
    wanted = {}
    for name, grid in grids.items():
        for label in labels:
            points = point_totals(results, name, label, grid)
            _, bracket = crossing(points)
            for p in points:
                if p["blocks"] >= args.max_blocks:
                    continue
                if bracket is None or (p["esn0"] in bracket and p["errors"] < args.errors):
                    wanted.setdefault((name, p["esn0"]), []).append(label)
    return wanted


def point_totals(results, name, label, grid):
    points = {esn0: dict(esn0=esn0, blocks=0, errors=0) for esn0 in grid}
    for r in results:
        if r["curve"] == name and r["esn0"] in points and label in r["results"]:
            points[r["esn0"]]["blocks"] += r["results"][label]["blocks"]
            points[r["esn0"]]["errors"] += r["results"][label]["errors"]
    return [points[k] for k in sorted(points)]


def write_rtl_cases(args, opts, folder):
    """A few blocks per curve as decode cases, with the reference's results, for the RTL check."""
    os.makedirs(folder, exist_ok=True)
    names = []
    for index, (name, value) in enumerate(v.split("=") for v in args.rtl_esn0.split(",")):
        curve = CURVES[name]
        bg, zc, e = curve["bg"], curve["zc"], curve["e"]
        layers = ref.read_schedule(opts["sched"])[bg - 1]
        k_bits = mv.INFO_COLS[bg] * zc
        info, _, quant = make_batch(name, float(value), args.seed * 1000003 + 977 * index, args.rtl_blocks, opts)
        ch = recover_batch(quant, recover_map(bg, zc, e), mv.COLS[bg] + 2, zc, 31, 127)
        iters, conv, fails, hard = ref.decode_batch(layers, ch, zc, opts["ref_alpha"], opts["ref_thresh"],
                                                    opts["max_iter"], True)
        crc = 16 if k_bits <= 3840 else 24
        for b in range(args.rtl_blocks):
            case = f"perf_bg{bg}_{index}_{b}"
            names.append(case)
            path = os.path.join(folder, case)
            os.makedirs(path, exist_ok=True)
            params = dict(bg=bg, zc=zc, kprime=k_bits, filler=0, num_cb=1, e0=e, e1=e, e1_first=1, rv=0, qm=2,
                          ncb=(mv.COLS[bg]) * zc, k0=0, crc16=int(crc == 16), a=k_bits - crc,
                          max_iter=opts["max_iter"], early_term=1, snr_db=float(value), llr_bytes=e,
                          out_bytes=k_bits // 8, seed=args.seed, decodes=0)
            with open(os.path.join(path, "params.txt"), "w") as handle:
                handle.write(f"// {case}, generated by dv/gen/perf_study.py\n")
                handle.writelines(f"{k} {v}\n" for k, v in params.items())
            mv.write_hex(os.path.join(path, "llr.hex"), quant[:, b].astype(np.int8).view(np.uint8),
                         f"{case}, generated by dv/gen/perf_study.py")
            mv.write_hex(os.path.join(path, "info.hex"), mv.pack_bits(info[:, b]), f"{case}, generated by dv/gen/perf_study.py")
            mv.write_hex(os.path.join(path, "hard.hex"), mv.pack_bits(hard[:, b].astype(np.uint8)),
                         f"{case}, generated by dv/gen/perf_study.py")
            f = fails[b, :iters[b]]
            with open(os.path.join(path, "dec_ref.txt"), "w") as handle:
                handle.write("// block iterations converged failed-checks-total failed-checks-last per-iteration, "
                             "generated by dv/gen/perf_study.py\n")
                handle.write(f"0 {iters[b]} {int(conv[b])} {f.sum()} {f[-1]} " + " ".join(str(v) for v in f) + "\n")
            print(f"{case}: Es/N0 {value} dB, {iters[b]} iterations, converged {int(conv[b])}, "
                  f"{int(np.count_nonzero(hard[:, b] != info[:, b]))} bit errors")
    with open(os.path.join(folder, "decode_list.txt"), "w") as handle:
        handle.write("// decode cases of the loss study, generated by dv/gen/perf_study.py\n")
        handle.writelines(n + "\n" for n in names)


def compare_rtl(folder, log):
    """Iterations and converged flags that the decoder testbench saw against the reference's."""
    expected = {}
    with open(os.path.join(folder, "decode_list.txt")) as handle:
        for case in (w.strip() for w in handle if w.strip() and not w.startswith("//")):
            with open(os.path.join(folder, case, "dec_ref.txt")) as ref_file:
                fields = [l.split() for l in ref_file if not l.startswith("//")][0]
            expected[case] = (int(fields[1]), int(fields[2]))
    seen = {}
    pattern = re.compile(r" (perf_bg\d_\d+_\d+) cb 0: iterations (\d+)/\d+ converged (\d+)/\d+, \d+ cycles, (\d+) bit mismatches")
    with open(log) as handle:
        text = handle.read()
    for match in pattern.finditer(text):
        seen[match.group(1)] = (int(match.group(2)), int(match.group(3)), int(match.group(4)))
    lines = []
    bad = 0
    for case, (iters, conv) in expected.items():
        got = seen.get(case)
        ok = got is not None and got[:2] == (iters, conv) and got[2] == 0
        bad += not ok
        lines.append(f"{case}: reference {iters} iterations converged {conv}, decoder "
                     + ("not seen" if got is None else f"{got[0]} iterations converged {got[1]}, {got[2]} bits differ")
                     + ("" if ok else ", MISMATCH"))
    if "PASS dec" not in text:
        bad += 1
        lines.append("decoder testbench did not pass")
    print("\n".join(lines))
    if bad:
        raise SystemExit(f"{bad} blocks differ between the decoder and the study's reference")
    print(f"{len(expected)} blocks: the decoder and the study's reference agree in iterations, converged flag "
          f"and hard decisions")


def crossing_interval(points, draws=4000, seed=12345):
    """95 % interval of the crossing: error counts of every point drawn binomially from their rates."""
    rng = np.random.default_rng(seed)
    blocks = np.array([p["blocks"] for p in points])
    rate = np.array([p["errors"] / p["blocks"] for p in points])
    values = []
    for _ in range(draws):
        errors = rng.binomial(blocks, rate)
        cross, _ = crossing([dict(esn0=p["esn0"], blocks=int(n), errors=int(k)) for p, n, k in zip(points, blocks, errors)])
        values.append(np.nan if cross is None else cross)
    values = np.array(values)
    return values, np.nanpercentile(values, [2.5, 97.5]), float(np.mean(np.isnan(values)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sched", default="dv/tests/cases/sched/sched_image.hex")
    parser.add_argument("--out", default="build/perf")
    parser.add_argument("--blocks", type=int, default=1000, help="blocks per Es/N0 point and round")
    parser.add_argument("--errors", type=int, default=100, help="block errors wanted at the bracketing points")
    parser.add_argument("--max-blocks", type=int, default=40000, help="most blocks per Es/N0 point")
    parser.add_argument("--batch", type=int, default=50)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--scale", type=float, default=4.0, help="int8 steps per unit of LLR")
    parser.add_argument("--alpha", type=lambda v: int(v, 0), default=None,
                        help="α codes of every setting, instead of each setting's own")
    parser.add_argument("--thresh", type=lambda v: int(v, 0), default=None,
                        help="bin thresholds of every setting, instead of each setting's own")
    parser.add_argument("--rows", default="", help="ladder rows to run, all when empty")
    parser.add_argument("--max-iter", type=int, default=8)
    parser.add_argument("--decoders", default="float,fixed", help="decoders to run: float, fixed or both")
    parser.add_argument("--variants", default="",
                        help="arithmetic variants of the fixed-point decoder, specs separated by ;")
    parser.add_argument("--ladder", action="store_true", help="run every step from sum-product to fixed point")
    parser.add_argument("--probe", action="store_true",
                        help="trace the stop rule per block for the --rows settings on the grids")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--summary-only", action="store_true", help="summarize the batches already written")
    parser.add_argument("--float-points", default="",
                        help="floating-point points of another run for the summary, as "
                             "curve=esn0:errors/blocks,... with curves separated by ;")
    parser.add_argument("--merge", nargs="*", default=[],
                        help="batch files of other runs, with other seeds, to add to the planning and the summary")
    parser.add_argument("--rtl-cases", default="", help="write decode cases of --rtl-blocks blocks per curve here")
    parser.add_argument("--rtl-blocks", type=int, default=3)
    parser.add_argument("--rtl-esn0", default="bg1_z384_r13=-0.8,bg1_z384_r13=-0.56,bg2_z52_r15=-2.95,bg2_z52_r15=-2.6")
    parser.add_argument("--rtl-log", default="", help="decoder testbench log of the --rtl-cases folder to compare")
    parser.add_argument("--bg1-esn0", default="-0.88,-0.84,-0.8,-0.6,-0.56,-0.52,-0.48")
    parser.add_argument("--bg2-esn0", default="-3.05,-2.95,-2.85,-2.7,-2.6,-2.5,-2.4")
    args = parser.parse_args()
    reset_alpha = ref.DEFAULT_ALPHA0 | ref.DEFAULT_ALPHA1 << 32
    opts = dict(sched=args.sched, scale=args.scale, max_iter=args.max_iter,
                alpha=LADDER_ALPHA if args.alpha is None else args.alpha,
                thresh=LADDER_THRESH if args.thresh is None else args.thresh,
                ref_alpha=reset_alpha if args.alpha is None else args.alpha,
                ref_thresh=ref.DEFAULT_THRESH if args.thresh is None else args.thresh)
    for _, _, setting in LADDER:
        for key in ("alpha", "thresh"):
            if getattr(args, key) is not None:
                setting.pop(key, None)
    grids = {"bg1_z384_r13": args.bg1_esn0, "bg2_z52_r15": args.bg2_esn0}
    grids = {name: [float(v) for v in grid.split(",") if v] for name, grid in grids.items()}

    if args.rtl_log:
        compare_rtl(args.rtl_cases, args.rtl_log)
        return
    if args.rtl_cases:
        write_rtl_cases(args, opts, args.rtl_cases)
        return

    if args.probe:
        rows = (args.rows or "sum-product,min-sum,core-early,proposed").split(",")
        settings = [(label, setting) for label, _, setting in LADDER if label in rows]
        jobs = []
        for name, grid in grids.items():
            for i, esn0 in enumerate(grid):
                for b in range(0, args.blocks, args.batch):
                    jobs.append((name, esn0, args.seed * 1000003 + 7919 * i + b, min(args.batch, args.blocks - b),
                                 dict(opts, settings=settings)))
        os.makedirs(args.out, exist_ok=True)
        with Pool(args.workers) as pool:
            results = pool.map(probe_batch, jobs)
        with open(os.path.join(args.out, "probe.jsonl"), "w") as handle:
            handle.writelines(json.dumps(r) + "\n" for r in results)
        lines = probe_summary(results, [label for label, _ in settings])
        with open(os.path.join(args.out, "probe.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print("\n".join(lines))
        return

    if args.ladder:
        settings = [(label, setting) for label, _, setting in LADDER
                    if not args.rows or label in args.rows.split(",")]
        reference = "sum-product"
    else:
        wanted = args.decoders.split(",")
        settings = [(label, setting) for label, setting in (("float", SUM_PRODUCT), ("fixed", REFERENCE))
                    if label in wanted]
        settings += [(spec, variant(spec)) for spec in args.variants.split(";") if spec]
        reference = "float"
    labels = [label for label, _ in settings]

    # rounds of batches, each point with its own seeds, until the bracketing points hold their errors
    os.makedirs(args.out, exist_ok=True)
    batches = os.path.join(args.out, "batches.jsonl")
    start = time.time()
    jobs = 0
    if not args.summary_only:
        # batches of other runs (other seeds) count toward the errors of the points, and replace the first round
        results = []
        for path in args.merge:
            with open(path) as handle:
                results += [json.loads(line) for line in handle if line.strip()]
        index = {(name, esn0): 7919 * (100 * c + i) for c, (name, grid) in enumerate(grids.items())
                 for i, esn0 in enumerate(grid)}
        done = {key: 0 for key in index}
        with open(batches, "w") as handle, Pool(args.workers) as pool:
            while True:
                if args.ladder or not results:
                    points = {key: labels for key in index}
                else:
                    points = plan_round(results, grids, labels, args)
                if not points or (args.ladder and results):
                    break
                round_jobs = []
                for (name, esn0), needed in sorted(points.items()):
                    chosen = [(label, setting) for label, setting in settings if label in needed]
                    for b in range(0, args.blocks, args.batch):
                        round_jobs.append((name, esn0, args.seed * 1000003 + index[(name, esn0)] + done[(name, esn0)],
                                           min(args.batch, args.blocks - b), dict(opts, settings=chosen)))
                        done[(name, esn0)] += 1
                for r in pool.imap_unordered(run_batch, round_jobs):
                    handle.write(json.dumps(r) + "\n")
                    handle.flush()
                    results.append(r)
                jobs += len(round_jobs)
                print(f"{time.time() - start:.0f} s, {jobs} batches: " + "; ".join(
                    f"{name} {label} " + " ".join(f"{p['esn0']}:{p['errors']}/{p['blocks']}"
                                                  for p in point_totals(results, name, label, grid))
                    for name, grid in grids.items() for label in labels), flush=True)
    results = []
    for path in [batches] + args.merge:
        with open(path) as handle:
            results += [json.loads(line) for line in handle if line.strip()]
    for item in (v for v in args.float_points.split(";") if v):
        name, points = item.split("=")
        for point in points.split(","):
            esn0, counts = point.split(":")
            errors, blocks = (int(v) for v in counts.split("/"))
            results.append(dict(curve=name, esn0=float(esn0), blocks=blocks, results={"float": dict(
                blocks=blocks, errors=errors, iters=0, converged=0, wrong_converged=0, right_unconverged=0,
                message_limit=0, q_limit=0, p_limit=0)}))
    for r in results:
        for label in r["results"]:
            if label not in labels:
                labels.append(label)

    lines = []
    curves = summarize(results, grids, labels, reference, lines)
    lines.append(f"{len(results)} batches summarized, {jobs} run now in {time.time() - start:.0f} s, "
                 f"maximum iterations {args.max_iter} for every decoder")
    summary = {"settings": dict(vars(args), alpha=hex(opts["ref_alpha"]), thresh=hex(opts["ref_thresh"])),
               "curves": curves}
    with open(os.path.join(args.out, "perf.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    with open(os.path.join(args.out, "perf.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if not args.ladder and any(dec["esn0_db"] is None for c in curves.values() for dec in c["decoders"].values()):
        raise SystemExit("a curve does not bracket BLER 1e-2")


if __name__ == "__main__":
    main()
