#!/usr/bin/env python3
# =============================================================================
# lsh_fair_tests.py : stimulus of the fairness and latency tests
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_code  # noqa: E402
import lsh_decoder  # noqa: E402
import lsh_system as m  # noqa: E402
from lsh_top_tests import DATA_BASE, DEAD, FRESH, JOB_STRIDE, WORN, TopTest  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

LIGHT_QUEUE = 5
HEAVY_QUEUE = 12
PROFILE = 0
STALL_PROFILE = 1
STALL_CAPPED = 1
PTYPE = 0
LIGHT_ITERS = range(1, 4)
LIGHT_RESERVATION = 12
QUANTUM = 2048
FEED_LIMIT = m.QUEUE_DEPTH
WINDOW = 256

# engine cycles per iteration and the share limits, for sizing the job lists only
ITER_CYCLES = 282
SHARE_LIMITS = (0.45, 0.55)

# =============================================================================
# Decode cache
# =============================================================================

# Jobs reuse a small pool of codewords, so each distinct load is decoded once.
_plain_decode = lsh_decoder.decode
_decoded = {}


def _cached_decode(code, llr, bins, profile):
    key = (np.asarray(bins).tobytes(), tuple(llr), id(profile))
    if key not in _decoded:
        _decoded[key] = _plain_decode(code, llr, bins, profile)
    return _decoded[key]


lsh_decoder.decode = _cached_decode

# =============================================================================
# Codeword pools
# =============================================================================


def light_pool(test, count):
    """Codewords whose hard-read decode converges within three iterations."""
    stage = test.tables.retry[PTYPE][0]
    llr = test.tables.llr_table(PTYPE, stage.llr_class)
    profile = test.tables.profiles[PROFILE]
    pool = []
    settings = [FRESH, WORN]
    tries = 0
    while len(pool) < count:
        tries += 1
        if tries > 50 * count:
            raise RuntimeError("too few light codewords")
        info = lsh_code.make_info(test.rng)
        word = lsh_code.encode(test.tables.code, info)
        volts = settings[tries % 2].sample(test.rng, word)
        bins = m.read_cells(volts, stage.strobe_offsets(0)[0])
        result = _cached_decode(test.tables.code, llr, bins, profile)
        if result.converged and result.iterations in LIGHT_ITERS:
            pool.append((info, volts, result.iterations))
    return pool


def heavy_pool(test, count, profile_number=PROFILE):
    """Codewords whose hard-read decode fails, at the cap or, with stall
    detection on, mostly stalled with STALL_CAPPED of them at the cap."""
    stage = test.tables.retry[PTYPE][0]
    llr = test.tables.llr_table(PTYPE, stage.llr_class)
    profile = test.tables.profiles[profile_number]
    capped = count if not profile.window else STALL_CAPPED
    pool = []
    stalled = []
    tries = 0
    while len(pool) < capped or len(pool) + len(stalled) < count:
        tries += 1
        if tries > 100 * count:
            raise RuntimeError("too few heavy codewords")
        info = lsh_code.make_info(test.rng)
        word = lsh_code.encode(test.tables.code, info)
        volts = DEAD.sample(test.rng, word)
        bins = m.read_cells(volts, stage.strobe_offsets(0)[0])
        result = _cached_decode(test.tables.code, llr, bins, profile)
        if result.converged:
            continue
        if result.iterations == profile.cap and not result.stalled and len(pool) < capped:
            pool.append((info, volts, result.iterations))
        elif result.stalled and len(stalled) < count - capped:
            stalled.append((info, volts, result.iterations))
    # the capped codeword comes first, so the capped decode is seen early
    return pool + stalled


# =============================================================================
# Test
# =============================================================================


def decode_cycles(iterations):
    return ITER_CYCLES * iterations


