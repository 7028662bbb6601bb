# PBCH transmit chain, AWGN channel and LLR quantizer for test stimulus

from functools import lru_cache

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPBCHPRBS import nrPBCHPRBS
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

E = 864
N = 512
K = 56
A = 32
NMAX = 9

BEATS = 108
LLRS_PER_BEAT = 8
LLR_BITS = 6
LLR_MIN = -32
LLR_MAX = 31

# With the exact LLR below, the mean |LLR| at 0 dB Es/N0 is 2.333, so this
# scale puts it at 8.0 after quantization.
DEFAULT_SCALE = 3.43

LMAX_VALUES = (4, 8, 64)

# TS 38.212 Table 7.1.1-1
PAYLOAD_PATTERN = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
                   9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28,
                   29, 31)

# Payload bit positions in TS 38.212 section 7.1.1 order
PAY_SFN_HIGH = 1
PAY_SCS = 7
PAY_SSB_SC_OFFSET = 8
PAY_DMRS = 12
PAY_PDCCH = 13
PAY_BARRED = 21
PAY_INTRA = 22
PAY_SPARE = 23
PAY_SFN_LOW = 24
PAY_HRF = 28
PAY_EXTRA = 29


def nu_bits(lmax):
    if lmax not in LMAX_VALUES:
        raise ValueError(f"Lmax {lmax} is not 4, 8 or 64")
    return 2 if lmax == 4 else 3


def nu_count(lmax):
    return 1 << nu_bits(lmax)


def put_field(bits, first, width, value):
    for offset in range(width):
        bits[first + offset] = (value >> (width - 1 - offset)) & 1


def get_field(bits, first, width):
    value = 0
    for offset in range(width):
        value = (value << 1) | int(bits[first + offset])
    return value


# Payload from fields

def make_payload(sfn, hrf, lmax, ssb_index=0, k_ssb=0, scs_common=0,
                 pdcch_config_sib1=0, dmrs_type_a=0, cell_barred=0,
                 intra_freq=0, spare=0):
    """Return the 32 payload bits, index j holding bit a-bar j."""
    nu_bits(lmax)
    if not 0 <= sfn < 1024:
        raise ValueError(f"SFN {sfn} out of range")
    if lmax == 64:
        if not 0 <= ssb_index < 64 or not 0 <= k_ssb < 16:
            raise ValueError("SSB index or k_SSB out of range for Lmax 64")
    elif not 0 <= ssb_index < lmax or not 0 <= k_ssb < 32:
        raise ValueError("SSB index or k_SSB out of range")

    bits = np.zeros(A, dtype=np.uint8)
    put_field(bits, PAY_SFN_HIGH, 6, sfn >> 4)
    bits[PAY_SCS] = scs_common
    put_field(bits, PAY_SSB_SC_OFFSET, 4, k_ssb & 15)
    bits[PAY_DMRS] = dmrs_type_a
    put_field(bits, PAY_PDCCH, 8, pdcch_config_sib1)
    bits[PAY_BARRED] = cell_barred
    bits[PAY_INTRA] = intra_freq
    bits[PAY_SPARE] = spare
    put_field(bits, PAY_SFN_LOW, 4, sfn & 15)
    bits[PAY_HRF] = hrf
    if lmax == 64:
        put_field(bits, PAY_EXTRA, 3, ssb_index >> 3)
    else:
        bits[PAY_EXTRA] = k_ssb >> 4
    return bits


def payload_sfn(payload):
    return (get_field(payload, PAY_SFN_HIGH, 6) << 4) | \
        get_field(payload, PAY_SFN_LOW, 4)


def payload_to_word(payload):
    return sum(int(bit) << j for j, bit in enumerate(payload))


def word_to_payload(word):
    return np.array([(word >> j) & 1 for j in range(A)], dtype=np.uint8)


# Payload interleaving

def payload_positions():
    """Position in the interleaved block of every payload bit."""
    j_sfn, j_hrf, j_ssb, j_other = 0, 10, 11, 14
    positions = []
    for i in range(A):
        if PAY_SFN_HIGH <= i < PAY_SFN_HIGH + 6 or \
                PAY_SFN_LOW <= i < PAY_SFN_LOW + 4:
            positions.append(PAYLOAD_PATTERN[j_sfn])
            j_sfn += 1
        elif i == PAY_HRF:
            positions.append(PAYLOAD_PATTERN[j_hrf])
        elif i >= PAY_EXTRA:
            positions.append(PAYLOAD_PATTERN[j_ssb])
            j_ssb += 1
        else:
            positions.append(PAYLOAD_PATTERN[j_other])
            j_other += 1
    return np.array(positions)


PAYLOAD_POSITIONS = payload_positions()


def interleave_payload(payload):
    block = np.zeros(A, dtype=np.uint8)
    block[PAYLOAD_POSITIONS] = payload
    return block


# Scrambling sequences

@lru_cache(maxsize=64)
def gold_sequence(cell_id):
    """c(0) to c(8 * 864 - 1) for c_init = cell ID, read only."""
    sequence = np.asarray(nrPBCHPRBS(cell_id, 0, 8 * E), dtype=np.uint8)
    sequence.setflags(write=False)
    return sequence


