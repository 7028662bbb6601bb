#!/usr/bin/env python3
"""Write the payload and code tables of bpb_mask and bpb_post.

The output (rtl/bpb_payload_tables.vh) holds the information positions and
the input interleaver of the N = 512, K = 56 polar code, the position of
every payload bit after the TS 38.212 section 7.1.1 interleaving, the first
scrambling positions and sequence offsets, and the CRC-24C parity of every
single payload bit. Before writing, the tables encode random payloads, and
the result must match the BCH encoder of py3gpp bit for bit.
"""

import argparse
import random
import sys
from pathlib import Path

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrBCH import nrBCH
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPBCHPRBS import nrPBCHPRBS
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

N = 512
N_W = 9
K = 56
K_W = 6
A = 32
A_W = 5
E = 864
CRC_W = 24
NUM_V = 4
SEQ_INDEX_W = 7
CHECK_PAYLOADS = 64

# TS 38.212 Table 7.1.1-1
PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4, 9, 11, 12,
           13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)

# Payload bits in TS 38.212 section 7.1.1 order
SFN_HIGH = range(1, 7)
SFN_LOW = range(24, 28)
HRF = 28
SSB = range(29, 32)


def payload_positions():
    """Interleaved position of each payload bit, the j counters of 7.1.1."""
    j_sfn, j_hrf, j_ssb, j_other = 0, 10, 11, 14
    positions = []
    for i in range(A):
        if i in SFN_HIGH or i in SFN_LOW:
            positions.append(PATTERN[j_sfn])
            j_sfn += 1
        elif i == HRF:
            positions.append(PATTERN[j_hrf])
        elif i in SSB:
            positions.append(PATTERN[j_ssb])
            j_ssb += 1
        else:
            positions.append(PATTERN[j_other])
            j_other += 1
    assert sorted(positions) == list(range(A))
    return positions


def unscrambled(lmax64):
    skipped = {PATTERN[7], PATTERN[8], PATTERN[10]}
    if lmax64:
        skipped |= {PATTERN[11], PATTERN[12], PATTERN[13]}
    return skipped


def sequence_index(lmax64):
    """Gold sequence index of s_i for each v, None where s_i is 0."""
    skipped = unscrambled(lmax64)
    m = A - len(skipped)
    table = []
    for v in range(NUM_V):
        row = []
        j = 0
        for i in range(A):
            if i in skipped:
                row.append(None)
            else:
                row.append(j + v * m)
                j += 1
        table.append(row)
    return table


def crc_rows():
    """CRC-24C parity of c_i alone, checked against long division."""
    poly = sum(1 << e for e in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1,
                                0))
    rows = []
    for i in range(A):
        block = np.zeros(A, dtype=int)
        block[i] = 1
        parity = [int(b) for b in nrCRCEncode(block, "24C")[A:, 0]]
        remainder = 1 << (A - 1 - i + CRC_W)
        for degree in range(A + CRC_W - 1, CRC_W - 1, -1):
            if (remainder >> degree) & 1:
                remainder ^= poly << (degree - CRC_W)
        division = [(remainder >> (CRC_W - 1 - t)) & 1 for t in range(CRC_W)]
        if parity != division:
            raise RuntimeError(f"CRC-24C of bit {i} disagrees with division")
        rows.append(parity)
    return rows


def polar_transform(u):
    x = list(u)
    step = 1
    while step < N:
        for i in range(N):
            if not i & step:
                x[i] ^= x[i + step]
        step <<= 1
    return x


class Tables:
    def __init__(self):
        self.info = [int(p) for p in generate_5g_ranking(K, N)[1]]
        self.pi = [int(p) for p in polar_precode_interleave(K)]
        self.pi_inv = [self.pi.index(i) for i in range(K)]
        self.pay_pos = payload_positions()
        self.seq_index = {lmax64: sequence_index(lmax64)
                          for lmax64 in (False, True)}
        self.crc = crc_rows()
        if self.info != sorted(self.info) or len(set(self.pi)) != K:
            raise RuntimeError("information positions or interleaver broken")

    def encode(self, payload, cell_id, lmax64):
        """Rate-matched code bits of a 32-bit payload, from the tables."""
        gold = [int(b) for b in nrPBCHPRBS(cell_id, 0, 4 * A)]
        a_prime = [0] * A
        for j in range(A):
            a_prime[self.pay_pos[j]] = payload[j]
        v = 2 * a_prime[PATTERN[7]] + a_prime[PATTERN[8]]
        c = [0] * K
        for i in range(A):
            index = self.seq_index[lmax64][v][i]
            c[i] = a_prime[i] ^ (0 if index is None else gold[index])
        for i in range(A):
            if c[i]:
                for t in range(CRC_W):
                    c[A + t] ^= self.crc[i][t]
        u = [0] * N
        for k in range(K):
            u[self.info[k]] = c[self.pi[k]]
        x = np.array(polar_transform(u), dtype=int)
        return nrRateMatchPolar(x, K, E, ibil=False).astype(int)


