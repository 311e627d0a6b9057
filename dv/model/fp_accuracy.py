#!/usr/bin/env python3
# =============================================================================
# fp_accuracy.py : first-pass success rate of the model and the RTL
# =============================================================================

import argparse
import multiprocessing
import os
import re
import shutil
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_bf_vectors as vectors  # noqa: E402
import lsh_bf  # noqa: E402
import lsh_code  # noqa: E402
import lsh_system  # noqa: E402

TABLE = os.path.join(HERE, "..", "tests", "cases", "code_table.hex")
TARGET = 0.90
MAX_CHUNK = 200
RERUN_SEED = 1
SWEEP = "0.0005,0.001,0.0015,0.002,0.0025,0.003,0.004"

# the buffer and handshake settings of the bf_* tests
SIM_ARGS = ["+rsp_latency=6", "+req_ready=70", "+result_ready=70", "+unload_ready=70"]

JOB_ERROR = re.compile(r"^ERROR at cycle \d+: job (\d+)[: ]")
ANY_ERROR = re.compile(r"^ERROR at cycle")
JOB_CYCLES = re.compile(r"^job (\d+): (\d+) engine cycles, (\d+) iterations, charge (\d+)")

_code = None
_view = None


def code():
    global _code
    if _code is None:
        _code = lsh_code.load(TABLE)
    return _code


def view():
    global _view
    if _view is None:
        _view = lsh_bf.column_view(code())
    return _view


def quiet_worker():
    os.nice(10)


# =============================================================================
# Codewords and decodes
# =============================================================================


def fp_tables():
    # the system model's first-pass profiles in both banks
    tables = vectors.FpTables()
    for bank in range(2):
        tables.profiles[bank] = lsh_system.default_fp_profiles()
    return tables


def hard_read(rate, seed):
    # The same seed gives the same codeword and uniform draws at every rate,
    # so the error pattern of a lower rate is a subset of that of a higher one.
    rng = np.random.default_rng(seed)
    word = vectors.new_codeword(code(), rng)
    return word, vectors.hard_read(word, rate, rng)


class Outcome:
    """One codeword at one rate."""

    def __init__(self, seed):
        self.seed = seed
        self.converged = False
        self.success = False
        self.miscorrected = False
        self.iterations = 0
        self.stop_column = -1
        self.errors = 0
        self.rtl_checked = False
        self.cycles = None

    @property
    def rtl_success(self):
        # the testbench compared flags, iterations and all 132 data beats
        return self.rtl_checked and self.success


def run_sim(sim, folder, index, sim_seed, log_name):
    """One testbench run. Returns (passed, log lines)."""
    log_path = os.path.join(folder, log_name)
    with open(log_path, "w") as log:
        proc = subprocess.run(
            [sim, f"+vectors={folder}", f"+seed={index + 1}", f"+verilator+seed+{sim_seed}",
             "+verilator+rand+reset+2", f"+verilator+coverage+file+{os.path.join(folder, 'coverage.dat')}"]
            + SIM_ARGS,
            stdout=log,
            stderr=subprocess.STDOUT,
            cwd=folder,
        )
    lines = open(log_path).read().splitlines()
    return proc.returncode == 0 and "TEST PASSED" in lines, lines


def flagged_jobs(lines):
    """Jobs named by an error line, and the count of error lines naming none."""
    flagged = set()
    loose = 0
    for line in lines:
        match = JOB_ERROR.match(line)
        if match:
            flagged.add(int(match.group(1)))
        elif ANY_ERROR.match(line):
            loose += 1
    return flagged, loose


