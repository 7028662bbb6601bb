#!/usr/bin/env python3
# Sensitivity, false detection and measurement accuracy of the SSB synchronizer

import argparse
import os
import subprocess
import sys
import time

# Small matrix products run far slower on many BLAS threads of a busy host
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ssb_float  # noqa: E402
import ssb_tx  # noqa: E402

SLOT = 1700
LEAD = 400
JITTER = 64
MAX_FREQ = 0.45
RMS = 1024.0
MATCH = 64
NOISE_SAMPLES = 15360000

TARGET_CORRECT = 0.90
TARGET_SNR = -4.0
TARGET_WRONG = 0.01
TARGET_FALSE = 1
TARGET_FREQ_RMS = 0.01
TARGET_TIMING = 0.95


class CheckError(Exception):
    pass


# Stimulus

def sensitivity_stream(snr_db, count, seed):
    """count SSBs of random cells in AWGN, one every SLOT samples."""
    rng = np.random.default_rng(seed)
    cells = []
    for i in range(count):
        cells.append(ssb_tx.Cell(
            n_id=int(rng.integers(1008)), i_bar=int(rng.integers(8)),
            timing=i * SLOT + LEAD + int(rng.integers(JITTER)),
            power_db=snr_db, freq=float(rng.uniform(-MAX_FREQ, MAX_FREQ)),
            phase=float(rng.uniform(0, 2 * np.pi)), pbch="random",
            payload_seed=int(rng.integers(1 << 30))))
    x = ssb_tx.mix(count * SLOT + LEAD, cells, noise_db=0.0, seed=seed + 1)
    iq, _ = ssb_tx.quantize(x, rms=RMS)
    return iq, np.zeros(len(iq), np.int64), ssb_tx.truth_of(cells, noise_db=0.0)


def noise_stream(length, seed):
    rng = np.random.default_rng(seed)
    x = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
    iq, _ = ssb_tx.quantize(x, gain=RMS)
    return iq, np.zeros(length, np.int64)


# Records of the testbench

def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def expand(code):
    return (code & 1023) << (code >> 10)


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def parse_record(line):
    words = line.split()
    if len(words) != 3 or words[0] != "REC" or any(len(w) != 32 for w in words[1:]):
        raise CheckError(f"unparsed line: {line.strip()}")
    beat0, beat1 = int(words[1], 16), int(words[2], 16)
    rec = {
        "status": field(beat0, 2, 0), "n_hf": field(beat0, 3, 3),
        "generation": field(beat0, 7, 4), "tag": field(beat0, 11, 8),
        "lmax": field(beat0, 13, 12), "n_id2": field(beat0, 15, 14),
        "n_id1": field(beat0, 24, 16), "i_bar": field(beat0, 27, 25),
        "i_ssb": field(beat0, 30, 28), "n_id": field(beat0, 41, 32),
        "number": field(beat0, 63, 48), "timing": field(beat0, 95, 64),
        "coarse": signed(field(beat0, 111, 96), 16) / 32768,
        "fine": signed(field(beat0, 127, 112), 16) / 32768}
    names = ("pss_metric", "pss_energy", "sss_metric", "sss_norm", "sss_power",
             "sss_coherent", "dmrs_best", "dmrs_second")
    for i, name in enumerate(names):
        rec[name] = expand(field(beat1, 16 * i + 15, 16 * i))
    if rec["status"] not in ssb_float.STATUS_NAMES:
        raise CheckError(f"status {rec['status']} in {line.strip()}")
    return rec


def rtl_records(binary, case_path, seed, log_path):
    if not binary or not os.access(binary, os.X_OK):
        raise CheckError(f"testbench binary {binary} not found")
    cmd = [binary, "+test=cases", f"+cases={case_path}", f"+seed={seed}"]
    with open(log_path, "w") as log:
        done = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT)
    records, passed = [], False
    with open(log_path) as log:
        for line in log:
            if line.startswith("REC"):
                records.append(parse_record(line))
            elif line.startswith("TEST PASSED"):
                passed = True
    if done.returncode != 0 or not passed:
        raise CheckError(f"testbench failed (exit {done.returncode}), see {log_path}")
    return records


