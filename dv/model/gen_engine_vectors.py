#!/usr/bin/env python3
# =============================================================================
# gen_engine_vectors.py : stimulus and expected results for the engine
# =============================================================================

import argparse
import dataclasses
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_code  # noqa: E402
import lsh_decoder  # noqa: E402

# =============================================================================
# File formats
# =============================================================================

TBL_CODE_PAIR = 0
TBL_CODE_LAYER = 1
TBL_LLR = 2
TBL_SCHED = 3
TBL_PROFILE = 4

JOB_WORDS = 16

# job actions, as the testbench decodes them
ACT_NONE = 0
ACT_STOP_DECODE = 1
ACT_STOP_LOADED = 2
ACT_REVOKE = 3
ACT_PARITY = 4
ACT_RESET = 5
ACT_SERIAL = 6
ACT_FAULT_DECODE = 7
ACT_FAULT_LOAD = 8
ACT_PTR_UPSET = 9
ACT_FAULT_DEC_STATE = 10
ACT_FAULT_LOAD_STATE = 11
ACT_FAULT_LOAD_BEHIND = 12
ACT_FAULT_DEC_BEHIND = 13
ACT_FAULT_LOAD_START = 14
ACT_REVOKE_LATE = 15
ACT_STOP_AT_LAYER = 16
ACT_FAULT_AT_LAYER = 17

# one-hot FSM states, as the engine encodes them
DEC_DRAIN = 0b0100
DEC_REPORT = 0b1000
LOAD_TAIL = 0b0100

# expected result kinds
EXP_NORMAL = 0
EXP_ABORTED = 1
EXP_PARITY = 2
EXP_NONE = 3

NUM_TABLES = 16
NUM_PROFILES = 8
DEFAULT_TABLE = os.path.join("dv", "tests", "cases", "code_table.hex")

# =============================================================================
# Channel
# =============================================================================


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def sigma_for_ber(ber):
    low, high = 0.01, 10.0
    for _ in range(100):
        mid = 0.5 * (low + high)
        if q_function(1.0 / mid) < ber:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def soft_thresholds(sigma):
    step = 0.3 * sigma
    return np.array([-3, -2, -1, 0, 1, 2, 3], dtype=np.float64) * step


def soft_bins(codeword, sigma, rng):
    """Bin of each bit: the number of the seven reads that return 1."""
    voltage = np.where(codeword == 0, 1.0, -1.0) + sigma * rng.standard_normal(codeword.shape)
    thresholds = soft_thresholds(sigma)
    return (voltage[:, None] < thresholds[None, :]).sum(axis=1).astype(np.int64)


def bin_llrs(sigma):
    """Exact LLR of each of the eight bins for the soft read."""
    edges = np.concatenate(([np.inf], soft_thresholds(sigma)[::-1], [-np.inf]))
    values = []
    for b in range(8):
        upper, lower = edges[b], edges[b + 1]

        def probability(mean):
            def cdf(x):
                if x == np.inf:
                    return 1.0
                if x == -np.inf:
                    return 0.0
                return 1.0 - q_function((x - mean) / sigma)

            return max(cdf(upper) - cdf(lower), 1e-300)

        values.append(math.log(probability(1.0) / probability(-1.0)))
    return values


def hard_bins(codeword, ber, rng):
    return (codeword ^ (rng.random(codeword.shape) < ber)).astype(np.int64)


def quantize(llrs, scale):
    return [int(max(-16, min(15, round(v * scale)))) for v in llrs]


# =============================================================================
# Tables
# =============================================================================


class Tables:
    """Both banks of the LLR tables, profiles and schedules."""

    def __init__(self, rng, caps=None, sigma=0.5):
        self.llr = [[None] * NUM_TABLES for _ in range(2)]
        self.kind = [[None] * NUM_TABLES for _ in range(2)]
        self.profiles = [[None] * NUM_PROFILES for _ in range(2)]
        soft = bin_llrs(sigma)
        peak = max(abs(v) for v in soft)
        for bank in range(2):
            for t in range(NUM_TABLES):
                role = t % 4
                if role == 2:
                    level = int(rng.integers(3, 16))
                    entries = [level, -level - int(rng.integers(0, 2))]
                    entries += [int(v) for v in rng.integers(-16, 16, 6)]
                    self.kind[bank][t] = "hard"
                else:
                    scale = float(rng.uniform(9.0, 15.5)) / peak
                    entries = quantize(soft, scale)
                    if role == 3:
                        entries[3] = 0
                        entries[4] = 0
                        self.kind[bank][t] = "erasure"
                    else:
                        self.kind[bank][t] = "soft"
                self.llr[bank][t] = entries
            for p in range(NUM_PROFILES):
                cap = caps[bank][p] if caps else int(rng.integers(6, 17))
                t1 = int(rng.integers(1, 24))
                t2 = t1 + int(rng.integers(16, 160))
                t3 = t2 + int(rng.integers(64, 600))
                sched = []
                for i in range(lsh_decoder.MAX_ITER):
                    row = []
                    for band in range(4):
                        if rng.random() < 0.03:
                            k = int(rng.integers(1, 17))
                            offset = int(rng.integers(0, 4))
                        else:
                            k = int(rng.integers(11, 17))
                            offset = int(rng.integers(0, 2))
                        row.append((k, offset))
                    sched.append(row)
                self.profiles[bank][p] = lsh_decoder.Profile(cap, t1, t2, t3, sched)

    def writes(self, code):
        out = []
        for n, word in enumerate(code.words()[: lsh_code.MAX_PAIRS]):
            out.append((TBL_CODE_PAIR, 0, n, word))
        for l, count in enumerate(code.layer_pairs):
            out.append((TBL_CODE_LAYER, 0, l, count))
        for bank in range(2):
            for t in range(NUM_TABLES):
                for b in range(8):
                    out.append((TBL_LLR, bank, 8 * t + b, self.llr[bank][t][b] & 0x1F))
            for p in range(NUM_PROFILES):
                prof = self.profiles[bank][p]
                cap_word = prof.cap | (prof.window << 8) | (prof.margin << 16)
                for w, value in enumerate((cap_word, prof.t1, prof.t2, prof.t3)):
                    out.append((TBL_PROFILE, bank, 4 * p + w, value))
                for i in range(lsh_decoder.MAX_ITER):
                    for band in range(4):
                        k, offset = prof.sched[i][band]
                        out.append((TBL_SCHED, bank, 128 * p + 4 * i + band, (k << 2) | offset))
        return out

    def tables_of(self, kind):
        return [(bank, t) for bank in range(2) for t in range(NUM_TABLES) if self.kind[bank][t] == kind]