def check(tables, rng):
    """Compare with py3gpp's BCH encoder, which leaves the SSB bits at 0."""
    for _ in range(CHECK_PAYLOADS):
        lmax = rng.choice((4, 8, 64))
        cell_id = rng.randrange(1008)
        sfn = rng.randrange(1024)
        hrf = rng.randrange(2)
        mib = [rng.randrange(2) for _ in range(24)]
        mib[1:7] = [(sfn >> (9 - b)) & 1 for b in range(6)]
        payload = mib + [(sfn >> (3 - b)) & 1 for b in range(4)] + [hrf]
        payload += [0, 0, 0]
        expected = nrBCH(np.array(mib), sfn, hrf, lmax, 0, cell_id)
        seen = tables.encode(payload, cell_id, lmax == 64)
        if not np.array_equal(np.asarray(expected, dtype=int), seen):
            raise RuntimeError(f"tables disagree with nrBCH for cell "
                               f"{cell_id}, Lmax {lmax}, SFN {sfn}")


def packed(values, width):
    """Verilog constant with entry 0 in the least significant bits."""
    text = ", ".join(f"{width}'d{value}" for value in reversed(values))
    return "{" + text + "}"


def write(tables, path):
    lines = [
        "// Generated by rtl/gen/gen_payload_tables.py, do not edit",
        "// Entry e of a table sits in bits W*e + W-1:W*e.",
        "// Every unit that includes this file uses only some of the tables, so",
        "// the unused-parameter warnings are off here.",
        "// verilator lint_off UNUSEDPARAM",
        "`pragma diagnostic push",
        "`pragma diagnostic ignore=\"-Wunused-parameter\"",
        "",
        "// Information positions I(k) in ascending order",
        f"localparam [{K}*{N_W}-1:0] CODE_INFO_POS = "
        f"{packed(tables.info, N_W)};",
        "",
        "// Input interleaver, c'(k) = c(PI(k))",
        f"localparam [{K}*{K_W}-1:0] CODE_PI = {packed(tables.pi, K_W)};",
        "",
        "// Inverse, entry i is the k with PI(k) = i",
        f"localparam [{K}*{K_W}-1:0] CODE_PI_INV = "
        f"{packed(tables.pi_inv, K_W)};",
        "",
        "// Interleaved position of payload bit j",
        f"localparam PAY_POS_W = {A_W};",
        f"localparam [{A}*{A_W}-1:0] PAY_POS = "
        f"{packed(tables.pay_pos, A_W)};",
        "",
        "// Positions the first scrambling skips",
    ]
    for name, lmax64 in (("L8", False), ("L64", True)):
        mask = sum(1 << i for i in unscrambled(lmax64))
        lines.append(f"localparam [{A}-1:0] PAY_UNSCR_{name} = {A}'h{mask:08x};")
    lines += [
        "",
        "// Gold sequence index of s(i) for each v, entry 32v + i, 0 where",
        "// s(i) is 0",
        f"localparam PAY_SEQ_INDEX_W = {SEQ_INDEX_W};",
    ]
    for name, lmax64 in (("L8", False), ("L64", True)):
        flat = [0 if index is None else index
                for row in tables.seq_index[lmax64] for index in row]
        lines.append(f"localparam [{NUM_V}*{A}*{SEQ_INDEX_W}-1:0] "
                     f"PAY_SEQ_INDEX_{name} = {packed(flat, SEQ_INDEX_W)};")
    lines += [
        "",
        "// CRC-24C parity of c(i) alone, bit t is parity bit p(t)",
        f"localparam [{A}*{CRC_W}-1:0] CODE_CRC_ROW = "
        + packed([sum(bit << t for t, bit in enumerate(row))
                  for row in tables.crc], CRC_W) + ";",
    ]
    seq_len = max(index for row in tables.seq_index[False] for index in row
                  if index is not None) + 1
    lines += [
        "",
        "// Gold sequence chips the first scrambling uses",
        f"localparam CODE_SEQ_LEN = {seq_len};",
        "`pragma diagnostic pop",
        "// verilator lint_on UNUSEDPARAM",
    ]
    text = "\n".join(lines) + "\n"
    # Wrap the long constants after commas
    wrapped = []
    for line in text.splitlines():
        while len(line) > 100:
            cut = line.rfind(", ", 0, 99) + 1
            wrapped.append(line[:cut])
            line = "    " + line[cut:].lstrip()
        wrapped.append(line)
    path.write_text("\n".join(wrapped) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path,
                        default=Path(__file__).resolve().parent.parent
                        / "bpb_payload_tables.vh")
    args = parser.parse_args()
    tables = Tables()
    check(tables, random.Random(1))
    write(tables, args.out)
    print(f"{args.out}: checked against nrBCH on {CHECK_PAYLOADS} payloads")
    return 0


if __name__ == "__main__":
    sys.exit(main())
