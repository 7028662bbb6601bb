"""SSB transmit chain, channel and case files for the SSB synchronizer's tests.

Cell powers are per resource element and the transforms are unitary, so a
cell of power P gives P in every SSB subcarrier of a 256-point FFT, and noise
of variance N per complex sample gives N in every FFT bin. The SNR per SSB
subcarrier (snr_db in the truth lines) is P / N, the cell's power_db less
noise_db.
"""

from dataclasses import dataclass
from functools import lru_cache
import os
import sys

import numpy as np
from py3gpp.nrPBCH import nrPBCH
from py3gpp.nrPBCHDMRS import nrPBCHDMRS
from py3gpp.nrPBCHDMRSIndices import nrPBCHDMRSIndices
from py3gpp.nrPBCHIndices import nrPBCHIndices
from py3gpp.nrPSS import nrPSS
from py3gpp.nrSSS import nrSSS

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pbch_tx  # noqa: E402

FFT_N = 256
CP_LEN = 18
SYM_LEN = FFT_N + CP_LEN
NUM_SYM = 4
SSB_SC = 240
SSB_CENTER = 120
SEQ_FIRST = 56
SEQ_LEN = 127
SSB_LEN = NUM_SYM * SYM_LEN
IQ_MAX = 32767
IQ_MIN = -32768

# Extra prefix of the first symbol of every half subframe
LONG_CP_EXTRA = 2

# Written as the SNR of a cell in a stream without noise
NOISELESS_SNR_DB = 99.0

GOLD_NC = 1600


# Grid

def dmrs_subcarriers(n_id):
    """Subcarrier and symbol of DMRS RE m = 0 to 143, in sequence order."""
    v = n_id % 4
    full = np.arange(v, SSB_SC, 4)
    edge = np.concatenate((np.arange(v, 48, 4), np.arange(192 + v, SSB_SC, 4)))
    k = np.concatenate((full, edge, full))
    l = np.concatenate((np.full(60, 1), np.full(24, 2), np.full(60, 3)))
    return k, l


def pbch_subcarriers(n_id):
    """Subcarrier and symbol of the 432 PBCH REs, frequency first."""
    used = np.zeros((SSB_SC, NUM_SYM), bool)
    used[:, 1] = True
    used[:, 3] = True
    used[:48, 2] = True
    used[192:, 2] = True
    k, l = dmrs_subcarriers(n_id)
    used[k, l] = False
    l_index, k_index = np.nonzero(used.T)
    return k_index, l_index


def m7(tap):
    """SSS m-sequence of TS 38.211 section 7.4.2.3, x(i + 7) = x(i + tap) + x(i)."""
    x = [1, 0, 0, 0, 0, 0, 0]
    while len(x) < SEQ_LEN:
        x.append((x[-7 + tap] + x[-7]) % 2)
    return x


def m_sequence(init, feedback, length):
    x = np.zeros(length, np.uint8)
    x[:31] = init
    for n in range(length - 31):
        x[n + 31] = np.bitwise_xor.reduce(x[n + np.array(feedback)])
    return x


@lru_cache(maxsize=None)
def gold_parts(length=GOLD_NC + 288):
    """x1 and one x2 per bit of c_init, so x2 of any c_init is their XOR."""
    first = np.zeros(31, np.uint8)
    first[0] = 1
    x1 = m_sequence(first, (0, 3), length)
    basis = np.zeros((31, length), np.uint8)
    for bit in range(31):
        init = np.zeros(31, np.uint8)
        init[bit] = 1
        basis[bit] = m_sequence(init, (0, 1, 2, 3), length)
    return x1, basis


def gold(c_init, length):
    x1, basis = gold_parts()
    bits = (c_init >> np.arange(31)) & 1
    x2 = (bits @ basis) & 1
    return (x1 ^ x2)[GOLD_NC:GOLD_NC + length]


def fast_dmrs(n_id, i_bar):
    """nrPBCHDMRS from the Gold sequence built by XOR of stored bases."""
    c_init = 2048 * (i_bar + 1) * (n_id // 4 + 1) + 64 * (i_bar + 1) + n_id % 4
    c = gold(c_init, 288).astype(float)
    return ((1 - 2 * c[0::2]) + 1j * (1 - 2 * c[1::2])) / np.sqrt(2)


def i_bar_of(lmax, ssb_index, n_hf=0):
    if lmax == 4:
        return (ssb_index % 4) + 4 * n_hf
    return ssb_index % 8


@lru_cache(maxsize=256)
def pbch_symbols(n_id, lmax, ssb_index, payload_seed):
    rng = np.random.default_rng(payload_seed)
    payload = pbch_tx.make_payload(
        sfn=int(rng.integers(1024)), hrf=int(rng.integers(2)), lmax=lmax,
        ssb_index=ssb_index, k_ssb=int(rng.integers(16 if lmax == 64 else 32)),
        pdcch_config_sib1=int(rng.integers(256)))
    bits = pbch_tx.encode_bch(payload, n_id, lmax)
    nu = ssb_index % pbch_tx.nu_count(lmax)
    return np.asarray(nrPBCH(n_id, nu, bits.astype(int)), complex)


def random_qpsk(count, seed):
    """Stand-in for the coded PBCH where only its power matters."""
    bits = np.random.default_rng(seed).integers(0, 2, 2 * count)
    return ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)


