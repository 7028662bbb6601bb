#!/usr/bin/env python3
# Self test of the stimulus chain, the float reference and the case files

import os
import subprocess
import sys
import tempfile
import traceback

import numpy as np
from py3gpp.nrBCH import nrBCH
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPBCH import nrPBCH
from py3gpp.nrPBCHPRBS import nrPBCHPRBS
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_cases  # noqa: E402
import pbch_tx  # noqa: E402
import scl_float  # noqa: E402

CASE_FILES = ("single_l8.txt", "noiseless.txt", "fullscale.txt",
              "allzero.txt", "length.txt")

checks = []


def check(function):
    checks.append(function)
    return function


def random_case(rng, lmax, extra_zero=False):
    payload, ssb_index = gen_cases.random_payload(rng, lmax)
    if extra_zero:
        payload[pbch_tx.PAY_EXTRA:] = 0
        if lmax == 64:
            ssb_index &= 7
    return payload, ssb_index % pbch_tx.nu_count(lmax), \
        int(rng.integers(1008))


@check
def chain_matches_nrbch():
    rng = np.random.default_rng(11)
    for index in range(12):
        lmax = pbch_tx.LMAX_VALUES[index % 3]
        payload, _, cell_id = random_case(rng, lmax, extra_zero=True)
        ours = pbch_tx.encode_bch(payload, cell_id, lmax)
        theirs = nrBCH(payload[:24].astype(int), pbch_tx.payload_sfn(payload),
                       int(payload[pbch_tx.PAY_HRF]), lmax, 0, cell_id)
        assert np.array_equal(ours, theirs), f"case {index}, Lmax {lmax}"


@check
def symbols_match_nrpbch():
    rng = np.random.default_rng(12)
    for lmax in pbch_tx.LMAX_VALUES:
        payload, nu, cell_id = random_case(rng, lmax)
        ours = pbch_tx.qpsk(pbch_tx.pbch_bits(payload, cell_id, lmax, nu))
        theirs = nrPBCH(cell_id, nu,
                        pbch_tx.encode_bch(payload, cell_id, lmax).astype(int))
        assert np.allclose(ours, theirs), f"Lmax {lmax}"


@check
def extra_bits_placed_and_scrambled():
    rng = np.random.default_rng(13)
    for lmax in pbch_tx.LMAX_VALUES:
        payload, _, cell_id = random_case(rng, lmax)
        payload[pbch_tx.PAY_EXTRA:] = [1, 0, 1]
        block = pbch_tx.interleave_payload(payload)
        positions = [pbch_tx.PAYLOAD_PATTERN[j] for j in (11, 12, 13)]
        assert list(block[positions]) == [1, 0, 1]
        scrambled = pbch_tx.crc_block(payload, cell_id, lmax)[:32]
        sequence = scrambled ^ block
        if lmax == 64:
            assert not sequence[positions].any(), "SSB index bits scrambled"
        skipped = pbch_tx.unscrambled_positions(lmax)
        assert len(skipped) == (6 if lmax == 64 else 3)
        assert not sequence[sorted(skipped)].any()


@check
def own_tables_match_py3gpp():
    for cell_id in (0, 1007, 321):
        assert np.array_equal(scl_float.gold_sequence(cell_id),
                              nrPBCHPRBS(cell_id, 0, 8 * pbch_tx.E))
    rng = np.random.default_rng(14)
    llr = rng.standard_normal(pbch_tx.E)
    theirs = nrRateRecoverPolar(llr, pbch_tx.K, pbch_tx.N,
                                discardRepetition=False)
    assert np.allclose(scl_float.rate_recover(llr), theirs)
    for _ in range(20):
        data = rng.integers(0, 2, 32)
        word = nrCRCEncode(data, "24C")[:, 0]
        assert not (word @ scl_float.CRC_MATRIX % 2).any()
        word[int(rng.integers(56))] ^= 1
        assert (word @ scl_float.CRC_MATRIX % 2).any()


@check
def noiseless_decodes_at_l1_and_l8():
    rng = np.random.default_rng(15)
    for index in range(12):
        lmax = pbch_tx.LMAX_VALUES[index % 3]
        payload, nu, cell_id = random_case(rng, lmax)
        bits = pbch_tx.pbch_bits(payload, cell_id, lmax, nu)
        for amplitude in (1, 31):
            llr = pbch_tx.noiseless_llr(bits, amplitude)
            for list_size in (1, 8):
                decoded = scl_float.decode_pbch(llr, cell_id, lmax, nu,
                                                list_size)
                assert decoded is not None and \
                    np.array_equal(decoded, payload), \
                    f"case {index}, A {amplitude}, L {list_size}"


@check
def wrong_nu_or_cell_fails():
    rng = np.random.default_rng(16)
    payload, nu, cell_id = random_case(rng, 8)
    llr = pbch_tx.noiseless_llr(pbch_tx.pbch_bits(payload, cell_id, 8, nu), 8)
    assert scl_float.decode_pbch(llr, cell_id, 8, (nu + 1) % 8) is None
    assert scl_float.decode_pbch(llr, (cell_id + 1) % 1008, 8, nu) is None


