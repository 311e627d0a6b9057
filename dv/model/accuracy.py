#!/usr/bin/env python3
# =============================================================================
# accuracy.py : bit-exact decoder against the floating-point bar
# =============================================================================

import argparse
import multiprocessing
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_engine_vectors as vectors  # noqa: E402
import lsh_code  # noqa: E402
import lsh_decoder  # noqa: E402
import lsh_float  # noqa: E402

TABLE = os.path.join(HERE, "..", "tests", "cases", "code_table.hex")
TARGET_FLOAT = 0.90
REQUIRED_EXACT = 0.88

_code = None


def code():
    global _code
    if _code is None:
        _code = lsh_code.load(TABLE)
    return _code


def channel(rate, seed):
    rng = np.random.default_rng(seed)
    word = lsh_code.encode(code(), lsh_code.make_info(rng))
    sigma = vectors.sigma_for_ber(rate)
    return word, vectors.soft_bins(word, sigma, rng), vectors.bin_llrs(sigma)


def run_float(task):
    rate, seed, k, cap = task
    word, bins, llrs = channel(rate, seed)
    converged, _, hard = lsh_float.decode(code(), np.array(llrs)[bins], k / 16.0, cap)
    return bool(converged and (hard == word).all())


def run_both(task):
    rate, seed, k, cap = task
    word, bins, llrs = channel(rate, seed)
    converged, _, hard = lsh_float.decode(code(), np.array(llrs)[bins], k / 16.0, cap)
    float_ok = bool(converged and (hard == word).all())
    # Scale the LLR table so that the strongest bin uses the full 5-bit range.
    table = vectors.quantize(llrs, 15.0 / max(abs(v) for v in llrs))
    profile = lsh_decoder.Profile(cap, 0, 0, 0, [[(k, 0)] * 4 for _ in range(lsh_decoder.MAX_ITER)])
    result = lsh_decoder.decode(code(), table, bins, profile)
    exact_ok = bool(result.converged and (result.hard == word).all())
    return float_ok, exact_ok


def interpolate(curve, target):
    """Rate where the floating-point success crosses target, and both rates there."""
    for (r0, f0, e0), (r1, f1, e1) in zip(curve, curve[1:]):
        if f0 >= target >= f1 and f0 != f1:
            t = (f0 - target) / (f0 - f1)
            return r0 + t * (r1 - r0), target, e0 + t * (e1 - e0)
    # outside the measured span: take the nearest point
    best = min(curve, key=lambda point: abs(point[1] - target))
    return best


def main(argv=None):
    parser = argparse.ArgumentParser(description="decoding accuracy of the bit-exact model")
    parser.add_argument("--count", type=int, default=2000, help="codewords at the found rate")
    parser.add_argument("--search", type=int, default=200, help="codewords per search point")
    parser.add_argument("--cap", type=int, default=8, help="iteration cap")
    parser.add_argument("--k", type=int, default=13, help="normalization k/16")
    parser.add_argument("--low", type=float, default=0.010, help="lowest raw bit error rate")
    parser.add_argument("--high", type=float, default=0.030, help="highest raw bit error rate")
    parser.add_argument("--steps", type=int, default=7, help="bisection steps")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args(argv)

    with multiprocessing.Pool(args.jobs) as pool:
        # rate at which the floating-point model succeeds on about 90%
        low, high = args.low, args.high
        seeds = [args.seed * 1_000_003 + n for n in range(args.search)]
        for _ in range(args.steps):
            rate = 0.5 * (low + high)
            tasks = [(rate, s, args.k, args.cap) for s in seeds]
            success = sum(pool.map(run_float, tasks)) / len(tasks)
            print(f"search: raw BER {rate:.5f}, floating point {success:.3f}")
            if success > TARGET_FLOAT:
                low = rate
            else:
                high = rate
        center = 0.5 * (low + high)

        # Both models run on the same codewords at three rates around the
        # search result, and the 90% point is interpolated from the
        # floating-point curve, because one search point is too coarse on
        # the waterfall.
        curve = []
        for factor in (0.98, 1.0, 1.02):
            rate = center * factor
            seeds = [args.seed * 7_000_003 + 500_000 + n for n in range(args.count)]
            tasks = [(rate, s, args.k, args.cap) for s in seeds]
            outcomes = pool.map(run_both, tasks)
            float_rate = sum(f for f, _ in outcomes) / len(outcomes)
            exact_rate = sum(e for _, e in outcomes) / len(outcomes)
            curve.append((rate, float_rate, exact_rate))
            print(f"raw BER {rate:.5f}: floating point {float_rate:.4f}, bit-exact {exact_rate:.4f}")

    rate, float_rate, exact_rate = interpolate(curve, TARGET_FLOAT)
    verdict = "pass" if exact_rate >= REQUIRED_EXACT else "FAIL"
    print(
        f"raw BER {rate:.5f}, cap {args.cap}, k {args.k}/16, {args.count} codewords a point: "
        f"floating point {float_rate:.3f}, bit-exact {exact_rate:.3f} "
        f"(needs {REQUIRED_EXACT:.2f}): {verdict}"
    )
    return 0 if verdict == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
