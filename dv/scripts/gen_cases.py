#!/usr/bin/env python3
# Writes the LLR case files read by the top-level testbench

import argparse
import os
import re
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pbch_tx  # noqa: E402
import scl_float  # noqa: E402

REPO = os.path.dirname(os.path.dirname(os.path.dirname(
    os.path.abspath(__file__))))
DEFAULT_OUT = os.path.join(REPO, "dv", "tests", "cases")
SCRIPT = "dv/scripts/gen_cases.py"
DEFAULT_SEED = 1
MAX_FILE_BYTES = 1 << 20
TAG_STEP = 4
TAG_COUNT = 512
ESN0_GRID = np.arange(-1.0, 6.0 + 1e-9, 0.25)
THRESHOLD_GRID = np.arange(-10.0, -7.5 + 1e-9, 0.25)

BEAT_TOKEN = re.compile(r"^[0-9a-fA-F]{12}$")
PAYLOAD_TOKEN = re.compile(r"^[0-9a-fA-F]{8}$")


@dataclass
class Job:
    ctx: int
    tag: int
    cell_id: int
    lmax: int
    nu: int
    sfn: int
    hrf: int
    payload: int
    beats: list
    notes: list = field(default_factory=list)


# Case file format

def format_job(job):
    lines = [f"# {note}" for note in job.notes]
    lines.append(f"J {job.ctx} {job.tag} {job.cell_id} {job.lmax} {job.nu} "
                 f"{job.sfn} {job.hrf} {job.payload:08x} {len(job.beats)}")
    lines.append(" ".join(f"{beat:012x}" for beat in job.beats))
    return lines


def write_case_file(path, header, jobs):
    lines = [f"# {line}" for line in header]
    for job in jobs:
        lines += format_job(job)
    text = "\n".join(lines) + "\n"
    if len(text) >= MAX_FILE_BYTES:
        raise ValueError(f"{path} would be {len(text)} bytes")
    with open(path, "w") as handle:
        handle.write(text)


def read_case_file(path):
    """Jobs of a case file, raising ValueError on any line it cannot parse."""
    jobs = []
    pending = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            if pending is None:
                fields = text.split()
                if len(fields) != 10 or fields[0] != "J":
                    raise ValueError(f"{where}: expected a J line")
                if not PAYLOAD_TOKEN.match(fields[8]):
                    raise ValueError(f"{where}: bad payload {fields[8]}")
                try:
                    numbers = [int(value) for value in fields[1:8]]
                    beat_count = int(fields[9])
                except ValueError as error:
                    raise ValueError(f"{where}: {error}") from None
                pending = (numbers, int(fields[8], 16), beat_count)
                continue
            numbers, payload, beat_count = pending
            tokens = text.split(" ")
            if len(tokens) != beat_count or \
                    not all(BEAT_TOKEN.match(token) for token in tokens):
                raise ValueError(f"{where}: expected {beat_count} beats")
            jobs.append(Job(*numbers, payload,
                            [int(token, 16) for token in tokens]))
            pending = None
    if pending is not None:
        raise ValueError(f"{path}: J line without beats at the end")
    return jobs


# Job building

class Tagger:
    """Tags of one context step by 4, so no job is combined with another."""

    def __init__(self):
        self.count = {}

    def next(self, ctx):
        index = self.count.get(ctx, 0)
        self.count[ctx] = index + 1
        return (TAG_STEP * index) % TAG_COUNT


def random_payload(rng, lmax, sfn=None):
    ssb_index = int(rng.integers(lmax))
    payload = pbch_tx.make_payload(
        sfn=int(rng.integers(1024)) if sfn is None else sfn,
        hrf=int(rng.integers(2)), lmax=lmax, ssb_index=ssb_index,
        k_ssb=int(rng.integers(16 if lmax == 64 else 32)),
        scs_common=int(rng.integers(2)),
        pdcch_config_sib1=int(rng.integers(256)),
        dmrs_type_a=int(rng.integers(2)), cell_barred=int(rng.integers(2)),
        intra_freq=int(rng.integers(2)), spare=int(rng.integers(2)))
    return payload, ssb_index


