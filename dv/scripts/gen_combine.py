#!/usr/bin/env python3
# Multi-period case files: combining, timing hypotheses, Lmax and tag wrap

import argparse
import os
import re
import subprocess
import sys
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402
import pbch_tx  # noqa: E402
import scl_float  # noqa: E402

REPO = gen_cases.REPO
DEFAULT_OUT = gen_cases.DEFAULT_OUT
DEFAULT_LOGS = os.path.join(REPO, "build", "bler", "combine")
DEFAULT_VTB = os.path.join(REPO, "build", "bler", "vl", "Vtb")
SCRIPT = "dv/scripts/gen_combine.py"
DEFAULT_SEED = 1
MAX_FILE_BYTES = gen_cases.MAX_FILE_BYTES

TAG_COUNT = 512
SFN_COUNT = 1024
CH_MAX = 127
SOFT_FLOOR = -31
REP = pbch_tx.E - pbch_tx.N

CONFIG_TOKEN = re.compile(
    r"^C (\d+) (\d+) (\d+) ([0-9a-fA-F]+) (\d+) (\d+) (\d+) "
    r"([0-9a-fA-F]+) ([0-9a-fA-F]+)$")
RECORD_LINE = re.compile(
    r"record (\w+) ctx (\d+) tag (\d+) gen (\d+) nu (\d+) hyp (\d+) "
    r"run (\d+) acc (\d+) metric (\d+) sfn (\d+) payload ([0-9a-f]{8}) "
    r"\(([0-9a-f]{32})\)")

Job = gen_cases.Job


@dataclass
class Config:
    ctx: int
    cell_id: int
    lmax: int
    nu_set: int
    list_size: int = 8
    depth: int = 1
    search: int = 0
    kmask: int = 0
    kval: int = 0
    notes: list = field(default_factory=list)

    def same(self, other):
        return isinstance(other, Config) and \
            self.line() == other.line()

    def line(self):
        return (f"C {self.ctx} {self.cell_id} {self.lmax} {self.nu_set:x} "
                f"{self.list_size} {self.depth} {self.search} "
                f"{self.kmask:08x} {self.kval:08x}")


# Case files with configuration lines

def item_lines(item):
    lines = [f"# {note}" for note in item.notes]
    if isinstance(item, Config):
        return lines + [item.line()]
    return lines + gen_cases.format_job(
        Job(item.ctx, item.tag, item.cell_id, item.lmax, item.nu, item.sfn,
            item.hrf, item.payload, item.beats))


def write_items(path, header, items, limit=MAX_FILE_BYTES):
    lines = [f"# {line}" for line in header]
    for item in items:
        lines += item_lines(item)
    text = "\n".join(lines) + "\n"
    if limit is not None and len(text) >= limit:
        raise ValueError(f"{path} would be {len(text)} bytes")
    with open(path, "w") as handle:
        handle.write(text)


def read_items(path):
    """C and J items of a case file, raising ValueError on a bad line."""
    items = []
    pending = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            if pending is None and text.startswith("C"):
                match = CONFIG_TOKEN.match(text)
                if not match:
                    raise ValueError(f"{where}: bad C line")
                values = match.groups()
                items.append(Config(
                    int(values[0]), int(values[1]), int(values[2]),
                    int(values[3], 16), int(values[4]), int(values[5]),
                    int(values[6]), int(values[7], 16), int(values[8], 16)))
                continue
            if pending is None:
                fields = text.split()
                if len(fields) != 10 or fields[0] != "J" or \
                        not gen_cases.PAYLOAD_TOKEN.match(fields[8]):
                    raise ValueError(f"{where}: expected a C or J line")
                try:
                    numbers = [int(value) for value in fields[1:8]]
                    count = int(fields[9])
                except ValueError as error:
                    raise ValueError(f"{where}: {error}") from None
                pending = (numbers, int(fields[8], 16), count)
                continue
            numbers, payload, count = pending
            tokens = text.split(" ")
            if len(tokens) != count or \
                    not all(gen_cases.BEAT_TOKEN.match(t) for t in tokens):
                raise ValueError(f"{where}: expected {count} beats")
            items.append(Job(*numbers, payload,
                             [int(token, 16) for token in tokens]))
            pending = None
    if pending is not None:
        raise ValueError(f"{path}: J line without beats at the end")
    return items


