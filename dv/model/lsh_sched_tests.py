#!/usr/bin/env python3
# =============================================================================
# lsh_sched_tests.py : stimulus of the queue weight and wait tests
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_bf  # noqa: E402
import lsh_code  # noqa: E402
import lsh_fair_tests as fair  # noqa: E402
import lsh_system as m  # noqa: E402
from lsh_fp_perf_tests import FP_LIGHTER, fair_pool  # noqa: E402
from lsh_top_tests import DEAD, RETAINED, WORN, WORN_RETAINED, TopTest, fp_bits, fp_setup  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

PTYPE = 0
FEED_LIMIT = m.QUEUE_DEPTH
POOL_SIZE = 6

# cells that the min-sum engines decode in one iteration
CLEAN = m.CellSetting("clean", 0.0, 0, sigma=4.0)

# weights: identical decodes on every queue
WEIGHT_PROFILE = 0
WEIGHT_CAP = 2
WEIGHT_HEAVY_QUEUE = 8
WEIGHT_LIGHT_QUEUE = 24
WEIGHT_THIRD_QUEUE = 17

# light-queue wait behind a backlogged queue
WAIT_HEAVY_QUEUE = 12
WAIT_LIGHT_QUEUE = 5
WAIT_CAP = 8
WAIT_PROFILE = 0
WAIT_STALL_PROFILE = 1
WAIT_LIGHT_PROFILE = 2

# weights with a light queue that drains between its jobs
DRAIN_HEAVY_FEED = 8
DRAIN_LIGHT_FEED = 4
DRAIN_FP_HEAVY_FEED = 16
DRAIN_QUANTUM = (200, 600)
DRAIN_NAND = (1, 4)
DRAIN_WARMUP = 16
DRAIN_MEASURED = 300

# shares with a top-up above the longest charge
CLIP_CAP = 4
CLIP_POOL = 12

# first-pass engine
FP_HEAVY_QUEUE = 6
FP_LIGHT_QUEUE = 19
FP_PROFILE = 0
FP_CAP = 2
FP_THETA = 1
FP_WALK_CAP = 2

# =============================================================================
# Shared steps
# =============================================================================


def converging_pool(test, count, profile_number, iterations):
    """Codewords whose hard-read decode converges in exactly the given iterations."""
    stage = test.tables.retry[PTYPE][0]
    llr = test.tables.llr_table(PTYPE, stage.llr_class)
    profile = test.tables.profiles[profile_number]
    pool = []
    tries = 0
    while len(pool) < count:
        tries += 1
        if tries > 50 * count:
            raise RuntimeError("too few converging codewords")
        info = lsh_code.make_info(test.rng)
        volts = CLEAN.sample(test.rng, lsh_code.encode(test.tables.code, info))
        bins = m.read_cells(volts, stage.strobe_offsets(0)[0])
        result = fair._cached_decode(test.tables.code, llr, bins, profile)
        if result.converged and result.iterations == iterations:
            pool.append((info, volts, result.iterations))
    return pool


def failing_pool(test, count, profile_number):
    """Codewords whose hard-read decode fails at the cap, or, with stall detection
    on, one that fails at the cap ahead of others that stall."""
    stage = test.tables.retry[PTYPE][0]
    llr = test.tables.llr_table(PTYPE, stage.llr_class)
    profile = test.tables.profiles[profile_number]
    capped_count = 1 if profile.window else count
    capped = []
    stalled = []
    tries = 0
    while len(capped) < capped_count or len(capped) + len(stalled) < count:
        tries += 1
        if tries > 100 * count:
            raise RuntimeError("too few failing codewords")
        setting = DEAD if len(capped) == capped_count or tries % 2 else RETAINED
        info = lsh_code.make_info(test.rng)
        volts = setting.sample(test.rng, lsh_code.encode(test.tables.code, info))
        bins = m.read_cells(volts, stage.strobe_offsets(0)[0])
        result = fair._cached_decode(test.tables.code, llr, bins, profile)
        if result.converged:
            continue
        if result.iterations == profile.cap and not result.stalled and len(capped) < capped_count:
            capped.append((info, volts, result.iterations))
        elif result.stalled and len(stalled) < count - capped_count:
            stalled.append((info, volts, result.iterations))
    return capped + stalled


def add_job(test, queue, profile, pool, index, **extra):
    info, volts, _ = pool[index % len(pool)]
    job = test.new_job(queue, profile, PTYPE, None, **extra)
    job.info, job.volts = info, volts
    test.run(job)
    return job


