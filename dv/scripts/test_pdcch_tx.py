#!/usr/bin/env python3
"""Self test of the PDCCH transmit chain."""

import sys

import numpy as np
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

import pdcch_tx as tx

CRC_POLY = 0x1B2B117 | (1 << 24)  # TS 38.212 section 5.1, g_CRC24C
failures = []


def check(condition, what):
    if not condition:
        failures.append(what)
        print(f"FAIL: {what}")


def crc_remainder(c):
    """Remainder of the 24 leading ones and c over g, bit i the coefficient of x^i."""
    register = 0
    for bit in [1] * 24 + list(c):
        register = ((register << 1) | int(bit))
        if register & (1 << 24):
            register ^= CRC_POLY
    return register & 0xFFFFFF


def sc_decode(llr, info):
    """Float SC decoder, returns u."""
    n = len(llr)
    if n == 1:
        if not info[0]:
            return np.zeros(1, np.int64), np.zeros(1, np.int64)
        bit = np.array([1 if llr[0] < 0 else 0], np.int64)
        return bit, bit.copy()
    half = n // 2
    a, b = llr[:half], llr[half:]
    left_llr = np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
    u_left, x_left = sc_decode(left_llr, info[:half])
    right_llr = b + (1 - 2 * x_left) * a
    u_right, x_right = sc_decode(right_llr, info[half:])
    return np.concatenate([u_left, u_right]), np.concatenate([x_left ^ x_right, x_right])


def receive(coded, n, k, e, mode, cinit):
    soft = 1.0 - 2.0 * tx.scramble(coded, cinit)
    y = np.zeros(n)
    if mode == tx.MODE_REPEAT:
        for i in range(e):
            y[i % n] += soft[i]
    elif mode == tx.MODE_PUNCTURE:
        y[n - e:] = soft
    else:
        y[:e] = soft
        y[e:] = 1e9
    channel = np.zeros(n)
    for i in range(n):
        channel[tx.subblock_index(i, n)] = y[i]
    return channel


def roundtrip(a, al, rng):
    n, k, e, mode = tx.code_params(a, al)
    payload = rng.integers(0, 2, a)
    rnti = int(rng.integers(0, 1 << 16))
    cinit = int(rng.integers(0, 1 << 31))
    coded = tx.encode_dci(payload, rnti, al, cinit)
    check(len(coded) == e, f"E of A={a} AL={al}")

    positions = tx.info_positions(n, k, e, mode)
    info = np.zeros(n, bool)
    info[positions] = True
    u, _ = sc_decode(receive(coded, n, k, e, mode, cinit), info)
    pattern = tx.input_interleaver(k)
    c = [0] * k
    for index, pos in enumerate(positions):
        c[pattern[index]] = int(u[pos])
    check(list(c[:a]) == [int(v) for v in payload], f"payload of A={a} AL={al} mode {mode}")
    check(crc_remainder(c) == rnti, f"RNTI syndrome of A={a} AL={al}")

    flipped = list(c)
    flipped[int(rng.integers(0, a))] ^= 1
    check(crc_remainder(flipped) != rnti, f"CRC error detection at A={a}")


def py3gpp_agreement(a, al, rng):
    n, k, e, mode = tx.code_params(a, al)
    assert n == 512 and mode == tx.MODE_REPEAT
    payload = rng.integers(0, 2, a)
    rnti = int(rng.integers(0, 1 << 16))
    c = np.array(tx.crc_attach(payload, rnti))
    reference = nrRateMatchPolar(nrPolarEncode(c, e, nmax=9, iil=True), k, e)
    ours = tx.bit_select(tx.subblock_interleave(tx.polar_encode(c, n, e, mode)), e, mode)
    check(np.array_equal(np.asarray(reference) % 2, ours), f"py3gpp agreement A={a} AL={al}")


def parameter_checks():
    for a in range(tx.A_MIN, tx.A_MAX + 1):
        for al in tx.AL_VALUES:
            n, k, e, mode = tx.code_params(a, al)
            check(n == {1: 128, 2: 256}.get(al, 512), f"N of A={a} AL={al}")
            if k > e:
                continue
            expected = 0 if e >= n else (1 if 16 * k <= 7 * e else 2)
            check(mode == expected, f"mode of A={a} AL={al}")
    check(tx.code_params(23, 1)[3] == tx.MODE_PUNCTURE, "A=23 AL1 punctures")
    check(tx.code_params(24, 1)[3] == tx.MODE_SHORTEN, "A=24 AL1 shortens")
    check(tx.code_params(70, 2)[3] == tx.MODE_PUNCTURE, "K=94 AL2 punctures")
    check(tx.code_params(71, 2)[3] == tx.MODE_SHORTEN, "K=95 AL2 shortens")


def main():
    rng = np.random.default_rng(3)
    parameter_checks()
    for a, al in [(12, 1), (23, 1), (24, 1), (84, 1), (12, 2), (70, 2), (71, 2),
                  (140, 2), (12, 4), (140, 4), (12, 8), (140, 8), (12, 16), (140, 16)]:
        roundtrip(a, al, rng)
    for _ in range(20):
        al = int(rng.choice(tx.AL_VALUES))
        a = int(rng.integers(12, 85 if al == 1 else 141))
        roundtrip(a, al, rng)
    for a, al in [(12, 8), (77, 8), (140, 8), (12, 16), (140, 16)]:
        py3gpp_agreement(a, al, rng)

    if failures:
        print(f"TEST FAILED: {len(failures)} failures")
        sys.exit(1)
    print("TEST PASSED: pdcch_tx")


if __name__ == "__main__":
    main()
