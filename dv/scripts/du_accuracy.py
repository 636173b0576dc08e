#!/usr/bin/env python3
"""Distinct-user estimator accuracy sweep"""

import argparse
import sys
import time

import numpy as np

from du_model import FULL, check_constants, hash_users, index_rank

COUNTS = (10, 100, 1_000, 10_000, 100_000, 1_000_000)
SKETCHES = 100
SEED = 7
BATCH_USERS = 1 << 22
RMS_FACTOR = 1.2
MEAN_LIMIT = 0.03


def sketch_users(kind, rng, first, sketches, count):
    """User IDs of a batch of sketches, one row each, and the distinct users of every row."""
    if kind == "random":
        users = rng.integers(0, 1 << 64, size=(sketches, count), dtype=np.uint64)
        ordered = np.sort(users, axis=1)
        return users, 1 + np.count_nonzero(np.diff(ordered, axis=1), axis=1)
    start = np.uint64(first * count)
    users = (start + np.arange(sketches * count, dtype=np.uint64)).reshape(sketches, count)
    return users, np.full(sketches, count)


def sweep(kind, count, sketches, rng):
    """Relative errors of the estimates of sketches of count users each."""
    errors, linear = [], 0
    batch = max(1, BATCH_USERS // count)
    for first in range(0, sketches, batch):
        size = min(batch, sketches - first)
        users, distinct = sketch_users(kind, rng, first, size, count)
        index, rank = index_rank(hash_users(users.ravel()))
        rows = np.repeat(np.arange(size), count)
        zeros, z = FULL.summary(FULL.registers(rows, index, rank, size))
        for row in range(size):
            estimate, flags = FULL.estimate(int(zeros[row]), z[row])
            linear += bool(flags & 2)
            errors.append(estimate / distinct[row] - 1)
    return np.array(errors), linear


def main():
    parser = argparse.ArgumentParser(description="Relative error of the distinct-user estimate over known user counts")
    parser.add_argument("--sketches", type=int, default=SKETCHES, help="sketches per user count (at least 100)")
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    if args.sketches < 100:
        print("du-accuracy: at least 100 sketches per user count are needed")
        return 2

    # Check the constants before using them
    problems = check_constants()
    for text in problems:
        print(f"du-accuracy: {text}")
    if problems:
        print("du-accuracy: FAILED, the computed constants differ from the stated ones")
        return 1
    standard = 1.04 / np.sqrt(FULL.m)
    rms_limit = RMS_FACTOR * standard
    print(f"du-accuracy: m = {FULL.m}, A = {FULL.a:#x}, LC[1] = {FULL.lc[1]}, LC[{FULL.m - 1}] = "
          f"{FULL.lc[FULL.m - 1]}, {args.sketches} sketches per user count, seed {args.seed}")
    print(f"du-accuracy: targets RMS at most {RMS_FACTOR} x 1.04/sqrt(m) = {rms_limit:.4f}, "
          f"mean at most {MEAN_LIMIT:.0%} in magnitude")

    # Sweep both kinds of user IDs
    rng = np.random.default_rng(args.seed)
    missed, started = [], time.time()
    print(f"{'users':>10}  {'IDs':<10}  {'sketches':>8}  {'linear':>6}  {'mean':>8}  {'RMS':>7}  "
          f"{'1.04/sqrt(m)':>12}  verdict")
    for kind in ("random", "sequential"):
        for count in COUNTS:
            errors, linear = sweep(kind, count, args.sketches, rng)
            mean, rms = float(np.mean(errors)), float(np.sqrt(np.mean(errors ** 2)))
            verdict = []
            if rms > rms_limit:
                verdict.append(f"RMS {rms:.4f} above {rms_limit:.4f}")
            if abs(mean) > MEAN_LIMIT:
                verdict.append(f"mean {mean:+.4f} beyond {MEAN_LIMIT:.3f}")
            missed += [f"{kind} IDs at n = {count}: {text}" for text in verdict]
            print(f"{count:>10}  {kind:<10}  {len(errors):>8}  {linear:>6}  {mean:>+8.4f}  {rms:>7.4f}  "
                  f"{standard:>12.4f}  {'missed' if verdict else 'met'}", flush=True)
            print(f"MEASURED du_accuracy ids={kind} n={count} sketches={len(errors)} mean={mean:+.5f} "
                  f"rms={rms:.5f} standard={standard:.5f}")

    for text in missed:
        print(f"du-accuracy: target missed, {text}")
    print(f"du-accuracy: {len(COUNTS) * 2} user counts in {time.time() - started:.0f} s, "
          f"{'FAILED' if missed else 'passed'}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
