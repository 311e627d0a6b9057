#!/usr/bin/env python3
# =============================================================================
# lsh_fp_perf_tests.py : first-pass throughput and fairness stimulus
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_bf  # noqa: E402
import lsh_code  # noqa: E402
import lsh_system as m  # noqa: E402
from lsh_fair_tests import write as write_fair  # noqa: E402
from lsh_top_tests import (  # noqa: E402
    SOFT_EIGHT,
    SOFT_NINE,
    USE_CASE_ITERATIONS,
    WORN,
    WORN_RETAINED,
    TopTest,
    fp_bits,
    fp_setup,
)

# =============================================================================
# Settings
# =============================================================================

FP_ITERATIONS = 3.0
FP_TOLERANCE = 0.25
FP_RATE = 2000
SOFT_RATE = 1000
SOFT_ENGINE_RATE = 500
FP_MIXED_RATE = 1000

# hard-read cells around three first-pass iterations
FP_LIGHTER = m.CellSetting("fp_clean", 0.0, 0, sigma=8.0)
FP_HEAVIER = m.CellSetting("fp_aged", 0.0, 3)

FP_PTYPE = 0
FP_PROFILE = 0
SOFT_PTYPE = 1
SOFT_PROFILE = 2

# fairness on the first-pass engine
FAIR_LIGHT_QUEUE = 5
FAIR_HEAVY_QUEUE = 12
FAIR_PROFILE = 0
FAIR_CAP = 16
FAIR_LIGHT_ITERS = range(1, 3)
FAIR_LIGHT_RESERVATION = 12
FAIR_QUANTUM = 2048
FAIR_WINDOW = 256
FAIR_SHARE_LIMITS = (0.45, 0.55)

# =============================================================================
# First-pass jobs
# =============================================================================


def fp_job(test, queue, iterations):
    """An opcode-2 job that the first pass decodes, keeping the mean at three."""
    heavier = len(iterations) > 0 and np.mean(iterations) < FP_ITERATIONS
    setting = FP_HEAVIER if heavier else FP_LIGHTER
    job = test.job_where(
        queue,
        FP_PROFILE,
        FP_PTYPE,
        [setting],
        lambda j: j.fp_decoded and j.status == m.OK,
        opcode=m.OP_FIRST_PASS,
    )
    iterations.append(job.fp_result.iterations)
    return job


def soft_job(test, queue, iterations):
    """A 3-bit soft job of use case 3, keeping the mean at eight."""
    heavy = len(iterations) > 0 and np.mean(iterations) < USE_CASE_ITERATIONS
    job = test.run(test.new_job(queue, SOFT_PROFILE, SOFT_PTYPE, SOFT_NINE if heavy else SOFT_EIGHT))
    iterations += [r[2] for r in job.runs]
    return job


def check_mean(iterations, target, tolerance):
    mean = float(np.mean(iterations))
    assert abs(mean - target) < tolerance, mean
    return mean


# =============================================================================
# Throughput
# =============================================================================


def test_fp_throughput(test, count=160):
    """Opcode-2 jobs decoded by the first pass at a mean of three iterations.

    Short NAND times and full queues keep the first-pass engine busy, so the
    block rate is the rate of that one engine.
    """
    queues = [0, 1, 2, 3]
    fp_setup(test, queues, ring_log2=6)
    iterations = []
    for n in range(count):
        fp_job(test, queues[n % len(queues)], iterations)
    mean = check_mean(iterations, FP_ITERATIONS, FP_TOLERANCE)
    p = test.program
    p.add("BP", 0)
    p.add("NAND", 20, 300)
    p.add("LIMIT", m.QUEUE_DEPTH)
    p.add("TP_START")
    test.send(test.jobs)
    p.add("WAIT_IDLE")
    p.add("TP_STOP", 1, FP_RATE, FP_RATE, round(100 * mean), 0)
    test.finish()
    test.note = f"first pass only, mean first-pass iterations {mean:.2f} over {count} jobs"