def same_items(first, second):
    if len(first) != len(second):
        return False
    for one, other in zip(first, second):
        if isinstance(one, Config):
            if not one.same(other):
                return False
        elif isinstance(other, Config) or \
                gen_cases.without_notes([one]) != \
                gen_cases.without_notes([other]):
            return False
    return True


def interleave_contexts(streams):
    """Round robin over per-context item lists, keeping each list's order."""
    items = []
    streams = [list(stream) for stream in streams if stream]
    while streams:
        for stream in streams:
            item = stream.pop(0)
            items.append(item)
            # A C line goes out together with the job after it
            if isinstance(item, Config) and stream:
                items.append(stream.pop(0))
        streams = [stream for stream in streams if stream]
    return items


# SFN fields of the payload

def sfn_payload_index(bit):
    return pbch_tx.PAY_SFN_HIGH + 9 - bit if bit >= 4 else \
        pbch_tx.PAY_SFN_LOW + 3 - bit


def sfn_word(sfn):
    return sum(1 << sfn_payload_index(bit) for bit in range(10)
               if (sfn >> bit) & 1)


def word_sfn(word):
    return sum(1 << bit for bit in range(10)
               if (word >> sfn_payload_index(bit)) & 1)


SFN_WORD = sfn_word(SFN_COUNT - 1)


def with_sfn(payload, sfn):
    payload = np.array(payload, dtype=np.uint8)
    pbch_tx.put_field(payload, pbch_tx.PAY_SFN_HIGH, 6, sfn >> 4)
    pbch_tx.put_field(payload, pbch_tx.PAY_SFN_LOW, 4, sfn & 15)
    return payload


def popcount(value):
    return bin(value).count("1")


def advance_known(kmask, kval, delta):
    """Known bits of a job delta periods after the committed reference."""
    if delta == 0:
        return kmask, kval
    known = word_sfn(kmask)
    step = 2 * delta
    low = (step & -step).bit_length() - 1
    value = (word_sfn(kval) + step) % SFN_COUNT
    kept = 0
    for bit in range(10):
        chain = all((known >> j) & 1 for j in range(low, bit))
        if (known >> bit) & 1 and chain:
            kept |= 1 << bit
    return (kmask & ~SFN_WORD) | sfn_word(kept), \
        (kval & ~SFN_WORD) | sfn_word(value & kept)


# Timing hypotheses and masks

def hypotheses(span, kmask, kval):
    known = word_sfn(kmask)
    value = word_sfn(kval)
    found = []
    for x in range(8):
        for k in range(7):
            if (x + span < 8) != (k == 0):
                continue
            fixed = 0b1110
            want = ((x + span) % 8) << 1
            if k > 0:
                for bit in range(4, 3 + k):
                    fixed |= 1 << bit
                if k < 6:
                    fixed |= 1 << (3 + k)
                    want |= 1 << (3 + k)
            if (value ^ want) & known & fixed:
                continue
            found.append((x, k))
    return found


def true_hypothesis(sfn, span):
    old = (sfn - 2 * span) % SFN_COUNT
    return (old >> 1) & 7, min(6, popcount((old ^ sfn) >> 4))


def codeword_of_block(block):
    bits = nrCRCEncode(np.asarray(block, dtype=int), "24C")[:, 0]
    return np.asarray(nrPolarEncode(bits.astype(int), pbch_tx.E,
                                    nmax=pbch_tx.NMAX, iil=True),
                      dtype=np.uint8)


def payload_codeword(payload, cell_id, lmax):
    return codeword_of_block(pbch_tx.scramble_payload(
        pbch_tx.interleave_payload(payload), cell_id, lmax))


@lru_cache(maxsize=4096)
def period_mask(cell_id, lmax, span, x, k, m):
    y_cur = (x + span) % 8
    y_old = (x + span - m) % 8
    diff = (y_cur ^ y_old) << 1
    if x + span >= 8 and x + span - m < 8:
        for bit in range(4, 4 + k):
            diff |= 1 << bit
    block = pbch_tx.interleave_payload(
        pbch_tx.word_to_payload(sfn_word(diff)))
    block ^= pbch_tx.first_scrambling_sequence(cell_id, lmax, y_cur & 3)
    block ^= pbch_tx.first_scrambling_sequence(cell_id, lmax, y_old & 3)
    mask = codeword_of_block(block)
    mask.setflags(write=False)
    return mask


