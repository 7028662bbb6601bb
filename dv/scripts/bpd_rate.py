#!/usr/bin/env python3
# Missed and false detection rates of the PDCCH decoder against the float CA-SCL model

import argparse
import math
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bpd_scl_float  # noqa: E402
import pdcch_tx as tx  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

TARGET_RATE = 0.1
TARGET_DB = 0.25
DCI_SIZE = 40
LIST_SIZE = 8

# First grid point per AL, chosen so both curves cross 10 % inside the grid
MD_START = {1: 1.0, 4: -6.25, 16: -12.25}

# Level control holds the rms of the soft bits, signal and noise together
RMS = 6.0

FD_NCCE = 16
FD_M = {1: 8, 2: 8, 4: 4, 8: 2, 16: 1}
FD_LIMIT = 1

JOB_LINE = re.compile(r"^J (\d+) (\d+) (\d+) (\d+) (\d+) (\d) (\d+) (\d+) ([0-9a-f]+)$", re.M)


class CheckError(Exception):
    pass


def al_code(al):
    return al.bit_length() - 1


def config_line(words):
    return "C " + " ".join(f"{w:08x}" for w in words) + "\n"


def occasion_line(slotnum, soft):
    return f"O {slotnum} " + " ".join(str(int(v)) for v in soft) + "\n"


def hex_payload(bits):
    value = 0
    for i, b in enumerate(bits):
        value |= int(b) << i
    return value


# Testbench runs

def run_testbench(vtb, path, log_path, expected_jobs):
    with open(log_path, "w") as log:
        status = subprocess.run([vtb, f"+cases={path}"], stdout=log, stderr=subprocess.STDOUT,
                                cwd=REPO, timeout=12 * 3600).returncode
    text = open(log_path).read()
    if status != 0 or not re.search(r"^TEST PASSED", text, re.M):
        mismatches = re.findall(r"^MISMATCH.*$", text, re.M)[:5]
        raise CheckError(f"{log_path}: testbench failed (exit {status})"
                         + "".join(f"\n  {m}" for m in mismatches))
    jobs = [tuple(m.groups()) for m in JOB_LINE.finditer(text)]
    if len(jobs) != expected_jobs:
        raise CheckError(f"{log_path}: {len(jobs)} job results, {expected_jobs} expected")
    return jobs


def run_all(vtb, runs, processes):
    """runs: (case path, log path, jobs expected), results in the same order."""
    with ThreadPoolExecutor(max_workers=processes) as pool:
        futures = [pool.submit(run_testbench, vtb, *run) for run in runs]
        results, failures = [], []
        for future in futures:
            try:
                results.append(future.result())
            except (CheckError, subprocess.TimeoutExpired) as error:
                results.append(None)
                failures.append(str(error))
    return results, failures


# Missed detection

def md_blocks(seed, al, total, first, count):
    """Payloads, RNTIs, n_ID, slots, coded bits and Gold sequences of blocks."""
    rng = np.random.default_rng([seed, al])
    part = slice(first, first + count)
    payloads = rng.integers(0, 2, (total, DCI_SIZE))[part]
    rntis = rng.integers(1, 0xFFF0, total)[part]
    nids = rng.integers(0, 1 << 16, total)[part]
    slots = rng.integers(0, 160, total)[part]
    coded, gold = [], []
    for payload, rnti, nid in zip(payloads, rntis, nids):
        cinit = tx.cinit_of(int(rnti), int(nid))
        coded.append(tx.encode_dci(payload, int(rnti), al, cinit))
        gold.append(tx.gold(cinit, tx.E_PER_CCE * al))
    return payloads, rntis, nids, slots, np.array(coded), np.array(gold)


def amplitude(args, n0):
    """Noiseless soft-bit level, from the level control of the options."""
    if args.rms > 0:
        return args.rms / math.sqrt(1 + n0)
    return tx.DEFAULT_AMPLITUDE


def md_config(al, rnti, nid):
    words = [0] * 10
    words[0] = 1 | (LIST_SIZE << 4) | (al << 8)
    words[1] = int(nid) | (int(rnti) << 16)
    words[2] = DCI_SIZE
    words[3] = int(rnti)
    words[5] = 0x1
    # UE-specific set scrambled with the UE RNTI, one candidate at f = 0
    words[6] = 0x1 | 0x2 | 0x4 | (0x1 << 4) | (0x1 << 8)
    words[7] = 1 << (4 * al_code(al))
    return words