def start_traffic(test, quantum, nand=(20, 120)):
    """QUANTUM ahead of the enable, at which the testbench starts its feed."""
    p = test.program
    p.write(m.REG_QUANTUM, quantum)
    p.write(m.REG_CTRL, 1)
    p.add("BP", 0)
    p.add("NAND", *nand)


def close(test, light, heavy, isolated, warmup, window, options):
    """End of the program, and the settings of the fairness testbench."""
    test.program.add("WAIT_READS", len(test.jobs) - 1, 1)
    test.finish(counters=False)
    test.fair = dict(
        light=light,
        heavy=heavy,
        isolated=isolated,
        warmup=warmup,
        window=window,
        windows=1,
        feed=FEED_LIMIT,
    )
    test.options = options


# =============================================================================
# Engine shares of weighted queues
# =============================================================================


def build_weights(test, weights, quantum, warmup, measured):
    """Backlogged queues of identical capped decodes, weights as (queue, weight, slot cap),
    the light queue first, then the heavy queue and a third one if given."""
    tables = test.tables
    tables.profiles[WEIGHT_PROFILE] = m.default_profile(WEIGHT_CAP)
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    pool = failing_pool(test, POOL_SIZE, WEIGHT_PROFILE)

    # Each list outlasts the measured run even if its queue took every decode
    count = warmup + measured + 2 * FEED_LIMIT
    queues = [queue for queue, _, _ in weights]
    test.setup(
        queues=queues,
        ring_log2=6,
        qcfg={queue: (weight, 0, cap) for queue, weight, cap in weights},
        enable=False,
    )
    start_traffic(test, quantum)

    # the light jobs go last, because the program waits for the last one
    for queue in queues[1:] + queues[:1]:
        for n in range(count):
            add_job(test, queue, WEIGHT_PROFILE, pool, n)

    for job in test.jobs:
        assert job.status == m.UNCORRECTABLE and job.decodes == 1 and job.iters == WEIGHT_CAP

    # the weight of an absent third queue is not used
    third_weight = weights[2][1] if len(weights) > 2 else 1
    options = [f"weights {weights[0][1]} {weights[1][1]} {third_weight}", "no_latency"]
    if len(weights) > 2:
        options.append(f"third {weights[2][0]}")
    close(test, queues[0], queues[1], 0, warmup, measured, options)
    test.note = (
        f"weights {[(q, w) for q, w, _ in weights]}, QUANTUM {quantum}, cap {WEIGHT_CAP}, "
        f"{count} jobs a queue, every decode capped"
    )


# =============================================================================
# Weights with a light queue that drains between its jobs
# =============================================================================


def drain_quantum(test):
    return int(test.rng.integers(DRAIN_QUANTUM[0], DRAIN_QUANTUM[1] + 1))


def drain_options(heavy_weight, heavy_feed):
    """The light queue is checked against its upper limit only, since it
    drains, and the backlogged heavy queue against its lower limit."""
    return [
        f"weights 1 {heavy_weight} 1",
        f"feed {DRAIN_LIGHT_FEED} {heavy_feed} {FEED_LIMIT}",
        "drains 1",
        "backlog 2",
        f"measure {DRAIN_MEASURED}",
        "no_latency",
    ]


def build_drain(test, heavy_weight):
    """Identical capped decodes on a backlogged heavy queue and on a light
    queue of one slot, whose next descriptor waits in the intake."""
    quantum = drain_quantum(test)
    tables = test.tables
    tables.profiles = [m.default_profile(WEIGHT_CAP) for _ in range(m.NUM_PROFILES)]
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    pool = failing_pool(test, POOL_SIZE, WEIGHT_PROFILE)

    count = DRAIN_WARMUP + DRAIN_MEASURED + 2 * FEED_LIMIT
    test.setup(
        queues=[WEIGHT_LIGHT_QUEUE, WEIGHT_HEAVY_QUEUE],
        ring_log2=6,
        qcfg={WEIGHT_LIGHT_QUEUE: (1, 0, 1), WEIGHT_HEAVY_QUEUE: (heavy_weight, 0, 32)},
        enable=False,
    )
    start_traffic(test, quantum, DRAIN_NAND)

    for n in range(count):
        add_job(test, WEIGHT_HEAVY_QUEUE, WEIGHT_PROFILE, pool, n)
    for n in range(count):
        add_job(test, WEIGHT_LIGHT_QUEUE, WEIGHT_PROFILE, pool, n)

    for job in test.jobs:
        assert job.status == m.UNCORRECTABLE and job.decodes == 1 and job.iters == WEIGHT_CAP

    options = drain_options(heavy_weight, DRAIN_HEAVY_FEED)
    close(test, WEIGHT_LIGHT_QUEUE, WEIGHT_HEAVY_QUEUE, 0, DRAIN_WARMUP, fair.WINDOW, options)
    test.note = (
        f"weights 1 and {heavy_weight}, light queue of one slot, QUANTUM {quantum}, "
        f"every profile cap {WEIGHT_CAP}, every decode capped, NAND {DRAIN_NAND[0]} to {DRAIN_NAND[1]} cycles"
    )