def ssb_grid(n_id, i_bar, pbch=None, fast=False):
    """240 x 4 SSB grid, unit power per used RE."""
    grid = np.zeros((SSB_SC, NUM_SYM), complex)
    seq = np.arange(SEQ_FIRST, SEQ_FIRST + SEQ_LEN)
    grid[seq, 0] = nrPSS(n_id)
    grid[seq, 2] = nrSSS(n_id)
    k, l = dmrs_subcarriers(n_id)
    grid[k, l] = fast_dmrs(n_id, i_bar) if fast else nrPBCHDMRS(n_id, i_bar)
    if pbch is not None:
        k, l = pbch_subcarriers(n_id)
        grid[k, l] = pbch
    return grid


def py3gpp_dmrs_indices(n_id):
    return np.asarray(nrPBCHDMRSIndices(n_id)), np.asarray(nrPBCHIndices(n_id))


# Waveform

def grid_to_bins(grid):
    """256-point bins of every symbol, bin (k - 120) mod 256."""
    bins = np.zeros((FFT_N, grid.shape[1]), complex)
    bins[(np.arange(SSB_SC) - SSB_CENTER) % FFT_N, :] = grid
    return bins


def ssb_waveform(grid):
    """1,096 samples, the PSS useful part starts at sample 18."""
    useful = np.fft.ifft(grid_to_bins(grid), axis=0) * np.sqrt(FFT_N)
    symbols = np.concatenate((useful[-CP_LEN:], useful), axis=0)
    return symbols.T.reshape(-1)


@dataclass
class Cell:
    n_id: int
    i_bar: int
    timing: int
    power_db: float = 0.0
    freq: float = 0.0
    lmax: int = 8
    ssb_index: int = None
    phase: float = 0.0
    taps: tuple = ((1.0, 0),)
    pbch: str = "coded"
    payload_seed: int = 0

    def __post_init__(self):
        if self.ssb_index is None:
            self.ssb_index = self.i_bar % 4 if self.lmax == 4 else self.i_bar
        if i_bar_of(self.lmax, self.ssb_index, self.n_hf) != self.i_bar:
            raise ValueError(f"i_bar {self.i_bar} does not fit SSB index "
                             f"{self.ssb_index} with Lmax {self.lmax}")

    @property
    def n_hf(self):
        return self.i_bar // 4 if self.lmax == 4 else 0

    @property
    def span(self):
        """First and one past the last sample the cell can reach."""
        delay = max(d for _, d in self.taps)
        return self.timing - CP_LEN, self.timing - CP_LEN + SSB_LEN + delay

    def waveform(self):
        if self.pbch == "coded":
            pbch = pbch_symbols(self.n_id, self.lmax, self.ssb_index, self.payload_seed)
        elif self.pbch == "random":
            pbch = random_qpsk(432, self.payload_seed)
        else:
            pbch = None
        # Bulk runs take the fast DMRS, which the self test holds to nrPBCHDMRS
        base = ssb_waveform(ssb_grid(self.n_id, self.i_bar, pbch,
                                     fast=self.pbch == "random"))
        delay = max(d for _, d in self.taps)
        out = np.zeros(SSB_LEN + delay, complex)
        for gain, d in self.taps:
            out[d:d + SSB_LEN] += gain * base
        n = np.arange(len(out)) - CP_LEN
        rotation = np.exp(1j * (2 * np.pi * self.freq * n / FFT_N + self.phase))
        return out * rotation * 10.0 ** (self.power_db / 20)


def mix(length, cells, noise_db=None, seed=0):
    """Complex stream of the given cells plus complex AWGN of noise_db per sample."""
    x = np.zeros(length, complex)
    for cell in cells:
        first, last = cell.span
        if first < 0 or last > length:
            raise ValueError(f"cell at timing {cell.timing} does not fit the stream")
        x[first:last] += cell.waveform()
    if noise_db is not None:
        rng = np.random.default_rng(seed)
        sigma = np.sqrt(10.0 ** (noise_db / 10) / 2)
        x += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return x


