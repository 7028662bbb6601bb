#!/usr/bin/env python3
# Sensitivity, false detection and measurement accuracy of the SSB synchronizer

import argparse
from concurrent.futures import FIRST_EXCEPTION, ProcessPoolExecutor, wait
import math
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
RATE = 2
NOISE_SAMPLES = 15360000
FLAT_SAMPLES = 1000000
PART_SAMPLES = 500000

# A noise file reaches back far enough for its first owned lag to be tested,
# and on past its last owned lag for that candidate's job to finish.
PART_LEAD = ssb_float.LAG_SETTLE
PART_TAIL = 2048

TARGET_CORRECT = 0.90
TARGET_SNR = -4.0
TARGET_GAP = 0.5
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


def lsb_stream(length, seed):
    rng = np.random.default_rng(seed)
    return rng.integers(-1, 2, (length, 2)).astype(np.int64), np.zeros(length, np.int64)


# Splitting a stream into files

def slot_parts(count, pieces):
    """Cuts on SSB slot boundaries, so every SSB lies whole inside one file."""
    per_part = math.ceil(count / pieces)
    cuts = [i * SLOT for i in range(0, count, per_part)] + [count * SLOT + LEAD]
    return [(start, end, start, end) for start, end in zip(cuts, cuts[1:])]