def reference(llr, cell_id, lmax, nu):
    return scl_float.decode_pbch(llr, cell_id, lmax, nu, list_size=8)


def make_job(ctx, tagger, cell_id, lmax, nu, payload, llr, notes):
    sfn = pbch_tx.payload_sfn(payload) if payload is not None else 0
    hrf = int(payload[pbch_tx.PAY_HRF]) if payload is not None else 0
    word = pbch_tx.payload_to_word(payload) if payload is not None else 0
    return Job(ctx, tagger.next(ctx), cell_id, lmax, nu, sfn, hrf, word,
               pbch_tx.pack_beats(llr), list(notes))


def coded_job(ctx, tagger, cell_id, lmax, ssb_index, payload, llr_maker,
              label):
    """A job that carries a payload and must decode to it."""
    nu = ssb_index % pbch_tx.nu_count(lmax)
    llr = llr_maker(pbch_tx.pbch_bits(payload, cell_id, lmax, nu))
    decoded = reference(llr, cell_id, lmax, nu)
    if decoded is None or not np.array_equal(decoded, payload):
        raise RuntimeError(f"float reference misses the payload of {label}")
    job = make_job(ctx, tagger, cell_id, lmax, nu, payload, llr, [])
    job.notes.append(f"ctx {ctx}, {label}, Lmax {lmax}, SSB index "
                     f"{ssb_index}, cell {cell_id}, expected DECODED")
    return job


def single_l8(rng, scale, grid=ESN0_GRID, count=60):
    tagger = Tagger()
    jobs = []
    for index in range(count):
        ctx = index % 8
        lmax = int(rng.choice(pbch_tx.LMAX_VALUES))
        cell_id = int(rng.integers(1008))
        payload, ssb_index = random_payload(rng, lmax)
        nu = ssb_index % pbch_tx.nu_count(lmax)
        esn0 = float(rng.choice(grid))
        bits = pbch_tx.pbch_bits(payload, cell_id, lmax, nu)
        llr = pbch_tx.quantize(pbch_tx.awgn_llr(bits, esn0, rng), scale)
        decoded = reference(llr, cell_id, lmax, nu)
        if decoded is None:
            verdict = "float reference CRC fail"
        elif np.array_equal(decoded, payload):
            verdict = "float reference decodes the payload"
        else:
            verdict = "float reference decodes a wrong payload"
        job = make_job(ctx, tagger, cell_id, lmax, nu, payload, llr, [])
        job.notes.append(f"ctx {ctx}, Es/N0 {esn0:.2f} dB, Lmax {lmax}, "
                         f"SSB index {ssb_index}, {verdict}")
        jobs.append(job)
    header = [
        "Single-period jobs over AWGN at Es/N0 from -1 to 6 dB, six-bit "
        f"LLRs at scale {scale}.",
        "Each job should end DECODED with its payload at list size 8. The "
        "note above a job gives the float reference result on the same "
        "LLRs.",
    ]
    return header, jobs


def threshold(rng, scale):
    header, jobs = single_l8(rng, scale, THRESHOLD_GRID, 80)
    header = [
        "Single-period jobs over AWGN near the waterfall, Es/N0 from -10 to "
        f"-7.5 dB, six-bit LLRs at scale {scale}.",
        "Endings vary. The note above a job gives the float reference result "
        "on the same LLRs, and the bit-exact model decides the record.",
    ]
    return header, jobs


