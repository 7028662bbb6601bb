# Floating-point CA-SCL reference decoder for the PBCH polar code

from functools import lru_cache

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave

E = 864
N = 512
STAGES = 9
K = 56
A = 32
CRC_LENGTH = 24

# TS 38.212 Table 5.4.1.1-1
SUBBLOCK_PATTERN = (0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29,
                    30, 31)

# TS 38.212 Table 7.1.1-1
PAYLOAD_PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
                   9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28,
                   29, 31)

CRC24C_POLY = sum(1 << e for e in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2,
                                   1, 0))

BATCH = 1000


# Code tables

def subblock_map():
    """J(n): code bit position sent as the n-th sub-block interleaved bit."""
    block = N // 32
    n = np.arange(N)
    return np.array(SUBBLOCK_PATTERN)[n // block] * block + n % block


SUBBLOCK_MAP = subblock_map()

FROZEN = np.ones(N, dtype=bool)
INFO_POSITIONS = np.asarray(generate_5g_ranking(K, N)[1])
FROZEN[INFO_POSITIONS] = False
INPUT_INTERLEAVER = np.asarray(polar_precode_interleave(K))


def crc_matrix():
    """Row p is the remainder of x^(55 - p), so a codeword has zero syndrome."""
    rows = np.zeros((K, CRC_LENGTH), dtype=np.int64)
    for p in range(K):
        remainder = 1 << (K - 1 - p)
        for degree in range(K - 1, CRC_LENGTH - 1, -1):
            if (remainder >> degree) & 1:
                remainder ^= CRC24C_POLY << (degree - CRC_LENGTH)
        for t in range(CRC_LENGTH):
            rows[p, t] = (remainder >> (CRC_LENGTH - 1 - t)) & 1
    return rows


CRC_MATRIX = crc_matrix()


def payload_positions():
    j_sfn, j_hrf, j_ssb, j_other = 0, 10, 11, 14
    positions = np.zeros(A, dtype=np.int64)
    for i in range(A):
        if 1 <= i <= 6 or 24 <= i <= 27:
            positions[i] = PAYLOAD_PATTERN[j_sfn]
            j_sfn += 1
        elif i == 28:
            positions[i] = PAYLOAD_PATTERN[j_hrf]
        elif i >= 29:
            positions[i] = PAYLOAD_PATTERN[j_ssb]
            j_ssb += 1
        else:
            positions[i] = PAYLOAD_PATTERN[j_other]
            j_other += 1
    return positions


PAYLOAD_POSITIONS = payload_positions()
SFN_BIT2_POSITION = PAYLOAD_POSITIONS[25]
SFN_BIT1_POSITION = PAYLOAD_POSITIONS[26]


# Gold sequence

@lru_cache(maxsize=64)
def gold_sequence(c_init, length=8 * E):
    """TS 38.211 section 5.2.1 with Nc = 1600, read only."""
    total = length + 1600 + 31
    x1 = np.zeros(total, dtype=np.uint8)
    x2 = np.zeros(total, dtype=np.uint8)
    x1[0] = 1
    for bit in range(31):
        x2[bit] = (c_init >> bit) & 1
    for n in range(total - 31):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    sequence = x1[1600:1600 + length] ^ x2[1600:1600 + length]
    sequence.setflags(write=False)
    return sequence


# Rate recovery

def pbch_descramble(llr, cell_id, nu):
    c = gold_sequence(cell_id)[nu * E:(nu + 1) * E]
    return np.asarray(llr, dtype=np.float64) * (1.0 - 2.0 * c)


def rate_recover(llr):
    """Fold the repetition and undo sub-block interleaving, (..., 864) in."""
    llr = np.asarray(llr, dtype=np.float64)
    folded = llr[..., :N].copy()
    folded[..., :E - N] += llr[..., N:]
    codeword = np.empty_like(folded)
    codeword[..., SUBBLOCK_MAP] = folded
    return codeword


# List decoder

def trailing_zeros(value):
    return (value & -value).bit_length() - 1


def sc_list_decode(channel, list_size):
    """Min-sum CA-SCL over a batch of 512-LLR codewords in code order.

    Returns the 56 bits of the best CRC-passing path per block, a pass flag
    and that path's metric. A zero LLR decides 0, and on equal metrics the
    candidate of the lower path keeps its place, with the bit-0 extensions of
    all paths ranked ahead of the bit-1 extensions.
    """
    channel = np.asarray(channel, dtype=np.float32)
    blocks = channel.shape[0]
    rows = np.arange(blocks)[:, None]

    # Stage s of the tree sits at [2^s, 2^(s+1)) of llr and partial.
    llr = np.zeros((blocks, list_size, N), dtype=np.float32)
    partial = np.zeros((blocks, list_size, N), dtype=np.uint8)
    info = np.zeros((blocks, list_size, K), dtype=np.uint8)
    metric = np.full((blocks, list_size), np.inf)
    metric[:, 0] = 0.0
    info_index = 0

    for leaf in range(N):
        top = STAGES - 1 if leaf == 0 else trailing_zeros(leaf)
        for stage in range(top, -1, -1):
            half = 1 << stage
            if stage == STAGES - 1:
                parent = channel[:, None, :]
            else:
                parent = llr[:, :, 2 * half:4 * half]
            alpha = parent[..., :half]
            beta = parent[..., half:]
            if stage == top and leaf > 0:
                left = partial[:, :, half:2 * half]
                llr[:, :, half:2 * half] = np.where(left == 1, beta - alpha,
                                                    beta + alpha)
            else:
                llr[:, :, half:2 * half] = np.sign(alpha) * np.sign(beta) * \
                    np.minimum(np.abs(alpha), np.abs(beta))

        # Leaf decision
        decision = llr[:, :, 1].astype(np.float64)
        if FROZEN[leaf]:
            metric = metric + np.maximum(-decision, 0.0)
            bit = np.zeros((blocks, list_size), dtype=np.uint8)
        else:
            candidates = np.concatenate(
                [metric + np.maximum(-decision, 0.0),
                 metric + np.maximum(decision, 0.0)], axis=1)
            order = np.argsort(candidates, axis=1, kind="stable")
            order = order[:, :list_size]
            survivor = order % list_size
            bit = (order >= list_size).astype(np.uint8)
            metric = np.take_along_axis(candidates, order, axis=1)
            llr = llr[rows, survivor]
            partial = partial[rows, survivor]
            info = info[rows, survivor]
            info[:, :, info_index] = bit
            info_index += 1

        # Partial sums
        combined = bit[:, :, None]
        stage = 0
        while (leaf >> stage) & 1:
            half = 1 << stage
            combined = np.concatenate(
                [partial[:, :, half:2 * half] ^ combined, combined], axis=2)
            stage += 1
        if stage < STAGES:
            partial[:, :, 1 << stage:2 << stage] = combined

    # CRC-aided selection
    bits = np.empty_like(info)
    bits[:, :, INPUT_INTERLEAVER] = info
    syndrome = (bits.astype(np.int64) @ CRC_MATRIX) % 2
    passing = ~syndrome.any(axis=2) & np.isfinite(metric)
    ranked = np.where(passing, metric, np.inf)
    best = np.argmin(ranked, axis=1)
    ok = passing[np.arange(blocks), best]
    return bits[np.arange(blocks), best], ok, ranked[np.arange(blocks), best]


def decode_blocks(llr, list_size, batch=BATCH):
    """Decode descrambled soft bits, (blocks, 864) in."""
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    bits, ok, metric = [], [], []
    for first in range(0, llr.shape[0], batch):
        channel = rate_recover(llr[first:first + batch])
        result = sc_list_decode(channel, list_size)
        bits.append(result[0])
        ok.append(result[1])
        metric.append(result[2])
    return np.concatenate(bits), np.concatenate(ok), np.concatenate(metric)


# Payload recovery

def first_scrambling_sequence(cell_id, lmax, v):
    skipped = {int(SFN_BIT2_POSITION), int(SFN_BIT1_POSITION),
               int(PAYLOAD_POSITIONS[28])}
    if lmax == 64:
        skipped |= set(int(p) for p in PAYLOAD_POSITIONS[29:])
    offset = v * (A - len(skipped))
    c = gold_sequence(cell_id)
    s = np.zeros(A, dtype=np.uint8)
    j = 0
    for i in range(A):
        if i not in skipped:
            s[i] = c[j + offset]
            j += 1
    return s


def payload_from_bits(bits, cell_id, lmax):
    """Payload a-bar from the 56 decoded bits (CRC not checked here)."""
    block = np.asarray(bits[:A], dtype=np.uint8)
    v = 2 * int(block[SFN_BIT2_POSITION]) + int(block[SFN_BIT1_POSITION])
    block = block ^ first_scrambling_sequence(cell_id, lmax, v)
    return block[PAYLOAD_POSITIONS]


def decode_pbch_batch(llr, cell_id, lmax, nu, list_size=8):
    """Scrambled soft bits in, one payload or None per block out."""
    bits, ok, _ = decode_blocks(pbch_descramble(llr, cell_id, nu), list_size)
    return [payload_from_bits(b, cell_id, lmax) if passed else None
            for b, passed in zip(bits, ok)]


def decode_pbch(llr, cell_id, lmax, nu, list_size=8):
    return decode_pbch_batch(np.atleast_2d(llr), cell_id, lmax, nu,
                             list_size)[0]