def run_chunk(task):
    index, label, rate, seeds, profile_index, work, sim, keep = task
    started = time.time()
    tables = fp_tables()
    program = vectors.Program(np.random.default_rng(index))
    program.comment(f"first-pass success rate, {label}, raw BER {rate:g}, chunk {index}")
    program.write_tables(vectors.code_writes(code()))
    program.write_tables(tables.writes())
    program.enable(1, unusable=False)

    outcomes = []
    for n, seed in enumerate(seeds):
        word, bins = hard_read(rate, seed)
        bank = n % 2
        job = vectors.Job(bins, word, bank=bank, profile=profile_index, queue=n % vectors.NUM_QUEUES,
                          dest=(n + 1) << 13, name=f"seed {seed}")
        job.result = lsh_bf.decode(view(), bins, tables.profiles[bank][profile_index])
        program.add(job, view(), tables)

        outcome = Outcome(seed)
        outcome.errors = int(np.count_nonzero(bins != word))
        outcome.converged = bool(job.result.converged)
        outcome.iterations = job.result.iterations
        outcome.stop_column = job.result.stop_column
        same = bool((job.result.x == word).all())
        outcome.success = outcome.converged and same
        outcome.miscorrected = outcome.converged and not same
        outcomes.append(outcome)
    model_seconds = time.time() - started

    if sim is None:
        return index, outcomes, model_seconds, 0.0, []

    folder = os.path.join(work, label, f"chunk_{index:03d}")
    program.write(folder)
    started = time.time()
    passed, lines = run_sim(sim, folder, index, index + 1, "sim.log")
    problems = []
    flagged, loose = flagged_jobs(lines)
    if not passed:
        problems.append(f"{label} chunk {index}: first-pass testbench failed with simulator seed {index + 1}, "
                        f"see {os.path.join(folder, 'sim.log')}")
        # A second run with the simulator seed of the unit tests still
        # compares every decode, while the failure above fails the run.
        passed, lines = run_sim(sim, folder, index, RERUN_SEED, "rerun.log")
        more, more_loose = flagged_jobs(lines)
        flagged |= more
        loose = more_loose
        if not passed:
            problems.append(f"{label} chunk {index}: first-pass testbench failed again with simulator seed "
                            f"{RERUN_SEED}, see {os.path.join(folder, 'rerun.log')}")
    sim_seconds = time.time() - started
    cycles = {int(m.group(1)): int(m.group(2)) for m in map(JOB_CYCLES.match, lines) if m}

    for n, outcome in enumerate(outcomes):
        outcome.cycles = cycles.get(n)
        # Every decode runs the syndrome pass, so a job without an end-cycle
        # line never finished on the RTL.
        outcome.rtl_checked = passed and n not in flagged and loose == 0 and outcome.cycles is not None
        if n in flagged:
            problems.append(f"{label} chunk {index} job {n} (seed {outcome.seed}): RTL differs from the model")
        elif outcome.cycles is None:
            problems.append(f"{label} chunk {index} job {n} (seed {outcome.seed}): no RTL end cycles")
    if not problems and not keep:
        shutil.rmtree(folder)
    return index, outcomes, model_seconds, sim_seconds, problems


# =============================================================================
# One rate
# =============================================================================


class RatePoint:
    def __init__(self, rate, outcomes, problems, model_seconds, sim_seconds):
        self.rate = rate
        self.outcomes = outcomes
        self.problems = problems
        self.model_seconds = model_seconds
        self.sim_seconds = sim_seconds

    def count(self, attribute):
        return sum(1 for o in self.outcomes if getattr(o, attribute))

    @property
    def share(self):
        return self.count("success") / len(self.outcomes)

    @property
    def agree(self):
        return not self.problems and all(o.rtl_checked for o in self.outcomes)

    def mean_iterations(self):
        done = [o.iterations for o in self.outcomes if o.success]
        return sum(done) / len(done) if done else float("nan")

    def mean_errors(self):
        return sum(o.errors for o in self.outcomes) / len(self.outcomes)

    def cycle_offsets(self):
        # engine cycles less the iterations and stopping column of the model
        return sorted({o.cycles - lsh_bf.BASE_COLS * o.iterations - o.stop_column
                       for o in self.outcomes if o.converged and o.iterations > 0 and o.cycles is not None})


def run_rate(pool, label, rate, args, sim):
    seeds = [args.seed * 17_000_003 + 400_000 + n for n in range(args.count)]
    chunks = [seeds[n : n + args.chunk] for n in range(0, len(seeds), args.chunk)]
    work = os.path.abspath(args.work)
    tasks = [(i, label, rate, c, args.profile, work, sim, args.keep) for i, c in enumerate(chunks)]
    results = sorted(pool.imap_unordered(run_chunk, tasks), key=lambda r: r[0])
    outcomes = [o for _, chunk, *_ in results for o in chunk]
    problems = [p for *_, chunk_problems in results for p in chunk_problems]
    point = RatePoint(rate, outcomes, problems, sum(r[2] for r in results), sum(r[3] for r in results))
    for line in problems:
        print(line, flush=True)
    print(row(point, sim is not None), flush=True)
    return point


# =============================================================================
# Report
# =============================================================================

HEADER = (f"{'raw BER':>9} {'errors':>7} {'model ok':>9} {'RTL ok':>7} {'equal':>6} {'share':>7} "
          f"{'mean it':>8} {'converged':>9} {'miscorr':>8} {'capped':>7}")


def row(point, rtl):
    count = len(point.outcomes)
    rtl_ok = f"{point.count('rtl_success'):>7}" if rtl else f"{'-':>7}"
    equal = f"{point.count('rtl_checked'):>6}" if rtl else f"{'-':>6}"
    capped = count - point.count("converged")
    return (f"{point.rate:>9.5f} {point.mean_errors():>7.2f} {point.count('success'):>9} {rtl_ok} {equal} "
            f"{point.share:>7.4f} {point.mean_iterations():>8.2f} {point.count('converged'):>9} "
            f"{point.count('miscorrected'):>8} {capped:>7}")


def crossing(points, target):
    """Rate where the success share falls through target, by linear interpolation."""
    ordered = sorted(points, key=lambda p: p.rate)
    for low, high in zip(ordered, ordered[1:]):
        if low.share >= target > high.share:
            return low.rate + (low.share - target) / (low.share - high.share) * (high.rate - low.rate), low, high
    return None, None, None


