"""Transport-block vectors for the decoder: segmentation, CRC, LDPC encoding,
rate matching, modulation over AWGN and int8 max-log LLRs.

Segmentation follows TS 38.212, section 5.2.2, CRC attachment section 5.1,
LDPC encoding section 5.3.2 and rate matching section 5.4.2. The CRC,
encoder and rate matcher are py3gpp's.
"""

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray, getZlist
from py3gpp.nrLDPCEncode import nrLDPCEncode, _load_basegraph, _encode_thangaraj, _check_cw
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC, _rateMatch
from py3gpp.nrSymbolModulate import nrSymbolModulate

MOD_NAME = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
K0_NUM = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
COLS = {1: 66, 2: 50}
INFO_COLS = {1: 22, 2: 10}
KCB = {1: 8448, 2: 3840}
BYTES_PER_LINE = 16


def lift_set(zc):
    for index, sizes in enumerate(getZarray()):
        if zc in sizes:
            return index
    raise ValueError(f"Zc {zc} is not a lifting size")


def k0_of(bg, rv, ncb, zc):
    return (K0_NUM[bg][rv] * ncb // (COLS[bg] * zc)) * zc


def segment(a_bits, bg):
    """Segmentation parameters of TS 38.212, section 5.2.2, for payload size A."""
    tb_crc = 24 if a_bits > 3824 else 16
    b_bits = a_bits + tb_crc
    kcb = KCB[bg]
    if b_bits <= kcb:
        cb_crc, num_cb, b_prime = 0, 1, b_bits
    else:
        cb_crc = 24
        num_cb = -(-b_bits // (kcb - cb_crc))
        b_prime = b_bits + num_cb * cb_crc
    if b_prime % num_cb:
        raise ValueError(f"B' = {b_prime} does not divide into {num_cb} blocks")
    kprime = b_prime // num_cb
    if bg == 1:
        kb = 22
    elif b_bits > 640:
        kb = 10
    elif b_bits > 560:
        kb = 9
    elif b_bits > 192:
        kb = 8
    else:
        kb = 6
    zc = min(int(z) for z in getZlist() if kb * z >= kprime)
    k_bits = INFO_COLS[bg] * zc
    return {
        "bg": bg, "a": a_bits, "tb_crc": tb_crc, "num_cb": num_cb, "kprime": kprime,
        "zc": zc, "k": k_bits, "filler": k_bits - kprime, "n": COLS[bg] * zc,
        "crc16": int(tb_crc == 16),
    }


def with_lift_size(seg, zc):
    """The same blocks at another lifting size than TS 38.212 picks, with K' unchanged."""
    k_bits = INFO_COLS[seg["bg"]] * zc
    if zc not in getZlist() or k_bits < seg["kprime"]:
        raise ValueError(f"Zc {zc} does not hold K' = {seg['kprime']}")
    return dict(seg, zc=zc, k=k_bits, filler=k_bits - seg["kprime"], n=COLS[seg["bg"]] * zc)


def crc_attach(bits, kind):
    return nrCRCEncode(np.asarray(bits, dtype=int), kind)[:, 0].astype(np.int8)


def encode_blocks(cbs, bg, zc):
    """Codewords without the 2 Zc punctured columns, fillers as -1.

    py3gpp's nrLDPCEncode takes the lifting set from K and k_b, which for
    base graph 2 with K <= 640 is not the set that holds Zc. Those blocks
    are encoded with py3gpp's own encoder core on the base graph of the set
    that holds Zc. Every codeword is checked against H of that set.
    """
    ils = lift_set(zc)
    base = _load_basegraph(ils, bg)
    k_bits = cbs.shape[0]
    if bg == 1 or k_bits > 640:
        coded = nrLDPCEncode(cbs.copy(), bg)
    else:
        coded = np.zeros(((COLS[bg]) * zc, cbs.shape[1]), dtype=np.int8)
        for r in range(cbs.shape[1]):
            msg = np.where(cbs[:, r] < 0, 0, cbs[:, r])
            full = _encode_thangaraj(base, zc, msg).astype(np.int8)
            full[:k_bits][cbs[:, r] < 0] = -1
            coded[:, r] = full[2 * zc:]
    for r in range(cbs.shape[1]):
        msg = np.where(cbs[:, r] < 0, 0, cbs[:, r])
        full = np.concatenate([msg[:2 * zc], np.where(coded[:, r] < 0, 0, coded[:, r])])
        if not _check_cw(base, zc, full):
            raise RuntimeError(f"block {r}: codeword fails H c = 0")
    return coded


def rate_match(coded, bg, zc, e_bits, rv, qm, ncb):
    """E bits of one block, by py3gpp's rate matcher."""
    if ncb == coded.shape[0]:
        return nrRateMatchLDPC(coded.reshape(-1, 1), e_bits, rv, MOD_NAME[qm], 1).astype(np.int8)
    # nrRateMatchLDPC takes Ncb = N, so a limited buffer goes through its core on the first Ncb bits
    return _rateMatch(coded[:ncb], e_bits, k0_of(bg, rv, ncb, zc), ncb, qm).astype(np.int8)


def constellation(qm):
    labels = np.array([[(v >> (qm - 1 - i)) & 1 for i in range(qm)] for v in range(1 << qm)])
    points = nrSymbolModulate(labels.reshape(-1), MOD_NAME[qm])
    return labels, np.asarray(points)


def llrs(bits, qm, snr_db, scale, rng):
    """Max-log LLRs over AWGN at Es/N0 = snr_db, positive for bit 0, as int8."""
    labels, points = constellation(qm)
    symbols = nrSymbolModulate(np.asarray(bits, dtype=int), MOD_NAME[qm])
    n0 = 10.0 ** (-snr_db / 10.0)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
    received = np.asarray(symbols) + noise
    dist = np.abs(received[:, None] - points[None, :]) ** 2
    out = np.empty((len(symbols), qm))
    for i in range(qm):
        d0 = np.where(labels[:, i] == 0, dist, np.inf).min(axis=1)
        d1 = np.where(labels[:, i] == 1, dist, np.inf).min(axis=1)
        out[:, i] = (d1 - d0) / n0
    # scale is the number of int8 steps per unit of LLR
    values = np.clip(np.rint(out.reshape(-1) * scale), -127, 127)
    return values.astype(np.int8)


def pack_bits(bits):
    """Bit b in bit b mod 8 of byte b / 8."""
    bits = np.asarray(bits, dtype=np.uint8)
    pad = (-len(bits)) % 8
    bits = np.concatenate([bits, np.zeros(pad, dtype=np.uint8)])
    return np.packbits(bits.reshape(-1, 8), axis=1, bitorder="little").reshape(-1)


def hex_lines(data):
    """16 bytes a line as one 128-bit word, byte 0 in the two rightmost digits."""
    data = np.asarray(data).astype(np.uint8)
    pad = (-len(data)) % BYTES_PER_LINE
    data = np.concatenate([data, np.zeros(pad, dtype=np.uint8)])
    lines = []
    for start in range(0, len(data), BYTES_PER_LINE):
        lines.append("".join(f"{b:02x}" for b in data[start:start + BYTES_PER_LINE][::-1]))
    return lines


def write_hex(path, data, comment):
    with open(path, "w") as handle:
        handle.write(f"// {comment}\n")
        for line in hex_lines(data):
            handle.write(line + "\n")


def build_job(case, rng):
    """All vectors of one decode job described by a case dictionary."""
    bg = case["bg"]
    seg = segment(case["a"], bg)
    if "zc" in case:
        seg = with_lift_size(seg, case["zc"])
    zc, kprime, filler, num_cb = seg["zc"], seg["kprime"], seg["filler"], seg["num_cb"]
    qm, rv = case["qm"], case["rv"]
    ncb = case.get("ncb", seg["n"])
    e_list = case["e"] if isinstance(case["e"], list) else [case["e"]] * num_cb
    if len(e_list) != num_cb:
        raise ValueError("one E per block expected")
    e1_first = next((r for r in range(num_cb) if e_list[r] != e_list[0]), num_cb)
    if any(e != e_list[-1] for e in e_list[e1_first:]):
        raise ValueError("E must change at most once")

    payload = rng.integers(0, 2, seg["a"]).astype(np.int8)
    tb = crc_attach(payload, "24A" if seg["tb_crc"] == 24 else "16")

    cbs = -np.ones((seg["k"], num_cb), dtype=np.int8)
    step = kprime - (24 if num_cb > 1 else 0)
    for r in range(num_cb):
        part = tb[r * step:(r + 1) * step]
        cbs[:kprime, r] = crc_attach(part, "24B") if num_cb > 1 else part

    coded = encode_blocks(cbs, bg, zc)
    stream = []
    for r in range(num_cb):
        bits = rate_match(coded[:, r], bg, zc, e_list[r], rv, qm, ncb)
        if len(bits) != e_list[r]:
            raise RuntimeError("rate matcher returned a wrong length")
        if "amplitude" in case:
            stream.append(np.where(bits == 0, case["amplitude"], -case["amplitude"]).astype(np.int8))
        else:
            stream.append(llrs(bits, qm, case["snr_db"], case.get("scale", 2.0), rng))

    info = np.where(cbs < 0, 0, cbs)
    params = {
        "bg": bg, "zc": zc, "kprime": kprime, "filler": filler, "num_cb": num_cb,
        "e0": e_list[0], "e1": e_list[-1], "e1_first": e1_first, "rv": rv, "qm": qm,
        "ncb": ncb, "k0": k0_of(bg, rv, ncb, zc), "crc16": seg["crc16"], "a": seg["a"],
        "max_iter": case.get("max_iter", 8), "early_term": case.get("early_term", 1),
        **({"amplitude": case["amplitude"]} if "amplitude" in case else {"snr_db": case["snr_db"]}),
        "llr_bytes": int(sum(e_list)), "out_bytes": (len(tb) + 7) // 8,
    }
    return params, np.concatenate(stream), tb, info