def build(test, isolated, windows, warmup, cap, light_count=16, heavy_count=6, stall=None):
    """stall = (window, margin) turns stall detection on for the heavy queue's profile."""
    tables = test.tables
    tables.profiles[PROFILE] = m.default_profile(cap)
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    heavy_profile = PROFILE
    if stall is not None:
        heavy_profile = STALL_PROFILE
        tables.profiles[heavy_profile] = m.default_profile(cap)
        tables.profiles[heavy_profile].window, tables.profiles[heavy_profile].margin = stall

    lights = light_pool(test, light_count)
    heavies = heavy_pool(test, heavy_count, heavy_profile)

    # Both lists must outlast the measured run at either share limit. The
    # testbench stops feeding once the run is measured, so the rest is unused.
    light_mean = np.mean([decode_cycles(i) for _, _, i in lights])
    heavy_mean = np.mean([decode_cycles(i) for _, _, i in heavies])
    decodes = warmup + windows * WINDOW
    light_mixed = heavy_mixed = 0
    for share in SHARE_LIMITS:
        light_rate = share / light_mean
        heavy_rate = (1.0 - share) / heavy_mean
        light_fraction = light_rate / (light_rate + heavy_rate)
        light_mixed = max(light_mixed, int(np.ceil(decodes * light_fraction * 1.05)) + 2 * FEED_LIMIT)
        heavy_mixed = max(heavy_mixed, int(np.ceil(decodes * (1.0 - light_fraction) * 1.05)) + 2 * FEED_LIMIT)

    test.setup(
        queues=[LIGHT_QUEUE, HEAVY_QUEUE],
        ring_log2=6,
        qcfg={LIGHT_QUEUE: (1, LIGHT_RESERVATION, 32), HEAVY_QUEUE: (1, 0, 32)},
    )
    p = test.program
    p.write(m.REG_QUANTUM, QUANTUM)
    p.add("BP", 0)
    p.add("NAND", 20, 120)

    def add_job(queue, pool, index):
        info, volts, _ = pool[index % len(pool)]
        job = test.new_job(queue, PROFILE if queue == LIGHT_QUEUE else heavy_profile, PTYPE, None)
        job.info, job.volts = info, volts
        job.setting = "light" if queue == LIGHT_QUEUE else "heavy"
        test.run(job)
        return job

    for n in range(isolated):
        add_job(LIGHT_QUEUE, lights, n)
    for n in range(heavy_mixed):
        add_job(HEAVY_QUEUE, heavies, n)
    # the last light job is sent last, and the program waits for its read
    for n in range(light_mixed):
        add_job(LIGHT_QUEUE, lights, n + isolated)

    for job in test.jobs:
        if job.desc.queue == LIGHT_QUEUE:
            assert job.status == m.OK and job.iters in LIGHT_ITERS, "light job outside three iterations"
        else:
            assert job.status == m.UNCORRECTABLE, "heavy job decoded"
            assert job.iters == cap or (stall and job.stalls == 1), "heavy job below the cap without a stall"
    if stall is not None:
        heavy_jobs = [job for job in test.jobs if job.desc.queue == HEAVY_QUEUE]
        assert any(job.stalls for job in heavy_jobs) and any(not job.stalls for job in heavy_jobs)

    # the testbench feeds the descriptors itself, so the program waits for the last one
    p.add("WAIT_READS", len(test.jobs) - 1, 1)
    test.finish(counters=False)
    test.fair = dict(
        light=LIGHT_QUEUE,
        heavy=HEAVY_QUEUE,
        isolated=isolated,
        warmup=warmup,
        window=WINDOW,
        windows=windows,
        feed=FEED_LIMIT,
    )
    test.note = (
        f"isolated {isolated}, mixed lists light {light_mixed} heavy {heavy_mixed}, cap {cap}, "
        f"light iterations {sorted(i for _, _, i in lights)}"
    )
    if stall is not None:
        test.note += f", heavy stall window {stall[0]} margin {stall[1]}, heavy iterations {[i for _, _, i in heavies]}"