def even_parts(length, pieces):
    """Overlapping files of a signal-free stream, each owning the lags between its cuts."""
    cuts = [length * i // pieces for i in range(pieces + 1)]
    return [(max(0, start - PART_LEAD), min(length, end + PART_TAIL), start, end)
            for start, end in zip(cuts, cuts[1:])]


def piece_count(length, processes):
    return max(processes, math.ceil(length / PART_SAMPLES))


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


def mismatch_case(lines, case_path, seed):
    """Short case of the first mismatch or hang in a testbench log, or None."""
    index = -1
    for number, line in enumerate(lines):
        if line.startswith("REC"):
            index += 1
        elif line.startswith("ERROR") and "differs from the model" in line:
            after = [text.strip() for text in lines[number + 1:number + 5]]
            seen = [text for text in after if text.startswith("seen")]
            model = [text for text in after if text.startswith("model")]
            return "\n".join([f"seed {seed}", f"file {case_path}", f"record index {index}",
                              "expected " + " | ".join(m[5:].strip() for m in model),
                              "seen     " + " | ".join(s[4:].strip() for s in seen)])
        elif "watchdog" in line:
            return "\n".join([f"seed {seed}", f"file {case_path}", f"record index {index + 1}",
                              "expected a record for the next candidate of the model",
                              "seen     " + line[line.index("watchdog"):].strip()])
    return None


def rtl_records(binary, case_path, samples, seed, log_path):
    if not binary or not os.access(binary, os.X_OK):
        raise CheckError(f"testbench binary {binary} not found")
    cycles = RATE * samples + 2000000
    cmd = [binary, "+test=cases", f"+cases={case_path}", f"+seed={seed}",
           f"+max_cycles={cycles}"]
    # The host is shared, so the limit allows for a small fraction of the usual speed
    timeout = 600 + samples / 1000
    try:
        with open(log_path, "w") as log:
            done = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        raise CheckError(f"testbench timed out after {timeout:.0f} s, see {log_path}")
    with open(log_path) as log:
        lines = log.readlines()

    case = mismatch_case(lines, case_path, seed)
    if case:
        with open(log_path + ".case", "w") as out:
            out.write(case + "\n")
        raise CheckError(f"testbench failed, see {log_path}\n{case}")
    if done.returncode != 0 or not any(text.startswith("TEST PASSED") for text in lines):
        errors = [text.strip() for text in lines
                  if text.startswith("ERROR") or "%Error" in text][:3]
        raise CheckError(f"testbench failed (exit {done.returncode}), see {log_path}"
                         + "".join(f"\n  {e}" for e in errors))

    records = [parse_record(text) for text in lines if text.startswith("REC")]
    summary = [text for text in lines if text.startswith("summary:")]
    if len(summary) != 1:
        raise CheckError(f"no summary line in {log_path}")
    words = summary[0].split()
    try:
        sent, count = int(words[1]), int(words[5])
        candidates = int(words[3])
    except (IndexError, ValueError):
        raise CheckError(f"unparsed line: {summary[0].strip()}")
    if sent != samples or count != len(records):
        raise CheckError(f"{log_path}: {sent} samples and {count} records in the summary, "
                         f"{samples} samples sent and {len(records)} REC lines")
    return records, candidates


# One file on both models, in a worker process

def run_part(job):
    os.makedirs(os.path.dirname(job["path"]), exist_ok=True)
    ssb_tx.write_case(job["path"], job["iq"], job["tags"], job["truth"], cfg=job["cfg"],
                      rate=RATE)
    out = {"float": ssb_float.run(job["iq"], job["tags"], job["cfg"])}
    if job["binary"]:
        out["rtl"], out["candidates"] = rtl_records(
            job["binary"], job["path"], len(job["iq"]), job["seed"], job["path"][:-4] + ".log")
    return out


def make_jobs(name, iq, tags, truth, parts, args, seed):
    jobs = []
    for index, (first, last, start, end) in enumerate(parts):
        inside = [(row[0] - first,) + tuple(row[1:]) for row in truth
                  if start <= row[0] < end]
        jobs.append({"path": os.path.join(args.build, name, f"part{index:02d}.txt"),
                     "iq": iq[first:last], "tags": tags[first:last], "truth": inside,
                     "cfg": args.cfg, "binary": args.binary,
                     "seed": seed * 100 + index, "first": first, "own": (start, end)})
    return jobs


def owned(records, first, own):
    """Records of one file in stream indices, those whose lag the file owns."""
    out = []
    for rec in records:
        rec = dict(rec, timing=rec["timing"] + first)
        if own[0] <= rec["timing"] + ssb_float.LAG_TO_START < own[1]:
            out.append(rec)
    return out


class Runner:
    """Runs every file of every stream on a pool, collecting records per stream."""

    def __init__(self, processes):
        self.pool = ProcessPoolExecutor(max_workers=processes)
        self.pending = {}
        self.streams = {}

    def submit(self, key, jobs):
        self.streams[key] = {"records": {}, "candidates": 0}
        for job in jobs:
            future = self.pool.submit(run_part, job)
            self.pending[future] = (key, job["first"], job["own"])

    def collect(self):
        try:
            while self.pending:
                done, _ = wait(self.pending, return_when=FIRST_EXCEPTION)
                for future in done:
                    key, first, own = self.pending.pop(future)
                    out = future.result()
                    self.streams[key]["candidates"] += out.pop("candidates", 0)
                    for model, recs in out.items():
                        self.streams[key]["records"].setdefault(model, []).extend(
                            owned(recs, first, own))
        finally:
            self.pool.shutdown(wait=not self.pending, cancel_futures=True)
        for stream in self.streams.values():
            for recs in stream["records"].values():
                recs.sort(key=lambda r: r["timing"])
        self.candidates = {key: s["candidates"] for key, s in self.streams.items()}
        return {key: s["records"] for key, s in self.streams.items()}


# Figures

def score(records, truth):
    """Correct, wrong and duplicate DETECTED records against the inserted SSBs."""
    timings = np.array([t[0] for t in truth])
    found = {}
    wrong = duplicates = detected = hits = 0
    freq_err = []
    for rec in records:
        if rec["status"] != ssb_float.DETECTED:
            continue
        detected += 1
        i = int(np.argmin(np.abs(timings - rec["timing"])))
        timing, n_id, i_bar, freq, _ = truth[i]
        near = abs(rec["timing"] - timing) <= MATCH
        if near:
            err = rec["coarse"] + rec["fine"] - freq
            freq_err.append((err + 1) % 2 - 1)
            hits += abs(rec["timing"] - timing) <= 1
        if not near or rec["n_id"] != n_id or rec["i_bar"] != i_bar:
            wrong += 1
        elif i in found:
            duplicates += 1
        else:
            found[i] = rec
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
            "pss_lag": 3 * np.exp(-tau) * (1 + tau)}


class Verdicts:
    """SUMMARY lines, judged or only indicative."""

    def __init__(self, target, indicative):
        self.target = target
        self.indicative = indicative
        self.missed = []

    def check(self, figure, value, requirement, met):
        if value is None:
            met = False
        verdict = "INDICATIVE" if self.indicative else ("PASS" if met else "FAIL")
        text = "none" if value is None else value
        print(f"SUMMARY {self.target}: {figure} {text}, requirement {requirement}: {verdict}")
        if not met and not self.indicative:
            self.missed.append(figure)

    def note(self, figure, value):
        print(f"SUMMARY {self.target}: {figure} {value}, reference")


def status_counts(records):
    return {name: sum(r["status"] == code for r in records)
            for code, name in ssb_float.STATUS_NAMES.items()}


# Runs