def period_values(llr, cell_id, nu):
    """Descrambled, folded and deinterleaved values in codeword order."""
    soft = np.maximum(np.asarray(llr, dtype=np.int64), SOFT_FLOOR)
    soft = np.where(pbch_tx.pbch_scrambling_sequence(cell_id, nu) == 1,
                    -soft, soft)
    folded = soft[:pbch_tx.N].copy()
    folded[:REP] += soft[pbch_tx.N:]
    values = np.empty(pbch_tx.N, dtype=np.int64)
    values[scl_float.SUBBLOCK_MAP] = folded
    return values


# Independent record prediction with the float list decoder

@dataclass
class Prediction:
    ctx: int
    tag: int
    gen: int
    status: str
    nu: int = 0
    hyp: int = 0
    run: int = 0
    acc: int = 0
    payload: int = 0
    span: int = 0
    passes: int = 0
    crc_passed: int = 0

    def text(self):
        crc = f", {self.crc_passed} of the passes run pass CRC"
        if self.status != "DECODED":
            return f"{self.status} run {self.run} of {self.passes}{crc}"
        return (f"DECODED nu {self.nu} hyp {self.hyp} run {self.run} acc "
                f"{self.acc} payload {self.payload:08x}{crc}")


class Reference:
    """Contexts, period stores and passes as the specification gives them.

    The list decoder is the floating-point one, and known payload bits are
    only checked, not frozen, so a decision near the threshold can differ
    from the bit-exact model.
    """

    def __init__(self):
        reset = Config(0, 0, 8, 1, 8, 1, 0, 0, 0)
        self.config = [Config(**{**reset.__dict__, "ctx": c})
                       for c in range(8)]
        self.gen = [0] * 8
        self.t0 = [None] * 8
        self.store = [[None] * 4 for _ in range(8)]

    def commit(self, cfg):
        self.config[cfg.ctx] = cfg
        self.gen[cfg.ctx] = (self.gen[cfg.ctx] + 1) % 16
        self.t0[cfg.ctx] = None
        self.store[cfg.ctx] = [None] * 4

    def run(self, items):
        predictions = []
        for item in items:
            if isinstance(item, Config):
                self.commit(item)
            else:
                predictions.append(self.job(item))
        return predictions

    def job(self, job):
        ctx = job.ctx
        cfg = self.config[ctx]
        gen = self.gen[ctx]
        if self.t0[ctx] is None:
            self.t0[ctx] = job.tag
        kmask, kval = advance_known(cfg.kmask, cfg.kval,
                                    (job.tag - self.t0[ctx]) % TAG_COUNT)
        llr = pbch_tx.unpack_beats(job.beats)
        nus = [nu for nu in range(8) if (cfg.nu_set >> nu) & 1]
        store = self.store[ctx]

        used = []
        if len(nus) == 1:
            for m in range(1, cfg.depth):
                tag = (job.tag - m) % TAG_COUNT
                slot = store[tag % 4]
                if slot is not None and slot[0] == tag and slot[1] == gen:
                    used.append((m, slot[2]))
        span = max((m for m, _ in used), default=0)
        passes = [(nu, 0, 0) for nu in nus] if span == 0 else \
            [(nus[0], x, k) for x, k in hypotheses(span, kmask, kval)]

        channels = []
        current = {}
        for nu, x, k in passes:
            if nu not in current:
                current[nu] = period_values(llr, cfg.cell_id, nu)
            channel = current[nu].copy()
            for m, stored in used:
                mask = period_mask(cfg.cell_id, cfg.lmax, span, x, k, m)
                channel += np.where(mask == 1, -stored, stored)
            channels.append(np.clip(channel, -CH_MAX, CH_MAX))
        if len(nus) == 1:
            values = current.get(nus[0])
            if values is None:
                values = period_values(llr, cfg.cell_id, nus[0])
            store[job.tag % 4] = (job.tag, gen, values)

        result = Prediction(ctx, job.tag, gen, "", span=span,
                            passes=len(passes))
        accepted = []
        if passes:
            bits, ok, metric = scl_float.sc_list_decode(
                np.array(channels, dtype=np.float64), cfg.list_size)
        for index, (nu, x, k) in enumerate(passes):
            result.run = index + 1
            if not ok[index]:
                continue
            word = pbch_tx.payload_to_word(scl_float.payload_from_bits(
                bits[index], cfg.cell_id, cfg.lmax))
            if (word ^ kval) & kmask:
                continue
            if span > 0:
                sfn = word_sfn(word)
                old = (sfn - 2 * span) % SFN_COUNT
                if (old >> 1) & 7 != x or \
                        min(6, popcount((old ^ sfn) >> 4)) != k:
                    continue
            accepted.append((metric[index], index, nu, word))
            if not cfg.search:
                break
        if accepted:
            best = min(accepted)
            result.status = "DECODED"
            result.hyp, result.nu, result.payload = best[1], best[2], best[3]
            result.acc = len(accepted)
        else:
            result.status = "CRC_FAIL" if len(passes) == 1 else "EXHAUSTED"
        if not cfg.search and accepted:
            result.run = result.hyp + 1
        result.crc_passed = int(np.count_nonzero(ok[:result.run])) \
            if passes else 0
        return result


