#!/usr/bin/env python3
"""Write the encode input stage test cases into dv/tests/cases/crcattach/.

Expected blocks come from py3gpp: nrCRCEncode attaches the TB CRC (16 or
24A) and the CRC24B of every block (TS 38.212 sections 5.1 and 5.2.2).
Where the case follows the segmentation rules of section 5.2.2, the blocks
are compared with nrCodeBlockSegmentLDPC as well. Other cases force a
lifting size or block count that the rules would not pick, which the stage
must still handle. The committed set is rewritten by running this script
from the repository root without options.

Files, all $readmemh text:
  cases.hex     per case Fields words of 32 bits, one a line
  tb_NN.hex     the transport block, one byte a line, bit b in bit b mod 8
                of byte b / 8
  cols_NN.hex   information columns of every block in order, ZMax bits a
                line, lane j in bit j
"""

import argparse
import os

import numpy as np
from py3gpp import nrCodeBlockSegmentLDPC, nrCRCEncode

ZMAX = 384
FIELDS = 12
INFO_COLS = {1: 22, 2: 10}
NONE = 0xFF
LIFT_SIZES = sorted({a * 2**j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8)
                     if a * 2**j <= 384})

# name, bg, A, crc16, C (None: by the rules), Zc (None: by the rules), IN_ADDR offset,
# (block, beat) of a bus error, (block, column) of an abort, where column 0 aborts as soon as
# the command is taken
CASES = [
    ("bg2_c1_crc16", 2, 24, True, None, None, 0, None, None),
    ("bg1_z2_crc16", 1, 24, True, 1, 2, 3, None, None),
    ("bg2_c1_crc16_mid", 2, 1000, True, None, None, 7, None, None),
    ("bg1_c1_crc24a", 1, 4000, False, None, None, 13, None, None),
    ("bg1_z384_c1", 1, 8424, False, None, None, 0, None, None),
    ("bg1_c2", 1, 10008, False, None, None, 5, None, None),
    ("bg2_c3", 2, 7992, False, None, None, 1, None, None),
    ("bg1_z384_c3", 1, 25248, False, None, None, 9, None, None),
    ("bg1_c2_half_byte", 1, 1984, False, 2, 48, 2, None, None),
    ("bg2_c2_crc_split", 2, 8, False, 2, 4, 11, None, None),
    ("bg2_z52_crc16", 2, 480, True, 1, 52, 6, None, None),
    ("bg1_c3_bus_err", 1, 6480, False, 3, 104, 4, (1, 2), None),
    ("bg2_c3_abort", 2, 3000, False, 3, 120, 15, None, (1, 4)),
    ("bg2_c4", 2, 12072, False, None, None, 3, None, None),
    ("bg2_c1_word_aligned", 2, 1024, True, None, None, 8, None, None),
    ("bg2_c2_word_aligned", 2, 4072, False, None, None, 0, None, None),
    ("bg1_c4_mid_byte", 1, 4064, False, 4, 48, 10, None, None),
    ("bg1_c2_abort_setup", 1, 10008, False, None, None, 12, None, (1, 0)),
]


def rules(bg, b_bits):
    """Segmentation of TS 38.212 section 5.2.2: C, K', Zc."""
    kcb = 8448 if bg == 1 else 3840
    if b_bits <= kcb:
        c, lcb = 1, 0
    else:
        lcb = 24
        c = -(-b_bits // (kcb - lcb))
    kprime = -(-b_bits // c) + lcb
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
    zc = min(z for z in LIFT_SIZES if kb * z >= kprime)
    return c, kprime, zc


def bits_to_hex(bits, width):
    value = 0
    for index, bit in enumerate(bits):
        value |= int(bit) << index
    return f"{value:0{width // 4}x}"


def build(case, rng):
    name, bg, a_bits, crc16, c_given, zc_given, offset, bus_err, abort = case
    l_tb = 16 if crc16 else 24
    tb = rng.integers(0, 2, a_bits)
    b = nrCRCEncode(tb, "16" if crc16 else "24A")[:, 0]
    standard = c_given is None and zc_given is None
    if standard:
        c, kprime, zc = rules(bg, len(b))
    else:
        c, zc = c_given, zc_given
        kprime = len(b) // c + (24 if c > 1 else 0)
    l_cb = 24 if c > 1 else 0
    payload = kprime - l_cb
    assert c * payload == len(b), name
    assert a_bits == c * payload - l_tb and a_bits % 8 == 0, name
    k = INFO_COLS[bg] * zc
    assert kprime <= k, name
    blocks = []
    for r in range(c):
        part = b[r * payload:(r + 1) * payload]
        if c > 1:
            part = nrCRCEncode(part, "24B")[:, 0]
        blocks.append(np.concatenate([part, np.zeros(k - kprime, dtype=int)]))
    if standard:
        reference = nrCodeBlockSegmentLDPC(b, bg)
        assert reference.shape == (k, c), name
        for r in range(c):
            column = np.where(reference[:, r] < 0, 0, reference[:, r])
            assert np.array_equal(column, blocks[r]), name
    fields = [bg, zc, kprime, k - kprime, c, int(crc16), offset, a_bits // 8,
              bus_err[0] if bus_err else NONE, bus_err[1] if bus_err else 0,
              abort[0] if abort else NONE, abort[1] if abort else 0]
    tb_bytes = [int(sum(int(tb[8 * i + j]) << j for j in range(8))) for i in range(a_bits // 8)]
    cols = []
    for block in blocks:
        for col in range(INFO_COLS[bg]):
            lanes = list(block[col * zc:(col + 1) * zc]) + [0] * (ZMAX - zc)
            cols.append(bits_to_hex(lanes, ZMAX))
    return fields, tb_bytes, cols


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/crcattach")
    parser.add_argument("--seed", type=int, default=2024)
    arguments = parser.parse_args()
    rng = np.random.default_rng(arguments.seed)
    os.makedirs(arguments.out, exist_ok=True)
    all_fields = []
    for index, case in enumerate(CASES):
        fields, tb_bytes, cols = build(case, rng)
        all_fields += fields
        with open(os.path.join(arguments.out, f"tb_{index:02d}.hex"), "w") as handle:
            handle.write("".join(f"{value:02x}\n" for value in tb_bytes))
        with open(os.path.join(arguments.out, f"cols_{index:02d}.hex"), "w") as handle:
            handle.write("".join(line + "\n" for line in cols))
        print(f"{index:2d} {case[0]:20s} bg{fields[0]} zc {fields[1]:3d} K' {fields[2]:5d} "
              f"F {fields[3]:4d} C {fields[4]}")
    with open(os.path.join(arguments.out, "cases.hex"), "w") as handle:
        handle.write("".join(f"{value:08x}\n" for value in all_fields))


if __name__ == "__main__":
    main()