def noiseless(rng):
    tagger = Tagger()
    full = dict(scs_common=1, pdcch_config_sib1=255, dmrs_type_a=1,
                cell_barred=1, intra_freq=1, spare=1)
    corners = [
        (0, 4, 0, 0, 0, 1, dict()),
        (1007, 4, 3, 1023, 1, 31, dict(full, k_ssb=31)),
        (1, 8, 7, 512, 0, 2, dict(k_ssb=16)),
        (1006, 8, 0, 15, 1, 4, dict(k_ssb=15, pdcch_config_sib1=0x81)),
        (0, 64, 63, 1023, 1, 8, dict(full, k_ssb=15)),
        (1007, 64, 0, 0, 0, 16, dict()),
        (503, 64, 56, 2, 1, 31, dict(k_ssb=8)),
        (504, 64, 7, 4, 0, 12, dict(pdcch_config_sib1=0x5a)),
    ]
    amplitudes = [1, 3, 5, 7, 9, 20, 30, 31]
    jobs = []
    for index, (cell_id, lmax, ssb_index, sfn, hrf, amplitude,
                fields) in enumerate(corners):
        payload = pbch_tx.make_payload(sfn=sfn, hrf=hrf, lmax=lmax,
                                       ssb_index=ssb_index, **fields)
        jobs.append(coded_job(
            index % 8, tagger, cell_id, lmax, ssb_index, payload,
            lambda bits, a=amplitude: pbch_tx.noiseless_llr(bits, a),
            f"amplitude {amplitude}"))
    for index, amplitude in enumerate(amplitudes, len(corners)):
        lmax = pbch_tx.LMAX_VALUES[index % 3]
        # Cover every first-scrambling offset v (SFN bits 2 and 1)
        sfn = int(rng.integers(128)) * 8 + 2 * (index % 4) + \
            int(rng.integers(2))
        payload, ssb_index = random_payload(rng, lmax, sfn)
        jobs.append(coded_job(
            index % 8, tagger, int(rng.integers(1008)), lmax, ssb_index,
            payload,
            lambda bits, a=amplitude: pbch_tx.noiseless_llr(bits, a),
            f"amplitude {amplitude}"))
    header = [
        "Noiseless jobs, every soft bit +A for code bit 0 and -A for 1.",
        "Every job must end DECODED with its payload.",
    ]
    return header, jobs


def fullscale(rng):
    tagger = Tagger()
    jobs = []
    for index, lmax in enumerate((4, 8, 64, 8, 64)):
        payload, ssb_index = random_payload(rng, lmax)
        jobs.append(coded_job(index, tagger, int(rng.integers(1008)), lmax,
                              ssb_index, payload, pbch_tx.full_scale_llr,
                              "+31 for code bit 0 and -32 for 1"))

    patterns = [
        (8, pbch_tx.constant_llr(pbch_tx.LLR_MIN), "every soft bit -32"),
        (64, pbch_tx.constant_llr(pbch_tx.LLR_MAX), "every soft bit +31"),
        (4, pbch_tx.alternating_llr(), "soft bits alternate -32, +31"),
    ]
    for index, (lmax, llr, label) in enumerate(patterns, 5):
        cell_id = int(rng.integers(1008))
        nu = int(rng.integers(pbch_tx.nu_count(lmax)))
        decoded = reference(llr, cell_id, lmax, nu)
        if decoded is None:
            job = make_job(index, tagger, cell_id, lmax, nu, None, llr, [])
            job.notes.append(f"ctx {index}, {label}, Lmax {lmax}, no "
                             "payload sent, float reference CRC fail, "
                             "expected CRC_FAIL")
        else:
            job = make_job(index, tagger, cell_id, lmax, nu, decoded, llr,
                           [])
            job.notes.append(f"ctx {index}, {label}, Lmax {lmax}, no "
                             "payload sent, float reference passes CRC with "
                             "the payload given")
        jobs.append(job)
    header = [
        "Full-scale soft bits. The first five carry a payload at the "
        "saturation limits and must end DECODED.",
        "The last three are not codewords. Their payload field is 0 "
        "when the float reference finds no CRC-passing path.",
    ]
    return header, jobs