def sensitivity(args, runner, points, count, key_name):
    """Submit one stream per SNR point, return the truth of each."""
    truths = {}
    for index, snr in enumerate(points):
        seed = args.seed * 1000 + index
        iq, tags, truth = sensitivity_stream(snr, count, seed)
        parts = slot_parts(count, piece_count(len(iq), args.processes))
        name = f"{key_name}_{snr:+.1f}"
        runner.submit(snr, make_jobs(name, iq, tags, truth, parts, args, seed))
        truths[snr] = truth
    return truths


def sens_table(points, count, truths, results):
    table = {snr: {model: score(recs, truths[snr]) for model, recs in results[snr].items()}
             for snr in points}
    models = list(table[points[0]])
    for model in models:
        print(f"{label(model)}, {count} SSBs per point")
        print("  SNR dB  correct  DETECTED  wrong/DETECTED    duplicates")
        for snr in points:
            s = table[snr][model]
            share = s["wrong"] / s["detected"] if s["detected"] else 0.0
            print(f"  {snr:6.1f}  {s['correct'] / s['count']:7.3f}  {s['detected']:8d}  "
                  f"{share:7.4f} ({s['wrong']}/{s['detected']})  {s['duplicates']:4d}")
    return table, models


def judged(models):
    return "rtl" if "rtl" in models else "float"


def label(model):
    return "RTL" if model == "rtl" else "float model"


def run_sens(args, verdicts):
    points = snr_points(args.snr)
    runner = Runner(args.processes)
    truths = sensitivity(args, runner, points, args.count, "sens")
    table, models = sens_table(points, args.count, truths, runner.collect())
    knees = {}
    for model in models:
        rates = [table[snr][model]["correct"] / args.count for snr in points]
        knees[model] = crossing(points, rates, TARGET_CORRECT)
    model = judged(models)
    knee = knees[model]
    verdicts.check(f"90 % crossing of the {label(model)}",
                   None if knee is None else f"{knee:.2f} dB", f"{TARGET_SNR} dB or lower",
                   knee is not None and knee <= TARGET_SNR)
    if "rtl" in knees:
        other = knees["float"]
        verdicts.note("90 % crossing of the float model",
                      "none" if other is None else f"{other:.2f} dB")
        gap = None if knee is None or other is None else knee - other
        verdicts.check("RTL minus float model", None if gap is None else f"{gap:+.2f} dB",
                       f"within {TARGET_GAP} dB", gap is not None and abs(gap) <= TARGET_GAP)
    worst, where = 0.0, None
    for snr in points:
        s = table[snr][model]
        share = s["wrong"] / s["detected"] if s["detected"] else 0.0
        if where is None or share > worst:
            worst, where = share, snr
    verdicts.check(f"worst wrong share of DETECTED, {label(model)}",
                   f"{worst:.4f} at {where:+.1f} dB", f"at most {TARGET_WRONG} at every point",
                   worst <= TARGET_WRONG)
    return table, models


def run_meas(args, verdicts):
    runner = Runner(args.processes)
    snr = args.meas_snr
    truths = sensitivity(args, runner, [snr], args.count, "meas")
    table, models = sens_table([snr], args.count, truths, runner.collect())
    meas_figures(table, snr, models, verdicts)


def meas_figures(table, snr, models, verdicts):
    for model in models:
        s = table[snr][model]
        hit = s["timing_hits"] / s["detected"] if s["detected"] else None
        print(f"{label(model)} at {snr:+.1f} dB: {s['detected']} DETECTED, offset error "
              f"{s['freq_rms']} SCS rms, timing within 1 sample {hit}")
    s = table[snr][judged(models)]
    hit = s["timing_hits"] / s["detected"] if s["detected"] else None
    verdicts.check(f"frequency error rms at {snr:+.1f} dB",
                   None if s["freq_rms"] is None else f"{s['freq_rms']:.5f} SCS",
                   f"at most {TARGET_FREQ_RMS} SCS", (s["freq_rms"] or 1.0) <= TARGET_FREQ_RMS)
    verdicts.check(f"PSS start within 1 sample at {snr:+.1f} dB",
                   None if hit is None else f"{hit:.4f} of {s['detected']} DETECTED",
                   f"at least {TARGET_TIMING}", hit is not None and hit >= TARGET_TIMING)


