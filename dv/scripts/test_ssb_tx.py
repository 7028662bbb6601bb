#!/usr/bin/env python3
# Self test of the SSB transmit chain

import os
import sys
import tempfile
import traceback

import numpy as np
from py3gpp.nrPBCHDMRS import nrPBCHDMRS
from py3gpp.nrPSS import nrPSS
from py3gpp.nrSSS import nrSSS

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ssb_tx  # noqa: E402

checks = []


def check(function):
    checks.append(function)
    return function


def demodulate(x, timing, freq=0.0):
    """Grid of the SSB whose PSS starts at timing, numpy FFT, offset removed."""
    n = np.arange(len(x)) - (timing - ssb_tx.CP_LEN)
    x = x * np.exp(-2j * np.pi * freq * n / ssb_tx.FFT_N)
    grid = np.zeros((ssb_tx.SSB_SC, ssb_tx.NUM_SYM), complex)
    for l in range(ssb_tx.NUM_SYM):
        start = timing + l * ssb_tx.SYM_LEN
        bins = np.fft.fft(x[start:start + ssb_tx.FFT_N]) / np.sqrt(ssb_tx.FFT_N)
        k = np.arange(ssb_tx.SSB_SC)
        grid[:, l] = bins[(k - ssb_tx.SSB_CENTER) % ssb_tx.FFT_N]
    return grid


@check
def mapping_matches_py3gpp():
    for n_id in (0, 1, 2, 3, 500, 1007):
        k, l = ssb_tx.dmrs_subcarriers(n_id)
        dmrs, pbch = ssb_tx.py3gpp_dmrs_indices(n_id)
        assert np.array_equal(k + ssb_tx.SSB_SC * l, dmrs), n_id
        k, l = ssb_tx.pbch_subcarriers(n_id)
        assert len(k) == 432
        assert np.array_equal(k + ssb_tx.SSB_SC * l, pbch), n_id


@check
def fast_dmrs_matches_py3gpp():
    rng = np.random.default_rng(4)
    for n_id in [0, 1, 2, 3, 1007] + rng.integers(1008, size=8).tolist():
        for i_bar in range(8):
            assert np.allclose(ssb_tx.fast_dmrs(n_id, i_bar), nrPBCHDMRS(n_id, i_bar))


@check
def noiseless_ssb_gives_sequences():
    for n_id, i_bar, lmax in ((0, 0, 8), (1007, 7, 8), (301, 6, 4), (86, 5, 64)):
        ssb_index = 61 if lmax == 64 else None
        cell = ssb_tx.Cell(n_id=n_id, i_bar=i_bar, timing=300, lmax=lmax,
                           ssb_index=ssb_index)
        x = ssb_tx.mix(2000, [cell])
        grid = demodulate(x, 300)
        seq = slice(ssb_tx.SEQ_FIRST, ssb_tx.SEQ_FIRST + ssb_tx.SEQ_LEN)
        assert np.allclose(grid[seq, 0], nrPSS(n_id))
        assert np.allclose(grid[seq, 2], nrSSS(n_id))
        k, l = ssb_tx.dmrs_subcarriers(n_id)
        assert np.allclose(grid[k, l], nrPBCHDMRS(n_id, i_bar))
        k, l = ssb_tx.pbch_subcarriers(n_id)
        expected = ssb_tx.pbch_symbols(n_id, lmax, cell.ssb_index, 0)
        assert np.allclose(grid[k, l], expected)
        assert np.allclose(np.abs(grid[k, l]), 1.0)
        empty = np.ones((ssb_tx.SSB_SC, ssb_tx.NUM_SYM), bool)
        empty[seq, 0] = empty[seq, 2] = False
        empty[:, 1] = empty[:, 3] = False
        empty[:48, 2] = empty[192:, 2] = False
        assert np.allclose(grid[empty], 0.0)


@check
def prefix_repeats_symbol_end():
    cell = ssb_tx.Cell(n_id=17, i_bar=2, timing=100)
    x = ssb_tx.mix(1400, [cell])
    for l in range(4):
        u = 100 + l * ssb_tx.SYM_LEN
        assert np.allclose(x[u - 18:u], x[u + 238:u + 256])
    assert np.allclose(x[:82], 0) and np.allclose(x[100 + 1078:], 0)


