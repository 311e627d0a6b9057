#!/usr/bin/env python3
# =============================================================================
# accuracy.py : decoding accuracy of the model and the engine RTL
# =============================================================================

import argparse
import multiprocessing
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_engine_vectors as vectors  # noqa: E402
import lsh_code  # noqa: E402
import lsh_decoder  # noqa: E402
import lsh_float  # noqa: E402

TABLE = os.path.join(HERE, "..", "tests", "cases", "code_table.hex")
TARGET_FLOAT = 0.90
REQUIRED = 0.88
MAX_CHUNK = 64

# engine testbench settings: no backpressure, so the run is as short as it can be
SIM_ARGS = ["+cwbuf_ready=100", "+cwbuf_latency=2", "+result_ready=100", "+unload_ready=100"]
RESULT_LINE = re.compile(r"result job (\d+) jid \S+ converged (\d) iterations (\d+)")

_code = None


def code():
    global _code
    if _code is None:
        _code = lsh_code.load(TABLE)
    return _code


# =============================================================================
# Channel and decoders
# =============================================================================


def channel(rate, seed):
    rng = np.random.default_rng(seed)
    word = lsh_code.encode(code(), lsh_code.make_info(rng))
    sigma = vectors.sigma_for_ber(rate)
    return word, vectors.soft_bins(word, sigma, rng), vectors.bin_llrs(sigma)


def exact_setup(llrs, k, cap):
    # Scale the LLR table so that the strongest bin uses the full 5-bit range.
    table = vectors.quantize(llrs, 15.0 / max(abs(v) for v in llrs))
    profile = lsh_decoder.Profile(cap, 0, 0, 0, [[(k, 0)] * 4 for _ in range(lsh_decoder.MAX_ITER)])
    return table, profile


def run_float(task):
    rate, seed, k, cap = task
    word, bins, llrs = channel(rate, seed)
    converged, _, hard = lsh_float.decode(code(), np.array(llrs)[bins], k / 16.0, cap)
    return bool(converged and (hard == word).all())


# =============================================================================
# Final set: both models, then the engine RTL, one chunk per task
# =============================================================================


def engine_tables(table, profile):
    tables = vectors.Tables(np.random.default_rng(0))
    for bank in range(2):
        for t in range(vectors.NUM_TABLES):
            tables.llr[bank][t] = list(table)
        for p in range(vectors.NUM_PROFILES):
            tables.profiles[bank][p] = profile
    return tables


def run_chunk(task):
    """Decode one chunk in both models, write it as engine vectors and run the RTL."""
    index, rate, seeds, k, cap, work, sim = task
    started = time.time()
    jobs = []
    outcomes = []
    tables = None
    for n, seed in enumerate(seeds):
        word, bins, llrs = channel(rate, seed)
        converged, _, hard = lsh_float.decode(code(), np.array(llrs)[bins], k / 16.0, cap)
        float_ok = bool(converged and (hard == word).all())
        table, profile = exact_setup(llrs, k, cap)
        if tables is None:
            tables = engine_tables(table, profile)
        job = vectors.Job(bins, word, 0, 0, 0, f"cw{seed}")
        job.dest = n << 13
        job.result = lsh_decoder.decode(code(), table, bins, profile)
        jobs.append(job)
        exact_ok = bool(job.result.converged and (job.result.hard == word).all())
        outcomes.append([float_ok, exact_ok, job.result.converged, job.result.iterations, None, None])
    model_seconds = time.time() - started

    if sim is None:
        return index, outcomes, model_seconds, 0.0, ""

    folder = os.path.join(work, f"chunk_{index:03d}")
    vectors.write_vectors(folder, code(), tables, jobs)
    started = time.time()
    log_path = os.path.join(folder, "sim.log")
    with open(log_path, "w") as log:
        proc = subprocess.run([sim, f"+vectors={folder}", f"+seed={index + 1}"] + SIM_ARGS,
                              stdout=log, stderr=subprocess.STDOUT)
    sim_seconds = time.time() - started
    text = open(log_path).read()

    problems = []
    if proc.returncode != 0 or "TEST PASSED" not in text.splitlines():
        problems.append(f"chunk {index}: engine testbench failed, see {log_path}")
    seen = {}
    for match in RESULT_LINE.finditer(text):
        seen[int(match.group(1))] = (int(match.group(2)) == 1, int(match.group(3)))
    failed_jobs = {int(j) for j in re.findall(r"job (\d+)[ :]", " ".join(
        line for line in text.splitlines() if "rror" in line))}
    for n, outcome in enumerate(outcomes):
        if n not in seen:
            problems.append(f"chunk {index} job {n}: no RTL result")
            outcome[4] = outcome[5] = False
            continue
        rtl_converged, rtl_iterations = seen[n]
        same = rtl_converged == outcome[2] and rtl_iterations == outcome[3] and n not in failed_jobs
        if not same:
            problems.append(f"chunk {index} job {n}: RTL differs from the bit-exact model")
        # The testbench compares the unloaded data with the model's decision,
        # which is the transmitted word whenever exact_ok holds.
        outcome[4] = bool(same and rtl_converged and outcome[1])
        outcome[5] = same
    return index, outcomes, model_seconds, sim_seconds, "\n".join(problems)


# =============================================================================
# Search for the floating-point 90% point
# =============================================================================