@check
def awgn_decodes_above_waterfall():
    rng = np.random.default_rng(17)
    payloads, bits = [], []
    cell_id, lmax, nu = 77, 8, 5
    for _ in range(40):
        payload, _ = gen_cases.random_payload(rng, lmax)
        payloads.append(payload)
        bits.append(pbch_tx.pbch_bits(payload, cell_id, lmax, nu))
    llr = pbch_tx.quantize(pbch_tx.awgn_llr(np.array(bits), -5.0, rng))
    decoded = scl_float.decode_pbch_batch(llr, cell_id, lmax, nu, 8)
    misses = sum(result is None or not np.array_equal(result, payload)
                 for result, payload in zip(decoded, payloads))
    assert misses == 0, f"{misses} of 40 blocks lost at -5 dB"


@check
def quantizer_scale():
    rng = np.random.default_rng(18)
    bits = rng.integers(0, 2, (200, pbch_tx.E))
    llr = pbch_tx.awgn_llr(bits, 0.0, rng)
    exact = np.abs(llr).mean()
    assert abs(exact - 2.333) < 0.03, f"mean |LLR| {exact:.3f}"
    quantized = np.abs(pbch_tx.quantize(llr)).mean()
    assert abs(quantized - 8.0) < 0.2, f"mean |LLR| {quantized:.2f}"
    assert pbch_tx.quantize(np.array([-100.0, 100.0, 0.1459, -0.1457])) \
        .tolist() == [-32, 31, 1, 0]


@check
def beats_round_trip():
    rng = np.random.default_rng(19)
    llr = rng.integers(-32, 32, pbch_tx.E)
    llr[:2] = [-32, 31]
    beats = pbch_tx.pack_beats(llr)
    assert len(beats) == 108 and max(beats) < 1 << 48
    assert np.array_equal(pbch_tx.unpack_beats(beats), llr)
    beat = pbch_tx.pack_beats(np.r_[[-1, 0, 1, -32, 31, 2, -2, 5],
                                    np.zeros(856, int)])[0]
    assert f"{beat:012x}" == "17e09f80103f"


@check
def case_file_round_trip():
    rng = np.random.default_rng(20)
    jobs = []
    for index, count in enumerate((108, 107, 109, 1)):
        beats = [int(value) for value in
                 rng.integers(0, 1 << 48, count, dtype=np.int64)]
        jobs.append(gen_cases.Job(index % 8, 4 * index, 1007, 64, 7, 1023,
                                  1, 0xfedcba98, beats, [f"job {index}"]))
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "round_trip.txt")
        gen_cases.write_case_file(path, ["first", "second"], jobs)
        assert gen_cases.read_case_file(path) == \
            gen_cases.without_notes(jobs)
        lines = open(path).read().splitlines()
        for bad in ([lines[0], "J 0 0 1 8 0 0 0 1234567 1", "000000000000"],
                    [lines[0], "J 0 0 1 8 0 0 0 12345678 2", "000000000000"],
                    [lines[0], "J 0 0 1 8 0 0 0 12345678 1", "00000000000"],
                    [lines[0], "J 0 0 1 8 0 0 0 12345678 1"]):
            open(path, "w").write("\n".join(bad) + "\n")
            try:
                gen_cases.read_case_file(path)
            except ValueError:
                continue
            raise AssertionError(f"accepted {bad[1:]}")


@check
def committed_cases_decode():
    for name in CASE_FILES:
        path = os.path.join(gen_cases.DEFAULT_OUT, name)
        assert os.path.getsize(path) < gen_cases.MAX_FILE_BYTES, name
        first = open(path).readline()
        assert first.startswith(f"# Generated by {gen_cases.SCRIPT} "), name
        for index, job in enumerate(gen_cases.read_case_file(path)):
            payload = pbch_tx.word_to_payload(job.payload)
            assert pbch_tx.payload_sfn(payload) == job.sfn
            assert payload[pbch_tx.PAY_HRF] == job.hrf
            # The all-zero codeword can descramble to message type 1.
            assert payload[0] == 0 or name == "allzero.txt"
            assert 0 <= job.nu < pbch_tx.nu_count(job.lmax)
            if len(job.beats) != pbch_tx.BEATS:
                continue
            llr = pbch_tx.unpack_beats(job.beats)
            decoded = scl_float.decode_pbch(llr, job.cell_id, job.lmax,
                                            job.nu)
            if job.payload == 0 and name == "fullscale.txt":
                assert decoded is None, f"{name} job {index}"
            else:
                assert decoded is not None and \
                    np.array_equal(decoded, payload), f"{name} job {index}"


@check
def committed_cases_reproduce():
    with tempfile.TemporaryDirectory() as folder:
        subprocess.run([sys.executable, os.path.join(HERE, "gen_cases.py"),
                        "--out", folder], check=True, stdout=subprocess.DEVNULL)
        for name in CASE_FILES:
            fresh = open(os.path.join(folder, name)).read().splitlines()
            committed = open(os.path.join(gen_cases.DEFAULT_OUT, name)) \
                .read().splitlines()
            assert fresh[1:] == committed[1:], f"{name} differs"


def main():
    failures = 0
    for function in checks:
        try:
            function()
        except Exception:
            failures += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc()
        else:
            print(f"PASS {function.__name__}")
    print(f"{len(checks) - failures} of {len(checks)} checks passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
