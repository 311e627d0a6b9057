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
RESULT_LINE = re.compile(r"result job (\d+) jid \S+ converged (\d) iterations (\d+)(.*)")
CYCLES = re.compile(r"cycles (\d+)")

# stall profiles (W, M) of the final set, W = 0 being release 1.0
STALL_PROFILES = [(3, 0), (3, 16)]

# stall sets: the RTL runs every codeword under each profile, W = 0 first
STALL_SET_PROFILES = [(0, 0), (3, 0), (3, 16)]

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


def exact_setup(llrs, k, cap, window=0, margin=0):
    # Scale the LLR table so that the strongest bin uses the full 5-bit range.
    table = vectors.quantize(llrs, 15.0 / max(abs(v) for v in llrs))
    sched = [[(k, 0)] * 4 for _ in range(lsh_decoder.MAX_ITER)]
    profile = lsh_decoder.Profile(cap, 0, 0, 0, sched, window, margin)
    return table, profile


def run_float(task):
    rate, seed, k, cap = task
    word, bins, llrs = channel(rate, seed)
    converged, _, hard = lsh_float.decode(code(), np.array(llrs)[bins], k / 16.0, cap)
    return bool(converged and (hard == word).all())


# =============================================================================
# Final set: both models, then the engine RTL, one chunk per task
# =============================================================================


class Outcome:
    """One codeword under one profile."""

    def __init__(self, seed):
        self.seed = seed
        self.float_ok = None
        self.float_stalled = False
        self.exact_ok = False
        self.converged = False
        self.stalled = False
        self.iterations = 0
        self.rtl_ok = None
        self.same = None
        self.cycles = None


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
    index, label, rate, seeds, k, cap, window, margin, work, sim, with_float = task
    started = time.time()
    jobs = []
    outcomes = []
    tables = None
    for n, seed in enumerate(seeds):
        word, bins, llrs = channel(rate, seed)
        outcome = Outcome(seed)
        if with_float:
            floating = lsh_float.decode_result(code(), np.array(llrs)[bins], k / 16.0, cap, window, margin)
            outcome.float_ok = bool(floating.converged and (floating.hard == word).all())
            outcome.float_stalled = floating.stalled
        table, profile = exact_setup(llrs, k, cap, window, margin)
        if tables is None:
            tables = engine_tables(table, profile)
        job = vectors.Job(bins, word, 0, 0, 0, f"cw{seed}")
        job.dest = n << 13
        job.result = lsh_decoder.decode(code(), table, bins, profile)
        jobs.append(job)
        outcome.exact_ok = bool(job.result.converged and (job.result.hard == word).all())
        outcome.converged = job.result.converged
        outcome.stalled = job.result.stalled
        outcome.iterations = job.result.iterations
        outcomes.append(outcome)
    model_seconds = time.time() - started

    if sim is None or not jobs:
        return index, outcomes, model_seconds, 0.0, ""

    folder = os.path.join(work, label, f"chunk_{index:03d}")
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
        problems.append(f"{label} chunk {index}: engine testbench failed, see {log_path}")
    seen = {}
    for match in RESULT_LINE.finditer(text):
        tail = match.group(4)
        cycles = CYCLES.search(tail)
        seen[int(match.group(1))] = (int(match.group(2)) == 1, int(match.group(3)),
                                     " stalled" in tail, int(cycles.group(1)) if cycles else None)
    failed_jobs = {int(j) for j in re.findall(r"job (\d+)[ :]", " ".join(
        line for line in text.splitlines() if "rror" in line))}
    for n, outcome in enumerate(outcomes):
        if n not in seen:
            problems.append(f"{label} chunk {index} job {n}: no RTL result")
            outcome.rtl_ok = outcome.same = False
            continue
        rtl_converged, rtl_iterations, rtl_stalled, outcome.cycles = seen[n]
        same = (rtl_converged == outcome.converged and rtl_iterations == outcome.iterations
                and rtl_stalled == outcome.stalled and n not in failed_jobs)
        if outcome.cycles is None:
            problems.append(f"{label} chunk {index} job {n}: no cycle count")
            same = False
        if not same:
            problems.append(f"{label} chunk {index} job {n}: RTL differs from the bit-exact model")
        # The testbench compares the unloaded data with the model's decision,
        # which is the transmitted word whenever exact_ok holds.
        outcome.rtl_ok = bool(same and rtl_converged and outcome.exact_ok)
        outcome.same = same
    return index, outcomes, model_seconds, sim_seconds, "\n".join(problems)