def main(argv=None):
    parser = argparse.ArgumentParser(description="first-pass success rate of the model and the RTL")
    parser.add_argument("--count", type=int, default=2000, help="codewords per rate")
    parser.add_argument("--rates", default=SWEEP, help="raw bit error rates of the sweep, comma separated")
    parser.add_argument("--steps", type=int, default=2, help="bisection steps after the sweep")
    parser.add_argument("--profile", type=int, default=0, help="first-pass profile of the system model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--chunk", type=int, default=100, help="codewords per testbench run")
    parser.add_argument("--sim", help="first-pass engine testbench binary")
    parser.add_argument("--model-only", action="store_true", help="skip the RTL")
    parser.add_argument("--keep", action="store_true", help="keep the vectors of chunks that pass")
    parser.add_argument("--work", default=os.path.join("build", "fp_accuracy"), help="vectors and logs")
    args = parser.parse_args(argv)

    if not args.model_only and (args.sim is None or not os.access(args.sim, os.X_OK)):
        print(f"FAIL: first-pass testbench binary {args.sim} not found", file=sys.stderr)
        return 1
    if not 1 <= args.chunk <= MAX_CHUNK:
        print(f"FAIL: --chunk must be 1 to {MAX_CHUNK}", file=sys.stderr)
        return 1
    if not 0 <= args.profile < vectors.NUM_PROFILES:
        print(f"FAIL: --profile must be 0 to {vectors.NUM_PROFILES - 1}", file=sys.stderr)
        return 1
    try:
        rates = sorted(float(r) for r in args.rates.split(",") if r)
    except ValueError:
        print(f"FAIL: --rates takes numbers, not {args.rates}", file=sys.stderr)
        return 1
    sim = None if args.model_only else os.path.abspath(args.sim)
    rtl = sim is not None

    profile = lsh_system.default_fp_profiles()[args.profile]
    print(f"first pass: profile {args.profile} of the system model, cap {profile.cap}, "
          f"threshold magnitudes {' '.join(str(t) for t in profile.thetas[: profile.cap])}")
    print(f"{args.count} codewords per rate, hard reads with independent bit flips, "
          f"chunks of {args.chunk} on {args.jobs} processes")
    started = time.time()
    points = []

    # sweep
    print(f"sweep\n{HEADER}", flush=True)
    with multiprocessing.Pool(args.jobs, initializer=quiet_worker) as pool:
        for n, rate in enumerate(rates):
            points.append(run_rate(pool, f"sweep_{n:02d}", rate, args, sim))

        # bisection inside the bracket of the sweep
        _, low, high = crossing(points, TARGET)
        if low is not None and args.steps > 0:
            print(f"bisection\n{HEADER}", flush=True)
            for step in range(args.steps):
                point = run_rate(pool, f"bisect_{step}", 0.5 * (low.rate + high.rate), args, sim)
                points.append(point)
                if point.share >= TARGET:
                    low = point
                else:
                    high = point

    # summary
    everything = sorted(points, key=lambda p: p.rate)
    verdict = True
    print(f"table by rate\n{HEADER}")
    for point in everything:
        print(row(point, rtl))
    rate, low, high = crossing(everything, TARGET)
    if rate is None:
        print(f"{TARGET:.0%} point: not bracketed by the rates run")
        verdict = False
    else:
        print(f"{TARGET:.0%} point: raw BER {rate:.5f}, interpolated between {low.rate:.5f} "
              f"({low.share:.4f}) and {high.rate:.5f} ({high.share:.4f})")
    miscorrections = sum(p.count("miscorrected") for p in everything)
    print(f"miscorrections: {miscorrections} over {sum(len(p.outcomes) for p in everything)} decodes")

    if rtl:
        offsets = sorted({c for p in everything for c in p.cycle_offsets()})
        print(f"RTL engine cycles less 148 x iterations less stopping column, converged decodes: "
              f"{', '.join(str(c) for c in offsets) or 'none'}")
        for point in everything:
            failed = sum(1 for p in point.problems if "failed with simulator seed" in p)
            unchecked = len(point.outcomes) - point.count("rtl_checked")
            if failed or unchecked or point.count("rtl_success") != point.count("success"):
                print(f"raw BER {point.rate:.5f}: {failed} testbench runs failed on their own simulator seed, "
                      f"{unchecked} codewords not shown equal to the model")
                verdict = False
    else:
        print("RTL not run (--model-only)")
    print(f"time: {time.time() - started:.0f} s on {args.jobs} processes "
          f"(model {sum(p.model_seconds for p in everything):.0f} s, "
          f"RTL {sum(p.sim_seconds for p in everything):.0f} s, each summed over the chunks)")
    print(f"first-pass success rate, RTL against the model: {'pass' if verdict and rtl else 'FAIL'}")
    return 0 if verdict and rtl else 1


if __name__ == "__main__":
    sys.exit(main())