# Transmit side

def random_mib(rng, lmax, ssb_index=None):
    payload, index = gen_cases.random_payload(rng, lmax)
    if ssb_index is not None:
        payload, index = pbch_tx.make_payload(
            sfn=0, hrf=int(payload[pbch_tx.PAY_HRF]), lmax=lmax,
            ssb_index=ssb_index,
            k_ssb=int(rng.integers(16 if lmax == 64 else 32)),
            pdcch_config_sib1=int(rng.integers(256)),
            cell_barred=int(rng.integers(2))), ssb_index
    return payload, index


class Stream:
    """Periods of one cell and SSB index, with the SFN tied to the tag."""

    def __init__(self, rng, ctx, lmax, cell_id=None, ssb_index=None):
        self.rng = rng
        self.ctx = ctx
        self.lmax = lmax
        self.cell_id = int(rng.integers(1008)) if cell_id is None \
            else cell_id
        self.mib, self.ssb_index = random_mib(rng, lmax, ssb_index)
        self.nu = self.ssb_index % pbch_tx.nu_count(lmax)
        self.offset = int(rng.integers(SFN_COUNT))

    def sfn(self, period):
        return (self.offset + 2 * period) % SFN_COUNT

    def period_for_sfn(self, sfn):
        """A period whose SFN is sfn, which must share the stream's bit 0."""
        if (sfn - self.offset) % 2:
            raise ValueError("SFN bit 0 is fixed by the stream")
        return ((sfn - self.offset) % SFN_COUNT) // 2

    def payload(self, period):
        return with_sfn(self.mib, self.sfn(period))

    def job(self, period, llr_maker, label):
        payload = self.payload(period)
        bits = pbch_tx.pbch_bits(payload, self.cell_id, self.lmax, self.nu)
        llr = llr_maker(bits)
        return Job(self.ctx, period % TAG_COUNT, self.cell_id, self.lmax,
                   self.nu, self.sfn(period), int(payload[pbch_tx.PAY_HRF]),
                   pbch_tx.payload_to_word(payload), pbch_tx.pack_beats(llr),
                   [f"ctx {self.ctx} period {period} SFN {self.sfn(period)}"
                    f", {label}"])

    def config(self, depth, search=0, kmask=0, kval=0, nu_set=None,
               list_size=8):
        return Config(self.ctx, self.cell_id, self.lmax,
                      (1 << self.nu) if nu_set is None else nu_set,
                      list_size, depth, search, kmask, kval)


def awgn(esn0, rng, scale=pbch_tx.DEFAULT_SCALE):
    return lambda bits: pbch_tx.quantize(
        pbch_tx.awgn_llr(bits, esn0, rng), scale)


def noiseless(amplitude):
    return lambda bits: pbch_tx.noiseless_llr(bits, amplitude)


def zero_soft(bits):
    return pbch_tx.zero_llr()


def oldest_sfn(rng, stream, span, x, k, wrap=None):
    """An oldest SFN with bits 3 to 1 at x whose high part flips k bits.

    For k = 6 the high part is 111111 (the SFN wraps from 1023 to 0) or
    011111, by default alternating with x.
    """
    if k == 0:
        high = int(rng.integers(64))
    elif k < 6:
        high = int(rng.integers(64 >> k)) << k | ((1 << (k - 1)) - 1)
    else:
        wrap = x % 2 == 0 if wrap is None else wrap
        high = 63 if wrap else 31
    return high << 4 | x << 1 | (stream.offset & 1)


# Per-period Es/N0 with the combined decode above its waterfall
WINDOW_ESN0 = {2: -8.5, 3: -9.5, 4: -10.0}