# =============================================================================
# Equal weights with top-ups clipped at the longest charge
# =============================================================================


def build_clip_share(test, quantum, warmup, windows):
    """Capped decodes against decodes of one to three iterations, at a QUANTUM
    above the charge of a capped decode of every profile."""
    tables = test.tables
    tables.profiles = [m.default_profile(CLIP_CAP) for _ in range(m.NUM_PROFILES)]
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    lights = fair.light_pool(test, CLIP_POOL)
    heavies = fair.heavy_pool(test, POOL_SIZE)

    count = warmup + windows * fair.WINDOW + 2 * FEED_LIMIT
    test.setup(
        queues=[fair.LIGHT_QUEUE, fair.HEAVY_QUEUE],
        ring_log2=6,
        qcfg={fair.LIGHT_QUEUE: (1, 0, 16), fair.HEAVY_QUEUE: (1, 0, 16)},
        enable=False,
    )
    start_traffic(test, quantum)

    for n in range(count):
        add_job(test, fair.HEAVY_QUEUE, fair.PROFILE, heavies, n)
    for n in range(count):
        add_job(test, fair.LIGHT_QUEUE, fair.PROFILE, lights, n)

    for job in test.jobs:
        if job.desc.queue == fair.LIGHT_QUEUE:
            assert job.status == m.OK and job.iters in fair.LIGHT_ITERS
        else:
            assert job.status == m.UNCORRECTABLE and job.iters == CLIP_CAP

    close(test, fair.LIGHT_QUEUE, fair.HEAVY_QUEUE, 0, warmup, fair.WINDOW, ["no_latency"])
    test.fair["windows"] = windows
    test.note = (
        f"weights 1, QUANTUM {quantum}, every profile cap {CLIP_CAP}, {count} jobs a queue, "
        f"light iterations {sorted(i for _, _, i in lights)}"
    )


# =============================================================================
# Light queue behind a backlogged heavy queue
# =============================================================================


def build_wait(test, quantum, isolated, light_mixed, measured, stall=None, light_cap=None):
    """A light queue of one slot against a backlogged heavy queue, every profile at
    WAIT_CAP. stall = (window, margin) turns stall detection on for the heavy profile,
    and light_cap gives the light jobs a profile of their own."""
    tables = test.tables
    tables.profiles = [m.default_profile(WAIT_CAP) for _ in range(m.NUM_PROFILES)]
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    heavy_profile = WAIT_PROFILE
    light_profile = WAIT_PROFILE
    if stall is not None:
        heavy_profile = WAIT_STALL_PROFILE
        tables.profiles[heavy_profile].window, tables.profiles[heavy_profile].margin = stall
    if light_cap is not None:
        light_profile = WAIT_LIGHT_PROFILE
        tables.profiles[light_profile] = m.default_profile(light_cap)

    lights = converging_pool(test, POOL_SIZE, light_profile, 1)
    heavies = failing_pool(test, POOL_SIZE, heavy_profile)

    test.setup(
        queues=[WAIT_LIGHT_QUEUE, WAIT_HEAVY_QUEUE],
        ring_log2=6,
        qcfg={WAIT_LIGHT_QUEUE: (1, 0, 1), WAIT_HEAVY_QUEUE: (1, 0, 32)},
        enable=False,
    )
    start_traffic(test, quantum)

    for n in range(isolated):
        add_job(test, WAIT_LIGHT_QUEUE, light_profile, lights, n)
    for n in range(measured + 2 * FEED_LIMIT):
        add_job(test, WAIT_HEAVY_QUEUE, heavy_profile, heavies, n)
    for n in range(light_mixed):
        add_job(test, WAIT_LIGHT_QUEUE, light_profile, lights, n + isolated)

    for job in test.jobs:
        if job.desc.queue == WAIT_LIGHT_QUEUE:
            assert job.status == m.OK and job.iters == 1
        else:
            assert job.status == m.UNCORRECTABLE
            assert job.iters == WAIT_CAP or (stall and job.stalls == 1)

    options = ["no_share", "backlog 2", "from_sense"]
    close(test, WAIT_LIGHT_QUEUE, WAIT_HEAVY_QUEUE, isolated, 0, measured, options)
    test.note = f"light queue of one slot, QUANTUM {quantum}, every profile cap {WAIT_CAP}"
    if stall is not None:
        test.note += f", heavy stall window {stall[0]} margin {stall[1]}"
    if light_cap is not None:
        test.note += f", light profile cap {light_cap}"