class SetSpec:
    """One profile over one list of codewords."""

    def __init__(self, label, rate, seeds, cap, window, margin, with_float=True, title=""):
        self.label = label
        self.title = title
        self.rate = rate
        self.seeds = seeds
        self.cap = cap
        self.window = window
        self.margin = margin
        self.with_float = with_float


def run_sets(pool, specs, args, sim):
    """Run the chunks of every spec in one pool, so that no set waits on the
    last chunk of another. Returns {label: (outcomes, problems, model s, RTL s)}."""
    tasks = []
    for spec in specs:
        chunks = [spec.seeds[n : n + args.chunk] for n in range(0, len(spec.seeds), args.chunk)]
        tasks += [(i, spec.label, spec.rate, c, args.k, spec.cap, spec.window, spec.margin,
                   os.path.abspath(args.work), sim, spec.with_float) for i, c in enumerate(chunks)]
    done = {}
    for task, result in zip(tasks, pool.imap(run_chunk, tasks)):
        done.setdefault(task[1], []).append(result)
    sets = {}
    for spec in specs:
        results = done.get(spec.label, [])
        outcomes = [o for _, chunk, _, _, _ in results for o in chunk]
        problems = [p for *_, p in results if p]
        sets[spec.label] = (outcomes, problems, sum(r[2] for r in results), sum(r[3] for r in results))
    return sets


def run_set(pool, label, rate, seeds, args, window, margin, sim):
    """Run one profile over seeds. Returns (outcomes, problems, model s, RTL s)."""
    return run_sets(pool, [SetSpec(label, rate, seeds, args.cap, window, margin)], args, sim)[label]


def final_seeds(args):
    return [args.seed * 11_000_003 + 900_000 + n for n in range(args.count)]


def share(outcomes, attribute):
    return sum(1 for o in outcomes if getattr(o, attribute)) / len(outcomes) if outcomes else 0.0


def mean_failing_cycles(outcomes):
    cycles = [o.cycles for o in outcomes if o.cycles is not None and not o.rtl_ok]
    if not cycles:
        return "none", 0
    return f"{sum(cycles) / len(cycles):.0f}", len(cycles)


# =============================================================================
# Search for the floating-point 90% point
# =============================================================================


def interpolate(curve, target):
    """Raw bit error rate where the floating-point success crosses target."""
    for (r0, f0), (r1, f1) in zip(curve, curve[1:]):
        if f0 >= target >= f1 and f0 != f1:
            return r0 + (f0 - target) / (f0 - f1) * (r1 - r0)
    return min(curve, key=lambda point: abs(point[1] - target))[0]


def find_rate(pool, args):
    """Raw bit error rate of the floating-point 90% point."""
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
    return interpolate(curve, TARGET_FLOAT)


# =============================================================================
# Stall sets: where decodes stall, each profile on every codeword
# =============================================================================


def stall_specs(args, rate):
    """The use-case-4 codewords at a higher cap, and a set above the waterfall."""
    high_seeds = [args.seed * 13_000_003 + 300_000 + n for n in range(args.stall_count)]
    sets = [(f"cap{args.stall_cap}", f"use-case-4 codewords, cap {args.stall_cap}", rate, final_seeds(args),
             args.stall_cap),
            ("waterfall", f"above the waterfall, cap {args.cap}", args.stall_rate, high_seeds, args.cap)]
    specs = []
    for name, title, set_rate, seeds, cap in sets:
        for window, margin in STALL_SET_PROFILES:
            specs.append(SetSpec(f"{name}_w{window}_m{margin}", set_rate, seeds, cap, window, margin,
                                 with_float=False, title=title))
    return specs