def window(rng, stream, depth, x, k, present=None, esn0=None, wrap=None):
    """Jobs of one window, oldest first, at the periods given as offsets."""
    span = depth - 1
    oldest = stream.period_for_sfn(oldest_sfn(rng, stream, span, x, k,
                                              wrap))
    present = list(range(depth)) if present is None else present
    esn0 = WINDOW_ESN0[depth] if esn0 is None else esn0
    jobs = []
    for offset in present:
        label = f"Es/N0 {esn0:.2f} dB"
        if offset == span:
            label += f", window of depth {depth}, (x, k) = ({x}, {k})"
        jobs.append(stream.job(oldest + offset, awgn(esn0, rng), label))
    return jobs


def annotate(items):
    """Adds the float reference's record to the notes of every job."""
    for item, prediction in zip([i for i in items if isinstance(i, Job)],
                                Reference().run(items)):
        item.notes.append(f"float reference: {prediction.text()}")
    return items


# combine.txt

def full_windows(rng, ctx, lmax, depth, search, every):
    stream = Stream(rng, ctx, lmax)
    items = [stream.config(depth, search)]
    items[0].notes.append(
        f"ctx {ctx}: Lmax {lmax}, depth {depth}, "
        f"{'exhaustive' if search else 'stop at first'}, unknown SFN")
    span = depth - 1
    for index, (x, k) in enumerate(hypotheses(span, 0, 0)):
        if not every and index % 3:
            continue
        jobs = window(rng, stream, depth, x, k)
        items += jobs
        if k == 6 and every:
            # The other k = 6 variant as well
            jobs = window(rng, stream, depth, x, k, wrap=x % 2 == 1)
            items += jobs
    return items


def known_sfn(rng, ctx):
    stream = Stream(rng, ctx, 8)
    items = []
    plans = [
        (4, 1023, "all ten SFN bits known", 10),
        (3, 0x00F, "SFN bits 3 to 0 known", 10),
        (4, 0x3F0, "SFN bits 9 to 4 known, kept only at multiples of 8 "
                   "periods", 10),
        (2, 0x00E, "SFN bits 3 to 1 known", 8),
    ]
    for depth, known, label, count in plans:
        # Start near the top of the SFN range, so the stream wraps to 0
        first = stream.period_for_sfn(
            1024 - 2 * int(rng.integers(2, 6)) + (stream.offset & 1))
        cfg = stream.config(depth, 0, sfn_word(known),
                            sfn_word(stream.sfn(first) & known))
        cfg.notes.append(f"ctx {ctx}: depth {depth}, {label}, committed "
                         f"SFN {stream.sfn(first)} for the next period")
        items.append(cfg)
        periods = [first + p for p in range(count)]
        if known == 0x3F0:
            periods = [first + p for p in (0, 1, 2, 8, 9, 16, 17, 18, 19)]
        for period in periods:
            items.append(stream.job(period, awgn(-9.5, rng), "Es/N0 -9.50 dB"))
    return items


def missing_periods(rng, ctx, lmax):
    stream = Stream(rng, ctx, lmax)
    cfg = stream.config(4)
    cfg.notes.append(f"ctx {ctx}: Lmax {lmax}, depth 4, unknown SFN, "
                     "windows with missing periods and tag gaps")
    items = [cfg]
    patterns = [
        (0, 2, 3), (0, 1, 3), (1, 3), (0, 3), (2, 3), (1, 2, 3),
    ]
    for present in patterns:
        x = int(rng.integers(8))
        span = 3
        k = 0 if x + span < 8 else int(rng.integers(1, 7))
        jobs = window(rng, stream, 4, x, k, list(present))
        jobs[0].notes.append(f"periods at offsets {present} of a window "
                             "of four")
        items += jobs
    # Wrap of the SFN with a missing middle period
    wrap = stream.period_for_sfn(1020 + (stream.offset & 1))
    for offset in (0, 2, 3):
        items.append(stream.job(wrap + offset, awgn(-10.0, rng),
                                "Es/N0 -10.00 dB, SFN wraps in the window"))
    # A tag gap of five periods, so nothing is combined
    after = wrap + 3 + 5
    items.append(stream.job(after, awgn(-7.0, rng),
                            "Es/N0 -7.00 dB, five periods after the last"))
    return items