def run_fd(args, verdicts):
    runner = Runner(args.processes)
    streams = {"noise": noise_stream(args.noise, args.seed + 7),
               "zero": (np.zeros((args.flat, 2), np.int64), np.zeros(args.flat, np.int64)),
               "lsb": lsb_stream(args.flat, args.seed + 8)}
    for key, (iq, tags) in streams.items():
        parts = even_parts(len(iq), piece_count(len(iq), args.processes))
        runner.submit(key, make_jobs(f"fd_{key}", iq, tags, [], parts, args, args.seed + 7))
    del streams
    results = runner.collect()

    lengths = {"noise": args.noise, "zero": args.flat, "lsb": args.flat}
    for key, by_model in results.items():
        for model, recs in by_model.items():
            print(f"{label(model)}, {key}, {lengths[key]} samples: {len(recs)} records "
                  f"{status_counts(recs)}")
        if "rtl" in by_model:
            print(f"RTL, {key}: {runner.candidates[key]} candidates of the testbench model")
    model = judged(results["noise"])
    found = status_counts(results["noise"][model])["DETECTED"]
    limit = TARGET_FALSE * args.noise / NOISE_SAMPLES
    verdicts.check(f"DETECTED in {args.noise} noise samples", found,
                   f"at most {limit:g}", found <= limit)
    zero = max(len(results["zero"][model]), runner.candidates["zero"])
    verdicts.check(f"candidates in {args.flat} all-zero samples", zero, "none", zero == 0)
    lsb = status_counts(results["lsb"][model])["DETECTED"]
    verdicts.check(f"DETECTED in {args.flat} LSB-only samples", lsb, "none", lsb == 0)

    if args.stage_grids:
        stages = stage_false_rates(args.cfg, args.stage_grids, args.seed + 9)
        rate = max(len(results["noise"][model]) / args.noise, stages["pss_lag"])
        expected = rate * NOISE_SAMPLES * stages["sss"] * stages["dmrs"]
        print(f"candidates per sample {len(results['noise'][model]) / args.noise:.3g} "
              f"(per-lag bound {stages['pss_lag']:.3g}), SSS noise pass {stages['sss']:.3g}, "
              f"DMRS noise pass {stages['dmrs']:.3g}, expected DETECTED in "
              f"{NOISE_SAMPLES} samples {expected:.3g}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("target", choices=("sens", "fd", "meas", "quick"))
    parser.add_argument("--binary", help="testbench binary; float model alone without it")
    parser.add_argument("--build", default="build/bss_sens",
                        help="folder of the case files and logs")
    parser.add_argument("--processes", type=int, default=6)
    parser.add_argument("--snr", default="-9:-2:0.5", help="low:high:step or a list")
    parser.add_argument("--meas-snr", type=float, default=0.0)
    parser.add_argument("--count", type=int, default=1000, help="SSBs per SNR point")
    parser.add_argument("--noise", type=int, default=NOISE_SAMPLES, help="noise-only samples")
    parser.add_argument("--flat", type=int, default=FLAT_SAMPLES,
                        help="samples of the all-zero and the LSB-only run")
    parser.add_argument("--stage-grids", type=int, default=200000,
                        help="noise grids for the SSS and DMRS false-pass rates")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.cfg = {"enable": 1, "lmax": 8, "mask": 7, "window": 8, "advance": 9,
                "t_pss": 960, "t_sss": 6554, "t_dmrs": 25500}
    if args.processes < 1:
        parser.error("--processes must be at least 1")

    started = time.time()
    names = {"sens": "bss-sens", "fd": "bss-fd", "meas": "bss-meas", "quick": "bss-sens-quick"}
    verdicts = Verdicts(names[args.target], args.target == "quick")
    try:
        if args.target == "sens":
            run_sens(args, verdicts)
        elif args.target == "meas":
            run_meas(args, verdicts)
        elif args.target == "fd":
            run_fd(args, verdicts)
        else:
            args.snr, args.count = "-4,0", 100
            table, models = run_sens(args, verdicts)
            meas_figures(table, 0.0, models, verdicts)
            args.noise, args.flat, args.stage_grids = 500000, 20000, 0
            run_fd(args, verdicts)
    except CheckError as error:
        print(f"ERROR {error}")
        print(f"SUMMARY {verdicts.target}: run failed after {time.time() - started:.0f} s: FAIL")
        return 2
    except Exception as error:
        print(f"ERROR {type(error).__name__}: {error}")
        print(f"SUMMARY {verdicts.target}: run failed after {time.time() - started:.0f} s: FAIL")
        return 2
    print(f"run time {time.time() - started:.0f} s")
    for figure in verdicts.missed:
        print(f"FAIL {figure}")
    print(f"SUMMARY {verdicts.target}: {'FAIL' if verdicts.missed else 'PASS'}")
    return 1 if verdicts.missed else 0


if __name__ == "__main__":
    sys.exit(main())