def test_fp_mixed_throughput(test, count=48):
    """Use-case-3 soft jobs with as many first-pass jobs, sent alternately.

    Both kinds run in one measured window and have equal counts, so each
    kind's rate over the window is half the block rate. A block rate of
    2000 MB/s therefore gives 1000 MB/s of min-sum data (500 MB/s per
    engine) and 1000 MB/s of first-pass data, each over the whole window.
    """
    soft_queues = [0, 1, 2, 3]
    fp_queues = [4, 5, 6, 7]
    fp_setup(test, soft_queues + fp_queues, ring_log2=6)
    soft_iterations = []
    fp_iterations = []
    for n in range(count):
        soft_job(test, soft_queues[n % 4], soft_iterations)
        fp_job(test, fp_queues[n % 4], fp_iterations)
    soft_mean = check_mean(soft_iterations, USE_CASE_ITERATIONS, 0.25)
    fp_mean = check_mean(fp_iterations, FP_ITERATIONS, FP_TOLERANCE)
    decodes = len(soft_iterations) / count
    assert SOFT_RATE == FP_MIXED_RATE and SOFT_ENGINE_RATE * 2 == SOFT_RATE
    p = test.program
    p.add("BP", 0)
    p.add("NAND", 20, 300)
    p.add("LIMIT", m.QUEUE_DEPTH)
    p.add("TP_START")
    test.send(test.jobs)
    p.add("WAIT_IDLE")
    p.add("TP_STOP", 1, SOFT_RATE + FP_MIXED_RATE, SOFT_RATE + FP_MIXED_RATE, round(100 * soft_mean),
          round(100 * decodes))
    test.finish()
    test.note = (
        f"{count} soft jobs (mean min-sum iterations {soft_mean:.2f}, {len(soft_iterations)} decodes) "
        f"and {count} first-pass jobs (mean first-pass iterations {fp_mean:.2f}); "
        f"each kind's rate is half the block rate"
    )


# =============================================================================
# Fairness on the first-pass engine
# =============================================================================


def fp_outcome(test, volts):
    """First-pass result of a stage F read at offset 0, and its CRC verdict."""
    bins = m.read_cells(volts, test.tables.retry[FP_PTYPE][0].offset)
    result = lsh_bf.decode(test.tables.column_view(), bins, test.tables.fp_profiles[FAIR_PROFILE])
    good = result.converged and lsh_code.crc_ok(result.x[: lsh_code.K_BITS])
    return result, good


def fair_pool(test, count, settings, accept):
    pool = []
    tries = 0
    while len(pool) < count:
        tries += 1
        if tries > 50 * count:
            raise RuntimeError("too few codewords for the pool")
        info = lsh_code.make_info(test.rng)
        volts = settings[tries % len(settings)].sample(test.rng, lsh_code.encode(test.tables.code, info))
        result, good = fp_outcome(test, volts)
        if accept(result, good):
            pool.append((info, volts, result.iterations))
    return pool


def fp_capped_cycles(cap):
    return lsh_bf.fp_capped_decode(cap)


def light_fp_cycles(iterations):
    return lsh_bf.BASE_COLS * (iterations + 1) + lsh_bf.FP_DRAIN