# =============================================================================
# First-pass engine
# =============================================================================


def build_fp(test, quantum, light_slots, isolated, light_mixed, warmup, measured, options):
    """First passes of a light queue against a queue whose first passes run to the cap."""
    tables = test.tables
    tables.fp_profiles = [lsh_bf.Profile(FP_CAP, [FP_THETA] * 32) for _ in range(lsh_bf.NUM_PROFILES)]
    tables.profiles[FP_PROFILE] = m.default_profile(FP_WALK_CAP)
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]

    lights = fair_pool(test, POOL_SIZE, [FP_LIGHTER], lambda r, good: good and r.iterations == 1)
    heavies = fair_pool(
        test,
        POOL_SIZE,
        [WORN, WORN_RETAINED],
        lambda r, good: not r.converged and r.iterations == FP_CAP,
    )

    def add(queue, pool, index):
        return add_job(test, queue, FP_PROFILE, pool, index, opcode=m.OP_FIRST_PASS)

    for n in range(isolated):
        add(FP_LIGHT_QUEUE, lights, n)
    for n in range(warmup + measured + 2 * FEED_LIMIT):
        add(FP_HEAVY_QUEUE, heavies, n)
    for n in range(light_mixed):
        add(FP_LIGHT_QUEUE, lights, n + isolated)

    for job in test.jobs:
        r = job.fp_result
        if job.desc.queue == FP_LIGHT_QUEUE:
            assert job.fp_decoded and job.status == m.OK and r.iterations == 1
        else:
            assert job.fp_ran and not job.fp_decoded and not r.converged and r.iterations == FP_CAP

    # The testbench feeds the descriptors itself, so the record bits are
    # given ahead of the register set-up
    p = test.program
    for n, job in enumerate(test.jobs):
        p.add("FP", n, *fp_bits(job))
    fp_setup(
        test,
        [FP_LIGHT_QUEUE, FP_HEAVY_QUEUE],
        ring_log2=6,
        qcfg={FP_LIGHT_QUEUE: (1, 0, light_slots), FP_HEAVY_QUEUE: (1, 0, 32)},
        enable=False,
    )
    start_traffic(test, quantum)
    close(test, FP_LIGHT_QUEUE, FP_HEAVY_QUEUE, isolated, warmup, measured, options)
    test.note = (
        f"first pass, QUANTUM {quantum}, every first-pass profile cap {FP_CAP} at threshold -{FP_THETA}, "
        f"light queue of {light_slots} slots"
    )


