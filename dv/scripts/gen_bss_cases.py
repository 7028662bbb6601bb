#!/usr/bin/env python3
# Case files of the SSB synchronizer's directed and load tests

import argparse
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ssb_float  # noqa: E402
import ssb_tx  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

LEAD = 400
TAIL = 300
SPACING = 1200
RMS = 256.0
WINDOW = 8


def spaced(first, count, spacing=SPACING):
    return [first + i * spacing for i in range(count)]


def stream_end(cells):
    return max(cell.span[1] for cell in cells) + TAIL


# Directed cases, each returns cells, cfg, rate, bp and extra settings

def case_ids():
    timings = [LEAD, LEAD + SPACING + 1, LEAD + 2 * SPACING, LEAD + 3 * SPACING + 1]
    rows = ((0, 0, 0.45), (1, 3, -0.2), (2, 5, 0.1), (1007, 7, -0.45))
    cells = [ssb_tx.Cell(n_id=n, i_bar=i, timing=t, freq=f, phase=0.3 * k)
             for k, ((n, i, f), t) in enumerate(zip(rows, timings))]
    return dict(cells=cells, cfg={}, rate=2, bp=10,
                note="N_ID 0, 1, 2 and 1007: every N_ID2 and every v, i_bar 0 and 7")


def case_lmax4():
    t = spaced(LEAD, 2)
    cells = [ssb_tx.Cell(n_id=500, i_bar=6, lmax=4, timing=t[0], freq=0.3),
             ssb_tx.Cell(n_id=333, i_bar=1, lmax=4, timing=t[1] + 1, freq=-0.1)]
    return dict(cells=cells, cfg={"lmax": 4}, rate=16,
                note="Lmax 4: i_SSB 2 with n_hf 1, then i_SSB 1 with n_hf 0")


def case_lmax64():
    t = spaced(LEAD, 2)
    cells = [ssb_tx.Cell(n_id=862, i_bar=7, lmax=64, ssb_index=63, timing=t[0] + 1,
                         freq=0.25),
             ssb_tx.Cell(n_id=45, i_bar=0, lmax=64, ssb_index=8, timing=t[1],
                         freq=-0.3)]
    return dict(cells=cells, cfg={"lmax": 64}, rate=2,
                note="Lmax 64: SSB indices 63 and 8")


def case_advance0():
    cells = [ssb_tx.Cell(n_id=211, i_bar=2, timing=LEAD + 1, freq=0.45)]
    return dict(cells=cells, cfg={"advance": 0}, rate=8, note="advance 0")


def case_advance17():
    cells = [ssb_tx.Cell(n_id=778, i_bar=4, timing=LEAD, freq=-0.45)]
    return dict(cells=cells, cfg={"advance": 17}, rate=8, note="advance 17")


def case_window():
    # The later cell is 1 dB stronger, so at W apart its peak takes over the
    # search, and at W + 1 apart its lag at b + W is only a sidelobe.
    first, second = LEAD, LEAD + SPACING + 200
    cells = [ssb_tx.Cell(n_id=30, i_bar=1, timing=first, freq=0.1),
             ssb_tx.Cell(n_id=600, i_bar=2, timing=first + WINDOW, freq=0.1, power_db=1.0),
             ssb_tx.Cell(n_id=30, i_bar=1, timing=second, freq=-0.1),
             ssb_tx.Cell(n_id=600, i_bar=2, timing=second + WINDOW + 1, freq=-0.1,
                         power_db=1.0)]
    return dict(cells=cells, cfg={"window": WINDOW}, rate=2,
                note="two cells of N_ID2 0 at W and at W + 1 samples apart")


def case_channel():
    t = spaced(LEAD, 2, SPACING + 20)
    echo = ((1.0, 0), (0.6 * np.exp(1j), WINDOW + 4))
    short = ((0.9, 0), (0.45j, 4))
    cells = [ssb_tx.Cell(n_id=123, i_bar=3, timing=t[0], freq=0.2, taps=echo),
             ssb_tx.Cell(n_id=124, i_bar=6, timing=t[1] + 1, freq=-0.2, taps=short)]
    return dict(cells=cells, cfg={}, rate=4,
                note="an echo 12 samples after the main path, then a 4-sample two-tap channel")


def case_single():
    cells = [ssb_tx.Cell(n_id=999, i_bar=5, timing=LEAD + 1, freq=-0.05)]
    return dict(cells=cells, cfg={}, rate=16, note="one SSB and nothing after it")


def case_segment():
    # The change comes after the first candidate is reported and before its
    # last sample, so its job must end TRUNCATED.
    first = LEAD
    change = first + 700
    cells = [ssb_tx.Cell(n_id=77, i_bar=0, timing=first, freq=0.15),
             ssb_tx.Cell(n_id=78, i_bar=1, timing=change + LEAD, freq=-0.15)]
    return dict(cells=cells, cfg={}, rate=2, changes=[(change, 3)],
                note="a segment change inside the first SSB's job, tag 0 then 3")


def case_fullscale():
    # Constant full scale saturates the filter output, an alternating one
    # is rejected by it, and the SSB itself clips at 16 times the usual rms.
    start = 100
    cells = [ssb_tx.Cell(n_id=640, i_bar=3, timing=start + 400 + LEAD, freq=0.35)]
    length = stream_end(cells)
    x = ssb_tx.mix(length, cells)
    iq, _ = ssb_tx.quantize(x, rms=16384.0)
    iq[start:start + 200] = (ssb_tx.IQ_MIN, ssb_tx.IQ_MAX)
    iq[start + 200:start + 400, 0] = np.where(np.arange(200) % 2, ssb_tx.IQ_MAX, ssb_tx.IQ_MIN)
    iq[start + 200:start + 400, 1] = iq[start + 200:start + 400, 0]
    return dict(cells=cells, cfg={}, rate=2, iq=iq,
                note="full-scale constant and alternating input, then a clipped SSB")