def combine_file(rng):
    streams = [
        full_windows(rng, 0, 8, 2, 0, True),
        full_windows(rng, 1, 64, 3, 0, True),
        full_windows(rng, 2, 4, 4, 0, True),
        full_windows(rng, 3, 8, 4, 0, True),
        full_windows(rng, 4, 8, 3, 1, False),
        full_windows(rng, 5, 64, 4, 1, False),
        known_sfn(rng, 6),
        missing_periods(rng, 7, 8) + missing_periods(rng, 7, 64),
    ]
    header = [
        "Consecutive periods of one cell and SSB index per context, the SFN "
        "advancing by 2 per tag.",
        "Windows of depth 2, 3 and 4 cover every (x, k) at least once, "
        "with k = 6 both as 111111 to 000000 (the wrap from 1023 to 0) "
        "and as 011111 to 100000.",
        "Contexts 4 and 5 search exhaustively, context 6 has known SFN "
        "bits, and context 7 has missing periods and tag gaps.",
        "The bit-exact model decides every record. The float reference "
        "note checks known bits without freezing them.",
    ]
    return header, interleave_contexts(streams)


# hypothesis_crc.txt

def hypothesis_crc_file(rng):
    streams = [[] for _ in range(8)]
    ctx = 0
    for search in (0, 1):
        for depth in (2, 3, 4):
            for lmax in (8, 64):
                stream = Stream(rng, ctx, lmax)
                cfg = stream.config(depth, search)
                cfg.notes.append(
                    f"ctx {ctx}: Lmax {lmax}, depth {depth}, "
                    f"{'exhaustive' if search else 'stop at first'}, "
                    "unknown SFN")
                items = [cfg]
                span = depth - 1
                for _ in range(2):
                    # Zero soft bits in the current period: every
                    # hypothesis decodes a codeword, so all pass CRC
                    x = int(rng.integers(8))
                    k = 0 if x + span < 8 else int(rng.integers(1, 7))
                    oldest = stream.period_for_sfn(
                        oldest_sfn(rng, stream, span, x, k))
                    for offset in range(span):
                        items.append(stream.job(oldest + offset,
                                                noiseless(6),
                                                "noiseless, amplitude 6"))
                    items.append(stream.job(
                        oldest + span, zero_soft,
                        f"all soft bits 0, true (x, k) = ({x}, {k}); wrong "
                        "hypotheses that pass CRC must fail the SFN check"))
                    # Strong current period, weak stored ones: hypotheses
                    # before the true one pass CRC with the payload sent
                    x = int(rng.integers(1, 8))
                    k = 0 if x + span < 8 else int(rng.integers(1, 7))
                    oldest = stream.period_for_sfn(
                        oldest_sfn(rng, stream, span, x, k))
                    for offset in range(span):
                        items.append(stream.job(oldest + offset,
                                                noiseless(1),
                                                "noiseless, amplitude 1"))
                    items.append(stream.job(
                        oldest + span, noiseless(10),
                        f"noiseless, amplitude 10, true (x, k) = ({x}, {k}); "
                        "earlier hypotheses pass CRC and fail the SFN "
                        "check"))
                # Streams that share a context run one after the other
                streams[ctx] += items
                ctx = (ctx + 1) % 8
    header = [
        "Combined jobs where wrong timing hypotheses pass CRC.",
        "With all-zero soft bits in the current period the combined "
        "channel of span 1 is the stored codeword under every hypothesis, "
        "so every pass decodes a codeword and the SFN check alone picks "
        "the hypothesis. Spans 2 and 3 give a codeword where the stored "
        "periods agree.",
        "With a strong current period and weak stored periods every "
        "hypothesis decodes the payload sent, and the SFN check rejects "
        "all but the true one.",
    ]
    return header, interleave_contexts(streams)


# lmax64.txt