def build_fairness(test, isolated, windows, warmup, light_count=16, heavy_count=8):
    tables = test.tables
    tables.fp_profiles = m.default_fp_profiles()
    tables.fp_profiles[FAIR_PROFILE] = lsh_bf.Profile.default(FAIR_CAP)
    tables.retry[FP_PTYPE] = [m.Stage(0, 0, 0, 0)]

    lights = fair_pool(
        test,
        light_count,
        [FP_LIGHTER],
        lambda r, good: good and r.iterations in FAIR_LIGHT_ITERS,
    )
    heavies = fair_pool(
        test,
        heavy_count,
        [WORN, WORN_RETAINED],
        lambda r, good: not r.converged and r.iterations == FAIR_CAP,
    )

    # Both lists must outlast the measured run at either share limit
    light_mean = np.mean([light_fp_cycles(i) for _, _, i in lights])
    heavy_mean = fp_capped_cycles(FAIR_CAP)
    decodes = warmup + windows * FAIR_WINDOW
    feed = m.QUEUE_DEPTH
    light_mixed = heavy_mixed = 0
    for share in FAIR_SHARE_LIMITS:
        light_rate = share / light_mean
        heavy_rate = (1.0 - share) / heavy_mean
        light_fraction = light_rate / (light_rate + heavy_rate)
        light_mixed = max(light_mixed, int(np.ceil(decodes * light_fraction * 1.05)) + 2 * feed)
        heavy_mixed = max(heavy_mixed, int(np.ceil(decodes * (1.0 - light_fraction) * 1.05)) + 2 * feed)

    def add_job(queue, pool, index):
        info, volts, _ = pool[index % len(pool)]
        job = test.new_job(queue, FAIR_PROFILE, FP_PTYPE, None, opcode=m.OP_FIRST_PASS)
        job.info, job.volts = info, volts
        job.setting = "light" if queue == FAIR_LIGHT_QUEUE else "heavy"
        test.run(job)
        return job

    for n in range(isolated):
        add_job(FAIR_LIGHT_QUEUE, lights, n)
    for n in range(heavy_mixed):
        add_job(FAIR_HEAVY_QUEUE, heavies, n)
    # the last light job is sent last, and the program waits for its read
    for n in range(light_mixed):
        add_job(FAIR_LIGHT_QUEUE, lights, n + isolated)

    walk_ok = 0
    for job in test.jobs:
        if job.desc.queue == FAIR_LIGHT_QUEUE:
            assert job.fp_decoded and job.status == m.OK and job.iters in FAIR_LIGHT_ITERS
        else:
            r = job.fp_result
            assert job.fp_ran and not job.fp_decoded and not r.converged and r.iterations == FAIR_CAP
            walk_ok += int(job.status == m.OK)

    # The testbench feeds the descriptors itself, so the record bits are
    # given ahead of the register set-up
    p = test.program
    for n, job in enumerate(test.jobs):
        p.add("FP", n, *fp_bits(job))
    fp_setup(
        test,
        [FAIR_LIGHT_QUEUE, FAIR_HEAVY_QUEUE],
        ring_log2=6,
        qcfg={FAIR_LIGHT_QUEUE: (1, FAIR_LIGHT_RESERVATION, 32), FAIR_HEAVY_QUEUE: (1, 0, 32)},
    )
    p.write(m.REG_QUANTUM, FAIR_QUANTUM)
    p.add("BP", 0)
    p.add("NAND", 20, 120)
    p.add("WAIT_READS", len(test.jobs) - 1, 1)
    test.finish(counters=False)
    test.fair = dict(
        light=FAIR_LIGHT_QUEUE,
        heavy=FAIR_HEAVY_QUEUE,
        isolated=isolated,
        warmup=warmup,
        window=FAIR_WINDOW,
        windows=windows,
        feed=feed,
    )
    heavy_count_all = sum(1 for j in test.jobs if j.desc.queue == FAIR_HEAVY_QUEUE)
    test.note = (
        f"first pass, isolated {isolated}, mixed lists light {light_mixed} heavy {heavy_mixed}, "
        f"cap {FAIR_CAP} ({fp_capped_cycles(FAIR_CAP)} cycles), "
        f"light iterations {sorted(i for _, _, i in lights)}, "
        f"heavy jobs recovered by the walk {walk_ok} of {heavy_count_all}"
    )


# =============================================================================
# Test list
# =============================================================================

TESTS = {
    "top_fp_throughput": (test_fp_throughput, 71, False),
    "top_fp_mixed_throughput": (test_fp_mixed_throughput, 72, False),
    "top_fp_fairness": (lambda t: build_fairness(t, isolated=32, windows=2, warmup=48), 73, True),
    # the testbench holds the cells of 768 codewords
    "top_fp_throughput_long": (lambda t: test_fp_throughput(t, 760), 74, False),
    "top_fp_mixed_throughput_long": (lambda t: test_fp_mixed_throughput(t, 200), 75, False),
    "top_fp_fairness_long": (lambda t: build_fairness(t, isolated=64, windows=8, warmup=64), 76, True),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one first-pass figure test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    builder, seed, fair = TESTS[args.test]
    test = TopTest(args.test, seed)
    builder(test)
    if fair:
        write_fair(test, args.out)
    else:
        test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
