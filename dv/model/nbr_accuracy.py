#!/usr/bin/env python3
# =============================================================================
# nbr_accuracy.py : neighbor stage against plain stage on coupled cells
# =============================================================================

import argparse
import multiprocessing
import os
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import accuracy  # noqa: E402
import gen_engine_vectors as vectors  # noqa: E402
import lsh_code  # noqa: E402
import lsh_coupling  # noqa: E402
import lsh_decoder  # noqa: E402
import lsh_system as m  # noqa: E402

# =============================================================================
# Channel
# =============================================================================

# Victim below a programmed aggressor wordline of random data, read by a
# neighbor stage of one hard read, two strobes and the neighbor read
STAGE = m.Stage(offset=0, strobe_code=1, step=8, llr_class=0, nbr=1, nptype=2, tsel=1, llr_table=8)


def coupling_of(args):
    setting = m.CellSetting("coupled", args.wear, args.retention)
    return lsh_coupling.Coupling("coupled", setting, args.strength)


def coupled_word(args, seed):
    """Codeword, neighbor-stage bins and plain-stage bins of one victim page."""
    rng = np.random.default_rng(seed)
    coupling = coupling_of(args)
    page_map = lsh_coupling.PageMap()
    word = lsh_code.encode(accuracy.code(), lsh_code.make_info(rng))
    aggressor = [rng.integers(0, 2, word.size).astype(np.uint8) for _ in range(page_map.pages_per_wordline)]
    shift = coupling.shift(page_map.levels_of(aggressor), page_map.levels - 1)
    volts = coupling.setting.sample(rng, word, shift)
    aggressor_volts = coupling.setting.sample(rng, aggressor[STAGE.nptype])
    count = np.zeros(word.size, dtype=np.int64)
    for offset in STAGE.strobe_offsets(0):
        count += m.read_cells(volts, offset)
    neighbor_bit = m.read_cells(aggressor_volts, m.sat8(args.pair_offset)).astype(np.int64)
    return word, count + 4 * neighbor_bit, count


def stage_profile(args):
    sched = [[(args.k, 0)] * 4 for _ in range(lsh_decoder.MAX_ITER)]
    return lsh_decoder.Profile(args.cap, 0, 0, 0, sched)


# =============================================================================
# Both stages of one chunk, in the model and the engine RTL
# =============================================================================


def run_chunk(task):
    index, label, seeds, table, args, work, sim = task
    profile = stage_profile(args)
    jobs = []
    outcomes = []
    for n, seed in enumerate(seeds):
        word, neighbor_bins, plain_bins = coupled_word(args, seed)
        bins = neighbor_bins if label == "neighbor" else plain_bins
        outcome = accuracy.Outcome(seed)
        job = vectors.Job(bins, word, 0, 0, 0, f"cw{seed}")
        job.dest = n << 13
        job.result = lsh_decoder.decode(accuracy.code(), table, bins, profile)
        outcome.exact_ok = bool(job.result.converged and (job.result.hard == word).all())
        outcome.converged = job.result.converged
        outcome.iterations = job.result.iterations
        jobs.append(job)
        outcomes.append(outcome)
    if sim is None:
        return index, outcomes, ""

    folder = os.path.join(work, label, f"chunk_{index:03d}")
    vectors.write_vectors(folder, accuracy.code(), accuracy.engine_tables(table, profile), jobs)
    log_path = os.path.join(folder, "sim.log")
    with open(log_path, "w") as log:
        proc = subprocess.run([sim, f"+vectors={folder}", f"+seed={index + 1}"] + accuracy.SIM_ARGS,
                              stdout=log, stderr=subprocess.STDOUT)
    text = open(log_path).read()
    problems = []
    if proc.returncode != 0 or "TEST PASSED" not in text.splitlines():
        problems.append(f"{label} chunk {index}: engine testbench failed, see {log_path}")
    seen = {int(match.group(1)): (int(match.group(2)) == 1, int(match.group(3)))
            for match in accuracy.RESULT_LINE.finditer(text)}
    for n, outcome in enumerate(outcomes):
        if n not in seen:
            problems.append(f"{label} chunk {index} job {n}: no RTL result")
            outcome.rtl_ok = outcome.same = False
            continue
        converged, iterations = seen[n]
        outcome.same = converged == outcome.converged and iterations == outcome.iterations
        if not outcome.same:
            problems.append(f"{label} chunk {index} job {n}: RTL differs from the bit-exact model")
        # the testbench compares the unloaded data with the model's decision
        outcome.rtl_ok = bool(outcome.same and converged and outcome.exact_ok)
    return index, outcomes, "\n".join(problems)