def run_records(iq, tags, truth, cfg, args, name, seed):
    """Float records, and testbench records when a binary is given."""
    out = {"float": ssb_float.run(iq, tags, cfg)}
    if args.binary:
        os.makedirs(args.build, exist_ok=True)
        path = os.path.join(args.build, f"{name}.txt")
        ssb_tx.write_case(path, iq, tags, truth, cfg=cfg, rate=2)
        out["testbench"] = rtl_records(args.binary, path, seed,
                                 os.path.join(args.build, f"{name}.log"))
    return out


# Figures

def score(records, truth):
    """Correct, wrong and duplicate DETECTED records against the inserted SSBs."""
    timings = np.array([t[0] for t in truth])
    found = {}
    wrong = duplicates = detected = 0
    for rec in records:
        if rec["status"] != ssb_float.DETECTED:
            continue
        detected += 1
        i = int(np.argmin(np.abs(timings - rec["timing"])))
        timing, n_id, i_bar, freq, _ = truth[i]
        if abs(rec["timing"] - timing) > MATCH or rec["n_id"] != n_id or rec["i_bar"] != i_bar:
            wrong += 1
        elif i in found:
            duplicates += 1
        else:
            found[i] = rec
    freq_err, hits = [], 0
    for i, rec in found.items():
        err = rec["coarse"] + rec["fine"] - truth[i][3]
        freq_err.append((err + 1) % 2 - 1)
        hits += abs(rec["timing"] - truth[i][0]) <= 1
    return {"count": len(truth), "correct": len(found), "wrong": wrong,
            "duplicates": duplicates, "detected": detected,
            "freq_rms": float(np.sqrt(np.mean(np.square(freq_err)))) if freq_err else None,
            "timing_hits": hits}


def snr_points(text):
    if ":" in text:
        low, high, step = (float(v) for v in text.split(":"))
        return [round(v, 2) for v in np.arange(low, high + step / 2, step)]
    return [float(v) for v in text.split(",")]


def crossing(points, rates, target):
    """SNR where the rate, followed down from the top, falls below target."""
    pairs = sorted(zip(points, rates), reverse=True)
    if not pairs or pairs[0][1] < target:
        return None
    for (high, above), (low, below) in zip(pairs, pairs[1:]):
        if below < target:
            return high - (high - low) * (above - target) / (above - below)
    return pairs[-1][0]