def allzero(rng):
    tagger = Tagger()
    jobs = []
    zero_bits = np.zeros(scl_float.K, dtype=np.uint8)
    for index, (cell_id, lmax) in enumerate(
            ((0, 4), (1007, 8), (int(rng.integers(1008)), 64),
             (int(rng.integers(1008)), 8))):
        nu = int(rng.integers(pbch_tx.nu_count(lmax)))
        llr = pbch_tx.zero_llr()
        payload = scl_float.payload_from_bits(zero_bits, cell_id, lmax)
        decoded = reference(llr, cell_id, lmax, nu)
        if decoded is None or not np.array_equal(decoded, payload):
            raise RuntimeError("float reference no longer decodes zero "
                               "LLRs to the all-zero codeword")
        job = make_job(index * 2, tagger, cell_id, lmax, nu, payload, llr,
                       [])
        job.notes.append(f"ctx {index * 2}, all soft bits 0, Lmax {lmax}, "
                         "payload field is that of the all-zero codeword")
        jobs.append(job)
    header = [
        "All-zero soft bits. These must end in a record, not a hang.",
        "The all-zero 56-bit block passes CRC-24C, because its initial "
        "value is zero, and the payload field holds the payload it "
        "descrambles to.",
        "The float reference (zero LLR decides 0, lower candidate wins "
        "ties) returns that payload, so DECODED with it or CRC_FAIL are "
        "the two endings that a tie rule can give.",
    ]
    return header, jobs


def length(rng):
    tagger = Tagger()
    plan = [(0, 108), (1, 107), (2, 109), (0, 107), (1, 108), (2, 108),
            (3, 109), (3, 108), (4, 107), (4, 109), (4, 108)]
    jobs = []
    for ctx, beats in plan:
        lmax = pbch_tx.LMAX_VALUES[ctx % 3]
        payload, ssb_index = random_payload(rng, lmax)
        job = coded_job(ctx, tagger, int(rng.integers(1008)), lmax,
                        ssb_index, payload,
                        lambda bits: pbch_tx.noiseless_llr(bits, 16),
                        "amplitude 16")
        if beats < pbch_tx.BEATS:
            job.beats = job.beats[:beats]
            job.notes[-1] = job.notes[-1].replace(
                "expected DECODED",
                f"cut to {beats} beats, expected MALFORMED")
        elif beats > pbch_tx.BEATS:
            extra = rng.integers(pbch_tx.LLR_MIN, pbch_tx.LLR_MAX + 1,
                                 size=(beats - pbch_tx.BEATS,
                                       pbch_tx.LLRS_PER_BEAT))
            job.beats += [pbch_tx.pack_beat(row) for row in extra]
            job.notes[-1] = job.notes[-1].replace(
                "expected DECODED",
                f"{beats} beats, random from beat {pbch_tx.BEATS} on, "
                "expected MALFORMED")
        jobs.append(job)
    header = [
        "Jobs of 107, 108 and 109 beats with tlast on the last beat "
        "given, noiseless soft bits otherwise.",
    ]
    return header, jobs


def without_notes(jobs):
    return [Job(job.ctx, job.tag, job.cell_id, job.lmax, job.nu, job.sfn,
                job.hrf, job.payload, list(job.beats)) for job in jobs]


FILES = [
    ("single_l8.txt", lambda rng, scale: single_l8(rng, scale)),
    ("noiseless.txt", lambda rng, scale: noiseless(rng)),
    ("fullscale.txt", lambda rng, scale: fullscale(rng)),
    ("allzero.txt", lambda rng, scale: allzero(rng)),
    ("length.txt", lambda rng, scale: length(rng)),
    ("threshold.txt", lambda rng, scale: threshold(rng, scale)),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--scale", type=float,
                        default=pbch_tx.DEFAULT_SCALE)
    parser.add_argument("--out", default=DEFAULT_OUT)
    args = parser.parse_args()

    command = f"{SCRIPT} --seed {args.seed} --scale {args.scale}"
    if os.path.abspath(args.out) != DEFAULT_OUT:
        command += f" --out {args.out}"
    os.makedirs(args.out, exist_ok=True)
    for number, (name, build) in enumerate(FILES):
        rng = np.random.default_rng([args.seed, number])
        header, jobs = build(rng, args.scale)
        header = [f"Generated by {command}"] + header
        path = os.path.join(args.out, name)
        write_case_file(path, header, jobs)
        if read_case_file(path) != without_notes(jobs):
            raise RuntimeError(f"{path} does not read back")
        print(f"{name}: {len(jobs)} jobs, {os.path.getsize(path)} bytes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