def case_zero():
    return dict(cells=[], cfg={}, rate=2, iq=np.zeros((2000, 2), np.int64),
                note="all-zero input, no record")


def case_lsb():
    rng = np.random.default_rng(9)
    return dict(cells=[], cfg={}, rate=2, iq=rng.integers(-1, 2, (2000, 2)),
                note="input of -1, 0 and 1 only, no record")


DIRECTED = {
    "ids": case_ids, "lmax4": case_lmax4, "lmax64": case_lmax64,
    "advance0": case_advance0, "advance17": case_advance17, "window": case_window,
    "channel": case_channel, "single": case_single, "segment": case_segment,
    "fullscale": case_fullscale, "zero": case_zero, "lsb": case_lsb,
}


def lmax_key(cfg):
    return dict(cfg, lmax=cfg.get("lmax", 8))


def describe(records):
    lines = []
    for r in records:
        text = (f"float model: {ssb_float.STATUS_NAMES[r['status']]} timing {r['timing']} "
                f"n_id2 {r['n_id2']} tag {r['tag']}")
        if "n_id" in r:
            text += f" n_id {r['n_id']}"
        if "i_bar" in r:
            text += f" i_bar {r['i_bar']}"
        lines.append(text)
    return lines or ["float model: no record"]


def write_directed(name, case, folder):
    cells = case["cells"]
    if "iq" in case:
        iq = case["iq"]
    else:
        iq, _ = ssb_tx.quantize(ssb_tx.mix(stream_end(cells), cells), rms=RMS)
    tags = ssb_tx.segment_tags(len(iq), case.get("changes", ()))
    cfg = dict({"enable": 1}, **case["cfg"])
    records = ssb_float.run(iq, tags, lmax_key(cfg))
    comments = [case["note"]] + describe(records)
    path = os.path.join(folder, f"bss_{name}.txt")
    ssb_tx.write_case(path, iq, tags, ssb_tx.truth_of(cells), cfg=cfg,
                      rate=case["rate"], bp=case.get("bp"), comments=comments)
    return path, records


# Load runs: burst case, Lmax, cycles per sample, cells, half frames, note

LOAD_RUNS = {
    "b8": ("B", 8, 8, 2, 2, "case B, two cells, two half frames"),
    "d64": ("D", 64, 2, 1, 1, "case D, one cell, SSBs back to back"),
    "d64x2": ("D", 64, 2, 2, 1, "case D, two cells, two candidates every 1,096 "
              "samples, more than the guaranteed job rate"),
}

def load_case(kind, seed):
    rng = np.random.default_rng(seed)
    case, lmax, rate, cells_count, halves, _ = LOAD_RUNS[kind]
    mu = ssb_tx.BURST_CASES[case][0]
    half = ssb_tx.half_frame_samples(mu)
    cells = []
    for c in range(cells_count):
        n_id = 3 * int(rng.integers(336)) + c
        offset = LEAD + int(rng.integers(200)) + 300 * c
        freq = float(rng.uniform(-0.45, 0.45))
        for h in range(halves):
            for index, timing in enumerate(ssb_tx.burst_timings(case, lmax, offset + h * half)):
                cells.append(ssb_tx.Cell(n_id=n_id, i_bar=index % 8, lmax=lmax,
                                         ssb_index=index, timing=timing, freq=freq,
                                         power_db=-3.0 * c, pbch="random",
                                         payload_seed=int(rng.integers(1 << 30))))
    length = stream_end(cells) + LEAD
    x = ssb_tx.mix(length, cells, noise_db=-10.0, seed=seed + 1)
    iq, _ = ssb_tx.quantize(x, rms=1024.0)
    return cells, iq, {"enable": 1, "lmax": lmax}, rate


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=CASE_DIR, help="folder of the directed cases")
    parser.add_argument("--only", nargs="*", help="directed cases to write")
    parser.add_argument("--big", metavar="FOLDER",
                        help="write the load runs into FOLDER instead")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if args.big:
        os.makedirs(args.big, exist_ok=True)
        for kind in LOAD_RUNS:
            cells, iq, cfg, rate = load_case(kind, args.seed)
            tags = np.zeros(len(iq), np.int64)
            path = os.path.join(args.big, f"bss_load_{kind}.txt")
            truth = ssb_tx.truth_of(cells, noise_db=-10.0)
            levels = " and ".join(f"{snr:g} dB" for snr in sorted({t[4] for t in truth}))
            ssb_tx.write_case(path, iq, tags, truth, cfg=cfg, rate=rate,
                              comments=[f"{LOAD_RUNS[kind][5]}, {len(cells)} SSBs at {levels}"])
            print(f"{path}: {len(iq)} samples, {len(cells)} SSBs")
        return 0

    os.makedirs(args.out, exist_ok=True)
    failed = 0
    for name in args.only or DIRECTED:
        case = DIRECTED[name]()
        path, records = write_directed(name, case, args.out)
        found = {(r["n_id"], r.get("i_bar")) for r in records
                 if r["status"] == ssb_float.DETECTED}
        missing = [c for c in case["cells"] if (c.n_id, c.i_bar) not in found]
        print(f"{os.path.relpath(path)}: {os.path.getsize(path)} bytes, "
              f"{len(records)} records, {len(missing)} of {len(case['cells'])} cells missing")
        if name not in ("window", "segment") and missing:
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