def stage_false_rates(cfg, count, seed):
    """Noise pass rates of the SSS and DMRS tests, and the PSS per lag."""
    rng = np.random.default_rng(seed)
    sss = np.concatenate([ssb_float.sss_noise_ratios(2000, rng, nid2=i % 3)
                          for i in range(count // 2000)])
    dmrs = np.concatenate([ssb_float.dmrs_noise_ratios(2000, rng, n_id=int(rng.integers(1008)))
                           for _ in range(count // 2000)])
    tau = cfg["t_pss"] / 47.9
    return {"sss": float(np.mean(sss * 65536 > cfg["t_sss"])),
            "dmrs": float(np.mean(dmrs * 65536 > cfg["t_dmrs"])),
            "pss_lag": 3 * np.exp(-tau) * (1 + tau),
            "sss_q": np.quantile(sss, [0.5, 0.99, 0.999]) * 65536,
            "dmrs_q": np.quantile(dmrs, [0.5, 0.99, 0.999]) * 65536}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", help="testbench binary; float model alone without it")
    parser.add_argument("--build", default="build_vpy/sens")
    parser.add_argument("--snr", default="-10:0:0.5", help="low:high:step or a list")
    parser.add_argument("--count", type=int, default=1000,
                        help="SSBs per SNR point, 0 for the noise run alone")
    parser.add_argument("--noise", type=int, default=NOISE_SAMPLES, help="noise-only samples")
    parser.add_argument("--stage-grids", type=int, default=200000,
                        help="noise grids for the SSS and DMRS false-pass rates")
    parser.add_argument("--t-pss", type=int, default=960)
    parser.add_argument("--t-sss", type=int, default=6554)
    parser.add_argument("--t-dmrs", type=int, default=25500)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--quick", action="store_true",
                        help="short run: -4 and 0 dB, 200 SSBs, 10 %% of the noise")
    args = parser.parse_args()
    if args.quick:
        args.snr, args.count = "-4,0", 200
        args.noise, args.stage_grids = NOISE_SAMPLES // 10, 20000

    cfg = {"enable": 1, "lmax": 8, "mask": 7, "window": 8, "advance": 9,
           "t_pss": args.t_pss, "t_sss": args.t_sss, "t_dmrs": args.t_dmrs}
    points = snr_points(args.snr)
    started = time.time()
    failures = []
    try:
        table = {}
        for index, snr in enumerate(points if args.count else []):
            seed = args.seed * 1000 + index
            iq, tags, truth = sensitivity_stream(snr, args.count, seed)
            results = run_records(iq, tags, truth, cfg, args, f"sens_{snr:+.1f}", seed)
            table[snr] = {model: score(recs, truth) for model, recs in results.items()}

        models = list(table[points[0]]) if table else []
        for model in models:
            print(f"{model} model, {args.count} SSBs per point, thresholds "
                  f"{args.t_pss} {args.t_sss} {args.t_dmrs}")
            print("  SNR dB  correct  wrong/DETECTED  duplicates")
            for snr in points:
                s = table[snr][model]
                share = s["wrong"] / s["detected"] if s["detected"] else 0.0
                print(f"  {snr:6.1f}  {s['correct'] / s['count']:7.3f}  "
                      f"{share:8.4f} ({s['wrong']}/{s['detected']})  {s['duplicates']}")
                if share > TARGET_WRONG:
                    failures.append(f"{model}: wrong among DETECTED {share:.4f} at {snr} dB")
            rates = [table[snr][model]["correct"] / args.count for snr in points]
            knee = crossing(points, rates, TARGET_CORRECT)
            knee_text = "none" if knee is None else f"{knee:.2f} dB"
            print(f"  90 % correct down to {knee_text} (target {TARGET_SNR} dB or lower)")
            if TARGET_SNR in points:
                rate = rates[points.index(TARGET_SNR)]
                if rate < TARGET_CORRECT:
                    failures.append(f"{model}: {rate:.3f} correct at {TARGET_SNR} dB")
            if 0.0 in points:
                s = table[0.0][model]
                hit = s["timing_hits"] / s["count"]
                print(f"  at 0 dB: offset error {s['freq_rms']:.5f} SCS rms (target "
                      f"{TARGET_FREQ_RMS}), timing within 1 sample {hit:.3f} "
                      f"(target {TARGET_TIMING})")
                if s["freq_rms"] is None or s["freq_rms"] > TARGET_FREQ_RMS:
                    failures.append(f"{model}: offset error {s['freq_rms']} at 0 dB")
                if hit < TARGET_TIMING:
                    failures.append(f"{model}: timing hits {hit:.3f} at 0 dB")

        if args.noise:
            iq, tags = noise_stream(args.noise, args.seed + 7)
            results = run_records(iq, tags, [], cfg, args, "noise", args.seed + 7)
            stages = stage_false_rates(cfg, args.stage_grids, args.seed + 9)
            for model, recs in results.items():
                counts = {name: sum(r["status"] == code for r in recs)
                          for code, name in ssb_float.STATUS_NAMES.items()}
                found = counts["DETECTED"]
                limit = TARGET_FALSE * args.noise / NOISE_SAMPLES
                print(f"{model} model, noise only, {args.noise} samples: "
                      f"{len(recs)} records {counts}, DETECTED {found} "
                      f"(target at most {limit:g})")
                if found > limit:
                    failures.append(f"{model}: {found} DETECTED in noise")
                # With few candidates the per-lag bound stands in for the rate
                rate = max(len(recs) / args.noise, stages["pss_lag"])
                expected = rate * NOISE_SAMPLES * stages["sss"] * stages["dmrs"]
                print(f"  candidates per sample {len(recs) / args.noise:.3g} "
                      f"(per-lag bound {stages['pss_lag']:.3g}), SSS noise pass "
                      f"{stages['sss']:.3g}, DMRS noise pass {stages['dmrs']:.3g}, "
                      f"expected DETECTED in {NOISE_SAMPLES} samples {expected:.3g}")
                print(f"  noise quantiles 50/99/99.9 %: SSS {np.round(stages['sss_q'])}, "
                      f"DMRS {np.round(stages['dmrs_q'])}")
    except CheckError as error:
        print(f"ERROR {error}")
        return 2
    print(f"run time {time.time() - started:.0f} s")
    for failure in failures:
        print(f"FAIL {failure}")
    print("FAIL" if failures else "PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