def interpolate(curve, target):
    """Raw bit error rate where the floating-point success crosses target."""
    for (r0, f0), (r1, f1) in zip(curve, curve[1:]):
        if f0 >= target >= f1 and f0 != f1:
            return r0 + (f0 - target) / (f0 - f1) * (r1 - r0)
    return min(curve, key=lambda point: abs(point[1] - target))[0]


def main(argv=None):
    parser = argparse.ArgumentParser(description="decoding accuracy of the model and the engine RTL")
    parser.add_argument("--count", type=int, default=2000, help="codewords at the found rate")
    parser.add_argument("--search", type=int, default=200, help="codewords per search point")
    parser.add_argument("--curve", type=int, default=2000, help="codewords per interpolation point")
    parser.add_argument("--cap", type=int, default=8, help="iteration cap")
    parser.add_argument("--k", type=int, default=13, help="normalization k/16")
    parser.add_argument("--low", type=float, default=0.010, help="lowest raw bit error rate")
    parser.add_argument("--high", type=float, default=0.030, help="highest raw bit error rate")
    parser.add_argument("--steps", type=int, default=7, help="bisection steps")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--chunk", type=int, default=50, help="codewords per engine run")
    parser.add_argument("--sim", help="engine testbench binary")
    parser.add_argument("--model-only", action="store_true", help="skip the RTL")
    parser.add_argument("--work", default=os.path.join("build", "accuracy"), help="vectors and logs")
    args = parser.parse_args(argv)

    if not args.model_only and (args.sim is None or not os.access(args.sim, os.X_OK)):
        print(f"FAIL: engine testbench binary {args.sim} not found", file=sys.stderr)
        return 1
    if not 1 <= args.chunk <= MAX_CHUNK:
        print(f"FAIL: --chunk must be 1 to {MAX_CHUNK}", file=sys.stderr)
        return 1
    sim = None if args.model_only else os.path.abspath(args.sim)
    started = time.time()

    with multiprocessing.Pool(args.jobs) as pool:
        # bisection on a small set
        low, high = args.low, args.high
        seeds = [args.seed * 1_000_003 + n for n in range(args.search)]
        for _ in range(args.steps):
            rate = 0.5 * (low + high)
            success = sum(pool.map(run_float, [(rate, s, args.k, args.cap) for s in seeds])) / len(seeds)
            print(f"search: raw BER {rate:.5f}, floating point {success:.3f}", flush=True)
            if success > TARGET_FLOAT:
                low = rate
            else:
                high = rate
        center = 0.5 * (low + high)

        # One search point is too coarse on the waterfall, so the 90% point is
        # interpolated from three larger sets around it.
        curve = []
        seeds = [args.seed * 7_000_003 + 500_000 + n for n in range(args.curve)]
        for factor in (0.98, 1.0, 1.02):
            rate = center * factor
            success = sum(pool.map(run_float, [(rate, s, args.k, args.cap) for s in seeds])) / len(seeds)
            curve.append((rate, success))
            print(f"curve: raw BER {rate:.5f}, floating point {success:.4f}", flush=True)
        rate = interpolate(curve, TARGET_FLOAT)
        search_seconds = time.time() - started

        # final set, its own seeds
        seeds = [args.seed * 11_000_003 + 900_000 + n for n in range(args.count)]
        chunks = [seeds[n : n + args.chunk] for n in range(0, len(seeds), args.chunk)]
        tasks = [(i, rate, c, args.k, args.cap, os.path.abspath(args.work), sim) for i, c in enumerate(chunks)]
        final_started = time.time()
        results = sorted(pool.imap_unordered(run_chunk, tasks), key=lambda r: r[0])
        final_seconds = time.time() - final_started

    outcomes = [o for _, chunk, _, _, _ in results for o in chunk]
    problems = [p for *_, p in results if p]
    model_seconds = sum(r[2] for r in results)
    sim_seconds = sum(r[3] for r in results)
    count = len(outcomes)
    float_rate = sum(o[0] for o in outcomes) / count
    exact_rate = sum(o[1] for o in outcomes) / count
    mean_iterations = sum(o[3] for o in outcomes) / count

    print(f"final set: raw BER {rate:.5f}, cap {args.cap}, k {args.k}/16, {count} codewords, "
          f"mean iterations {mean_iterations:.2f} (bit-exact model)")
    print(f"floating point {float_rate:.4f}, bit-exact model {exact_rate:.4f}")
    verdict = exact_rate >= REQUIRED
    if sim is not None:
        rtl_rate = sum(o[4] for o in outcomes) / count
        print(f"RTL {rtl_rate:.4f} in {len(chunks)} engine runs")
        for line in problems:
            print(line)
        same = sum(1 for o in outcomes if o[5])
        print(f"RTL equal to the bit-exact model on {same} of {count} codewords")
        verdict = verdict and rtl_rate >= REQUIRED and not problems
    else:
        print("RTL not run (--model-only), so the verdict is the bit-exact model's alone")
    print(f"time: search {search_seconds:.0f} s, final set {final_seconds:.0f} s on {args.jobs} processes "
          f"(model {model_seconds:.0f} s, RTL {sim_seconds:.0f} s, each summed over the runs)")
    print(f"accuracy (needs {REQUIRED:.2f}): {'pass' if verdict else 'FAIL'}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