@check
def timing_and_offset_land_where_asked():
    rng = np.random.default_rng(5)
    for timing in (401, 402, 777, 1000):
        freq = float(rng.uniform(-0.45, 0.45))
        cell = ssb_tx.Cell(n_id=int(rng.integers(1008)), i_bar=int(rng.integers(8)),
                           timing=timing, freq=freq, phase=float(rng.uniform(0, 6)))
        x = ssb_tx.mix(2600, [cell])
        ref = ssb_tx.ssb_waveform(ssb_tx.ssb_grid(cell.n_id, cell.i_bar))
        pss = ref[18:18 + 256]
        lags = [abs(np.vdot(pss, x[t:t + 256] * np.exp(
            -2j * np.pi * freq * (np.arange(256) + t - timing) / 256)))
            for t in range(timing - 20, timing + 21)]
        assert int(np.argmax(lags)) - 20 == 0, timing
        # The phase step of the repeated prefix gives the offset
        steps = [np.vdot(x[u - 18:u], x[u + 238:u + 256])
                 for u in timing + ssb_tx.SYM_LEN * np.arange(4)]
        measured = np.angle(np.sum(steps)) / (2 * np.pi)
        assert abs(measured - freq) < 1e-9, (measured, freq)
        grid = demodulate(x, timing, freq)
        seq = slice(56, 183)
        ratio = grid[seq, 0] / nrPSS(cell.n_id)
        assert np.allclose(ratio, ratio[0])


@check
def power_and_snr():
    cell = ssb_tx.Cell(n_id=5, i_bar=1, timing=300, power_db=3.0)
    grid = demodulate(ssb_tx.mix(2000, [cell]), 300)
    k, l = ssb_tx.dmrs_subcarriers(5)
    assert np.isclose(np.mean(np.abs(grid[k, l]) ** 2), 10 ** 0.3)
    noise = ssb_tx.mix(1 << 16, [], noise_db=-2.0, seed=3)
    bins = np.fft.fft(noise.reshape(-1, 256), axis=1) / 16
    assert abs(10 * np.log10(np.mean(np.abs(bins) ** 2)) + 2.0) < 0.05


@check
def two_tap_channel():
    taps = ((0.8, 0), (0.3j, 5))
    cell = ssb_tx.Cell(n_id=9, i_bar=4, timing=300, taps=taps)
    x = ssb_tx.mix(2000, [cell])
    grid = demodulate(x, 300)
    k = np.arange(240)
    h = 0.8 + 0.3j * np.exp(-2j * np.pi * 5 * (k - 120) / 256)
    seq = slice(56, 183)
    assert np.allclose(grid[seq, 0], h[seq] * nrPSS(9))


@check
def quantize_and_case_file():
    x = np.array([0, 1000 + 2000j, -40000 + 0.5j, 0.49 - 0.5j])
    iq, gain = ssb_tx.quantize(x, gain=1.0)
    assert gain == 1.0
    assert iq.tolist() == [[0, 0], [1000, 2000], [-32768, 1], [0, 0]]
    iq, gain = ssb_tx.quantize(np.array([0, 3 + 4j, 0, -3 - 4j]), rms=100.0)
    assert iq.tolist() == [[0, 0], [60, 80], [0, 0], [-60, -80]]
    tags = ssb_tx.segment_tags(4, [(2, 5)])
    assert tags.tolist() == [0, 0, 5, 5]
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "c.txt")
        truth = [(401, 1007, 7, -0.45, 10.0)]
        ssb_tx.write_case(path, iq, tags, truth, cfg={"advance": 0}, rate=8, bp=10,
                          comments=["test"])
        cfg, rate, bp, rows, iq2, tags2 = ssb_tx.read_case(path)
        assert cfg == {"advance": 0} and rate == 8 and bp == 10
        assert rows == truth
        assert np.array_equal(iq, iq2) and np.array_equal(tags, tags2)


@check
def burst_positions():
    b8 = ssb_tx.burst_timings("B", 8)
    assert len(b8) == 8
    # Symbol 4 follows four symbols and one long prefix
    assert b8[0] == 4 * 274 + 2 + 18
    # Symbol 16 is in the second half subframe of 14 symbols
    assert b8[2] == 16 * 274 + 4 + 18
    d64 = ssb_tx.burst_timings("D", 64)
    assert len(d64) == 64 and len(set(d64)) == 64
    assert ssb_tx.half_frame_samples(1) == 38400
    assert ssb_tx.half_frame_samples(3) == 153600
    assert np.min(np.diff(d64)) == 4 * 274
    assert max(d64) + 1078 < ssb_tx.half_frame_samples(3)


def main():
    failed = 0
    for function in checks:
        try:
            function()
            print(f"PASS {function.__name__}")
        except Exception:
            traceback.print_exc()
            print(f"FAIL {function.__name__}")
            failed += 1
    print(f"{len(checks) - failed} of {len(checks)} checks passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