def quantize(x, rms=1024.0, gain=None):
    """Scale to a complex rms over the nonzero samples, round and saturate.

    Returns the (length, 2) integer I/Q array and the gain applied.
    """
    if gain is None:
        active = x[np.abs(x) > 0]
        power = np.mean(np.abs(active) ** 2) if len(active) else 1.0
        gain = rms / np.sqrt(power)
    scaled = x * gain
    iq = np.stack((scaled.real, scaled.imag), axis=1)
    iq = np.clip(np.floor(iq + 0.5), IQ_MIN, IQ_MAX).astype(np.int64)
    return iq, gain


def segment_tags(length, changes=(), first_tag=0):
    """tuser per sample: changes is a list of (sample, new tag)."""
    tags = np.full(length, first_tag, np.int64)
    for sample, tag in sorted(changes):
        tags[sample:] = tag
    return tags


def truth_of(cells, noise_db=None):
    """(timing, n_id, i_bar, freq, snr_db) of every cell."""
    rows = []
    for cell in cells:
        snr = NOISELESS_SNR_DB if noise_db is None else cell.power_db - noise_db
        rows.append((cell.timing, cell.n_id, cell.i_bar, cell.freq, snr))
    return rows


# Burst positions of TS 38.213 section 4.1

BURST_CASES = {
    "A": (0, (2, 8), 14),
    "B": (1, (4, 8, 16, 20), 28),
    "C": (1, (2, 8), 14),
    "D": (3, (4, 8, 16, 20), 28),
}


def burst_first_symbols(case, lmax):
    mu, firsts, period = BURST_CASES[case]
    if case in ("A", "C"):
        blocks = {4: (0, 1), 8: (0, 1, 2, 3)}[lmax]
    elif case == "B":
        blocks = {4: (0,), 8: (0, 1)}[lmax]
    else:
        if lmax != 64:
            raise ValueError("case D needs Lmax 64")
        blocks = (0, 1, 2, 3, 5, 6, 7, 8, 10, 11, 12, 13, 15, 16, 17, 18)
    return [first + period * n for n in blocks for first in firsts]


def symbol_useful_start(mu, symbol):
    """Sample of the useful part of a symbol of the half frame, 256-point grid."""
    per_half_subframe = 7 << mu
    start = symbol * SYM_LEN + LONG_CP_EXTRA * (symbol // per_half_subframe + 1)
    return start + CP_LEN


def half_frame_samples(mu):
    return 70 * (1 << mu) * SYM_LEN + LONG_CP_EXTRA * 10 * (1 << mu)


def burst_timings(case, lmax, start=0):
    """PSS useful-part start of every SSB of a half frame starting at start."""
    mu = BURST_CASES[case][0]
    return [start + symbol_useful_start(mu, s) for s in burst_first_symbols(case, lmax)]


# Case files

def write_case(path, iq, tags, truth, cfg=None, rate=2, bp=None, comments=()):
    with open(path, "w") as f:
        for line in comments:
            f.write(f"# {line}\n")
        if cfg:
            f.write("cfg " + " ".join(f"{k}={v}" for k, v in cfg.items()) + "\n")
        else:
            f.write("cfg\n")
        f.write(f"rate {rate}\n")
        if bp:
            f.write(f"bp {bp}\n")
        for timing, n_id, i_bar, freq, snr in truth:
            f.write(f"truth {timing} {n_id} {i_bar} {freq:.6f} {snr:.2f}\n")
        for first in range(0, len(iq), 1 << 17):
            rows = zip(iq[first:first + (1 << 17)].tolist(),
                       tags[first:first + (1 << 17)].tolist())
            f.write("".join(f"{i} {q} {t}\n" for (i, q), t in rows))


def read_case(path):
    """Configuration, rate, bp, truth rows, I/Q array and tags of a case file."""
    cfg, rate, bp, truth, samples = {}, None, 0, [], []
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "cfg":
                cfg = dict(w.split("=") for w in words[1:])
                cfg = {k: int(v) for k, v in cfg.items()}
            elif words[0] == "rate":
                rate = int(words[1])
            elif words[0] == "bp":
                bp = int(words[1])
            elif words[0] == "truth":
                truth.append((int(words[1]), int(words[2]), int(words[3]),
                              float(words[4]), float(words[5])))
            else:
                samples.append([int(w) for w in words])
    data = np.array(samples, np.int64).reshape(-1, 3)
    return cfg, rate, bp, truth, data[:, :2], data[:, 2]
