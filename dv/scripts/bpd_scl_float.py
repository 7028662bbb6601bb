# Floating-point CA-SCL reference decoder for the PDCCH polar code

from functools import lru_cache

import numpy as np

import pdcch_tx as tx

CRC24C_POLY = sum(1 << e for e in (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0))

# Stands in for the infinite LLR of a shortened (known zero) bit
SHORTENED_LLR = 1e9

BATCH = 1000


# Code tables

class Code:
    def __init__(self, a, al):
        self.a = a
        self.al = al
        self.n, self.k, self.e, self.mode = tx.code_params(a, al)
        self.log_n = self.n.bit_length() - 1
        positions = tx.info_positions(self.n, self.k, self.e, self.mode)
        self.info = np.zeros(self.n, dtype=bool)
        self.info[positions] = True
        self.pattern = np.array(tx.input_interleaver(self.k))
        self.deinterleave = np.array([tx.subblock_index(i, self.n) for i in range(self.n)])
        self.nodes = decision_nodes(self.info, self.log_n)
        self.columns = np.array([x_power_mod(j) for j in range(self.k)], dtype=np.int64)
        self.start_syndrome = 0
        for j in range(self.k, self.k + tx.CRC_W):
            self.start_syndrome ^= x_power_mod(j)


@lru_cache(maxsize=None)
def code(a, al):
    return Code(a, al)


def x_power_mod(j):
    """Remainder of x^j modulo the CRC-24C polynomial, bit i for x^i."""
    value = 1
    for _ in range(j):
        value <<= 1
        if value >> 24:
            value ^= CRC24C_POLY
    return value


def decision_nodes(info, log_n):
    """(first leaf, depth) of every leaf and maximal all-frozen subtree."""
    n = len(info)
    before = np.concatenate([[0], np.cumsum(info)])
    nodes = []
    leaf = 0
    while leaf < n:
        depth = 0
        for t in range(1, log_n):
            if leaf % (1 << t) or before[leaf + (1 << t)] != before[leaf]:
                break
            depth = t
        nodes.append((leaf, depth))
        leaf += 1 << depth
    return nodes


# Receive chain

def channel_llrs(soft, c, codebook):
    """Descramble, rate recovery and sub-block deinterleaving, (blocks, E) in."""
    soft = np.asarray(soft, dtype=np.float64)
    s = soft * (1.0 - 2.0 * np.asarray(c, dtype=np.float64))
    blocks = s.shape[0]
    n, e = codebook.n, codebook.e
    if codebook.mode == tx.MODE_REPEAT:
        y = np.zeros((blocks, n))
        for first in range(0, e, n):
            chunk = s[:, first:first + n]
            y[:, :chunk.shape[1]] += chunk
    elif codebook.mode == tx.MODE_PUNCTURE:
        y = np.zeros((blocks, n))
        y[:, n - e:] = s
    else:
        y = np.full((blocks, n), SHORTENED_LLR)
        y[:, :e] = s
    ch = np.empty_like(y)
    ch[:, codebook.deinterleave] = y
    return ch


# List decoder