def lmax_file(rng):
    streams = []
    plans = [
        (0, 4, 0xF, 0), (1, 4, None, 0), (2, 8, 0xFF, 0), (3, 8, 0xFF, 1),
        (4, 64, 0xFF, 0), (5, 64, 0xFF, 1), (6, 64, 0x5A, 0),
    ]
    for ctx, lmax, nu_set, search in plans:
        items = []
        for round_index in range(4):
            stream = Stream(rng, ctx, lmax)
            cfg = stream.config(1, search, nu_set=nu_set)
            label = "known nu" if nu_set is None else \
                f"nu set {cfg.nu_set:02x}"
            cfg.notes.append(f"ctx {ctx}: Lmax {lmax}, {label}, "
                             f"{'exhaustive' if search else 'stop at first'}")
            if round_index == 3 and lmax == 64:
                # Known SSB index bits 5 to 3, right for this stream
                extra = sum(1 << j for j in range(pbch_tx.PAY_EXTRA,
                                                  pbch_tx.A))
                cfg.kmask = extra
                cfg.kval = pbch_tx.payload_to_word(stream.mib) & extra
                cfg.notes.append("SSB index bits 5 to 3 known")
            items.append(cfg)
            for period in range(3):
                esn0 = (-6.0, -8.0, -9.0)[period]
                items.append(stream.job(int(rng.integers(512)),
                                        awgn(esn0, rng),
                                        f"Es/N0 {esn0:.2f} dB"))
            items.append(stream.job(int(rng.integers(512)), noiseless(4),
                                    "noiseless, amplitude 4"))
        streams.append(items)
    # Combining at Lmax 64 and 4 with known nu
    items = []
    for lmax in (64, 4):
        stream = Stream(rng, 7, lmax)
        cfg = stream.config(4)
        cfg.notes.append(f"ctx 7: Lmax {lmax}, depth 4, unknown SFN")
        items.append(cfg)
        for x, k in ((0, 0), (5, 1), (6, 6), (7, 3)):
            jobs = window(rng, stream, 4, x, k)
            items += jobs
    streams.append(items)
    header = [
        "Lmax 4, 8 and 64 with known nu (one bit in the nu set) and "
        "unknown nu (several bits, one pass per nu in ascending order).",
        "Context 6 has a nu set without the nu of some jobs, which end "
        "EXHAUSTED unless a wrong nu passes. Context 7 combines at Lmax 64 "
        "and 4.",
    ]
    return header, interleave_contexts(streams)


# gap513.txt

def gap_file(rng):
    streams = []
    plans = [
        (0, 2, [0, 1, 514, 515, 1029], "gap of 513 periods"),
        (1, 4, [0, 1, 2, 515, 516, 1030], "gaps of 513 and 514 periods"),
        (2, 3, [0, 1, 513, 1025, 1026, 1538], "gaps of 512 periods"),
        (3, 4, [0, 1, 2, 516, 1028, 1029, 1030, 1542], "gaps of 514 and 512"),
    ]
    for ctx, depth, periods, label in plans:
        stream = Stream(rng, ctx, 8)
        cfg = stream.config(depth)
        if ctx == 1:
            cfg.kmask = SFN_WORD
            cfg.kval = sfn_word(stream.sfn(periods[0]))
            label += ", all SFN bits known"
        cfg.notes.append(f"ctx {ctx}: depth {depth}, {label}")
        items = [cfg]
        for index, period in enumerate(periods):
            previous = periods[index - 1] if index else None
            gap = "" if previous is None else \
                f", {period - previous} periods after the last"
            # Weak periods after a gap lean on the stored ones
            after_gap = previous is not None and period - previous > 1
            esn0 = -11.0 if after_gap else -7.0
            items.append(stream.job(period, awgn(esn0, rng),
                                    f"Es/N0 {esn0:.2f} dB{gap}"))
        streams.append(items)
    # A new commit between the gap's ends: nothing stored is combined
    stream = Stream(rng, 4, 8)
    items = [stream.config(3)]
    items[0].notes.append("ctx 4: depth 3, re-committed across a gap of 513")
    items.append(stream.job(0, awgn(-7.0, rng), "Es/N0 -7.00 dB"))
    items.append(stream.job(1, awgn(-7.0, rng), "Es/N0 -7.00 dB"))
    recommit = stream.config(3)
    recommit.notes.append("ctx 4: same configuration committed again, "
                          "which empties the store")
    items.append(recommit)
    items.append(stream.job(514, awgn(-7.0, rng),
                            "Es/N0 -7.00 dB, 513 periods after the last"))
    streams.append(items)
    header = [
        "Tag gaps of 512 to 514 periods. Tags count periods modulo 512, so "
        "a stored period 513 periods back has the tag of the period "
        "before and an SFN exactly 2 lower modulo 1024.",
        "With the MIB unchanged such periods combine correctly, and after "
        "a commit they are not combined at all.",
    ]
    return header, interleave_contexts(streams)


FILES = [
    ("combine.txt", combine_file),
    ("hypothesis_crc.txt", hypothesis_crc_file),
    ("lmax64.txt", lmax_file),
    ("gap513.txt", gap_file),
]


# Runs on the RTL testbench

def parse_records(log_text):
    return [match for match in RECORD_LINE.finditer(log_text)]


