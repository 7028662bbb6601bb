#!/usr/bin/env python3
# Block error rate of the floating-point CA-SCL reference over AWGN

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import pbch_tx  # noqa: E402
import scl_float  # noqa: E402

TARGET_BLER = 0.1


def random_payload(rng, lmax):
    ssb_index = int(rng.integers(lmax))
    return pbch_tx.make_payload(
        sfn=int(rng.integers(1024)), hrf=int(rng.integers(2)), lmax=lmax,
        ssb_index=ssb_index,
        k_ssb=int(rng.integers(16 if lmax == 64 else 32)),
        scs_common=int(rng.integers(2)),
        pdcch_config_sib1=int(rng.integers(256)),
        dmrs_type_a=int(rng.integers(2)), cell_barred=int(rng.integers(2)),
        intra_freq=int(rng.integers(2)), spare=int(rng.integers(2))), \
        ssb_index % pbch_tx.nu_count(lmax)


def count_errors(llr, payloads, cell_id, lmax, nus, list_size):
    errors = 0
    undetected = 0
    for nu in np.unique(nus):
        picked = np.flatnonzero(nus == nu)
        decoded = scl_float.decode_pbch_batch(llr[picked], cell_id, lmax,
                                              int(nu), list_size)
        for index, result in zip(picked, decoded):
            if result is None:
                errors += 1
            elif not np.array_equal(result, payloads[index]):
                errors += 1
                undetected += 1
    return errors, undetected


def crossing(esn0, bler):
    """Es/N0 where BLER first falls through the target, or None."""
    for i in range(len(esn0) - 1):
        high, low = bler[i], bler[i + 1]
        if high >= TARGET_BLER >= low and high > low:
            if low > 0:
                t = (np.log10(high) - np.log10(TARGET_BLER)) / \
                    (np.log10(high) - np.log10(low))
            else:
                t = (high - TARGET_BLER) / (high - low)
            return esn0[i] + t * (esn0[i + 1] - esn0[i])
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--blocks", type=int, default=2000)
    parser.add_argument("--points", type=int, default=13)
    parser.add_argument("--start", type=float, default=-10.0,
                        help="first Es/N0 in dB")
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--list-size", type=int, default=8)
    parser.add_argument("--scale", type=float,
                        default=pbch_tx.DEFAULT_SCALE)
    parser.add_argument("--cell", type=int, default=321)
    parser.add_argument("--lmax", type=int, default=8,
                        choices=pbch_tx.LMAX_VALUES)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    started = time.time()
    rng = np.random.default_rng(args.seed)
    payloads, nus, coded = [], [], []
    for _ in range(args.blocks):
        payload, nu = random_payload(rng, args.lmax)
        payloads.append(payload)
        nus.append(nu)
        coded.append(pbch_tx.pbch_bits(payload, args.cell, args.lmax, nu))
    nus = np.array(nus)
    coded = np.array(coded)

    print(f"blocks {args.blocks}, L = {args.list_size}, cell {args.cell}, "
          f"Lmax {args.lmax}, seed {args.seed}, 6-bit scale {args.scale}")
    print(f"{'Es/N0 dB':>9} {'float':>8} {'6-bit':>8} "
          f"{'float err':>10} {'6-bit err':>10} {'undetected':>11}")
    grid = args.start + args.step * np.arange(args.points)
    bler_float, bler_fixed = [], []
    for esn0 in grid:
        # Seed each point by its Es/N0, so a point does not depend on the grid.
        noise_rng = np.random.default_rng(
            [args.seed, int(round(esn0 * 100)) + 100000])
        llr = pbch_tx.awgn_llr(coded, esn0, noise_rng)
        float_errors, float_undetected = count_errors(
            llr, payloads, args.cell, args.lmax, nus, args.list_size)
        quantized = pbch_tx.quantize(llr, args.scale)
        fixed_errors, fixed_undetected = count_errors(
            quantized, payloads, args.cell, args.lmax, nus, args.list_size)
        bler_float.append(float_errors / args.blocks)
        bler_fixed.append(fixed_errors / args.blocks)
        print(f"{esn0:9.2f} {bler_float[-1]:8.4f} {bler_fixed[-1]:8.4f} "
              f"{float_errors:10d} {fixed_errors:10d} "
              f"{float_undetected + fixed_undetected:11d}", flush=True)

    status = 0
    for name, bler in (("float", bler_float), ("6-bit", bler_fixed)):
        point = crossing(grid, bler)
        if point is None:
            print(f"{name}: 10 % BLER not bracketed by the grid")
            status = 1
        else:
            print(f"{name}: 10 % BLER at Es/N0 = {point:.2f} dB")
    print(f"run time {time.time() - started:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