def write(test, out_dir):
    """Vectors with one copy of each pooled codeword."""
    first = {}
    shared = {}
    for n, job in enumerate(test.jobs):
        key = id(job.volts)
        if key in first:
            shared[n] = first[key]
            job.volts = None
        else:
            first[key] = n
    m.write_vectors(out_dir, test.jobs, test.program, test.note)

    # point every job that shares a codeword at the first copy
    owners = [n for n, job in enumerate(test.jobs) if job.volts is not None]
    index_of = {n: k for k, n in enumerate(owners)}
    path = os.path.join(out_dir, "jobs.txt")
    with open(path) as handle:
        lines = handle.readlines()
    for n, owner in shared.items():
        fields = lines[n + 1].split()
        fields[6] = str(index_of[owner])
        lines[n + 1] = " ".join(fields) + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    with open(os.path.join(out_dir, "fair.txt"), "w") as handle:
        f = test.fair
        handle.write(
            f"{f['light']} {f['heavy']} {f['isolated']} {f['warmup']} {f['window']} {f['windows']} {f['feed']}\n"
        )


# =============================================================================
# Use case 2 with every heavy job rebuilt
# =============================================================================

# The heavy jobs walk a table of hard reads that their dead cells fail at
# every stage, and each is rebuilt from a stripe of three entries whose two
# fresh members match at the first stage. The longer walk keeps the heavy
# queue backlogged, because member decodes wait behind its walk decodes
# while the single accumulator holds the other heavy jobs.
RB_PTYPE = 1
RB_STAGES = [m.Stage(offset, 0, 0, 0) for offset in (0, -4, 4, -8, 8, -12, 12, -16)]
RB_POOL = 4
RB_MEMBERS = 2

# The heavy jobs in the block walk side by side, so the first of them fail
# their walks only after about 16 x 8 heavy decodes, some 1,030 decodes in
# all. The measured run starts past that point.
RB_WARMUP = 1280


def stripe_pool(test, count):
    """(own info, own volts, member infos, member volts) whose walk fails and whose members match at stage 0."""
    stages = test.tables.retry[RB_PTYPE]
    llr = test.tables.llr_table(RB_PTYPE, 0)
    profile = test.tables.profiles[PROFILE]
    pool = []
    tries = 0
    while len(pool) < count:
        tries += 1
        if tries > 50 * count:
            raise RuntimeError("too few heavy stripes")
        own = lsh_code.make_info(test.rng)
        volts = DEAD.sample(test.rng, lsh_code.encode(test.tables.code, own))
        walk = [_cached_decode(test.tables.code, llr, m.read_cells(volts, s.offset), profile) for s in stages]
        if any(r.converged for r in walk) or any(r.iterations != profile.cap for r in walk):
            continue
        data = lsh_code.make_info(test.rng)
        infos = [data, own ^ data]
        members = [FRESH.sample(test.rng, lsh_code.encode(test.tables.code, info)) for info in infos]
        first = [_cached_decode(test.tables.code, llr, m.read_cells(v, stages[0].offset), profile) for v in members]
        if all(r.converged for r in first):
            pool.append((own, volts, infos, members))
    return pool