def build_fp_drain(test, heavy_weight):
    """First passes that run to the cap on a backlogged heavy queue and on a
    light queue of one slot, whose next descriptor waits in the intake."""
    quantum = drain_quantum(test)
    tables = test.tables
    tables.fp_profiles = [lsh_bf.Profile(FP_CAP, [FP_THETA] * 32) for _ in range(lsh_bf.NUM_PROFILES)]
    tables.profiles = [m.default_profile(FP_WALK_CAP) for _ in range(m.NUM_PROFILES)]
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    pool = fair_pool(
        test,
        POOL_SIZE,
        [WORN, WORN_RETAINED],
        lambda r, good: not r.converged and r.iterations == FP_CAP,
    )

    count = DRAIN_WARMUP + DRAIN_MEASURED + 2 * FEED_LIMIT
    for queue in (FP_HEAVY_QUEUE, FP_LIGHT_QUEUE):
        for n in range(count):
            add_job(test, queue, FP_PROFILE, pool, n, opcode=m.OP_FIRST_PASS)

    for job in test.jobs:
        r = job.fp_result
        assert job.fp_ran and not job.fp_decoded and not r.converged and r.iterations == FP_CAP

    p = test.program
    for n, job in enumerate(test.jobs):
        p.add("FP", n, *fp_bits(job))
    fp_setup(
        test,
        [FP_LIGHT_QUEUE, FP_HEAVY_QUEUE],
        ring_log2=6,
        qcfg={FP_LIGHT_QUEUE: (1, 0, 1), FP_HEAVY_QUEUE: (heavy_weight, 0, 32)},
        enable=False,
    )
    start_traffic(test, quantum, DRAIN_NAND)
    options = drain_options(heavy_weight, DRAIN_FP_HEAVY_FEED)
    close(test, FP_LIGHT_QUEUE, FP_HEAVY_QUEUE, 0, DRAIN_WARMUP, fair.WINDOW, options)
    test.options += [f"fp {n} {job.fp_result.iterations}" for n, job in enumerate(test.jobs)]
    test.note = (
        f"first pass, weights 1 and {heavy_weight}, light queue of one slot, QUANTUM {quantum}, "
        f"every first-pass profile cap {FP_CAP} at threshold -{FP_THETA}, every first pass capped, "
        f"NAND {DRAIN_NAND[0]} to {DRAIN_NAND[1]} cycles"
    )


def build_fp_wait(test, quantum):
    build_fp(test, quantum, 1, 0, 32, 0, 48, ["no_share", "no_latency", "backlog 2", "fp_wait 2"])


def build_fp_share(test, quantum):
    build_fp(test, quantum, 8, 0, 8 + 256 + 2 * FEED_LIMIT, 8, 256, ["no_latency"])
    test.options += [f"fp {n} {job.fp_result.iterations}" for n, job in enumerate(test.jobs)]


# =============================================================================
# Test list
# =============================================================================

WEIGHTS_TWO = [(WEIGHT_LIGHT_QUEUE, 1, 16), (WEIGHT_HEAVY_QUEUE, 3, 16)]
WEIGHTS_THREE = [(WEIGHT_LIGHT_QUEUE, 1, 8), (WEIGHT_HEAVY_QUEUE, 3, 16), (WEIGHT_THIRD_QUEUE, 1, 8)]

TESTS = {
    "top_sched_weights": (lambda t: build_weights(t, WEIGHTS_TWO, 600, 16, 160), 91),
    "top_sched_weights_three": (lambda t: build_weights(t, WEIGHTS_THREE, 200, 16, 200), 92),
    "top_sched_light_wait": (lambda t: build_wait(t, 1024, 8, 48, 48), 93),
    "top_sched_light_wait_q64": (lambda t: build_wait(t, 64, 8, 48, 48), 94),
    "top_sched_light_wait_stall": (lambda t: build_wait(t, 4096, 8, 48, 48, stall=(1, 32)), 95),
    "top_sched_light_wait_q4096": (lambda t: build_wait(t, 4096, 8, 48, 48), 90),
    "top_sched_light_wait_cap1": (lambda t: build_wait(t, 4096, 8, 48, 48, light_cap=1), 96),
    "top_sched_share_q4096": (lambda t: build_clip_share(t, 4096, 48, 2), 89),
    "top_sched_drain_weights": (lambda t: build_drain(t, 7), 101),
    "top_sched_drain_weights_seed2": (lambda t: build_drain(t, 7), 102),
    "top_sched_drain_weights_seed3": (lambda t: build_drain(t, 7), 103),
    "top_sched_drain_weights_seed4": (lambda t: build_drain(t, 7), 104),
    "top_sched_drain_weights_w3": (lambda t: build_drain(t, 3), 105),
    "top_fp_drain_weights": (lambda t: build_fp_drain(t, 7), 106),
    "top_fp_wait_bound": (lambda t: build_fp_wait(t, 1024), 97),
    "top_fp_share_cycles": (lambda t: build_fp_share(t, 1024), 98),
    "top_fp_share_cycles_q64": (lambda t: build_fp_share(t, 64), 99),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one scheduler test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    builder, seed = TESTS[args.test]
    test = TopTest(args.test, seed)
    builder(test)
    fair.write(test, args.out)
    with open(os.path.join(args.out, "fair.txt"), "a") as handle:
        handle.writelines(option + "\n" for option in test.options)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
