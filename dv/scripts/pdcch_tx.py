"""PDCCH transmit chain, AWGN channel and LLR quantizer for test stimulus.

py3gpp supplies the CRC-24C encoder, the input interleaver, the reliability
sequence, the Gold sequence and, for N = 512 with repetition, the reference
encoder and rate matcher. The steps py3gpp does not cover are written from
the text of TS 38.212: N selection (section 5.3.1.2), the pre-frozen set of
puncturing and shortening (section 5.4.1.1), the encoder x = u G_N for every
N (section 5.3.1.2), and sub-block interleaving with bit selection for
puncturing and shortening (sections 5.4.1.1 and 5.4.1.2).

Soft bits are quantized as round(amplitude * sqrt(2) * r) clamped to -32 to
31, where r is the received QPSK component of unit symbol energy. A noiseless
bit therefore lands at +amplitude (bit 0) or -amplitude (bit 1).
"""

import math

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPRBS import nrPRBS

CRC_W = 24
N_MAX_LOG = 9
E_PER_CCE = 108
AL_VALUES = (1, 2, 4, 8, 16)
A_MIN = 12
A_MAX = 140

MODE_REPEAT = 0
MODE_PUNCTURE = 1
MODE_SHORTEN = 2

LLR_MIN = -32
LLR_MAX = 31
DEFAULT_AMPLITUDE = 16

# TS 38.212 Table 5.4.1.1-1
SUBBLOCK = (0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
            12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31)


# Code parameters

def code_length(k, e, n_max_log=N_MAX_LOG):
    """N of TS 38.212 section 5.3.1.2 with the general formula."""
    log_e = math.ceil(math.log2(e))
    if e <= (9 / 8) * 2 ** (log_e - 1) and k / e < 9 / 16:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = math.ceil(math.log2(8 * k))
    return 2 ** max(min(n1, n2, n_max_log), 5)


def rate_mode(n, k, e):
    if e >= n:
        return MODE_REPEAT
    if 16 * k <= 7 * e:
        return MODE_PUNCTURE
    return MODE_SHORTEN


def code_params(a, al):
    """(N, K, E, mode) of a DCI of A bits on an AL candidate."""
    k = a + CRC_W
    e = E_PER_CCE * al
    n = code_length(k, e)
    return n, k, e, rate_mode(n, k, e)


# Frozen set

def subblock_index(n, size):
    """J(n) of TS 38.212 section 5.4.1.1."""
    step = size // 32
    return SUBBLOCK[(32 * n) // size] * step + n % step


def reliability_order(n):
    """Positions below n, least reliable first."""
    frozen, _ = generate_5g_ranking(0, n, sort=False)
    return [int(v) for v in frozen]


def prefrozen(n, e, mode):
    frozen = set()
    if mode == MODE_PUNCTURE:
        for i in range(n - e):
            frozen.add(subblock_index(i, n))
        if e >= 3 * n / 4:
            limit = math.ceil(3 * n / 4 - e / 2)
        else:
            limit = math.ceil(9 * n / 16 - e / 4)
        frozen.update(range(limit))
    elif mode == MODE_SHORTEN:
        for i in range(e, n):
            frozen.add(subblock_index(i, n))
    return frozen


def info_positions(n, k, e, mode):
    """The K information positions in ascending order."""
    excluded = prefrozen(n, e, mode)
    chosen = [p for p in reversed(reliability_order(n)) if p not in excluded][:k]
    if len(chosen) != k:
        raise ValueError(f"only {len(chosen)} positions for K = {k}")
    return sorted(chosen)


def input_interleaver(k):
    return [int(v) for v in polar_precode_interleave(k)]


# CRC and RNTI mask

def crc_attach(payload, rnti):
    """c_0 to c_(K-1): payload, then CRC-24C with the RNTI on its last 16 bits."""
    a = len(payload)
    block = np.concatenate([np.ones(CRC_W, int), np.asarray(payload, int)])
    c = [int(v) for v in nrCRCEncode(block, "24C")[CRC_W:, 0]]
    for i in range(16):
        c[a + 8 + i] ^= (rnti >> (15 - i)) & 1
    return c


# Polar encoding

def polar_transform(u):
    """x = u G_N with G_N the Kronecker power of [[1, 0], [1, 1]]."""
    x = np.array(u, dtype=np.int64) % 2
    n = len(x)
    half = 1
    while half < n:
        for start in range(0, n, 2 * half):
            x[start:start + half] ^= x[start + half:start + 2 * half]
        half *= 2
    return x


def polar_encode(c, n, e, mode):
    k = len(c)
    positions = info_positions(n, k, e, mode)
    pattern = input_interleaver(k)
    u = np.zeros(n, np.int64)
    for index, pos in enumerate(positions):
        u[pos] = c[pattern[index]]
    return polar_transform(u)


# Rate matching

def subblock_interleave(x):
    n = len(x)
    return np.array([x[subblock_index(i, n)] for i in range(n)], np.int64)


def bit_select(y, e, mode):
    n = len(y)
    if mode == MODE_REPEAT:
        return np.array([y[i % n] for i in range(e)], np.int64)
    if mode == MODE_PUNCTURE:
        return np.array(y[n - e:], np.int64)
    return np.array(y[:e], np.int64)


# Scrambling

def cinit_of(n_rnti, n_id):
    return (n_rnti * 2 ** 16 + n_id) % 2 ** 31


def gold(cinit, length):
    return np.asarray(nrPRBS(cinit, length), np.int64)


def scramble(bits, cinit):
    return (np.asarray(bits, np.int64) + gold(cinit, len(bits))) % 2


# Whole chain

def encode_dci(payload, rnti, al, cinit):
    """The E scrambled coded bits of a DCI on one candidate."""
    n, k, e, mode = code_params(len(payload), al)
    c = crc_attach(payload, rnti)
    x = polar_encode(c, n, e, mode)
    return scramble(bit_select(subblock_interleave(x), e, mode), cinit)


# Channel and quantizer

def noiseless_soft(bits, amplitude=DEFAULT_AMPLITUDE):
    return np.where(np.asarray(bits) == 0, amplitude, -amplitude).astype(np.int64)


def awgn_soft(bits, esn0_db, rng, amplitude=DEFAULT_AMPLITUDE):
    """QPSK with unit symbol energy, each bit on one component."""
    n0 = 10 ** (-esn0_db / 10)
    component = (1 - 2 * np.asarray(bits, float)) / math.sqrt(2)
    received = component + rng.normal(0, math.sqrt(n0 / 2), len(component))
    return quantize(received * math.sqrt(2) * amplitude)


def quantize(values):
    return np.clip(np.floor(np.asarray(values) + 0.5), LLR_MIN, LLR_MAX).astype(np.int64)


# Helpers for case files

def bits_to_hex(bits, digits=None):
    """Bit i of the number is bits[i]."""
    value = 0
    for i, b in enumerate(bits):
        value |= int(b) << i
    if digits is None:
        digits = max(1, (len(bits) + 3) // 4)
    return f"{value:0{digits}x}"


def info_hex(n, positions):
    value = 0
    for p in positions:
        value |= 1 << p
    return f"{value:0{n // 4}x}"