def md_point(args, al, esn0, blocks, case_dir):
    payloads, rntis, nids, slots, coded, gold = blocks
    noise_rng = np.random.default_rng([args.seed, al, int(round(esn0 * 100)) + 100000])
    n0 = 10 ** (-esn0 / 10)
    received = (1 - 2 * coded) / math.sqrt(2) + noise_rng.normal(0, math.sqrt(n0 / 2), coded.shape)
    soft = received * math.sqrt(2) * amplitude(args, n0)
    quantized = tx.quantize(soft)

    detected, index, decoded = bpd_scl_float.decode(soft, gold, DCI_SIZE, al, LIST_SIZE,
                                                    rntis[:, None])
    float_ok = detected & (index == 0) & (decoded == payloads).all(axis=1)

    name = f"md_al{al:02d}_{esn0:+.2f}".replace("+", "p").replace("-", "m")
    paths = []
    chunk = -(-len(payloads) // args.split)
    for part, first in enumerate(range(0, len(payloads), chunk)):
        path = os.path.join(case_dir, f"{name}_{part}.txt")
        with open(path, "w") as out:
            out.write(f"# bpd_rate.py md, AL {al}, Es/N0 {esn0:.2f} dB, seed {args.seed}, "
                      f"blocks {first} to {min(first + chunk, len(payloads)) - 1}\n")
            for b in range(first, min(first + chunk, len(payloads))):
                out.write(config_line(md_config(al, rntis[b], nids[b])))
                out.write(occasion_line(int(slots[b]), quantized[b]))
        paths.append((path, min(first + chunk, len(payloads)) - first))
    return al, esn0, int(np.count_nonzero(~float_ok)), paths


def crossing(grid, rate):
    """Es/N0 where the rate first falls through 10 %, linear between grid points."""
    for i in range(len(grid) - 1):
        high, low = rate[i], rate[i + 1]
        if high >= TARGET_RATE >= low and high > low:
            return grid[i] + (high - TARGET_RATE) / (high - low) * (grid[i + 1] - grid[i])
    return None


def run_md(args):
    started = time.time()
    case_dir = os.path.join(args.work, "md_cases")
    os.makedirs(case_dir, exist_ok=True)
    als = [int(v) for v in args.als.split(",")]
    print(f"missed detection: A = {DCI_SIZE}, L = {LIST_SIZE}, {args.blocks} blocks per point, "
          f"{args.points} points of {args.step} dB per AL, seed {args.seed}, QPSK over AWGN, "
          f"6-bit soft bits at rms {args.rms:g} (0: fixed amplitude {tx.DEFAULT_AMPLITUDE})", flush=True)

    # Blocks, then noise, float decode and case files per point
    chunk = -(-args.blocks // args.processes)
    with ProcessPoolExecutor(max_workers=args.processes) as pool:
        blocks = {}
        for al in als:
            parts = [pool.submit(md_blocks, args.seed, al, args.blocks, first,
                                 min(chunk, args.blocks - first))
                     for first in range(0, args.blocks, chunk)]
            parts = [p.result() for p in parts]
            blocks[al] = tuple(np.concatenate([p[i] for p in parts]) for i in range(6))
        print(f"blocks encoded in {time.time() - started:.0f} s", flush=True)
        points = [(al, float(MD_START[al] + args.start_offset + args.step * i))
                  for al in als for i in range(args.points)]
        futures = [pool.submit(md_point, args, al, esn0, blocks[al], case_dir) for al, esn0 in points]
        prepared = [f.result() for f in futures]
    print(f"float model and case files done in {time.time() - started:.0f} s", flush=True)

    runs, owners = [], []
    for al, esn0, _, paths in prepared:
        for path, count in paths:
            runs.append((path, path[:-4] + ".log", count))
            owners.append((al, esn0))
    simulated = time.time()
    results, failures = run_all(args.vtb, runs, args.processes)
    print(f"RTL runs done in {time.time() - simulated:.0f} s on {args.processes} processes", flush=True)

    status = 0
    for failure in failures:
        print(f"ERROR: {failure}")
        status = 2

    verdicts = []
    for al in als:
        payloads = blocks[al][0]
        grid, float_rate, rtl_rate = [], [], []
        print(f"\nAL {al} (N = {bpd_scl_float.code(DCI_SIZE, al).n}, "
              f"{['repetition', 'puncturing', 'shortening'][bpd_scl_float.code(DCI_SIZE, al).mode]})")
        print(f"{'Es/N0 dB':>9} {'float':>8} {'RTL':>8} {'float miss':>11} {'RTL miss':>9} "
              f"{'wrong':>6}")
        for (point_al, esn0, float_missed, paths) in prepared:
            if point_al != al:
                continue
            missed = wrong = total = 0
            complete = True
            for path, count in paths:
                jobs = results[runs.index((path, path[:-4] + ".log", count))]
                if jobs is None:
                    complete = False
                    continue
                offset = int(re.search(r"blocks (\d+) to", open(path).readline()).group(1))
                for job in jobs:
                    block = offset + int(job[0])
                    total += 1
                    sent = hex_payload(payloads[block])
                    # RNTI 0 is the only RNTI of the mask, the one sent
                    ok = job[5] == "1" and job[6] == "0" and int(job[8], 16) == sent
                    if not ok:
                        missed += 1
                        if job[5] == "1":
                            wrong += 1
            if not complete or total != args.blocks:
                print(f"{esn0:9.2f} RTL results incomplete")
                status = 2
                continue
            grid.append(esn0)
            float_rate.append(float_missed / args.blocks)
            rtl_rate.append(missed / args.blocks)
            print(f"{esn0:9.2f} {float_rate[-1]:8.4f} {rtl_rate[-1]:8.4f} {float_missed:11d} "
                  f"{missed:9d} {wrong:6d}")
        float_db = crossing(grid, float_rate) if grid else None
        rtl_db = crossing(grid, rtl_rate) if grid else None
        if float_db is None or rtl_db is None:
            which = " and ".join(n for n, v in (("float", float_db), ("RTL", rtl_db)) if v is None)
            verdicts.append(f"AL {al}: FAIL, 10 % missed detection of the {which} curve is not "
                            f"inside the grid")
            status = max(status, 2)
            continue
        gap = rtl_db - float_db
        met = abs(gap) <= TARGET_DB
        if not met:
            status = max(status, 1)
        verdicts.append(f"AL {al}: {'PASS' if met else 'FAIL'}, 10 % missed detection at "
                        f"{rtl_db:.2f} dB Es/N0 (RTL) and {float_db:.2f} dB (float), gap "
                        f"{gap:+.2f} dB, limit {TARGET_DB} dB")

    print(f"\nrun time {time.time() - started:.0f} s")
    for verdict in verdicts:
        print(f"bpd-md: {verdict}")
    if args.indicative and status == 1:
        print(f"bpd-md: indicative only at {args.blocks} blocks per point, a gap does not fail")
        status = 0
    print(f"bpd-md: {'PASS' if status == 0 else 'FAIL'}")
    return status


# False detection

def fd_config(rntis, nid):
    words = [0] * 10
    words[0] = 1 | (LIST_SIZE << 4) | (FD_NCCE << 8)
    words[1] = nid
    words[2] = DCI_SIZE
    words[3] = rntis[0] | (rntis[1] << 16)
    words[4] = rntis[2] | (rntis[3] << 16)
    words[5] = 0xF
    # Common set, every RNTI in its mask
    words[6] = 0x1 | (0x1 << 4) | (0xF << 8)
    words[7] = sum(FD_M[al] << (4 * al_code(al)) for al in FD_M)
    return words


def fd_level(args):
    """Soft-bit rms of noise alone, N0 = 1 for the fixed amplitude."""
    return args.rms if args.rms > 0 else tx.DEFAULT_AMPLITUDE


def fd_case(args, part, first, count, rntis, nid, case_dir):
    rng = np.random.default_rng([args.seed, 7, part])
    path = os.path.join(case_dir, f"fd_{part}.txt")
    with open(path, "w") as out:
        out.write(f"# bpd_rate.py fd, noise only, seed {args.seed}, occasions {first} to "
                  f"{first + count - 1}\n")
        out.write(config_line(fd_config(rntis, nid)))
        for _ in range(count):
            noise = rng.normal(0, fd_level(args), FD_NCCE * tx.E_PER_CCE)
            out.write(occasion_line(int(rng.integers(0, 160)), tx.quantize(noise)))
    return path


def run_fd(args):
    started = time.time()
    case_dir = os.path.join(args.work, "fd_cases")
    os.makedirs(case_dir, exist_ok=True)
    per_occasion = sum(FD_M.values())
    occasions = -(-args.decodes // per_occasion)
    rng = np.random.default_rng([args.seed, 7])
    rntis = []
    while len(rntis) < 4:
        value = int(rng.integers(1, 0xFFF0))
        if value not in rntis:
            rntis.append(value)
    nid = int(rng.integers(0, 1 << 16))
    print(f"false detection: noise-only occasions of {FD_NCCE} CCEs, soft-bit rms {fd_level(args):g}, "
          f"A = {DCI_SIZE}, L = {LIST_SIZE}, {per_occasion} jobs per occasion "
          f"(M = {', '.join(f'{FD_M[al]} at AL {al}' for al in FD_M)}), RNTIs "
          f"{', '.join(f'{r:04x}' for r in rntis)} all in every job's mask, {occasions} occasions, "
          f"seed {args.seed}", flush=True)

    chunk = -(-occasions // args.split)
    with ProcessPoolExecutor(max_workers=args.processes) as pool:
        futures = []
        for part, first in enumerate(range(0, occasions, chunk)):
            count = min(chunk, occasions - first)
            futures.append((pool.submit(fd_case, args, part, first, count, rntis, nid, case_dir),
                            count))
        runs = [(f.result(), f.result()[:-4] + ".log", count * per_occasion) for f, count in futures]
    print(f"case files written in {time.time() - started:.0f} s", flush=True)

    simulated = time.time()
    results, failures = run_all(args.vtb, runs, args.processes)
    print(f"RTL runs done in {time.time() - simulated:.0f} s on {args.processes} processes", flush=True)
    for failure in failures:
        print(f"ERROR: {failure}")

    decodes = detections = 0
    for (path, _, _), jobs in zip(runs, results):
        if jobs is None:
            continue
        decodes += len(jobs)
        for job in jobs:
            if job[5] != "0":
                detections += 1
                print(f"detection: {os.path.basename(path)} occasion {job[0]} job {job[1]} AL {job[2]} "
                      f"CCE {job[3]} RNTI index {job[6]} metric {job[7]} payload {job[8]}")
    print(f"run time {time.time() - started:.0f} s")
    if failures or decodes < args.decodes:
        print(f"bpd-fd: FAIL, {decodes} blind decodes completed of {args.decodes}")
        return 2
    met = detections <= FD_LIMIT
    print(f"bpd-fd: {'PASS' if met else 'FAIL'}, {detections} detections in {decodes} blind decodes "
          f"on the RTL (bpd_top), every result equal to the bit-exact model, limit {FD_LIMIT}")
    return 0 if met else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vtb", default=os.path.join(REPO, "build", "rate", "vl", "Vtb"))
    parser.add_argument("--work", default=os.path.join(REPO, "build", "rate"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=6)
    parser.add_argument("--split", type=int, default=1, help="case files per grid point")
    parser.add_argument("--rms", type=float, default=RMS,
                        help="soft-bit rms held by level control, 0 for the fixed amplitude "
                             "of pdcch_tx.py")
    sub = parser.add_subparsers(dest="command", required=True)
    md = sub.add_parser("md")
    md.add_argument("--blocks", type=int, default=2000)
    md.add_argument("--points", type=int, default=9)
    md.add_argument("--step", type=float, default=0.25)
    md.add_argument("--start-offset", type=float, default=0.0)
    md.add_argument("--als", default="1,4,16")
    md.add_argument("--indicative", action="store_true",
                    help="too few blocks to judge the gap, so only a broken run fails")
    fd = sub.add_parser("fd")
    fd.add_argument("--decodes", type=int, default=100000)
    args = parser.parse_args()
    if args.command == "fd" and args.split == 1:
        args.split = args.processes

    if not os.access(args.vtb, os.X_OK):
        print(f"bpd-rate: no testbench binary at {args.vtb}")
        return 2
    os.makedirs(args.work, exist_ok=True)
    return run_md(args) if args.command == "md" else run_fd(args)


if __name__ == "__main__":
    sys.exit(main())