def unscrambled_positions(lmax):
    """Interleaved positions that the first scrambling skips."""
    skipped = [PAYLOAD_POSITIONS[PAY_SFN_LOW + 1],
               PAYLOAD_POSITIONS[PAY_SFN_LOW + 2],
               PAYLOAD_POSITIONS[PAY_HRF]]
    if lmax == 64:
        skipped += list(PAYLOAD_POSITIONS[PAY_EXTRA:])
    return set(int(position) for position in skipped)


def first_scrambling_sequence(cell_id, lmax, v):
    skipped = unscrambled_positions(lmax)
    offset = v * (A - len(skipped))
    c = gold_sequence(cell_id)
    s = np.zeros(A, dtype=np.uint8)
    j = 0
    for i in range(A):
        if i not in skipped:
            s[i] = c[j + offset]
            j += 1
    return s


def scramble_payload(block, cell_id, lmax):
    v = 2 * int(block[PAYLOAD_POSITIONS[PAY_SFN_LOW + 1]]) + \
        int(block[PAYLOAD_POSITIONS[PAY_SFN_LOW + 2]])
    return block ^ first_scrambling_sequence(cell_id, lmax, v)


def pbch_scrambling_sequence(cell_id, nu):
    return gold_sequence(cell_id)[nu * E:(nu + 1) * E]


# Coding chain

def crc_block(payload, cell_id, lmax):
    """The 56 bits that enter the polar encoder (before input interleaving)."""
    block = scramble_payload(interleave_payload(payload), cell_id, lmax)
    return nrCRCEncode(block.astype(int), "24C")[:, 0].astype(np.uint8)


def encode_bch(payload, cell_id, lmax):
    """Rate-matched code bits e_0 to e_863 before PBCH scrambling."""
    crc_bits = crc_block(payload, cell_id, lmax).astype(int)
    codeword = nrPolarEncode(crc_bits, E, nmax=NMAX, iil=True)
    return nrRateMatchPolar(codeword, K, E, ibil=False).astype(np.uint8)


def pbch_bits(payload, cell_id, lmax, nu):
    """Scrambled code bits as they are mapped to QPSK."""
    if not 0 <= nu < nu_count(lmax):
        raise ValueError(f"nu {nu} out of range for Lmax {lmax}")
    return encode_bch(payload, cell_id, lmax) ^ \
        pbch_scrambling_sequence(cell_id, nu)


# Channel and demapper

def qpsk(bits):
    bits = np.asarray(bits, dtype=np.float64)
    return ((1 - 2 * bits[..., 0::2]) + 1j * (1 - 2 * bits[..., 1::2])) \
        / np.sqrt(2)


def awgn_llr(bits, esn0_db, rng):
    """Exact LLRs of QPSK over complex AWGN at unit symbol energy.

    For a component y = (1 - 2b) / sqrt(2) + w with w of variance N0 / 2,
    the LLR is 2 * sqrt(2) * y / N0 (4 * y / N0 scaled by the 1 / sqrt(2)
    amplitude). bits can be a single block or a batch of blocks.
    """
    symbols = qpsk(bits)
    n0 = 10.0 ** (-esn0_db / 10.0)
    noise = rng.standard_normal(symbols.shape) + \
        1j * rng.standard_normal(symbols.shape)
    received = symbols + np.sqrt(n0 / 2) * noise
    llr = np.empty(symbols.shape[:-1] + (2 * symbols.shape[-1],))
    llr[..., 0::2] = received.real
    llr[..., 1::2] = received.imag
    return 2 * np.sqrt(2) * llr / n0


def quantize(llr, scale=DEFAULT_SCALE):
    """Round half up, then saturate to the 6-bit range."""
    scaled = np.floor(np.asarray(llr) * scale + 0.5)
    return np.clip(scaled, LLR_MIN, LLR_MAX).astype(np.int64)


# Directed inputs

def noiseless_llr(bits, amplitude):
    if not 0 < amplitude <= LLR_MAX:
        raise ValueError(f"amplitude {amplitude} out of range")
    return np.where(np.asarray(bits) == 0, amplitude, -amplitude) \
        .astype(np.int64)


def full_scale_llr(bits):
    return np.where(np.asarray(bits) == 0, LLR_MAX, LLR_MIN).astype(np.int64)


def constant_llr(value):
    return np.full(E, value, dtype=np.int64)


def zero_llr():
    return constant_llr(0)


def alternating_llr(first=LLR_MIN, second=LLR_MAX):
    llr = np.empty(E, dtype=np.int64)
    llr[0::2] = first
    llr[1::2] = second
    return llr


# Beats

def pack_beat(llr):
    llr = np.asarray(llr, dtype=np.int64)
    if llr.shape != (LLRS_PER_BEAT,):
        raise ValueError("expected 8 LLRs")
    if llr.min() < LLR_MIN or llr.max() > LLR_MAX:
        raise ValueError("LLR outside the 6-bit range")
    return sum(int(field) << (LLR_BITS * k)
               for k, field in enumerate(llr & 0x3F))


def pack_beats(llr):
    llr = np.asarray(llr, dtype=np.int64)
    if llr.shape != (E,):
        raise ValueError("expected 864 LLRs")
    return [pack_beat(row) for row in llr.reshape(BEATS, LLRS_PER_BEAT)]


def unpack_beats(beats):
    llr = []
    for beat in beats:
        for k in range(LLRS_PER_BEAT):
            field = (beat >> (LLR_BITS * k)) & 0x3F
            llr.append(field - 64 if field & 0x20 else field)
    return np.array(llr, dtype=np.int64)