# =============================================================================
# Jobs
# =============================================================================


class Job:
    def __init__(self, bins, codeword, bank, table, profile, name):
        self.bins = np.asarray(bins, dtype=np.int64)
        self.codeword = codeword
        self.bank = bank
        self.table = table
        self.profile = profile
        self.name = name
        self.action = ACT_NONE
        self.delay = 0
        self.param = 0
        self.gap = 0
        self.expect = EXP_NORMAL
        self.result = None
        self.queue = 0
        self.dest = 0


def run_model(code, tables, job):
    profile = tables.profiles[job.bank][job.profile]
    job.result = lsh_decoder.decode(code, tables.llr[job.bank][job.table], job.bins, profile)
    return job.result


def hex_of_bits(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()[::-1].hex()


def row_hex(bins_row):
    bits = ((np.asarray(bins_row)[:, None] >> np.arange(3)[None, :]) & 1).reshape(-1)
    return hex_of_bits(bits)


def write_vectors(out_dir, code, tables, jobs):
    os.makedirs(out_dir, exist_ok=True)
    writes = tables.writes(code)
    with open(os.path.join(out_dir, "tables.hex"), "w") as handle:
        for table_id, bank, index, data in writes:
            handle.write(f"{table_id:01x}{bank:01x}{index:03x}{data & 0xFFFFFFFF:08x}\n")
    with open(os.path.join(out_dir, "meta.hex"), "w") as handle:
        handle.write(f"{len(jobs):08x}\n{len(writes):08x}\n")

    with open(os.path.join(out_dir, "jobs.hex"), "w") as job_file, open(
        os.path.join(out_dir, "rows.hex"), "w"
    ) as row_file, open(os.path.join(out_dir, "data.hex"), "w") as data_file, open(
        os.path.join(out_dir, "jobs.txt"), "w"
    ) as text_file:
        for n, job in enumerate(jobs):
            r = job.result
            slot = n % 32
            epoch = (n // 32) % 8
            jid = (epoch << 5) | slot
            ptype, llr_class = job.table // 4, job.table % 4
            ctx = jid | (job.queue << 8) | (job.profile << 13) | (ptype << 16) | (llr_class << 18)
            ctx |= job.bank << 20
            hist = r.histogram if r is not None else [0] * 8
            words = [
                ctx,
                job.dest & 0xFFFFFFFF,
                (job.dest >> 32) & 0xFF,
                job.action,
                job.delay,
                job.param,
                int(r.converged) | (int(r.stalled) << 1) if r is not None else 0,
                r.iterations if r is not None else 0,
                r.unsat if r is not None else 0,
            ]
            words += [hist[2 * i] | (hist[2 * i + 1] << 16) for i in range(4)]
            words += [r.layers_run if r is not None else 0, job.expect, job.gap]
            assert len(words) == JOB_WORDS
            for word in words:
                job_file.write(f"{word:08x}\n")

            for col in range(lsh_code.BASE_COLS):
                row_file.write(row_hex(job.bins[col * lsh_code.Z : (col + 1) * lsh_code.Z]) + "\n")
            hard = r.hard if (r is not None and r.converged) else np.zeros(lsh_code.N_BITS, np.uint8)
            for col in range(lsh_code.INFO_COLS):
                data_file.write(hex_of_bits(hard[col * lsh_code.Z : (col + 1) * lsh_code.Z]) + "\n")

            status = "-"
            if r is not None:
                status = (
                    f"conv={int(r.converged)} iters={r.iterations} unsat={r.unsat} "
                    f"stop_layer={r.stop_layer} bands={''.join(str(b) for b in r.bands)} "
                    f"stalled={int(r.stalled)} stall_found={r.stall_found_iteration} "
                    f"stall_deferred={int(r.stall_deferred)}"
                )
                if r.converged:
                    status += f" correct={int((r.hard == job.codeword).all())}"
            text_file.write(
                f"job {n:3d} jid {jid:02x} {job.name:<12} bank {job.bank} table {job.table:2d} "
                f"profile {job.profile} action {job.action} delay {job.delay} param {job.param} "
                f"gap {job.gap} expect {job.expect} {status}\n"
            )


# =============================================================================
# Test contents
# =============================================================================


def new_codeword(code, rng):
    return lsh_code.encode(code, lsh_code.make_info(rng))


def random_job(code, tables, rng, kind, rate, profile=None, name=None):
    codeword = new_codeword(code, rng)
    if kind == "hard":
        bins = hard_bins(codeword, rate, rng)
    else:
        bins = soft_bins(codeword, sigma_for_ber(rate), rng)
    bank, table = tables.tables_of(kind)[int(rng.integers(0, len(tables.tables_of(kind))))]
    if profile is None:
        profile = int(rng.integers(0, NUM_PROFILES))
    job = Job(bins, codeword, bank, table, profile, name or f"{kind}_{rate:g}")
    job.queue = int(rng.integers(0, 32))
    job.dest = int(rng.integers(0, 1 << 35)) << 5
    run_model(code, tables, job)
    return job


def search_job(code, tables, rng, kind, rates, accept, tries=400, **options):
    for n in range(tries):
        job = random_job(code, tables, rng, kind, rates[n % len(rates)], **options)
        if accept(job.result):
            return job
    raise RuntimeError("no codeword met the search condition")


def fixed_caps(value):
    return [[value] * NUM_PROFILES for _ in range(2)]


def test_hard(code, rng):
    tables = Tables(rng)
    rates = [0.002, 0.004, 0.006, 0.008, 0.010]
    jobs = [random_job(code, tables, rng, "hard", rates[n % len(rates)]) for n in range(20)]
    for job in jobs:
        job.gap = int(rng.integers(0, 200))
    return tables, jobs


def test_soft(code, rng):
    tables = Tables(rng)
    rates = [0.008, 0.012, 0.016, 0.02, 0.024]
    jobs = [random_job(code, tables, rng, "soft", rates[n % len(rates)]) for n in range(20)]
    for job in jobs:
        job.gap = int(rng.integers(0, 200))
    return tables, jobs


def test_lastiter(code, rng):
    # Find codewords by their iteration count under cap 32, then give
    # profiles 0 to 3 exactly that cap and profiles 4 to 7 one less.
    probe = Tables(rng, caps=fixed_caps(32))
    found = {}
    rates = [0.008, 0.012, 0.016, 0.02]
    for n in range(400):
        job = random_job(code, probe, rng, "soft", rates[n % len(rates)], profile=0)
        r = job.result
        if r.converged and r.iterations >= 2 and r.iterations not in found:
            found[r.iterations] = job
        if len(found) == 4:
            break
    wanted = sorted(found)[:4]
    found = [(t, found[t]) for t in wanted]
    caps = [[t for t in wanted] + [t - 1 for t in wanted] for _ in range(2)]
    tables = probe
    for bank in range(2):
        for p in range(NUM_PROFILES):
            tables.profiles[bank][p].cap = caps[bank][p]
    # The found codewords used profile 0 of their bank, so copy its schedule.
    jobs = []
    for n, (target, job) in enumerate(found):
        for profile in (n, n + 4):
            tables.profiles[job.bank][profile].sched = tables.profiles[job.bank][0].sched
            tables.profiles[job.bank][profile].t1 = tables.profiles[job.bank][0].t1
            tables.profiles[job.bank][profile].t2 = tables.profiles[job.bank][0].t2
            tables.profiles[job.bank][profile].t3 = tables.profiles[job.bank][0].t3
    for n, (target, job) in enumerate(found):
        for profile, name in ((n, "at_cap"), (n + 4, "cap_minus1")):
            copy = Job(job.bins, job.codeword, job.bank, job.table, profile, f"{name}_{target}")
            copy.queue, copy.dest = job.queue, job.dest
            run_model(code, tables, copy)
            jobs.append(copy)
    for job in jobs:
        expect_conv = job.name.startswith("at_cap")
        assert job.result.converged == expect_conv, job.name
        assert job.result.iterations == tables.profiles[job.bank][job.profile].cap
    return tables, jobs


def test_erasure(code, rng):
    tables = Tables(rng)
    bank, table = tables.tables_of("erasure")[0]
    jobs = []
    for name, bins in (
        ("erase_bin3", np.full(lsh_code.N_BITS, 3)),
        ("erase_bin4", np.full(lsh_code.N_BITS, 4)),
        ("erase_mixed", rng.integers(3, 5, lsh_code.N_BITS)),
    ):
        job = Job(bins, np.zeros(lsh_code.N_BITS, np.uint8), bank, table, int(rng.integers(0, 8)), name)
        job.dest = 0x1000
        run_model(code, tables, job)
        assert job.result.converged and job.result.iterations == 1 and not job.result.hard.any()
        jobs.append(job)
    jobs.append(random_job(code, tables, rng, "soft", 0.014))
    return tables, jobs


def test_interlock(code, rng):
    tables = Tables(rng)
    jobs = []
    for n in range(12):
        kind = "soft" if n % 2 == 0 else "hard"
        rate = [0.01, 0.015, 0.02][n % 3] if kind == "soft" else [0.002, 0.005, 0.008][n % 3]
        jobs.append(random_job(code, tables, rng, kind, rate))
    return tables, jobs


def test_midstop(code, rng):
    tables = Tables(rng)
    jobs = []
    for n in range(10):
        job = search_job(
            code,
            tables,
            rng,
            "soft",
            [0.012, 0.016, 0.02],
            lambda r: r.converged and r.stop_layer not in (15, -1) and r.iterations >= 2,
        )
        job.name = f"midstop_l{job.result.stop_layer}"
        jobs.append(job)
    return tables, jobs


def test_profiles(code, rng):
    tables = Tables(rng)
    jobs = []
    seen = set()
    rates = [0.012, 0.016, 0.02, 0.022]
    for bank in range(2):
        for profile in range(NUM_PROFILES):
            for n in range(2):
                kind = "soft"
                codeword = new_codeword(code, rng)
                bins = soft_bins(codeword, sigma_for_ber(rates[(profile + n) % 4]), rng)
                choices = [t for b, t in tables.tables_of(kind) if b == bank]
                table = choices[int(rng.integers(0, len(choices)))]
                job = Job(bins, codeword, bank, table, profile, f"b{bank}p{profile}")
                job.queue = profile * 4 + bank
                job.dest = (profile + 1) << 20
                run_model(code, tables, job)
                seen.update((bank, profile, band) for band in job.result.bands)
                jobs.append(job)
    bands = {band for _, _, band in seen}
    assert bands == {0, 1, 2, 3}, bands
    return tables, jobs


def test_abort(code, rng):
    tables = Tables(rng, caps=fixed_caps(12))
    jobs = []

    def long_job():
        return search_job(code, tables, rng, "hard", [0.012], lambda r: not r.converged)

    def short_job():
        return search_job(code, tables, rng, "hard", [0.004], lambda r: r.converged)

    jobs.append(long_job())
    job = short_job()
    job.action, job.delay, job.expect, job.name = ACT_STOP_LOADED, 40, EXP_ABORTED, "stop_loading"
    jobs.append(job)
    jobs.append(short_job())
    jobs.append(long_job())
    job = short_job()
    job.action, job.delay, job.expect, job.name = ACT_STOP_LOADED, 900, EXP_ABORTED, "stop_loaded"
    jobs.append(job)
    job = long_job()
    job.action, job.delay, job.expect, job.name = ACT_STOP_DECODE, 700, EXP_ABORTED, "stop_decode"
    jobs.append(job)
    job = long_job()
    job.action, job.delay, job.expect, job.name = ACT_STOP_DECODE, 3, EXP_ABORTED, "stop_layer0"
    jobs.append(job)
    jobs.append(long_job())
    job = short_job()
    job.action, job.delay, job.name = ACT_REVOKE, 300, "revoke"
    jobs.append(job)
    jobs.append(short_job())
    jobs.append(long_job())
    job = short_job()
    job.action, job.delay, job.name = ACT_REVOKE, 30, "revoke_early"
    jobs.append(job)
    jobs.append(short_job())
    return tables, jobs


# Each job is revoked delay cycles after the cycle of its start pulse, so
# every revoke misses and the job decodes to the model's result. The gap of
# the third one lets the engine go idle before its dispatch.
def test_revoke_miss(code, rng):
    tables = Tables(rng, caps=fixed_caps(12))
    jobs = []

    def long_job():
        return search_job(code, tables, rng, "hard", [0.012], lambda r: not r.converged)

    def short_job():
        return search_job(code, tables, rng, "hard", [0.004], lambda r: r.converged)

    for delay, behind, gap in ((0, True, 0), (1, True, 0), (0, False, 6000), (5, True, 0)):
        if behind:
            jobs.append(long_job())
        job = short_job()
        job.action, job.delay, job.gap = ACT_REVOKE_LATE, delay, gap
        job.name = f"revoke_late{delay}"
        jobs.append(job)
    jobs.append(short_job())
    return tables, jobs


def test_b2b(code, rng):
    tables = Tables(rng)
    jobs = [
        search_job(code, tables, rng, "soft", [0.008, 0.012], lambda r: r.converged and r.iterations <= 4)
        for _ in range(14)
    ]
    return tables, jobs


def test_reset(code, rng):
    tables = Tables(rng, caps=fixed_caps(10))
    jobs = [search_job(code, tables, rng, "soft", [0.014], lambda r: r.converged)]
    job = search_job(code, tables, rng, "hard", [0.012], lambda r: not r.converged)
    job.action, job.delay, job.expect, job.name = ACT_RESET, 500, EXP_NONE, "reset_mid"
    jobs.append(job)
    jobs.append(search_job(code, tables, rng, "soft", [0.014], lambda r: r.converged))
    jobs.append(search_job(code, tables, rng, "hard", [0.005], lambda r: r.converged))
    job = search_job(code, tables, rng, "soft", [0.018], lambda r: r.converged)
    job.action, job.delay, job.expect, job.name = ACT_RESET, 20, EXP_NONE, "reset_early"
    jobs.append(job)
    jobs.append(search_job(code, tables, rng, "soft", [0.016], lambda r: r.converged))
    return tables, jobs


def test_parity(code, rng):
    tables = Tables(rng)
    jobs = []
    for n, row in enumerate((0, 77, 147)):
        jobs.append(random_job(code, tables, rng, "soft", 0.014))
        job = random_job(code, tables, rng, "soft", 0.014)
        job.action, job.param, job.expect, job.name = ACT_PARITY, row, EXP_PARITY, f"parity_r{row}"
        jobs.append(job)
    jobs.append(random_job(code, tables, rng, "soft", 0.014))
    return tables, jobs


def test_fault(code, rng):
    tables = Tables(rng)

    def job_of(condition):
        return search_job(code, tables, rng, "soft", [0.014, 0.018], condition)

    jobs = [job_of(lambda r: r.converged)]
    for action, delay, name in (
        (ACT_FAULT_DECODE, 400, "fault_decode"),
        (ACT_FAULT_LOAD, 30, "fault_load"),
        (ACT_FAULT_DECODE, 5, "fault_early"),
    ):
        job = job_of(lambda r: r.converged and r.iterations >= 4)
        job.action, job.delay, job.name = action, delay, name
        jobs.append(job)
        jobs.append(job_of(lambda r: True))
    for pointer, delay in ((0, 350), (1, 700)):
        job = job_of(lambda r: r.converged and r.iterations >= 4)
        job.action, job.delay, job.param, job.name = ACT_PTR_UPSET, delay, pointer, f"ptr_upset{pointer}"
        jobs.append(job)
        jobs.append(job_of(lambda r: True))
    return tables, jobs


def test_fault_states(code, rng):
    tables = Tables(rng, caps=fixed_caps(12))

    def job_of(condition):
        return search_job(code, tables, rng, "soft", [0.014, 0.018], condition)

    jobs = [job_of(lambda r: r.converged)]
    for action, state, name in (
        (ACT_FAULT_DEC_STATE, DEC_DRAIN, "fault_drain"),
        (ACT_FAULT_DEC_STATE, DEC_REPORT, "fault_report"),
        (ACT_FAULT_LOAD_STATE, LOAD_TAIL, "fault_tail"),
        (ACT_FAULT_LOAD_START, 0, "fault_start"),
    ):
        job = job_of(lambda r: r.converged and r.iterations >= 3)
        job.action, job.param, job.name = action, state, name
        jobs.append(job)
        jobs.append(job_of(lambda r: True))
    for action, name in ((ACT_FAULT_LOAD_BEHIND, "fault_behind_l"), (ACT_FAULT_DEC_BEHIND, "fault_behind_d")):
        jobs.append(job_of(lambda r: r.iterations >= 8))
        job = job_of(lambda r: r.converged)
        job.action, job.name = action, name
        jobs.append(job)
        jobs.append(job_of(lambda r: True))
    return tables, jobs


def test_throughput(code, rng):
    tables = Tables(rng, caps=fixed_caps(8))
    jobs = [search_job(code, tables, rng, "soft", [0.03, 0.035], lambda r: not r.converged) for _ in range(8)]
    for job in jobs:
        assert job.result.iterations == 8
    return tables, jobs


# Layers of one to three pairs between full ones, each a prefix of the
# layer of the test table, so that the record read-ahead and the last-pair
# rule of the interlock hold up the release.
SHORT_LAYER_PAIRS = [17, 1, 18, 2, 1, 18, 1, 3, 18, 1, 1, 17, 2, 17, 1, 17]


def short_layer_table(code):
    pairs = []
    counts = []
    first = 0
    for layer, count in enumerate(code.layer_pairs):
        keep = min(count, SHORT_LAYER_PAIRS[layer])
        pairs.extend(code.pairs[first : first + keep])
        counts.append(keep)
        first += count
    return lsh_code.CodeTable(pairs, counts)


# The all-zero word is the one codeword that every such table shares.
def test_short_layers(code, rng):
    short = short_layer_table(code)
    tables = Tables(rng)
    jobs = []
    zero = np.zeros(lsh_code.N_BITS, np.uint8)
    for n in range(12):
        rate = [0.0002, 0.0005, 0.002, 0.004][n % 4]
        bank, table = tables.tables_of("hard")[int(rng.integers(0, len(tables.tables_of("hard"))))]
        job = Job(hard_bins(zero, rate, rng), zero, bank, table, int(rng.integers(0, NUM_PROFILES)),
                  f"short_{rate:g}")
        job.queue = int(rng.integers(0, 32))
        job.dest = int(rng.integers(0, 1 << 35)) << 5
        run_model(short, tables, job)
        jobs.append(job)
    return tables, jobs, short


# =============================================================================
# Stall detection
# =============================================================================

# A hard read whose flipped bits are as strong as the good ones. Under a
# schedule with k = 2 every message is 1, so the flipped bits stay wrong and
# U repeats from one iteration to the next. After an iteration of zero
# messages (k = 1), k = 13 corrects each of them in its second layer.
STUCK_LLR = [15, -16, 9, -9, 4, -4, 1, -1]
STUCK_TABLE = (1, 15)
WEAK_SCHED = [[(2, 0)] * 4 for _ in range(lsh_decoder.MAX_ITER)]
LATE_SCHED = [[(1, 0)] * 4] + [[(13, 0)] * 4 for _ in range(lsh_decoder.MAX_ITER - 1)]


def set_stall(tables, bank, profile, window, margin, cap=None, sched=None):
    prof = tables.profiles[bank][profile]
    prof.window, prof.margin = window, margin
    if cap is not None:
        prof.cap = cap
    if sched is not None:
        prof.sched = [list(row) for row in sched]


def add_stuck_table(tables):
    bank, table = STUCK_TABLE
    tables.llr[bank][table] = list(STUCK_LLR)
    tables.kind[bank][table] = "stuck"


def column_layers(code):
    layers = {}
    for layer in range(lsh_code.BASE_ROWS):
        for _, column, _ in code.layer_circulants(layer):
            layers.setdefault(column, []).append(layer)
    return layers


def stuck_job(code, tables, rng, profile, flips, last_layer=lsh_code.BASE_ROWS - 1, name="stuck", first_layer=0):
    """Random codeword with hard flips in columns held by layers first_layer to last_layer only."""
    bank, table = STUCK_TABLE
    columns = sorted(
        c for c, layers in column_layers(code).items() if min(layers) >= first_layer and max(layers) <= last_layer
    )
    codeword = new_codeword(code, rng)
    bins = codeword.astype(np.int64)
    for column in rng.choice(columns, flips, replace=False):
        bins[lsh_code.Z * int(column) + int(rng.integers(0, lsh_code.Z))] ^= 1
    job = Job(bins, codeword, bank, table, profile, name)
    job.queue = int(rng.integers(0, 32))
    job.dest = int(rng.integers(0, 1 << 35)) << 5
    run_model(code, tables, job)
    return job


def stall_kind(tables, job):
    r = job.result
    window = tables.profiles[job.bank][job.profile].window
    if r.stalled:
        return "stall_deferred" if r.stall_deferred else "stall_at_once"
    if r.converged:
        if r.stall_found_iteration:
            return "overtaken"
        return "converged_off" if window == 0 else "converged_on"
    return "failed_off" if window == 0 else "failed_on"


def margin_decides(profile, result, from_best=False):
    """True when, at an iteration that ends unclean, halving best rather than
    taking M gives progress, or with from_best, when taking half of best
    rather than half of U_i denies it."""
    rule = lsh_decoder.StopRule(profile.cap, profile.window, profile.margin)
    total = 0
    for index, (unsat, clean) in enumerate(zip(result.layer_unsat, result.layer_clean)):
        total += unsat
        last = index % lsh_code.BASE_ROWS == lsh_code.BASE_ROWS - 1
        if last and index >= lsh_code.BASE_ROWS and not clean and total:
            limited = min(profile.margin, rule.best // 2)
            if from_best:
                if total + min(profile.margin, total // 2) < rule.best <= total + limited:
                    return True
            elif total + limited < rule.best <= total + profile.margin:
                return True
        if last:
            total = 0
        if rule.layer(unsat, clean) is not None:
            return False
    return False


def require_kinds(tables, jobs, kinds):
    seen = {stall_kind(tables, job) for job in jobs}
    missing = sorted(set(kinds) - seen)
    if missing:
        raise SystemExit("stall vectors lack " + ", ".join(missing))


def stall_tables(rng):
    tables = Tables(rng)
    add_stuck_table(tables)
    # bank 0: random schedules
    for profile, (window, margin, cap) in enumerate(
        ((0, 0, None), (1, 0, None), (1, 255, None), (3, 0, None), (3, 16, None), (15, 0, 32), (2, 255, None),
         (4, 8, None))
    ):
        set_stall(tables, 0, profile, window, margin, cap)
    # bank 1: random schedules, then the stuck-bit schedules
    for profile, (window, margin) in enumerate(((2, 4), (1, 32), (15, 255), (5, 0))):
        set_stall(tables, 1, profile, window, margin)
    set_stall(tables, 1, 4, 1, 255, 8, LATE_SCHED)
    set_stall(tables, 1, 5, 1, 0, 8, WEAK_SCHED)
    set_stall(tables, 1, 6, 15, 0, 32, WEAK_SCHED)
    set_stall(tables, 1, 7, 1, 0, 8, LATE_SCHED)
    return tables


def stall_random_job(code, tables, rng, bank, profile, kind, rate, accept=None):
    choices = [t for b, t in tables.tables_of(kind) if b == bank]
    for _ in range(200):
        codeword = new_codeword(code, rng)
        if kind == "hard":
            bins = hard_bins(codeword, rate, rng)
        else:
            bins = soft_bins(codeword, sigma_for_ber(rate), rng)
        table = choices[int(rng.integers(0, len(choices)))]
        job = Job(bins, codeword, bank, table, profile, f"{kind}_{rate:g}_p{bank}{profile}")
        job.queue = int(rng.integers(0, 32))
        job.dest = int(rng.integers(0, 1 << 35)) << 5
        run_model(code, tables, job)
        if accept is None or accept(job.result):
            return job
    raise RuntimeError("no codeword met the search condition")


# Random codewords over the stall profiles, and stuck bits for the deferred
# stalls that random reads rarely give.
def test_stall(code, rng):
    tables = stall_tables(rng)
    jobs = []
    hard_rates = [0.004, 0.008, 0.012, 0.016]
    soft_rates = [0.012, 0.018, 0.024, 0.03]
    for n in range(16):
        bank = 0 if n < 12 else 1
        profile = n % 8 if bank == 0 else n % 4
        kind = "hard" if n % 2 == 0 else "soft"
        rate = (hard_rates if kind == "hard" else soft_rates)[(n // 2) % 4]
        jobs.append(stall_random_job(code, tables, rng, bank, profile, kind, rate))
    jobs.append(stall_random_job(code, tables, rng, 0, 0, "soft", 0.012, lambda r: r.converged))
    jobs.append(stall_random_job(code, tables, rng, 0, 2, "hard", 0.016, lambda r: r.stalled))
    jobs.append(stall_random_job(code, tables, rng, 0, 5, "hard", 0.02, lambda r: r.stalled))
    for kind, rate in (("hard", 0.002), ("soft", 0.008)):
        jobs.append(stall_random_job(code, tables, rng, 0, 2, kind, rate,
                                     lambda r: margin_decides(tables.profiles[0][2], r)))
    jobs.append(stall_random_job(code, tables, rng, 0, 2, "hard", 0.006,
                                 lambda r: margin_decides(tables.profiles[0][2], r, from_best=True)))
    for flips in (1, 3):
        jobs.append(stuck_job(code, tables, rng, 4, flips, name=f"overtaken_{flips}"))
        jobs.append(stuck_job(code, tables, rng, 5, flips, 14, name=f"deferred_{flips}"))
    jobs.append(stuck_job(code, tables, rng, 6, 2, 11, name="deferred_w15"))
    jobs.append(stuck_job(code, tables, rng, 7, 2, name="late_no_stall"))
    order = rng.permutation(len(jobs))
    jobs = [jobs[n] for n in order]
    for job in jobs:
        job.gap = int(rng.integers(0, 200))
    require_kinds(tables, jobs, ("stall_at_once", "stall_deferred", "overtaken", "converged_off", "converged_on",
                                 "failed_on"))
    if not any(j.result.stalled and tables.profiles[j.bank][j.profile].window == 15 for j in jobs):
        raise SystemExit("no stall with a window of 15")
    return tables, jobs


# Caps 1 and 2, a stall found at cap - 1 and a count that reaches W at the cap
def test_stall_caps(code, rng):
    tables = stall_tables(rng)
    set_stall(tables, 0, 0, 1, 0, 1)
    set_stall(tables, 0, 1, 15, 255, 1)
    set_stall(tables, 0, 2, 1, 255, 2)
    set_stall(tables, 0, 3, 1, 0, 2)
    set_stall(tables, 1, 0, 1, 0, 3, WEAK_SCHED)
    set_stall(tables, 1, 1, 1, 0, 2, WEAK_SCHED)
    set_stall(tables, 1, 2, 1, 255, 3, LATE_SCHED)
    set_stall(tables, 1, 3, 1, 255, 2, LATE_SCHED)
    jobs = []
    for profile, kind, rate in ((0, "hard", 0.01), (0, "soft", 0.006), (1, "soft", 0.02), (2, "hard", 0.016),
                                (3, "soft", 0.02), (2, "soft", 0.01)):
        jobs.append(stall_random_job(code, tables, rng, 0, profile, kind, rate))
    # profile 4 of bank 0 at cap f + 1 and profile 5 at cap f, f the
    # iteration at which a cap-32 decode finds its stall
    set_stall(tables, 0, 4, 2, 8, 32)
    probe = stall_random_job(code, tables, rng, 0, 4, "hard", 0.014,
                             lambda r: r.stalled and 3 <= r.stall_found_iteration <= 10)
    found = probe.result.stall_found_iteration
    tables.profiles[0][5] = dataclasses.replace(tables.profiles[0][4], cap=found)
    tables.profiles[0][4].cap = found + 1
    for profile, name in ((4, "stall_cap_minus1"), (5, "w_at_cap")):
        job = Job(probe.bins, probe.codeword, 0, probe.table, profile, name)
        job.queue, job.dest = probe.queue, probe.dest
        run_model(code, tables, job)
        jobs.append(job)
    assert jobs[-2].result.stalled and jobs[-2].result.iterations == found
    assert not jobs[-1].result.stalled and not jobs[-1].result.converged and jobs[-1].result.iterations == found
    jobs.append(stuck_job(code, tables, rng, 0, 2, 14, name="deferred_cap3"))
    jobs.append(stuck_job(code, tables, rng, 1, 2, 14, name="w_at_cap2_clean"))
    jobs.append(stuck_job(code, tables, rng, 2, 2, name="overtaken_cap3"))
    jobs.append(stuck_job(code, tables, rng, 3, 2, name="corrected_at_cap2"))
    expected = {
        "deferred_cap3": (False, True, 3),
        "w_at_cap2_clean": (False, False, 2),
        "overtaken_cap3": (True, False, 3),
        "corrected_at_cap2": (False, False, 2),
    }
    for job in jobs:
        if job.name in expected:
            r = job.result
            assert (r.converged, r.stalled, r.iterations) == expected[job.name], job.name
    for job in jobs:
        job.gap = int(rng.integers(0, 100))
    return tables, jobs


# A stop at the layer that finds a deferred stall ends the decode as aborted.
# The flipped bits sit in layers 3 and later, so the stall or the convergence
# comes at least three layers after the stop.
def test_stall_abort(code, rng):
    tables = stall_tables(rng)
    jobs = [stall_random_job(code, tables, rng, 0, 1, "soft", 0.014)]
    for profile, flips, last, name in ((5, 2, 14, "stop_deferred"), (4, 1, 15, "stop_overtaken"),
                                       (6, 2, 11, "stop_deferred_w15")):
        job = stuck_job(code, tables, rng, profile, flips, last, name=name, first_layer=3)
        r = job.result
        assert r.stall_deferred and r.layers_run >= lsh_code.BASE_ROWS * r.stall_found_iteration + 3
        found = lsh_code.BASE_ROWS * r.stall_found_iteration - 1
        job.action, job.param, job.expect = ACT_STOP_AT_LAYER, found, EXP_ABORTED
        jobs.append(job)
        jobs.append(stall_random_job(code, tables, rng, 0, int(rng.integers(0, 8)), "hard", 0.01))
    jobs.append(stuck_job(code, tables, rng, 5, 2, 14, name="deferred_after"))
    return tables, jobs


# A decode FSM upset while a stall is pending, or with count part way to W
def test_stall_fault(code, rng):
    tables = stall_tables(rng)
    jobs = [stall_random_job(code, tables, rng, 0, 3, "soft", 0.014)]

    def faulted(job, layer, name):
        job.action, job.param, job.name = ACT_FAULT_AT_LAYER, layer, name
        assert layer < job.result.layers_run - 1
        jobs.append(job)
        jobs.append(stall_random_job(code, tables, rng, 0, int(rng.integers(0, 8)), "soft", 0.016))

    job = stuck_job(code, tables, rng, 5, 2, 14)
    faulted(job, lsh_code.BASE_ROWS * job.result.stall_found_iteration - 1, "fault_deferred")
    job = stuck_job(code, tables, rng, 4, 2)
    faulted(job, lsh_code.BASE_ROWS * job.result.stall_found_iteration - 1, "fault_overtaken")
    job = stuck_job(code, tables, rng, 6, 1, 11)
    faulted(job, 200, "fault_w15_count")
    job = stall_random_job(code, tables, rng, 0, 7, "hard", 0.012,
                           lambda r: r.stalled and not r.stall_deferred and r.stall_found_iteration >= 5)
    faulted(job, lsh_code.BASE_ROWS * (job.result.stall_found_iteration - 1) + 7, "fault_count")
    return tables, jobs


TESTS = {
    "engine_hard": (test_hard, 101, False),
    "engine_soft": (test_soft, 102, False),
    "engine_lastiter": (test_lastiter, 103, False),
    "engine_erasure": (test_erasure, 104, False),
    "engine_interlock": (test_interlock, 105, True),
    "engine_midstop": (test_midstop, 106, False),
    "engine_profiles": (test_profiles, 107, False),
    "engine_abort": (test_abort, 108, False),
    "engine_b2b": (test_b2b, 109, False),
    "engine_reset": (test_reset, 110, False),
    "engine_parity": (test_parity, 111, False),
    "engine_throughput": (test_throughput, 112, False),
    "engine_fault": (test_fault, 113, False),
    "engine_short_layers": (test_short_layers, 114, False),
    "engine_fault_states": (test_fault_states, 115, False),
    "engine_revoke_miss": (test_revoke_miss, 116, False),
    "engine_stall": (test_stall, 117, False),
    "engine_stall_caps": (test_stall_caps, 118, False),
    "engine_stall_abort": (test_stall_abort, 119, False),
    "engine_stall_fault": (test_stall_fault, 120, False),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write engine test vectors")
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--table", default=DEFAULT_TABLE, help="code table hex file")
    args = parser.parse_args(argv)

    build, seed, stress = TESTS[args.test]
    if stress:
        code = lsh_code.construct(lsh_code.STRESS_SEED, stress=True)
        errors = lsh_code.check(code, stress=True)
        if errors:
            raise SystemExit("stress table: " + "; ".join(errors))
    else:
        code = lsh_code.load(args.table)
    rng = np.random.default_rng(seed)
    built = build(code, rng)
    tables, jobs = built[0], built[1]
    if len(built) > 2:
        code = built[2]
    write_vectors(args.out, code, tables, jobs)
    for job in jobs:
        r = job.result
        if r.converged and not (r.hard == job.codeword).all() and "erase" not in job.name:
            print(f"note: {job.name} converged to another codeword", file=sys.stderr)
    print(f"{args.test}: {len(jobs)} jobs written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