def build_rebuild(test, isolated, windows, warmup, cap, light_count=16):
    """Use case 2 with every heavy job rebuilt from its stripe after its walk fails."""
    tables = test.tables
    tables.profiles[PROFILE] = m.default_profile(cap)
    tables.retry[PTYPE] = [m.Stage(0, 0, 0, 0)]
    tables.retry[RB_PTYPE] = list(RB_STAGES)
    places = [(14, 3), (9, 11), (2, 7)]
    tables.stripe = [m.stripe_map(places, 2) for _ in range(m.STRIPE_MAPS)]

    lights = light_pool(test, light_count)
    stripes = stripe_pool(test, RB_POOL)

    # one heavy job is its walk and its member decodes
    light_mean = np.mean([decode_cycles(i) for _, _, i in lights])
    heavy_decodes = len(RB_STAGES) + RB_MEMBERS
    heavy_mean = (len(RB_STAGES) * decode_cycles(cap) + RB_MEMBERS * decode_cycles(2)) / heavy_decodes
    decodes = warmup + windows * WINDOW
    light_mixed = heavy_mixed = 0
    for share in SHARE_LIMITS:
        light_rate = share / light_mean
        heavy_rate = (1.0 - share) / heavy_mean
        light_fraction = light_rate / (light_rate + heavy_rate)
        light_mixed = max(light_mixed, int(np.ceil(decodes * light_fraction * 1.05)) + 2 * FEED_LIMIT)
        heavy_jobs = decodes * (1.0 - light_fraction) * 1.05 / heavy_decodes
        heavy_mixed = max(heavy_mixed, int(np.ceil(heavy_jobs)) + 2 * FEED_LIMIT)

    test.first_pass = True
    tables.fp_profiles = m.default_fp_profiles()
    test.setup(
        queues=[LIGHT_QUEUE, HEAVY_QUEUE],
        ring_log2=6,
        qcfg={LIGHT_QUEUE: (1, LIGHT_RESERVATION, 32), HEAVY_QUEUE: (1, 0, 32)},
    )
    p = test.program
    p.write(m.REG_QUANTUM, QUANTUM)
    p.add("BP", 0)
    p.add("NAND", 20, 120)

    def add_light(index):
        info, volts, _ = lights[index % len(lights)]
        job = test.new_job(LIGHT_QUEUE, PROFILE, PTYPE, None)
        job.info, job.volts = info, volts
        job.setting = "light"
        test.run(job)
        return job

    def add_heavy(index):
        own, volts, infos, members = stripes[index % len(stripes)]
        n = len(test.jobs)
        desc = m.Descriptor(
            queue=HEAVY_QUEUE,
            profile=PROFILE,
            ptype=RB_PTYPE,
            tag=n,
            channel=places[0][0],
            die=places[0][1],
            block=0x8000 | n,
            page=n & 0xFFF,
            cw=int(test.rng.integers(0, 16)),
            dest=DATA_BASE + n * JOB_STRIDE + 32 * int(test.rng.integers(0, 125)),
            rebuild=1,
        )
        # own copies of the cells, so that every heavy job and member keeps a page of its own
        job = m.Job(desc=desc, setting="heavy", info=own, volts=volts.copy())
        job.stripe = {place: m.MemberCells(v.copy(), info) for place, v, info in zip(places[1:], members, infos)}
        test.jobs.append(job)
        test.run(job)
        return job

    for n in range(isolated):
        add_light(n)
    for n in range(heavy_mixed):
        add_heavy(n)
    for n in range(light_mixed):
        add_light(n + isolated)

    for job in test.jobs:
        if job.desc.queue == LIGHT_QUEUE:
            assert job.status == m.OK and job.iters in LIGHT_ITERS, "light job outside three iterations"
        else:
            assert job.status == m.REBUILT and job.decodes == len(RB_STAGES), "heavy job not rebuilt after its walk"
            assert job.members == RB_MEMBERS and job.mdecodes == RB_MEMBERS, "heavy member beyond its first stage"

    p.add("WAIT_READS", len(test.jobs) - 1, 1)
    test.finish(counters=False)
    test.fair = dict(
        light=LIGHT_QUEUE,
        heavy=HEAVY_QUEUE,
        isolated=isolated,
        warmup=warmup,
        window=WINDOW,
        windows=windows,
        feed=FEED_LIMIT,
    )
    test.note = (
        f"isolated {isolated}, mixed lists light {light_mixed} heavy {heavy_mixed}, cap {cap}, "
        f"heavy walk {len(RB_STAGES)} stages and {RB_MEMBERS} members, "
        f"light iterations {sorted(i for _, _, i in lights)}"
    )


TESTS = {
    "top_fairness": (lambda t: build(t, isolated=32, windows=2, warmup=48, cap=16), 41),
    "top_fairness_long": (lambda t: build(t, isolated=64, windows=8, warmup=64, cap=16), 42),
    "top_fairness_stall": (lambda t: build(t, isolated=32, windows=2, warmup=48, cap=16, stall=(3, 0)), 43),
    "top_rb_fairness": (lambda t: build_rebuild(t, isolated=32, windows=2, warmup=RB_WARMUP, cap=16), 44),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one fairness test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    builder, seed = TESTS[args.test]
    test = TopTest(args.test, seed)
    builder(test)
    write(test, args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
