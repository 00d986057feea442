#!/usr/bin/env python3
"""Write the encoder and rate-matcher unit test cases into dv/tests/cases/enc/.

Expected values come from py3gpp alone (its CRC, LDPC encoder and rate
matcher, TS 38.212 sections 5.1, 5.3.2 and 5.4.2), through the helpers of
mnc_vectors.py. The committed set is rewritten by running this script from
the repository root without options.

Files, all $readmemh text:
  enc_cases.hex   per encoder case EncFields words of 32 bits, one a line
  enc_info_NN.hex information columns 0..Kb-1, ZMax bits a line, lane j in bit j
  enc_cw_NN.hex   expected codeword columns 2..C_bg-1, same layout
  rm_cases.hex    per rate-matcher job RmFields words of 32 bits, one a line
  rm_info_NN_B.hex information columns of block B of the job
  rm_cw_NN_B.hex  codeword columns 2..C_bg-1 of block B (fillers as zero)
  rm_out_NN.hex   expected output stream of the job, 128-bit beats, stream
                  bit b in bit b mod 128 of beat b / 128
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mnc_vectors as mv  # noqa: E402

ZMAX = 384
COLS = {1: 68, 2: 52}
INFO_COLS = {1: 22, 2: 10}
ENC_FIELDS = 8
RM_FIELDS = 16
MAX_BLOCKS = 4

# encoder cases: base graph, Zc, K' (K - K' fillers)
ENC_CASES = [
    (1, 2, 44), (1, 2, 36), (1, 384, 8448), (1, 384, 8000),
    (1, 15, 330), (1, 36, 792), (1, 80, 1700), (1, 112, 2464),
    (1, 144, 3100), (1, 176, 3872), (1, 208, 4576), (1, 104, 2000),
    (1, 240, 5280), (1, 13, 286),
    (2, 2, 20), (2, 384, 3840), (2, 52, 500), (2, 56, 560),
    (2, 120, 1100), (2, 24, 240), (2, 40, 380), (2, 72, 720),
    (2, 88, 880), (2, 208, 2000), (2, 7, 64), (2, 15, 150),
]

# rate-matcher jobs: bg, zc, K', Ncb (None for N), rv, Qm, E per block
RM_CASES = [
    dict(bg=1, zc=384, kprime=8448, ncb=None, rv=0, qm=2, e=[25344]),
    dict(bg=1, zc=48, kprime=1000, ncb=None, rv=0, qm=4, e=[2032]),
    dict(bg=1, zc=60, kprime=1300, ncb=2816, rv=3, qm=2, e=[2400]),
    dict(bg=1, zc=60, kprime=1300, ncb=2816, rv=3, qm=6, e=[4002]),
    dict(bg=1, zc=2, kprime=40, ncb=None, rv=1, qm=1, e=[301]),
    dict(bg=1, zc=112, kprime=2400, ncb=None, rv=2, qm=8, e=[5000, 5008]),
    dict(bg=1, zc=36, kprime=760, ncb=1600, rv=1, qm=4, e=[1200, 1204, 1208]),
    dict(bg=2, zc=52, kprime=500, ncb=None, rv=0, qm=2, e=[2080]),
    dict(bg=2, zc=4, kprime=32, ncb=None, rv=2, qm=2, e=[402]),
    dict(bg=2, zc=88, kprime=850, ncb=None, rv=1, qm=6, e=[1734]),
    dict(bg=2, zc=208, kprime=2024, ncb=None, rv=3, qm=2, e=[6000, 6006]),
    dict(bg=2, zc=10, kprime=64, ncb=None, rv=2, qm=2, e=[2402]),
    dict(bg=2, zc=384, kprime=3840, ncb=12000, rv=3, qm=8, e=[9600]),
    dict(bg=2, zc=15, kprime=120, ncb=600, rv=3, qm=4, e=[1000, 996]),
    dict(bg=1, zc=208, kprime=4500, ncb=8000, rv=3, qm=1, e=[7001]),
    dict(bg=2, zc=56, kprime=540, ncb=None, rv=1, qm=8, e=[1600, 1608, 1616, 1624]),
    dict(bg=1, zc=16, kprime=288, ncb=320, rv=3, qm=4, e=[640]),
    dict(bg=1, zc=16, kprime=280, ncb=320, rv=3, qm=2, e=[1000]),
    dict(bg=2, zc=16, kprime=32, ncb=None, rv=0, qm=2, e=[1600]),
    dict(bg=2, zc=16, kprime=32, ncb=None, rv=2, qm=4, e=[1200]),
]


def columns(bits, zc, count):
    """Lane j of column c holds bit c * zc + j."""
    out = []
    for col in range(count):
        word = 0
        for lane in range(zc):
            if bits[col * zc + lane]:
                word |= 1 << lane
        out.append(word)
    return out


def write_words(path, words, digits, comment):
    with open(path, "w") as handle:
        handle.write(f"// {comment}\n")
        for word in words:
            handle.write(f"{word:0{digits}x}\n")


def codeword(bg, zc, kprime, rng):
    """Full codeword of C_bg columns, fillers as zero, and the info bits."""
    k_bits = INFO_COLS[bg] * zc
    info = rng.integers(0, 2, kprime).astype(np.int8)
    cbs = np.concatenate([info, -np.ones(k_bits - kprime, dtype=np.int8)]).reshape(-1, 1)
    coded = mv.encode_blocks(cbs, bg, zc)[:, 0]
    plain = np.where(cbs[:, 0] < 0, 0, cbs[:, 0])
    full = np.concatenate([plain[:2 * zc], np.where(coded < 0, 0, coded)])
    return full, coded


def write_enc(folder, rng):
    fields = []
    for index, (bg, zc, kprime) in enumerate(ENC_CASES):
        k_bits = INFO_COLS[bg] * zc
        full, _ = codeword(bg, zc, kprime, rng)
        write_words(os.path.join(folder, f"enc_info_{index:02d}.hex"),
                    columns(full, zc, INFO_COLS[bg]), ZMAX // 4,
                    f"bg{bg} zc {zc} K' {kprime}: information columns")
        write_words(os.path.join(folder, f"enc_cw_{index:02d}.hex"),
                    columns(full, zc, COLS[bg])[2:], ZMAX // 4,
                    f"bg{bg} zc {zc} K' {kprime}: codeword columns 2 and up, py3gpp")
        fields += [bg, zc, mv.lift_set(zc), kprime, k_bits - kprime, 0, 0, 0]
    write_words(os.path.join(folder, "enc_cases.hex"), fields, 8,
                f"{len(ENC_CASES)} encoder cases of {ENC_FIELDS} fields: "
                "bg zc ils kprime filler")
    return len(ENC_CASES)


def write_rm(folder, rng):
    fields = []
    for index, case in enumerate(RM_CASES):
        bg, zc, kprime = case["bg"], case["zc"], case["kprime"]
        n_bits = (COLS[bg] - 2) * zc
        ncb = case["ncb"] or n_bits
        k0 = mv.k0_of(bg, case["rv"], ncb, zc)
        stream = []
        for block, e_bits in enumerate(case["e"]):
            full, coded = codeword(bg, zc, kprime, rng)
            write_words(os.path.join(folder, f"rm_info_{index:02d}_{block}.hex"),
                        columns(full, zc, INFO_COLS[bg]), ZMAX // 4,
                        f"job {index} block {block}: information columns")
            write_words(os.path.join(folder, f"rm_cw_{index:02d}_{block}.hex"),
                        columns(full, zc, COLS[bg])[2:], ZMAX // 4,
                        f"job {index} block {block}: codeword columns 2 and up")
            selected = mv.rate_match(coded.reshape(-1, 1)[:, 0], bg, zc, e_bits,
                                     case["rv"], case["qm"], ncb)
            stream.append(selected)
        stream = np.concatenate(stream)
        data = mv.pack_bits(stream)
        with open(os.path.join(folder, f"rm_out_{index:02d}.hex"), "w") as handle:
            handle.write(f"// job {index}: {len(stream)} bits by py3gpp's rate matcher\n")
            for line in mv.hex_lines(data):
                handle.write(line + "\n")
        e_list = case["e"] + [0] * (MAX_BLOCKS - len(case["e"]))
        fields += [bg, zc, mv.lift_set(zc), kprime, INFO_COLS[bg] * zc - kprime, ncb, k0,
                   case["qm"], len(case["e"]), case["rv"]] + e_list + [len(stream), 0]
    write_words(os.path.join(folder, "rm_cases.hex"), fields, 8,
                f"{len(RM_CASES)} rate-matcher jobs of {RM_FIELDS} fields: bg zc ils kprime "
                "filler ncb k0 qm num_cb rv e0 e1 e2 e3 bits")
    return len(RM_CASES)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases/enc", help="output folder")
    parser.add_argument("--seed", type=int, default=2031, help="random seed")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    enc = write_enc(args.out, rng)
    rm = write_rm(args.out, rng)
    print(f"{enc} encoder cases, {rm} rate-matcher jobs in {args.out}")


if __name__ == "__main__":
    main()