def report_stall_sets(specs, results, args, sim):
    """Print each stall set. Returns False on any RTL disagreement."""
    verdict = True
    success = "rtl_ok" if sim is not None else "exact_ok"
    decoder = "RTL" if sim is not None else "bit-exact model"
    baseline = {}
    for spec in specs:
        outcomes, problems, _, _ = results[spec.label]
        count = len(outcomes)
        if spec.window == 0:
            baseline = {o.seed: o for o in outcomes}
            print(f"{spec.title}: raw BER {spec.rate:.5f}, k {args.k}/16, {count} codewords")
        name = f"{spec.title}, " + ("W = 0" if spec.window == 0 else f"W = {spec.window}, M = {spec.margin}")

        # A stall costs a decode when the same codeword succeeds with W = 0.
        lost = sum(1 for o in outcomes if o.stalled and getattr(baseline[o.seed], success))
        mean_iterations = sum(o.iterations for o in outcomes) / count if count else 0.0
        print(f"{name}: {decoder} {share(outcomes, success):.4f}, stalled {share(outcomes, 'stalled'):.4f}, "
              f"stalled and successful with W = 0 {lost / count if count else 0.0:.4f} ({lost}), "
              f"mean iterations {mean_iterations:.2f}")
        if sim is None:
            continue
        for line in problems:
            print(line)
        same = sum(1 for o in outcomes if o.same)
        cycles, failing = mean_failing_cycles(outcomes)
        measured = [o.cycles for o in outcomes if o.cycles is not None]
        mean_cycles = f"{sum(measured) / len(measured):.0f}" if measured else "none"
        print(f"{name}: RTL equal to the bit-exact model on {same} of {count}, mean engine cycles "
              f"of the {failing} failing decodes {cycles}, of every decode {mean_cycles}")
        verdict = verdict and not problems and count == len(spec.seeds) and same == count
    return verdict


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
    parser.add_argument("--stall", default=",".join(f"{w}:{m}" for w, m in STALL_PROFILES),
                        help="stall profiles W:M, comma separated, empty for none")
    parser.add_argument("--rate", type=float, help="raw bit error rate of the final set, no search")
    parser.add_argument("--full-release", action="store_true",
                        help="run every codeword of the release 1.0 profile through the RTL")
    parser.add_argument("--stall-cap", type=int, default=32, help="cap of the use-case-4 stall set")
    parser.add_argument("--stall-rate", type=float, default=0.024,
                        help="raw bit error rate of the stall set above the waterfall")
    parser.add_argument("--stall-count", type=int, default=2000, help="codewords above the waterfall")
    parser.add_argument("--stall-sets-only", action="store_true",
                        help="run the stall sets alone, without the final set")
    parser.add_argument("--final-set-only", action="store_true",
                        help="run the final set alone, without the stall sets")
    args = parser.parse_args(argv)
    if args.stall_sets_only and args.final_set_only:
        print("FAIL: --stall-sets-only and --final-set-only exclude each other", file=sys.stderr)
        return 1

    try:
        stall_profiles = [tuple(int(v) for v in item.split(":")) for item in args.stall.split(",") if item]
    except ValueError:
        print(f"FAIL: --stall takes W:M pairs, not {args.stall}", file=sys.stderr)
        return 1
    for window, margin in stall_profiles:
        if not (1 <= window <= lsh_decoder.MAX_WINDOW and 0 <= margin <= lsh_decoder.MAX_MARGIN):
            print(f"FAIL: stall profile {window}:{margin} out of range", file=sys.stderr)
            return 1
    for cap in (args.cap, args.stall_cap):
        if not 1 <= cap <= lsh_decoder.MAX_ITER:
            print(f"FAIL: cap {cap} out of range", file=sys.stderr)
            return 1
    if args.count < 1 or args.stall_count < 1:
        print("FAIL: --count and --stall-count must be 1 or more", file=sys.stderr)
        return 1

    if not args.model_only and (args.sim is None or not os.access(args.sim, os.X_OK)):
        print(f"FAIL: engine testbench binary {args.sim} not found", file=sys.stderr)
        return 1
    if not 1 <= args.chunk <= MAX_CHUNK:
        print(f"FAIL: --chunk must be 1 to {MAX_CHUNK}", file=sys.stderr)
        return 1
    sim = None if args.model_only else os.path.abspath(args.sim)
    started = time.time()

    with multiprocessing.Pool(args.jobs) as pool:
        if args.rate is None:
            rate = find_rate(pool, args)
        else:
            rate = args.rate
            print(f"raw BER {rate:.5f} as given, no search")
        search_seconds = time.time() - started

        # final set, its own seeds
        seeds = final_seeds(args)
        final_started = time.time()
        model_seconds = sim_seconds = 0.0
        runs = []

        if not args.stall_sets_only:
            # release 1.0: both models on every codeword, the RTL on the failing
            # ones only unless --full-release
            release, problems, m, r = run_set(pool, "release", rate, seeds, args, 0, 0, None)
            model_seconds += m
            if sim is not None:
                rtl_seeds = seeds if args.full_release else [o.seed for o in release if not o.exact_ok]
                rtl_release, more, m, r = run_set(pool, "release_rtl", rate, rtl_seeds, args, 0, 0, sim)
                problems += more
                model_seconds += m
                sim_seconds += r
            else:
                rtl_release = []
            runs.append(((0, 0), release, rtl_release, problems))

            for window, margin in stall_profiles:
                outcomes, problems, m, r = run_set(pool, f"stall_w{window}_m{margin}", rate, seeds, args,
                                                   window, margin, sim)
                model_seconds += m
                sim_seconds += r
                runs.append(((window, margin), outcomes, outcomes if sim is not None else [], problems))
        final_seconds = time.time() - final_started

        stall_started = time.time()
        specs = [] if args.final_set_only else stall_specs(args, rate)
        stall_results = run_sets(pool, specs, args, sim)
        for _, _, m, r in stall_results.values():
            model_seconds += m
            sim_seconds += r
        stall_seconds = time.time() - stall_started

    count = len(seeds)
    verdict = True
    if runs:
        release_failing = {o.seed for o in runs[0][1] if not o.exact_ok}
        print(f"final set: raw BER {rate:.5f}, cap {args.cap}, k {args.k}/16, {count} codewords")
    for (window, margin), outcomes, rtl_outcomes, problems in runs:
        name = "release 1.0 (W = 0)" if window == 0 else f"stall W = {window}, M = {margin}"
        exact_rate = share(outcomes, "exact_ok")
        mean_iterations = sum(o.iterations for o in outcomes) / count
        failing = [o.iterations for o in outcomes if not o.exact_ok]
        failing_iterations = f"{sum(failing) / len(failing):.2f}" if failing else "none"
        print(f"{name}: floating point {share(outcomes, 'float_ok'):.4f} "
              f"(stalled {share(outcomes, 'float_stalled'):.4f}), bit-exact model {exact_rate:.4f} "
              f"(stalled {share(outcomes, 'stalled'):.4f}), mean iterations {mean_iterations:.2f}, "
              f"{failing_iterations} over the {len(failing)} failing decodes")
        verdict = verdict and exact_rate >= REQUIRED
        if sim is None:
            continue
        for line in problems:
            print(line)
        same = sum(1 for o in rtl_outcomes if o.same)
        cycles, failing = mean_failing_cycles(rtl_outcomes)
        if window == 0 and not args.full_release:
            print(f"{name}: RTL run on the {len(rtl_outcomes)} codewords that the bit-exact model fails only, "
                  f"RTL equal to the model on {same} of {len(rtl_outcomes)}")
        else:
            rtl_rate = share(rtl_outcomes, "rtl_ok")
            print(f"{name}: RTL {rtl_rate:.4f}, RTL equal to the bit-exact model on {same} of "
                  f"{len(rtl_outcomes)}")
            verdict = verdict and rtl_rate >= REQUIRED
        print(f"{name}: mean engine cycles of the {failing} failing decodes {cycles}")
        if window:
            # the same codewords as the release 1.0 figure
            cycles, failing = mean_failing_cycles([o for o in rtl_outcomes if o.seed in release_failing])
            print(f"{name}: mean engine cycles of the {failing} decodes that release 1.0 fails {cycles}")
        verdict = verdict and not problems and same == len(rtl_outcomes)
    if sim is None:
        print("RTL not run (--model-only), so the verdict is the bit-exact model's alone")

    # The stall sets have no success target, only the RTL's agreement.
    stall_verdict = report_stall_sets(specs, stall_results, args, sim)
    if args.final_set_only:
        print("stall sets not run (--final-set-only)")
    elif sim is None:
        print("stall sets: RTL not run (--model-only)")
    else:
        print(f"stall sets (RTL equal to the bit-exact model on every codeword): "
              f"{'pass' if stall_verdict else 'FAIL'}")

    print(f"time: search {search_seconds:.0f} s, final set {final_seconds:.0f} s, stall sets "
          f"{stall_seconds:.0f} s on {args.jobs} processes (model {model_seconds:.0f} s, "
          f"RTL {sim_seconds:.0f} s, each summed over the runs)")
    if args.stall_sets_only:
        print("final set not run (--stall-sets-only), so its 88% requirement is not checked")
        print(f"accuracy (stall sets only): {'pass' if stall_verdict else 'FAIL'}")
        return 0 if stall_verdict else 1
    verdict = verdict and stall_verdict
    print(f"accuracy (needs {REQUIRED:.2f}): {'pass' if verdict else 'FAIL'}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