def run_case(vtb, path, log_path, seed=1):
    command = [vtb, "+test=cases_cfg", f"+cases={path}", f"+seed={seed}",
               "+verbose", "+max_cycles=100000000"]
    with open(log_path, "w") as log:
        completed = subprocess.run(command, stdout=log,
                                   stderr=subprocess.STDOUT, cwd=REPO,
                                   timeout=3600)
    return completed.returncode


def compare(predictions, records):
    """Differences between the float reference and the records seen."""
    pending = {}
    for prediction in predictions:
        pending.setdefault(prediction.ctx, []).append(prediction)
    differences = []
    for match in records:
        ctx = int(match.group(2))
        if not pending.get(ctx):
            differences.append(f"record without a job: {match.group(0)}")
            continue
        want = pending[ctx].pop(0)
        seen = dict(status=match.group(1), tag=int(match.group(3)),
                    gen=int(match.group(4)), nu=int(match.group(5)),
                    hyp=int(match.group(6)), run=int(match.group(7)),
                    acc=int(match.group(8)),
                    payload=int(match.group(11), 16))
        fields = ["status", "tag", "gen", "run"]
        if want.status == "DECODED":
            fields += ["nu", "hyp", "acc", "payload"]
        wrong = [f"{name} {seen[name]} (reference {getattr(want, name)})"
                 for name in fields if seen[name] != getattr(want, name)]
        if wrong:
            differences.append(
                f"ctx {ctx} tag {want.tag} span {want.span}: " +
                ", ".join(wrong))
    for ctx, left in pending.items():
        for prediction in left:
            differences.append(f"ctx {ctx} tag {prediction.tag}: no record")
    return differences


def check_file(vtb, path, logs):
    name = os.path.basename(path)
    log_path = os.path.join(logs, name.replace(".txt", ".log"))
    status = run_case(vtb, path, log_path)
    text = open(log_path).read()
    passed = status == 0 and re.search(r"^TEST PASSED", text, re.M)
    summary = re.search(r"^\d+ jobs accepted, .*$", text, re.M)
    payloads = re.search(r"^DECODED records with the payload sent.*$",
                         text, re.M)
    items = read_items(path)
    predictions = Reference().run(items)
    records = parse_records(text)
    differences = compare(predictions, records)
    print(f"{name}: {'TEST PASSED' if passed else 'FAILED'} "
          f"(log {os.path.relpath(log_path, REPO)})")
    if summary:
        print(f"  {summary.group(0)}")
    if payloads:
        print(f"  {payloads.group(0)}")
    if not passed:
        for line in re.findall(r"^(?:ERROR|%Error|%Fatal).*$", text,
                               re.M)[:10]:
            print(f"  {line}")
    multi = sum(1 for p in predictions if p.span > 0)
    print(f"  float reference: {len(predictions)} jobs, {multi} combined, "
          f"{len(differences)} records differ")
    for line in differences[:20]:
        print(f"    {line}")
    return bool(passed) and summary is not None, len(differences)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("--only", action="append",
                        help="file name to write or check, can repeat")
    parser.add_argument("--run", action="store_true",
                        help="run the files on the RTL testbench")
    parser.add_argument("--vtb", default=DEFAULT_VTB)
    parser.add_argument("--logs", default=DEFAULT_LOGS)
    args = parser.parse_args()

    files = [(name, build) for name, build in FILES
             if not args.only or name in args.only]
    if args.run:
        if not os.access(args.vtb, os.X_OK):
            print(f"no testbench binary at {args.vtb}")
            return 1
        os.makedirs(args.logs, exist_ok=True)
        failures = 0
        for name, _ in files:
            ok, _ = check_file(args.vtb, os.path.join(args.out, name),
                               args.logs)
            failures += not ok
        print(f"{len(files) - failures} passed, {failures} failed")
        return 1 if failures else 0

    command = f"{SCRIPT} --seed {args.seed}"
    os.makedirs(args.out, exist_ok=True)
    for number, (name, build) in enumerate(FILES):
        if args.only and name not in args.only:
            continue
        rng = np.random.default_rng([args.seed, 100 + number])
        header, items = build(rng)
        annotate(items)
        header = [f"Generated by {command}"] + header
        path = os.path.join(args.out, name)
        write_items(path, header, items)
        if not same_items(read_items(path), items):
            raise RuntimeError(f"{path} does not read back")
        jobs = sum(1 for item in items if isinstance(item, Job))
        print(f"{name}: {jobs} jobs, {os.path.getsize(path)} bytes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