# =============================================================================
# Report
# =============================================================================


def main(argv=None):
    parser = argparse.ArgumentParser(description="neighbor stage against plain stage on coupled cells")
    parser.add_argument("--count", type=int, default=2000, help="coupled codewords")
    parser.add_argument("--wear", type=float, default=0.05, help="wear of the cell setting")
    parser.add_argument("--retention", type=float, default=0.0, help="retention of the cell setting")
    parser.add_argument("--strength", type=float, default=24.0, help="shift of a top-level aggressor in steps")
    parser.add_argument("--pair-offset", type=int, default=0, help="read offset of the neighbor read")
    parser.add_argument("--cap", type=int, default=8, help="iteration cap")
    parser.add_argument("--k", type=int, default=13, help="normalization k/16")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--chunk", type=int, default=50, help="codewords per engine run")
    parser.add_argument("--sim", help="engine testbench binary")
    parser.add_argument("--model-only", action="store_true", help="skip the RTL")
    parser.add_argument("--work", default=os.path.join("build", "nbr_accuracy"), help="vectors and logs")
    args = parser.parse_args(argv)
    if not args.model_only and (args.sim is None or not os.access(args.sim, os.X_OK)):
        print(f"FAIL: engine testbench binary {args.sim} not found", file=sys.stderr)
        return 1
    if not 1 <= args.chunk <= accuracy.MAX_CHUNK or args.count < 1:
        print(f"FAIL: --chunk must be 1 to {accuracy.MAX_CHUNK} and --count 1 or more", file=sys.stderr)
        return 1
    sim = None if args.model_only else os.path.abspath(args.sim)

    neighbor_table, plain_table = lsh_coupling.stage_tables(coupling_of(args), STAGE, STAGE.nptype,
                                                            args.pair_offset)
    print(f"coupled cells: wear {args.wear}, retention {args.retention}, aggressor shift up to "
          f"{args.strength} steps, stage offsets {STAGE.strobe_offsets(0)}, neighbor page type "
          f"{STAGE.nptype} at offset {args.pair_offset}, cap {args.cap}, k {args.k}/16, {args.count} codewords")
    print(f"neighbor table {neighbor_table}, plain table {plain_table[:4]}")

    seeds = [args.seed * 17_000_003 + 400_000 + n for n in range(args.count)]
    chunks = [seeds[n : n + args.chunk] for n in range(0, len(seeds), args.chunk)]
    work = os.path.abspath(args.work)
    tasks = [(i, label, c, table, args, work, sim) for label, table in
             (("neighbor", neighbor_table), ("plain", plain_table)) for i, c in enumerate(chunks)]
    started = time.time()
    results = {"neighbor": [], "plain": []}
    with multiprocessing.Pool(args.jobs) as pool:
        for task, (_, outcomes, problems) in zip(tasks, pool.imap(run_chunk, tasks)):
            results[task[1]].append((outcomes, problems))

    verdict = True
    rates = {}
    for label in ("neighbor", "plain"):
        outcomes = [o for chunk, _ in results[label] for o in chunk]
        problems = [p for _, p in results[label] if p]
        for line in problems:
            print(line)
        exact = accuracy.share(outcomes, "exact_ok")
        line = f"{label} stage: bit-exact model {exact:.4f}"
        rates[label] = exact
        if sim is not None:
            same = sum(1 for o in outcomes if o.same)
            rates[label] = accuracy.share(outcomes, "rtl_ok")
            line += f", RTL {rates[label]:.4f}, RTL equal to the model on {same} of {len(outcomes)}"
            verdict = verdict and not problems and same == len(outcomes) == args.count
        print(line)
    # the neighbor stage must recover more codewords than the plain stage
    verdict = verdict and rates["neighbor"] > rates["plain"]
    print(f"time {time.time() - started:.0f} s")
    print("PASS" if verdict else "FAIL")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
