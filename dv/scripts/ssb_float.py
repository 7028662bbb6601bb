"""Floating-point model of the SSB synchronizer's detection chain."""

from functools import lru_cache
import os
import re

import numpy as np
from py3gpp.nrPSS import nrPSS
from py3gpp.nrSSS import nrSSS

import ssb_tx

TABLES = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                      "..", "..", "rtl", "bss_tables.vh")

FFT_N = 256
SYM_LEN = 274
SSB_CENTER = 120
SEQ_FIRST = 56
SEQ_LEN = 127
HB = np.array([2, 0, -45, 0, 299, 512, 299, 0, -45, 0, 2], float)
HB_SCALE = 1 << 15
HB_DELAY = 5
TAPS = 128
CORR_SPAN = 254
LAG_TO_START = 259
LAG_SETTLE = 264
ENERGY_FLOOR = 256
JOB_SPAN = 1078
NID1_NUM = 336
FINE_SCALE = 128 / 548

DETECTED, NO_SSS, NO_DMRS, OVERRUN, TRUNCATED, FLUSHED = 1, 2, 3, 4, 5, 6
STATUS_NAMES = {1: "DETECTED", 2: "NO_SSS", 3: "NO_DMRS", 4: "OVERRUN",
                5: "TRUNCATED", 6: "FLUSHED"}

LMAX_CODES = {4: 0, 8: 1, 64: 2}
DEFAULT_CFG = {"enable": 0, "lmax": 8, "mask": 7, "window": 8, "advance": 9,
               "t_pss": 960, "t_sss": 6554, "t_dmrs": 25500}

CHUNK = 1 << 16


# Taps

def quantized_taps():
    """The committed correlator taps, one row of 128 complex taps per N_ID2."""
    text = open(TABLES).read()
    rows = re.findall(r"2'd(\d): bss_pss_taps = 768'h([0-9a-f]+);", text)
    taps = np.zeros((3, TAPS), complex)
    for nid2, digits in rows:
        packed = int(digits, 16)
        for k in range(TAPS):
            field = (packed >> (6 * k)) & 63
            re_part, im_part = field & 7, field >> 3
            re_part -= 8 if re_part & 4 else 0
            im_part -= 8 if im_part & 4 else 0
            taps[int(nid2), k] = re_part + 1j * im_part
    return taps


def filtered_pss(nid2):
    """Useful PSS part through the half-band filter, every other sample."""
    bins = np.zeros(FFT_N, complex)
    bins[(np.arange(SEQ_FIRST, SEQ_FIRST + SEQ_LEN) - SSB_CENTER) % FFT_N] = nrPSS(nid2)
    wave = np.fft.ifft(bins) * FFT_N
    response = np.fft.fft(np.roll(np.concatenate((HB, np.zeros(FFT_N - len(HB)))),
                                  -HB_DELAY)) / HB.sum()
    return np.fft.ifft(np.fft.fft(wave) * response)[::2]


# The model correlates with the filtered PSS itself, scaled to the energy of
# the quantized taps, so the normalized PSS threshold means the same in both.
@lru_cache(maxsize=None)
def float_taps():
    quantized = quantized_taps()
    taps = np.zeros((3, TAPS), complex)
    for nid2 in range(3):
        ideal = filtered_pss(nid2)
        energy = np.sum(np.abs(quantized[nid2]) ** 2)
        taps[nid2] = ideal * np.sqrt(energy / np.sum(np.abs(ideal) ** 2))
    return taps