def f_minsum(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def sc_list_decode(ch, codebook, list_size, rntis):
    """Min-sum CA-SCL over a batch of channel LLRs in code order.

    rntis is (blocks, R), -1 for an unused entry. Returns, per block, the
    detected flag, the RNTI index and the payload of the first path in metric
    order whose syndrome matches an RNTI.
    """
    n, k, log_n = codebook.n, codebook.k, codebook.log_n
    blocks = ch.shape[0]
    rows = np.arange(blocks)[:, None]

    # Level l of a path's LLRs and left partial sums, 2^l entries
    alpha = [np.zeros((blocks, list_size, 1 << level)) for level in range(log_n)]
    beta = [np.zeros((blocks, list_size, 1 << level), dtype=np.uint8) for level in range(log_n)]
    cbits = np.zeros((blocks, list_size, k), dtype=np.uint8)
    syndrome = np.full((blocks, list_size), codebook.start_syndrome, dtype=np.int64)
    metric = np.full((blocks, list_size), np.inf)
    metric[:, 0] = 0.0
    info_index = 0
    channel = ch[:, None, :]

    for leaf, depth in codebook.nodes:
        top = log_n - 1 if leaf == 0 else (leaf & -leaf).bit_length() - 1
        for level in range(top, depth - 1, -1):
            half = 1 << level
            parent = channel if level + 1 == log_n else alpha[level + 1]
            first, second = parent[..., :half], parent[..., half:]
            if (leaf >> level) & 1:
                alpha[level] = np.where(beta[level] == 1, second - first, second + first)
            else:
                alpha[level] = np.broadcast_to(f_minsum(first, second),
                                               (blocks, list_size, half)).copy()

        if depth > 0:
            metric = metric + np.maximum(-alpha[depth], 0.0).sum(axis=2)
            sums = np.zeros((blocks, list_size, 1 << depth), dtype=np.uint8)
        elif not codebook.info[leaf]:
            metric = metric + np.maximum(-alpha[0][..., 0], 0.0)
            sums = np.zeros((blocks, list_size, 1), dtype=np.uint8)
        else:
            llr = alpha[0][..., 0]
            hard = (llr < 0).astype(np.uint8)
            # Candidate 2p keeps the hard decision, 2p + 1 flips it
            candidates = np.stack([metric, metric + np.abs(llr)], axis=2).reshape(blocks, -1)
            order = np.argsort(candidates, axis=1, kind="stable")[:, :list_size]
            parent = order >> 1
            bit = hard[rows, parent] ^ (order & 1).astype(np.uint8)
            metric = np.take_along_axis(candidates, order, axis=1)
            alpha = [values[rows, parent] for values in alpha]
            beta = [values[rows, parent] for values in beta]
            cbits = cbits[rows, parent]
            syndrome = syndrome[rows, parent]
            target = codebook.pattern[info_index]
            cbits[:, :, target] = bit
            syndrome ^= np.where(bit == 1, codebook.columns[k - 1 - target], 0)
            info_index += 1
            sums = bit[:, :, None]

        level = depth
        while level < log_n:
            if not (leaf >> level) & 1:
                beta[level] = sums
                break
            sums = np.concatenate([beta[level] ^ sums, sums], axis=2)
            level += 1

    # CRC and RNTI test in metric order, ties to the lower path
    rank = np.argsort(metric, axis=1, kind="stable")
    ranked_syndrome = np.take_along_axis(syndrome, rank, axis=1)
    ranked_metric = np.take_along_axis(metric, rank, axis=1)
    low = ranked_syndrome & 0xFFFF
    high_clear = (ranked_syndrome >> 16) == 0
    matches = (low[:, :, None] == rntis[:, None, :]) & high_clear[:, :, None] & \
        np.isfinite(ranked_metric)[:, :, None]
    passing = matches.any(axis=2)
    detected = passing.any(axis=1)
    first = np.argmax(passing, axis=1)
    rnti_index = np.argmax(matches[np.arange(blocks), first], axis=1)
    path = rank[np.arange(blocks), first]
    payload = cbits[np.arange(blocks), path, :codebook.a]
    return detected, np.where(detected, rnti_index, -1), payload


def decode(soft, c, a, al, list_size, rntis, batch=BATCH):
    """Scrambled soft values in, (detected, RNTI index, payload) per block out.

    soft and c are (blocks, E), rntis is (blocks, R) with -1 for no RNTI.
    """
    codebook = code(a, al)
    soft = np.atleast_2d(soft)
    c = np.atleast_2d(c)
    rntis = np.atleast_2d(np.asarray(rntis, dtype=np.int64))
    detected, index, payload = [], [], []
    for first in range(0, soft.shape[0], batch):
        part = slice(first, first + batch)
        result = sc_list_decode(channel_llrs(soft[part], c[part], codebook), codebook,
                                list_size, rntis[part])
        detected.append(result[0])
        index.append(result[1])
        payload.append(result[2])
    return np.concatenate(detected), np.concatenate(index), np.concatenate(payload)