@lru_cache(maxsize=None)
def lag_filters(quantized=False):
    """FIR responses f(j), lag n = sum over j of y(n - j) f(j): C1 and C2 per N_ID2."""
    taps = quantized_taps() if quantized else float_taps()
    filters = np.zeros((6, CORR_SPAN + 1), complex)
    for nid2 in range(3):
        for k in range(TAPS):
            filters[2 * nid2 + k // 64, CORR_SPAN - 2 * k] = np.conj(taps[nid2, k])
    energy = np.zeros(CORR_SPAN + 1)
    energy[::2] = 1.0
    return filters, energy


def fir(x, h):
    """Causal FIR of a long stream by overlap-save, zero history."""
    taps = len(h)
    size = CHUNK
    step = size - taps + 1
    spectrum = np.fft.fft(h, size)
    padded = np.concatenate((np.zeros(taps - 1, x.dtype), x))
    out = np.empty(len(x), complex)
    for start in range(0, len(x), step):
        block = padded[start:start + size]
        y = np.fft.ifft(np.fft.fft(block, size) * spectrum)
        count = min(step, len(x) - start)
        out[start:start + count] = y[taps - 1:taps - 1 + count]
    return out


# PSS path

def pss_lags(x):
    """Correlator outputs of samples that start a segment: C1, C2 (3 x n), E (n)."""
    y = fir(x, HB)[:len(x)] / HB_SCALE
    filters, energy = lag_filters()
    c = np.stack([fir(y, f) for f in filters])
    e = fir(np.abs(y) ** 2, energy).real
    return c[0::2], c[1::2], e


def pss_passes(x, cfg, lags=1 << 20):
    """Passing lags of one segment per N_ID2: lag, C1, C2, E, in chunks of lags."""
    history = LAG_SETTLE
    passes = [[] for _ in range(3)]
    for first in range(0, len(x), lags):
        start = max(0, first - history)
        c1, c2, e = pss_lags(x[start:first + lags])
        keep = slice(first - start, None)
        c1, c2, e = c1[:, keep], c2[:, keep], e[keep]
        n = first + np.arange(len(e))
        metric = np.abs(c1) ** 2 + np.abs(c2) ** 2
        ok = (n >= LAG_SETTLE) & (e >= ENERGY_FLOOR) & (16 * metric > cfg["t_pss"] * e)
        for nid2 in range(3):
            if not (cfg["enable"] and (cfg["mask"] >> nid2) & 1):
                continue
            hit = np.flatnonzero(ok[nid2])
            passes[nid2].append((n[hit], c1[nid2, hit], c2[nid2, hit], e[hit]))
    return [tuple(np.concatenate(parts) for parts in zip(*rows)) if rows else None
            for rows in passes]


def peak_search(passes, length, cfg, offset, tag):
    """Candidates of one segment, lag n of the segment at sample offset + n."""
    window = cfg["window"]
    candidates = []
    for nid2, found in enumerate(passes):
        if found is None:
            continue
        lags, c1, c2, e = found
        metric = np.abs(c1) ** 2 + np.abs(c2) ** 2
        reports = []
        best = None
        for i, n in enumerate(lags.tolist()):
            if best is not None and n > lags[best] + window:
                reports.append(best)
                best = None
            if best is None:
                best = i
            elif metric[i] > metric[best]:
                best = i
            elif n == lags[best] + window:
                reports.append(best)
                best = None
                # The lag at b + W reports and is used up, it opens nothing
                continue
        if best is not None and lags[best] + window < length:
            reports.append(best)
        for i in reports:
            b = int(lags[i])
            p = c2[i] * np.conj(c1[i])
            candidates.append({
                "n_id2": nid2, "timing": offset + b - LAG_TO_START,
                "coarse": float(np.angle(p) / np.pi), "pss_metric": float(metric[i]),
                "pss_energy": float(e[i]), "tag": tag, "report": offset + b + window})
    return candidates


# Job

@lru_cache(maxsize=None)
def sss_matrix(nid2):
    """d_SSS of N1 = 0 to 335 as rows, from the two m-sequences."""
    base = np.array([nrSSS(nid2), nrSSS(3 + nid2)], float)
    x0 = np.array(ssb_tx.m7(4))
    x1 = np.array(ssb_tx.m7(1))
    n = np.arange(SEQ_LEN)
    rows = np.empty((NID1_NUM, SEQ_LEN))
    for n1 in range(NID1_NUM):
        m0 = 15 * (n1 // 112) + 5 * nid2
        m1 = n1 % 112
        rows[n1] = (1 - 2 * x0[(n + m0) % SEQ_LEN]) * (1 - 2 * x1[(n + m1) % SEQ_LEN])
    assert np.array_equal(rows[:2], base)
    return rows


@lru_cache(maxsize=None)
def pss_sequence(nid2):
    return np.asarray(nrPSS(nid2), float)


@lru_cache(maxsize=4096)
def dmrs_conj(n_id):
    """a(m) - j b(m) for every i_bar, 8 x 144."""
    return np.array([np.conj(ssb_tx.fast_dmrs(n_id, i)) * np.sqrt(2) for i in range(8)])


@lru_cache(maxsize=4)
def dmrs_positions(v):
    full = np.arange(v, 240, 4)
    edge = np.concatenate((np.arange(v, 48, 4), np.arange(192 + v, 240, 4)))
    k = np.concatenate((full, edge, full))
    l = np.concatenate((np.full(60, 1), np.full(24, 2), np.full(60, 3)))
    return k, l


def job_grid(x, p, coarse, advance):
    """240 x 4 SSB grid of a candidate, exact NCO and float FFT."""
    w = p - advance
    samples = x[w:w + JOB_SPAN]
    samples = samples * np.exp(-2j * np.pi * coarse * np.arange(JOB_SPAN) / FFT_N)
    grid = np.zeros((240, 4), complex)
    k = np.arange(240)
    for l in range(4):
        first = l * SYM_LEN + (np.arange(FFT_N) + advance) % FFT_N
        bins = np.fft.fft(samples[first]) / FFT_N
        grid[:, l] = bins[(k - SSB_CENTER) % FFT_N]
    return grid


def smooth5(v):
    c = np.cumsum(np.concatenate((np.zeros(v.shape[:-1] + (3,), v.dtype), v,
                                  np.zeros(v.shape[:-1] + (2,), v.dtype)), axis=-1), axis=-1)
    return c[..., 5:] - c[..., :-5]


def sss_stage(grid, nid2):
    """SSS quantities of one grid: dictionary with best, ratio inputs and phase."""
    seq = slice(SEQ_FIRST, SEQ_FIRST + SEQ_LEN)
    h = grid[seq, 0] * pss_sequence(nid2)
    z = grid[seq, 2] * np.conj(smooth5(h)) / 128
    a = sss_matrix(nid2) @ z.real + 1j * (sss_matrix(nid2) @ z.imag)
    s = a.real ** 2 + a.imag ** 2
    best = int(np.argmax(s))
    norm = float(np.sum(np.abs(z) ** 2))
    g = grid[seq, 2] * sss_matrix(nid2)[best]
    return {"best": best, "s": float(s[best]), "norm": norm, "a": a[best],
            "power": float(np.sum(np.abs(grid[seq, 2]) ** 2)),
            "coherent": float(np.sum(np.abs(smooth5(g)) ** 2))}


def dmrs_stage(grid, n_id):
    k, l = dmrs_positions(n_id % 4)
    y = grid[k, l]
    u = y[None, :] * dmrs_conj(n_id)
    groups = u.reshape(8, 36, 4).sum(axis=2)
    power = np.sum(np.abs(groups) ** 2, axis=1)
    order = sorted(range(8), key=lambda i: (-power[i], i))
    return {"best": order[0], "p": float(power[order[0]]),
            "second": float(power[order[1]]),
            "d": float(8 * np.sum(np.abs(y) ** 2) + 1)}


def run_job(x, cand, snapshot):
    rec = dict(cand)
    grid = job_grid(x, cand["timing"], cand["coarse"], snapshot["advance"])
    sss = sss_stage(grid, cand["n_id2"])
    if not 65536 * sss["s"] > snapshot["t_sss"] * (127 * sss["norm"] + 1):
        rec.update(status=NO_SSS, sss_metric=sss["s"], sss_norm=sss["norm"],
                   sss_power=sss["power"])
        return rec
    n_id1 = sss["best"]
    n_id = 3 * n_id1 + cand["n_id2"]
    fine = float(np.angle(sss["a"]) / np.pi * FINE_SCALE)
    dmrs = dmrs_stage(grid, n_id)
    rec.update(status=NO_DMRS, n_id1=n_id1, n_id=n_id, fine=fine,
               sss_metric=sss["s"], sss_norm=sss["norm"], sss_power=sss["power"],
               sss_coherent=sss["coherent"], dmrs_best=dmrs["p"],
               dmrs_second=dmrs["second"], dmrs_norm=dmrs["d"])
    if 65536 * dmrs["p"] > snapshot["t_dmrs"] * dmrs["d"] and 8 * dmrs["second"] < 7 * dmrs["p"]:
        i_bar = dmrs["best"]
        rec.update(status=DETECTED, i_bar=i_bar)
        if snapshot["lmax"] == 4:
            rec.update(i_ssb=i_bar % 4, n_hf=i_bar // 4)
        else:
            rec.update(i_ssb=i_bar)
    return rec


# Whole stream

def segments(tags):
    starts = np.concatenate(([0], np.flatnonzero(np.diff(tags)) + 1))
    ends = np.concatenate((starts[1:], [len(tags)]))
    return list(zip(starts.tolist(), ends.tolist()))


def run(iq, tags, cfg=None):
    """Records of a whole stream under one configuration.

    The ring is unlimited here, so no job ends OVERRUN, and a candidate whose
    samples run past the end of the stream gets no record.
    """
    cfg = dict(DEFAULT_CFG, **(cfg or {}))
    x = np.asarray(iq, float) @ np.array([1, 1j])
    tags = np.asarray(tags)
    spans = segments(tags)
    candidates = []
    for first, last in spans:
        passes = pss_passes(x[first:last], cfg)
        candidates += peak_search(passes, last - first, cfg, first, int(tags[first]))
    candidates.sort(key=lambda c: (c["report"], c["n_id2"]))
    changes = [first for first, _ in spans[1:]]
    records = []
    for number, cand in enumerate(candidates):
        cand["number"] = number % 65536
        w = cand["timing"] - cfg["advance"]
        if any(cand["report"] < c <= w + JOB_SPAN - 1 for c in changes):
            records.append(dict(cand, status=TRUNCATED))
            continue
        if w < 0 or w + JOB_SPAN > len(x):
            continue
        records.append(run_job(x, cand, cfg))
    return records


# Noise statistics of the job tests

def noise_grids(count, rng):
    shape = (count, 240, 4)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def sss_noise_ratios(count, rng, nid2=0):
    """S(best) / (127 N) of grids of white noise."""
    grids = noise_grids(count, rng)
    seq = slice(SEQ_FIRST, SEQ_FIRST + SEQ_LEN)
    h = grids[:, seq, 0] * pss_sequence(nid2)
    z = grids[:, seq, 2] * np.conj(smooth5(h))
    a = z.real @ sss_matrix(nid2).T + 1j * (z.imag @ sss_matrix(nid2).T)
    s = np.max(a.real ** 2 + a.imag ** 2, axis=1)
    return s / (127 * np.sum(np.abs(z) ** 2, axis=1))


def dmrs_noise_ratios(count, rng, n_id=0):
    """P(best) / D of grids of white noise."""
    grids = noise_grids(count, rng)
    k, l = dmrs_positions(n_id % 4)
    y = grids[:, k, l]
    u = y[:, None, :] * dmrs_conj(n_id)[None]
    power = np.sum(np.abs(u.reshape(count, 8, 36, 4).sum(axis=3)) ** 2, axis=2)
    return np.max(power, axis=1) / (8 * np.sum(np.abs(y) ** 2, axis=1))
