#!/usr/bin/env python3
# =============================================================================
# lsh_top_tests.py : stimulus and expectations of the top-level tests
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_bf  # noqa: E402
import lsh_code  # noqa: E402
import lsh_coupling  # noqa: E402
import lsh_decoder  # noqa: E402
import lsh_system as m  # noqa: E402

# =============================================================================
# Address map, shared with lsh_tb_pkg.sv
# =============================================================================

DATA_BASE = 0x80_0000_0000
JOB_STRIDE = 0x2000
RING_BASE = 0x40_0001_0000
ENGINES = 2
CODE_TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "code_table.hex")

# =============================================================================
# Cell settings
# =============================================================================

FRESH = m.CellSetting("fresh", 0.0, 0)
WORN = m.CellSetting("worn", 0.3, 0)
RETAINED = m.CellSetting("retained", 0.0, 8)
WORN_RETAINED = m.CellSetting("worn_retained", 0.3, 4)
LONG_RETAINED = m.CellSetting("long_retained", 0.2, 10)
SOFT_EIGHT = m.CellSetting("soft_eight", 0.38, 3)
SOFT_NINE = m.CellSetting("soft_nine", 0.39, 3)
DEAD = m.CellSetting("dead", 0.6, 14)

# =============================================================================
# Tables
# =============================================================================


def base_tables():
    code = lsh_code.load(CODE_TABLE)
    caps = [16, 12, 20, 8, 14, 18, 10, 16]
    profiles = [m.default_profile(cap) for cap in caps]
    retry = [
        [m.Stage(0, 0, 0, 0), m.Stage(0, 3, 4, 3), m.Stage(-8, 3, 5, 3), m.Stage(-6, 2, 5, 2)],
        [m.Stage(0, 3, 4, 3), m.Stage(-6, 3, 5, 3), m.Stage(-12, 1, 5, 1)],
        [m.Stage(0, 0, 0, 0), m.Stage(-6, 0, 0, 0), m.Stage(-10, 1, 4, 1), m.Stage(4, 0, 0, 0)],
        [m.Stage(0, 1, 4, 1), m.Stage(-8, 3, 4, 3)],
    ]
    return m.Tables(code, m.default_llr_tables(), profiles, retry)


# =============================================================================
# Test builder
# =============================================================================


class TopTest:
    def __init__(self, name, seed):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.tables = base_tables()
        self.jobs = []
        self.program = m.Program()
        self.cache = m.HistoryCache()
        self.enabled = set()
        self.note = ""
        self.logged = 0
        self.stall_queues = ()
        self.first_pass = False

    # -------------------------------------------------------------------------
    # jobs
    # -------------------------------------------------------------------------

    def new_job(self, queue, profile, ptype, setting, block_of=None, **extra):
        n = len(self.jobs)
        channel = n % 16
        die = (n // 16) % 16
        if block_of is not None:
            # same cache entry as an earlier job, another page
            ref = block_of.desc
            channel, die, block = ref.channel, ref.die, ref.block
        else:
            block = ((int(self.rng.integers(0, 16)) << 12) | (n ^ (channel << 8) ^ (die << 4))) & 0xFFFF
        dest = DATA_BASE + n * JOB_STRIDE + 32 * int(self.rng.integers(0, 125))
        desc = m.Descriptor(
            queue=queue,
            profile=profile,
            ptype=ptype,
            tag=n,
            channel=channel,
            die=die,
            block=block,
            page=n & 0xFFF,
            cw=int(self.rng.integers(0, 16)),
            dest=dest,
        )
        for key in ("opcode", "reserved_hi", "smap"):
            if key in extra:
                setattr(desc, key, extra.pop(key))
        if "dest_offset" in extra:
            desc.dest += extra.pop("dest_offset")
        job = m.Job(desc=desc, setting=setting.name if setting else "", **extra)
        if setting is not None:
            job.info = lsh_code.make_info(self.rng)
            word = lsh_code.encode(self.tables.code, job.info)
            job.volts = setting.sample(self.rng, word)
        self.jobs.append(job)
        return job

    def run(self, job):
        m.run_job(job, self.tables, self.cache)
        return job

    def coupled_job(self, block, queue, profile, page, noagg=0, opcode=m.OP_RECOVER):
        """A job on a page of a coupled block, tagged and placed like new_job."""
        n = len(self.jobs)
        dest = DATA_BASE + n * JOB_STRIDE + 32 * int(self.rng.integers(0, 125))
        cw = min(block.cws)
        job = block.job(queue, profile, page, cw, n, dest, noagg=noagg, opcode=opcode)
        self.jobs.append(job)
        return job

    def job_where(self, queue, profile, ptype, settings, accept, tries=60, **extra):
        """A job on a fresh codeword whose model walk meets accept."""
        job = self.new_job(queue, profile, ptype, None, **extra)
        for n in range(tries):
            setting = settings[n % len(settings)]
            job.info = lsh_code.make_info(self.rng)
            job.volts = setting.sample(self.rng, lsh_code.encode(self.tables.code, job.info))
            job.setting = setting.name
            trial = m.HistoryCache()
            trial.entries = dict(self.cache.entries)
            m.run_job(job, self.tables, trial)
            if accept(job):
                self.cache.entries = trial.entries
                return job
        raise RuntimeError("no codeword met the condition")

    def reject(self, job, status):
        return m.reject(job, status)

    # -------------------------------------------------------------------------
    # register programming
    # -------------------------------------------------------------------------

    def setup(self, queues, ring_log2=4, watchdog=0, qcfg=None, enable=True, check_reset=True):
        p = self.program
        if check_reset:
            p.read(m.REG_ID, m.ID_VALUE)
            p.read(m.REG_VERSION, m.VERSION_VALUE)
            p.read(m.REG_STATUS, 0x1, 0x3F07)
        for addr, data in self.tables.code_writes():
            p.write(addr, data)
        for addr, data in self.tables.banked_writes():
            p.write(addr, data)
        if self.first_pass:
            for addr, data in self.tables.fp_writes():
                p.write(addr, data)
        p.write(m.REG_COMMIT, 1)
        p.read(m.REG_STATUS, 0x2, 0x2)
        for q in queues:
            weight, reservation, cap = (qcfg or {}).get(q, (1, 0, 32))
            p.write(m.REG_QCFG + 4 * q, weight | (reservation << 8) | (cap << 16))
        mask = 0
        for q in queues:
            mask |= 1 << q
        self.enabled = set(queues)
        p.write(m.REG_QUEUE_ENABLE, mask)
        p.write(m.REG_RING_BASE_LO, RING_BASE & 0xFFFFFFFF)
        p.write(m.REG_RING_BASE_HI, RING_BASE >> 32)
        p.write(m.REG_RING_SIZE, ring_log2)
        p.read(m.REG_RING_PROD, 0)
        p.write(m.REG_WATCHDOG, watchdog)
        p.write(m.REG_IRQ_ENABLE, 1)
        if enable:
            p.write(m.REG_CTRL, 1)

    def send(self, jobs):
        first = self.jobs.index(jobs[0])
        for offset, job in enumerate(jobs):
            assert self.jobs[first + offset] is job
            if job.desc.opcode == m.OP_FIRST_PASS:
                self.program.add("FP", first + offset, *fp_bits(job))
        self.program.add("D", first, len(jobs))

    def finish(self, counters=True, irq=True):
        p = self.program
        p.add("WAIT_IDLE")
        p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
        if counters:
            for q, (done, fail, iters, retries) in sorted(m.queue_counters(self.jobs).items()):
                base = m.REG_QCOUNT + 16 * q
                p.read(base, done)
                p.read(base + 4, fail)
                p.read(base + 8, iters)
                p.read(base + 12, retries)
            stalls = m.queue_stalls(self.jobs)
            for q in self.stall_queues:
                p.read(m.REG_QSTALL + 4 * q, stalls.get(q, 0))
            if self.first_pass:
                failed = m.queue_fp_failed(self.jobs)
                for q in range(m.NUM_QUEUES):
                    p.read(m.REG_QFPFAIL + 4 * q, failed.get(q, 0))
        if irq:
            p.read(m.REG_IRQ_STATUS, 1, 1)
            p.add("IRQ", 1)
            p.write(m.REG_IRQ_STATUS, 0xF)
            p.add("IRQ", 0)
        p.write(m.REG_CTRL, 0)
        p.add("POLL", f"{m.REG_STATUS:04x}", "00000001", "00003f01", 2000)

    def drain_log(self, expected=None):
        """Read the event log empty, checking (code, unit) in order when given.

        A code of None checks the unit only, for events whose order is free.
        """
        p = self.program
        if expected is None:
            p.add("DRAIN")
            return
        for code, unit in expected:
            mask = 0x800F0000 | (0xF if code is not None else 0)
            p.read(m.REG_ERRLOG, (1 << 31) | (unit << 16) | (code or 0), mask)
        p.read(m.REG_ERRLOG, 0, 0x80000000)

    def write(self, out_dir):
        m.write_vectors(out_dir, self.jobs, self.program, self.note)


def fp_bits(job):
    """Expected fp_ran and fp_decoded of a record, 2 where either may show."""
    if job.status is None or job.optional or job.may_stop:
        return m.FP_EITHER, m.FP_EITHER
    return int(job.fp_ran), int(job.fp_decoded)


# =============================================================================
# Tests
# =============================================================================

MIX = [
    (FRESH, 0, 5),
    (WORN, 0, 5),
    (RETAINED, 0, 4),
    (WORN_RETAINED, 0, 3),
    (WORN_RETAINED, 1, 3),
    (LONG_RETAINED, 1, 2),
    (FRESH, 2, 3),
    (WORN, 2, 2),
    (RETAINED, 2, 2),
    (DEAD, 2, 1),
]


def mixed_jobs(test, count, queues, bp_profiles=range(8)):
    weights = np.array([w for _, _, w in MIX], dtype=float)
    weights /= weights.sum()
    for n in range(count):
        setting, ptype, _ = MIX[int(test.rng.choice(len(MIX), p=weights))]
        profile = int(test.rng.choice(list(bp_profiles)))
        queue = int(test.rng.choice(queues))
        test.run(test.new_job(queue, profile, ptype, setting))


def test_smoke(test):
    test.setup(queues=[0, 1, 2, 3])
    for n, (setting, ptype) in enumerate(
        [(FRESH, 0), (FRESH, 0), (WORN, 0), (FRESH, 2), (WORN_RETAINED, 1), (FRESH, 0), (RETAINED, 0), (WORN, 2)]
    ):
        test.run(test.new_job(n % 4, n % 8, ptype, setting))
    test.program.add("BP", 0)
    test.send(test.jobs)
    test.finish()


def test_e2e_wear(test, count=200):
    queues = list(range(8))
    test.setup(queues=queues, ring_log2=4)
    mixed_jobs(test, count, queues)
    test.program.add("BP", 1)
    test.program.add("NAND", 40, 1500)
    test.program.add("LIMIT", m.QUEUE_DEPTH)
    test.send(test.jobs)
    test.finish()


def test_backpressure(test, count=40):
    queues = [0, 3, 17, 31]
    test.setup(queues=queues, ring_log2=3)
    mixed_jobs(test, count, queues)
    test.program.add("BP", 3)
    test.program.add("NAND", 10, 3000)
    test.program.add("LIMIT", m.QUEUE_DEPTH)
    test.send(test.jobs)
    test.finish()


def converging_at(test, setting, ptype, stage, wanted):
    """A job whose first-stage decode converges in exactly `wanted` iterations with cap 32."""
    probe = m.default_profile(32)
    llr = test.tables.llr_table(ptype, stage.llr_class)
    for _ in range(200):
        info = lsh_code.make_info(test.rng)
        word = lsh_code.encode(test.tables.code, info)
        volts = setting.sample(test.rng, word)
        bins = sum(m.read_cells(volts, o) for o in stage.strobe_offsets(0))
        result = lsh_decoder.decode(test.tables.code, llr, bins, probe)
        if result.converged and result.iterations in wanted:
            return info, volts, result.iterations
    raise RuntimeError("no codeword with the wanted iteration count")


def test_decode_corners(test):
    tables = test.tables
    # profile 6 caps at the iteration count of one chosen codeword
    info, volts, iters = converging_at(test, WORN, 2, tables.retry[2][0], range(5, 12))
    tables.profiles[6] = m.default_profile(iters)
    # all-erasure tables for page type 3
    for llr_class in range(4):
        tables.llr[4 * 3 + llr_class] = [0] * 8
    test.setup(queues=[0, 1, 2, 4])

    last_iteration = test.new_job(0, 6, 2, None)
    last_iteration.info, last_iteration.volts, last_iteration.setting = info, volts, "worn"
    test.run(last_iteration)
    assert last_iteration.status == m.OK and last_iteration.iters == iters, "last-iteration case"

    info2, volts2, _ = converging_at(test, WORN, 2, tables.retry[2][0], range(iters + 1, 33))
    over_cap = test.new_job(1, 6, 2, None)
    over_cap.info, over_cap.volts, over_cap.setting = info2, volts2, "worn"
    test.run(over_cap)

    dead = [test.run(test.new_job(2, 3, 2, DEAD)) for _ in range(2)]
    dead += [test.run(test.new_job(2, 1, 0, DEAD))]
    erasure = [test.run(test.new_job(4, 0, 3, FRESH)) for _ in range(2)]
    for job in dead:
        assert job.status == m.UNCORRECTABLE
    for job in erasure:
        assert job.status == m.CRC_MISMATCH and job.iters == 1
    test.send(test.jobs)
    test.finish()
    test.note = f"last-iteration cap {iters}; over-cap job {status_text(over_cap)}"


def test_history_cache(test):
    test.setup(queues=[0, 1, 2])
    first = [test.run(test.new_job(0, 2, 1, LONG_RETAINED)) for _ in range(3)]
    first += [test.run(test.new_job(1, 0, 0, RETAINED)) for _ in range(3)]
    anchor = test.run(test.new_job(1, 0, 0, RETAINED))
    test.send(test.jobs)
    test.program.add("WAIT_IDLE")

    # hits on the same blocks, other pages
    second = []
    for job in first:
        if job.status == m.OK:
            second.append(
                test.run(test.new_job(job.desc.queue, job.desc.profile, job.desc.ptype, LONG_RETAINED, block_of=job))
            )
    # a failed job clears its entry, so the next job on the block misses
    cleared = test.run(test.new_job(2, 3, 2, DEAD, block_of=anchor))
    test.send(second + [cleared])
    test.program.add("WAIT_IDLE")
    after = test.run(test.new_job(1, 0, 0, RETAINED, block_of=anchor))
    test.send([after])
    test.finish()


def test_hcache_page_type(test):
    """History-cache entries of one block across page types and a shorter table.

    The cache is keyed on the block, so an upper-page success at a late stage
    shares its index with the lower page, whose table is shorter. The tag's
    page type must make that a miss. A hit from a longer table of the same
    page type (an older bank) is limited to the last stage, and the walk then
    wraps to stage 0 with one decode per stage.
    """
    p = test.program
    far = m.Stage(40, 0, 0, 0)
    hard = m.Stage(0, 0, 0, 0)
    soft = m.Stage(0, 3, 4, 3)
    test.tables.retry[0] = [far, far, far, soft]
    test.tables.retry[3] = [hard, soft]
    test.setup(queues=[0, 1, 2])

    p.comment("upper page succeeds at its last stage")
    upper = test.run(test.new_job(0, 3, 0, FRESH))
    assert (upper.status, upper.stage, upper.decodes) == (m.OK, 3, 4), status_text(upper)
    test.send([upper])
    p.add("WAIT_IDLE")

    p.comment("lower page of the same block misses")
    lower = test.new_job(1, 3, 3, FRESH, block_of=upper)
    assert lower.desc.cache_index() == upper.desc.cache_index()
    assert test.cache.lookup(lower.desc) is None
    test.run(lower)
    assert (lower.status, lower.stage, lower.decodes) == (m.OK, 0, 1), status_text(lower)
    test.send([lower])
    p.add("WAIT_IDLE")

    p.comment("the lower page's entry is a miss for the upper page")
    again = test.new_job(0, 3, 0, FRESH, block_of=upper)
    assert test.cache.lookup(again.desc) is None
    test.run(again)
    assert again.decodes == 4, status_text(again)
    test.send([again])
    p.add("WAIT_IDLE")

    p.comment("two jobs hold the old bank across a commit of a two-stage table")
    held = [test.new_job(2, 3, 0, FRESH) for _ in range(2)]
    for job in held:
        p.add("HOLD", test.jobs.index(job))
    test.send(held)
    for job in held:
        p.add("WAIT_READS", test.jobs.index(job), 1)
    old_tables = test.tables.copy()
    test.tables.retry[0] = [hard, far]
    for addr, data in test.tables.banked_writes():
        p.write(addr, data)
    p.write(m.REG_COMMIT, 1)
    p.read(m.REG_STATUS, 0x0, 0x2)
    # COMMIT clears the cache before the held jobs end and write their entries
    test.cache.clear()
    for job in held:
        m.run_job(job, old_tables, test.cache)
        assert (job.status, job.stage) == (m.OK, 3), status_text(job)
        p.add("RELEASE", test.jobs.index(job))
    p.add("WAIT_IDLE")

    p.comment("hit at stage 3 on a two-stage table: start at stage 1, wrap to 0")
    wrapped = test.new_job(2, 3, 0, FRESH, block_of=held[0])
    assert test.cache.lookup(wrapped.desc)[0] == 3
    test.run(wrapped)
    assert [r[0] for r in wrapped.runs] == [1, 0] and wrapped.status == m.OK, status_text(wrapped)
    dead = test.new_job(2, 3, 0, DEAD, block_of=held[1])
    assert test.cache.lookup(dead.desc)[0] == 3
    test.run(dead)
    assert [r[0] for r in dead.runs] == [1, 0] and dead.status == m.UNCORRECTABLE, status_text(dead)
    test.send([wrapped, dead])
    p.add("WAIT_IDLE")

    p.comment("the failed walk cleared its entry")
    cleared = test.new_job(2, 3, 0, FRESH, block_of=held[1])
    assert test.cache.lookup(cleared.desc) is None
    test.run(cleared)
    test.send([cleared])
    test.finish()
    test.note = "; ".join(f"job {test.jobs.index(j)} runs {j.runs}" for j in (upper, lower, again, wrapped, dead))


def status_text(job):
    return f"{m.STATUS_NAMES[job.status]} runs {job.runs}"


def test_intake_errors(test):
    # queue 5 admits nothing until its cap is raised, queue 9 stays disabled
    test.setup(queues=[0, 5], qcfg={5: (1, 0, 0)})
    bad = [
        dict(opcode=0),
        dict(opcode=4),
        dict(smap=1),
        dict(reserved_hi=0x40),
        dict(dest_offset=16),
    ]
    jobs = []
    for fields in bad:
        jobs.append(test.reject(test.new_job(0, 0, 0, None, **fields), m.BAD_DESCRIPTOR))
    jobs.append(test.reject(test.new_job(9, 0, 0, None), m.QUEUE_DISABLED))
    jobs.append(test.reject(test.new_job(9, 0, 0, None, opcode=3), m.BAD_DESCRIPTOR))
    full = []
    for n in range(20):
        job = test.new_job(5, n % 8, 0, FRESH)
        if n < 16:
            full.append(job)
        else:
            test.reject(job, m.QUEUE_FULL)
    good = [test.run(test.new_job(0, 0, 0, FRESH)) for _ in range(2)]
    test.send(test.jobs)
    test.program.add("WAIT_DONE", 7 + 4 + 2)
    # the queue holds 16 and has admitted none
    test.program.add("CYCLES", 2000)
    test.program.write(m.REG_QCFG + 4 * 5, 1 | (32 << 16))
    for job in full:
        test.run(job)
    # intake stops while ENABLE is clear
    test.program.add("WAIT_IDLE")
    test.program.write(m.REG_CTRL, 0)
    test.program.add("POLL", f"{m.REG_STATUS:04x}", "00000001", "00000001", 2000)
    late = test.run(test.new_job(0, 1, 0, FRESH))
    test.send([late])
    test.program.add("CYCLES", 500)
    test.program.write(m.REG_CTRL, 1)
    test.finish()


def test_ring_full(test):
    test.setup(queues=[0, 1], ring_log2=2)
    jobs = [test.run(test.new_job(n % 2, 0, 0, FRESH)) for n in range(12)]
    p = test.program
    p.add("CONS", 0)
    test.send(jobs)
    p.add("CYCLES", 30000)
    p.read(m.REG_RING_PROD, 3)
    p.add("CONS", 1)
    test.finish()


def test_dma_error(test):
    test.setup(queues=[0, 1, 2])
    jobs = []
    for n in range(10):
        flags = {}
        if n in (2, 6):
            flags["dma_error"] = True
        if n == 4:
            flags["record_error"] = True
        # DECERR on a data burst and on a record
        if n == 6:
            flags["decerr"] = True
        if n == 8:
            flags["record_error"] = flags["decerr"] = True
        jobs.append(test.run(test.new_job(n % 3, 0, 0, FRESH, **flags)))
    test.send(jobs)
    test.program.add("WAIT_IDLE")
    # a record error is logged at its response, which can follow the record's data
    test.program.add("POLL", f"{m.REG_ERR_COUNT:04x}", "00000004", "0000ffff", 200)
    test.drain_log([(None, m.UNIT_OUTPUT)] * 4)
    test.finish()


def test_sense_errors(test):
    p = test.program
    test.setup(queues=[0, 1, 12])

    # one strobe answered with the index of a strobe the stage did not read
    dup = test.run(test.new_job(0, 0, 1, WORN, dup=(0, 5, 7)))
    p.comment("strobe not read in the stage")
    test.send([dup])
    p.add("WAIT_IDLE")
    events = m.sense_events(dup)
    p.read(m.REG_ERR_COUNT, len(events))
    test.drain_log([(code, m.UNIT_ASSEMBLER) for code in events])

    # packets of the wrong length
    short = test.run(test.new_job(0, 0, 1, FRESH, malformed=(0, 3, 100)))
    long_packet = test.run(test.new_job(1, 0, 0, LONG_RETAINED, malformed=(1, 0, 160)))
    p.comment("malformed packets")
    test.send([short, long_packet])
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_SENSE_MALFORMED, m.UNIT_ASSEMBLER)] * 2)

    # a packet for a slot with no read outstanding
    p.comment("stale packet")
    p.add("STALE", "05")
    p.add("CYCLES", 400)
    test.drain_log([(m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])

    # abort while the reads are out, then the late packets
    p.comment("abort with reads outstanding")
    held = test.new_job(12, 0, 1, FRESH)
    m.end_waiting(held, test.tables, test.cache, m.ABORTED)
    p.add("HOLD", len(test.jobs) - 1)
    test.send([held])
    p.add("WAIT_READS", len(test.jobs) - 1, 7)
    p.write(m.REG_QUEUE_ABORT, 1 << 12)
    p.add("WAIT_IDLE")
    p.add("RELEASE", len(test.jobs) - 1)
    p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << 12:08x}", f"{1 << 12:08x}", 2000)
    p.write(m.REG_ABORT_DONE, 1 << 12)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    test.drain_log([(m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)] * 7)

    # watchdog expiry, then the late packets
    p.comment("watchdog")
    p.write(m.REG_WATCHDOG, 20000)
    timed = test.new_job(1, 0, 0, FRESH)
    m.end_waiting(timed, test.tables, test.cache, m.TIMEOUT)
    p.add("HOLD", len(test.jobs) - 1)
    test.send([timed])
    p.add("WAIT_IDLE")
    p.add("RELEASE", len(test.jobs) - 1)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    p.write(m.REG_WATCHDOG, 0)
    test.drain_log([(m.EV_WATCHDOG, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])

    # the block still works
    after = [test.run(test.new_job(n % 2, 0, 0, WORN)) for n in range(4)]
    test.send(after)
    test.finish()


def one_copy(test, job, expect):
    """Run one job with a packet copy alone, then check the copy's event."""
    p = test.program
    n = test.jobs.index(job)
    events = m.sense_events(job)
    assert events == [expect], (job.copy, events)
    p.comment(f"job {n}: copy of run {job.copy[0]} strobe {job.copy[1]}, mode {job.copy[2]}")
    test.send([job])
    p.add("WAIT_IDLE")
    if job.copy[2] == m.COPY_RELEASE:
        p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
        p.add("COPY_SEND", n)
    else:
        p.add("WAIT_COPY", n)
    p.add("CYCLES", 400)
    test.logged += len(events)
    p.read(m.REG_ERR_COUNT, test.logged)
    test.drain_log([(code, m.UNIT_ASSEMBLER) for code in events])


def walks_on(job):
    return job.status == m.OK and len(job.runs) >= 2 and not job.runs[0][1]


def test_sense_duplicate(test):
    """A strobe answered twice in its stage, while a later read is held back."""
    test.setup(queues=[0, 1, 2])
    settings = [WORN, WORN_RETAINED, LONG_RETAINED]

    # copy right after its original, with strobe 5 still in flight
    early = test.job_where(0, 0, 1, [WORN], lambda j: j.status == m.OK)
    early.copy, early.late = (0, 2, m.COPY_STAGE), (0, 5, 3000)
    one_copy(test, early, m.EV_SENSE_DUPLICATE)

    # copy of the hard read while the first stage decodes and fails
    decoding = test.job_where(1, 0, 0, settings, walks_on)
    decoding.copy = (0, 0, m.COPY_DECODE)
    one_copy(test, decoding, m.EV_SENSE_DUPLICATE)

    # copy in a later stage, with its last strobe held back
    later = test.job_where(2, 0, 0, settings, walks_on)
    later.copy, later.late = (1, 4, m.COPY_STAGE), (1, 6, 3000)
    one_copy(test, later, m.EV_SENSE_DUPLICATE)

    after = [test.run(test.new_job(n % 3, n % 8, n % 3, WORN)) for n in range(6)]
    test.send(after)
    test.finish()


def test_sense_stale_copy(test):
    """Copies that arrive after their stage has ended."""
    test.setup(queues=[0, 1, 2])
    settings = [WORN, WORN_RETAINED, LONG_RETAINED]

    # first-stage copy held until the next stage has issued, whose last strobe is late
    next_stage = test.job_where(0, 0, 0, settings, walks_on)
    next_stage.copy, next_stage.late = (0, 0, m.COPY_NEXT_STAGE), (1, 6, 3000)
    one_copy(test, next_stage, m.EV_SENSE_STALE)

    # first-stage copy after the job has ended and its slot is free
    ended = test.job_where(1, 0, 0, settings, walks_on)
    ended.copy = (0, 0, m.COPY_RELEASE)
    one_copy(test, ended, m.EV_SENSE_STALE)

    # last-stage copy after the job has ended, no other stage in the slot since
    last = test.job_where(2, 0, 1, [WORN], lambda j: j.status == m.OK and len(j.runs) == 1)
    last.copy = (0, 3, m.COPY_RELEASE)
    one_copy(test, last, m.sense_events(last)[0])

    after = [test.run(test.new_job(n % 3, n % 8, n % 3, WORN)) for n in range(6)]
    test.send(after)
    test.finish()


def test_reset_traffic(test):
    p = test.program
    test.setup(queues=[0, 1, 2, 3])
    before = []
    for n in range(24):
        job = test.run(test.new_job(n % 4, n % 8, n % 3, [FRESH, WORN, RETAINED][n % 3]))
        job.optional = True
        before.append(job)
    p.add("BP", 1)
    test.send(before)
    p.add("CYCLES", 9000)

    # read commands held across the reset, every other port ready from the first cycle
    p.add("RCMD_HOLD", 1)
    p.add("RESET", 6)
    p.add("RESET_OFFERS", 3 + 5)
    p.read(m.REG_ERR_COUNT, 0)
    p.add("BP", 0)
    test.setup(queues=[0, 1, 2, 3], enable=False)
    after = [test.run(test.new_job(n % 4, n % 8, n % 3, [FRESH, WORN, RETAINED][n % 3])) for n in range(16)]
    p.add("DESC_ARM")
    test.send(after[:1])
    p.write(m.REG_CTRL, 1)
    p.add("DESC_FIRST")
    p.add("RCMD_WAIT")
    p.add("CYCLES", 200)
    p.add("RCMD_HOLD", 0)
    p.add("BP", 1)
    test.send(after[1:])
    test.finish()


def read_reset_values(test, queues):
    """The registers as reset leaves them, with the block disabled."""
    p = test.program
    p.read(m.REG_ID, m.ID_VALUE)
    p.read(m.REG_VERSION, m.VERSION_VALUE)
    p.read(m.REG_CTRL, 0)
    p.read(m.REG_STATUS, 0x1)
    p.read(m.REG_BANK_USE, 0)
    p.read(m.REG_WATCHDOG, 0)
    p.read(m.REG_QUANTUM, 64)
    p.read(m.REG_QUEUE_ENABLE, 0)
    p.read(m.REG_QUEUE_ABORT, 0)
    p.read(m.REG_ABORT_DONE, 0)
    p.read(m.REG_IRQ_STATUS, 0)
    p.read(m.REG_IRQ_ENABLE, 0)
    p.read(m.REG_IRQ_COALESCE, 1)
    p.read(m.REG_RING_BASE_LO, 0)
    p.read(m.REG_RING_BASE_HI, 0)
    p.read(m.REG_RING_SIZE, 0)
    p.read(m.REG_RING_PROD, 0)
    p.read(m.REG_RING_CONS, 0)
    p.read(m.REG_ERRLOG, 0)
    p.read(m.REG_ERR_COUNT, 0)
    for q in queues:
        p.read(m.REG_QCFG + 4 * q, 1 | (32 << 16))
        for word in range(4):
            p.read(m.REG_QCOUNT + 16 * q + 4 * word, 0)
    p.add("IRQ", 0)


def test_reset_offer(test):
    """Every input offered a transfer of its own through a reset in mid-traffic."""
    p = test.program
    queues = [0, 1, 2, 3]
    test.setup(queues=queues)
    before = []
    for n in range(24):
        job = test.run(test.new_job(n % 4, n % 8, n % 3, [FRESH, WORN, RETAINED][n % 3]))
        job.optional = True
        before.append(job)
    # legal, on an enabled queue, and never run by the model
    ghost = test.new_job(0, 0, 0, FRESH, optional=True)
    first = test.jobs.index(before[0])
    p.add("BP", 1)
    test.send(before)
    p.add("CYCLES", 9000)
    p.add("IRQ", 1)

    # ready high on the read command and write channels through the reset
    p.add("BP", 0)
    p.add("VOID", test.jobs.index(ghost), 1)
    p.add("RESET_OFFER", 6, test.jobs.index(ghost))

    p.comment("no job of before the reset completes after it, and no register kept a value")
    p.add("VOID", first, len(before))
    read_reset_values(test, queues)

    # The setup writes COMMIT, which clears the history cache.
    test.cache.clear()
    test.setup(queues=queues, enable=False)
    after = [test.run(test.new_job(n % 4, n % 8, n % 3, [FRESH, WORN, RETAINED][n % 3])) for n in range(16)]
    p.add("DESC_ARM")
    test.send(after[:1])
    p.write(m.REG_CTRL, 1)
    p.add("DESC_FIRST")
    p.add("BP", 1)
    test.send(after[1:])
    test.finish()
    p.read(m.REG_ERR_COUNT, 0)
    p.read(m.REG_ERRLOG, 0)


def test_random_init(test):
    test_smoke(test)


USE_CASE_ITERATIONS = 8.0


def test_throughput(test, count=48):
    """3-bit soft reads whose model mean is eight iterations a decode.

    A job takes the heavier of two wear settings while the model's mean so
    far is below eight, so the workload's mean stays at eight for any count.
    """
    queues = [0, 1, 2, 3]
    test.setup(queues=queues, ring_log2=6)
    iterations = []
    for n in range(count):
        heavy = len(iterations) > 0 and np.mean(iterations) < USE_CASE_ITERATIONS
        job = test.run(test.new_job(queues[n % 4], 2, 1, SOFT_NINE if heavy else SOFT_EIGHT))
        iterations += [r[2] for r in job.runs]
    mean = float(np.mean(iterations))
    decodes = len(iterations) / count
    assert abs(mean - USE_CASE_ITERATIONS) < 0.25, mean
    p = test.program
    p.add("BP", 0)
    p.add("NAND", 20, 300)
    p.add("LIMIT", m.QUEUE_DEPTH)
    p.add("TP_START")
    test.send(test.jobs)
    p.add("WAIT_IDLE")
    p.add("TP_STOP", ENGINES, 1000, 500, round(100 * mean), round(100 * decodes))
    test.finish()
    test.note = f"mean iterations per decode {mean:.2f}, decodes {len(iterations)}"


# =============================================================================
# Slot-protocol counterexamples
# =============================================================================


def test_cex_packet_in_flight(test):
    """A stage left while one of its packets is still arriving."""
    p = test.program
    test.setup(queues=[0, 7])
    p.add("NAND", 100, 100)
    victim = test.new_job(7, 0, 0, FRESH)
    m.end_waiting(victim, test.tables, test.cache, m.ABORTED)
    test.send([victim])
    p.add("WAIT_BEATS", len(test.jobs) - 1, 40)
    p.write(m.REG_QUEUE_ABORT, 1 << 7)
    p.add("WAIT_IDLE")
    p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << 7:08x}", f"{1 << 7:08x}", 2000)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    test.drain_log([(m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])
    p.add("NAND", 20, 400)
    after = [test.run(test.new_job(0, n % 8, 0, WORN)) for n in range(12)]
    test.send(after)
    test.finish()


def test_cex_ready_timeout(test):
    """Watchdog expiry while the job waits for the engine."""
    p = test.program
    test.tables.profiles[7] = m.default_profile(32)
    test.setup(queues=[1, 2])
    p.add("NAND", 100, 300)
    busy = test.run(test.new_job(1, 7, 2, DEAD))
    test.send([busy])
    p.add("WAIT_READS", len(test.jobs) - 1, 1)
    p.add("CYCLES", 1500)
    p.write(m.REG_WATCHDOG, 3000)
    waiting = test.new_job(2, 0, 0, FRESH)
    m.end_waiting(waiting, test.tables, test.cache, m.TIMEOUT)
    test.send([waiting])
    p.add("WAIT_DONE", 1)
    p.write(m.REG_WATCHDOG, 0)
    after = [test.run(test.new_job(2, 0, 0, WORN)) for _ in range(6)]
    test.send(after)
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_WATCHDOG, m.UNIT_RETRY)])
    test.finish()


def test_cex_result_race(test):
    """Watchdog expiry swept across the cycle the decode result is taken."""
    p = test.program
    test.setup(queues=[0, 3])
    p.add("NAND", 200, 200)
    info = lsh_code.make_info(test.rng)
    volts = WORN.sample(test.rng, lsh_code.encode(test.tables.code, info))

    def same_codeword(queue):
        job = test.new_job(queue, 0, 0, None)
        job.info, job.volts, job.setting = info, volts, "worn"
        return test.run(job)

    probe = same_codeword(3)
    test.send([probe])
    p.add("WAIT_IDLE")
    p.add("MEASURE", len(test.jobs) - 1)
    for delta in range(-4, 5):
        racer = same_codeword(3)
        racer.may_stop = True
        p.add("WATCHDOG_REL", delta)
        test.send([racer])
        p.add("WAIT_IDLE")
        p.write(m.REG_WATCHDOG, 0)
        follow = [test.run(test.new_job(0, 0, 0, FRESH)) for _ in range(2)]
        test.send(follow)
        p.add("WAIT_IDLE")
    test.drain_log()
    test.finish(counters=False)


def test_cex_abort_unload(test):
    """Abort while a converged decode unloads."""
    p = test.program
    for llr_class in range(4):
        test.tables.llr[4 * 3 + llr_class] = [0] * 8
    test.setup(queues=[0, 5, 6, 9])
    good = test.run(test.new_job(5, 0, 0, FRESH))
    test.send([good])
    p.add("WAIT_UNLOAD", len(test.jobs) - 1)
    p.write(m.REG_QUEUE_ABORT, 1 << 5)
    p.add("WAIT_IDLE")
    erased = test.new_job(6, 0, 3, FRESH)
    m.stop_after_decode(erased, test.tables, test.cache, m.ABORTED)
    test.send([erased])
    p.add("WAIT_UNLOAD", len(test.jobs) - 1)
    p.write(m.REG_QUEUE_ABORT, 1 << 6)
    p.add("WAIT_IDLE")
    failed_write = test.run(test.new_job(9, 0, 0, FRESH, dma_error=True))
    test.send([failed_write])
    p.add("WAIT_UNLOAD", len(test.jobs) - 1)
    p.write(m.REG_QUEUE_ABORT, 1 << 9)
    p.add("WAIT_IDLE")
    for q in (5, 6, 9):
        p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << q:08x}", f"{1 << q:08x}", 2000)
    p.write(m.REG_ABORT_DONE, (1 << 5) | (1 << 6) | (1 << 9))
    test.drain_log()
    after = [test.run(test.new_job(0, 0, 0, WORN)) for _ in range(6)]
    test.send(after)
    test.finish()


def test_cex_stage_drain(test):
    """Slot phase upset while its reads are held, then the restart."""
    p = test.program
    test.setup(queues=[0, 1, 2])

    hard = test.run(test.new_job(0, 0, 0, FRESH))
    n = len(test.jobs) - 1
    p.add("HOLD", n)
    test.send([hard])
    p.add("WAIT_READS", n, 1)
    p.add("RESTART", n, 1)
    p.add("UPSET_SLOT", n)
    p.add("CYCLES", 1000)
    p.add("READS_EQ", n, 1)
    p.add("RELEASE", n)
    p.add("WAIT_IDLE")
    test.drain_log([(1, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])

    soft = test.run(test.new_job(1, 0, 1, WORN))
    n = len(test.jobs) - 1
    p.add("HOLD", n)
    test.send([soft])
    p.add("WAIT_READS", n, 7)
    p.add("RESTART", n, 7)
    p.add("UPSET_SLOT", n)
    p.add("CYCLES", 1000)
    p.add("READS_EQ", n, 7)
    p.add("RELEASE", n)
    p.add("WAIT_IDLE")
    test.drain_log([(1, m.UNIT_RETRY)] + [(m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)] * 7)

    # a second upset of the same job ends it
    twice = test.new_job(2, 0, 0, FRESH)
    m.end_waiting(twice, test.tables, test.cache, m.CTRL_FAULT)
    n = len(test.jobs) - 1
    p.add("NAND", 3000, 3000)
    p.add("HOLD", n)
    test.send([twice])
    p.add("WAIT_READS", n, 1)
    p.add("RESTART", n, 1)
    p.add("UPSET_SLOT", n)
    p.add("RELEASE", n)
    p.add("WAIT_READS", n, 2)
    p.add("HOLD", n)
    p.add("UPSET_SLOT", n)
    p.add("WAIT_IDLE")
    p.add("RELEASE", n)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    test.drain_log([(1, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER), (1, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])
    p.add("NAND", 20, 400)

    after = [test.run(test.new_job(k % 3, 0, 0, WORN)) for k in range(6)]
    test.send(after)
    test.finish()


def test_cex_sensing_upset(test):
    """Slot phase upset while packets of the stage are arriving."""
    p = test.program
    test.setup(queues=[0, 1])
    job = test.run(test.new_job(0, 0, 1, WORN))
    n = len(test.jobs) - 1
    test.send([job])
    p.add("WAIT_READS", n, 7)
    p.add("RESTART", n, 7)
    p.add("WAIT_BEATS", n, 60)
    p.add("UPSET_SLOT", n)
    p.add("WAIT_IDLE")
    test.drain_log()
    after = [test.run(test.new_job(k % 2, 0, 1, WORN)) for k in range(4)]
    test.send(after)
    test.finish()


def test_cex_issue_upset(test):
    """Stage-issue state upset while read commands are held back."""
    p = test.program
    test.setup(queues=[0, 1])
    job = test.run(test.new_job(0, 0, 1, WORN))
    p.add("RCMD_HOLD", 1)
    test.send([job])
    p.add("UPSET_ISSUE")
    p.add("RCMD_HOLD", 0)
    p.add("WAIT_IDLE")
    test.drain_log([(1, m.UNIT_RETRY)])
    after = [test.run(test.new_job(k % 2, 0, 0, WORN)) for k in range(4)]
    test.send(after)
    test.finish()


# =============================================================================
# Full retry table, reserved slots, lost reads
# =============================================================================


def test_full_table(test):
    """Jobs that walk every stage of a 16-stage table."""
    offsets = [0, -6, 6, -12, 12, -18, 18, -24, 24, -30, 30, -36, 36, -42, 42, 0]
    test.tables.retry[3] = [m.Stage(o, n % 4, 4, n % 4) for n, o in enumerate(offsets)]
    assert len(test.tables.retry[3]) == m.MAX_STAGES
    test.setup(queues=[0, 1])
    dead = [test.run(test.new_job(n, 3, 3, DEAD)) for n in range(2)]
    for job in dead:
        assert job.status == m.UNCORRECTABLE and job.decodes == m.MAX_STAGES, status_text(job)
    test.send(dead)
    test.program.add("WAIT_IDLE")
    after = [test.run(test.new_job(n % 2, 0, 3, WORN)) for n in range(4)]
    test.send(after)
    test.finish()
    test.note = "; ".join(f"job {test.jobs.index(j)} {status_text(j)}" for j in dead)


def test_queue_disable_reserved(test):
    """A queue disabled while it holds reserved slots, then enabled again."""
    p = test.program
    test.setup(queues=[0, 1], qcfg={1: (1, 4, 32)})
    held = [test.run(test.new_job(1, 0, 0, WORN)) for _ in range(6)]
    first = test.jobs.index(held[0])
    p.add("HOLD", first)
    test.send(held)
    p.add("WAIT_READS", first, 1)
    p.write(m.REG_QUEUE_ENABLE, 0x1)

    p.comment("a descriptor for the disabled queue, and the other queue runs on")
    refused = test.reject(test.new_job(1, 0, 0, None), m.QUEUE_DISABLED)
    others = [test.run(test.new_job(0, n % 8, 0, WORN)) for n in range(6)]
    test.send([refused] + others)
    p.add("WAIT_SENT")
    p.add("CYCLES", 2000)
    p.add("RELEASE", first)
    p.add("CYCLES", 2000)
    p.write(m.REG_QUEUE_ENABLE, 0x3)
    test.finish()


def test_read_lost(test):
    """A read that never returns: its slot is quarantined after the job ends."""
    p = test.program
    test.setup(queues=[0, 1])
    p.write(m.REG_WATCHDOG, 20000)
    lost = test.new_job(1, 0, 0, FRESH)
    m.end_waiting(lost, test.tables, test.cache, m.TIMEOUT)
    n = test.jobs.index(lost)
    p.add("HOLD", n)
    test.send([lost])
    # The jobs before the reset are marked optional below for the counters
    # after it. WAIT_IDLE skips optional jobs, so their records are counted.
    p.add("WAIT_DONE", len(test.jobs))
    p.write(m.REG_WATCHDOG, 0)
    test.drain_log([(m.EV_WATCHDOG, m.UNIT_RETRY)])
    # the ended job still holds its slot and its bank
    p.read(m.REG_BANK_USE, 0x00010000)

    p.comment("other jobs run while the slot waits")
    others = [test.run(test.new_job(0, k % 8, 0, WORN)) for k in range(4)]
    test.send(others)
    p.add("WAIT_DONE", len(test.jobs))
    p.add("CYCLES", m.READ_LOST_CYCLES + 1000)
    test.drain_log([(m.EV_READ_LOST, m.UNIT_RETRY)])
    p.read(m.REG_BANK_USE, 0)
    p.read(m.REG_ERR_COUNT, 2)

    p.comment("reset frees the quarantined slot")
    for job in [lost] + others:
        job.optional = True
    p.add("RESET", 6)
    test.setup(queues=[0, 1])
    after = [test.run(test.new_job(k % 2, 0, 0, WORN)) for k in range(4)]
    test.send(after)
    test.finish()


# =============================================================================
# Storage faults, with the inject module bound into lsh_top
# =============================================================================


def test_buf_parity(test):
    """Buffer parity errors on the load of a job's first stage, once and twice."""
    p = test.program
    test.setup(queues=[0, 1])

    p.comment("one error: the stage's reads are reissued")
    once = test.new_job(0, 0, 0, FRESH)
    m.parity_on_first_load(once, test.tables, test.cache, 1)
    assert once.status == m.OK and once.decodes == 1, status_text(once)
    test.send([once])
    p.add("PARITY")
    p.add("WAIT_IDLE")
    p.read(m.REG_ERR_COUNT, 1)
    test.drain_log([(m.EV_BUF_PARITY, m.UNIT_CWBUF)])

    p.comment("a second error on the reissued reads ends the job")
    twice = test.new_job(1, 0, 1, WORN)
    m.parity_on_first_load(twice, test.tables, test.cache, 2)
    n = test.jobs.index(twice)
    test.send([twice])
    p.add("PARITY")
    p.add("WAIT_READS", n, len(twice.reads))
    p.add("PARITY")
    p.add("WAIT_IDLE")
    p.read(m.REG_ERR_COUNT, 3)
    test.drain_log([(m.EV_BUF_PARITY, m.UNIT_CWBUF)] * 2)

    after = [test.run(test.new_job(k % 2, k % 8, k % 3, WORN)) for k in range(6)]
    test.send(after)
    test.finish()


def test_ptr_fatal(test):
    """Both write-pointer copies of a queue corrupted past repair."""
    p = test.program
    test.setup(queues=[0, 5], qcfg={5: (1, 0, 0)})
    before = [test.run(test.new_job(0, k % 8, 0, WORN)) for k in range(4)]
    # queue 5 admits nothing, and its entries are lost with the fatal error
    lost = [test.new_job(5, 0, 0, None, optional=True) for _ in range(4)]
    first = test.jobs.index(before[0])
    test.send(before + lost)
    p.add("VOID", test.jobs.index(lost[0]), len(lost))
    p.add("WAIT_SENT")
    p.add("WAIT_IDLE")
    # a read command shows that each job of queue 0 was admitted before the fault
    for job in before:
        p.add("WAIT_READS", test.jobs.index(job), 1)
    p.read(m.REG_STATUS, 0x0, 0x4)
    p.read(m.REG_IRQ_STATUS, 0x0, 0xA)

    p.comment("fatal pointer error in queue 5")
    p.add("PTR_FATAL", 5)
    p.add("CYCLES", 20)
    p.read(m.REG_STATUS, 0x4, 0x4)
    p.read(m.REG_CTRL, 0x1)
    p.read(m.REG_ERRLOG, (1 << 31) | (m.UNIT_INTAKE << 16) | (5 << 8) | m.EV_PTR_FATAL, 0x800F1F0F)
    p.read(m.REG_ERRLOG, 0, 0x80000000)
    p.read(m.REG_ERR_COUNT, 1)
    p.read(m.REG_IRQ_STATUS, 0xA, 0xA)
    p.write(m.REG_IRQ_ENABLE, 0x8)
    p.add("IRQ", 1)
    p.add("DESC_BLOCKED", 2000)
    p.read(m.REG_STATUS, 0x4, 0x4)

    p.comment("the admitted jobs finish as the model says, and nothing else completes")
    p.add("WAIT_RECORDS", first, len(before))
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    counters = m.queue_counters(before)
    for q in (0, 5):
        for word, value in enumerate(counters.get(q, (0, 0, 0, 0))):
            p.read(m.REG_QCOUNT + 16 * q + 4 * word, value)
    p.read(m.REG_ERR_COUNT, 1)
    p.read(m.REG_STATUS, 0x4, 0x4)

    p.comment("reset clears the fatal state")
    for job in before:
        job.optional = True
    p.add("RESET", 6)
    test.setup(queues=[0, 5])
    after = [test.run(test.new_job(k % 2 * 5, k % 8, 0, WORN)) for k in range(6)]
    test.send(after)
    test.finish()


# =============================================================================
# Stall detection
# =============================================================================

STALL_CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "stall_codewords.txt")
SETTINGS = {s.name: s for s in (FRESH, WORN, RETAINED, WORN_RETAINED, LONG_RETAINED, SOFT_EIGHT, SOFT_NINE, DEAD)}

# profile: cap, window, margin, scale of bands 0 and 1 (0 keeps the default)
STALL_PROFILES = [
    (16, 1, 0, 0),
    (12, 0, 0, 0),
    (20, 3, 0, 6),
    (8, 0, 0, 0),
    (14, 2, 40, 6),
    (32, 15, 0, 0),
    (10, 0, 0, 10),
    (16, 1, 8, 10),
]


def stall_profile(cap, window=0, margin=0, scale=0):
    """A profile whose lower bands can be scaled down.

    A scale of 10 slows the last iterations, so a stall is found just before
    convergence and is overtaken. A scale of 6 lets a decode drift away from
    the codeword with a clean last layer, so a stall is found and deferred.
    """
    profile = m.default_profile(cap)
    profile.window = window
    profile.margin = margin
    if scale:
        for i in range(2, 33):
            for band in (0, 1):
                profile.sched[i - 1][band] = (scale, 0)
    return profile


def stall_tables(tables, profiles=STALL_PROFILES):
    for p, fields in enumerate(profiles):
        tables.profiles[p] = stall_profile(*fields)
    return tables


def decode_kind(end):
    """Stall outcome of one decode, as the stall cases name it."""
    if end.deferred:
        return "overtaken" if end.converged else "deferred"
    if end.stalled:
        return "stalled"
    return "converged" if end.converged else "capped"


def job_kinds(job, tables):
    kinds = {decode_kind(end) for end in job.results}
    if job.stalls >= 2 and job.status == m.OK:
        kinds.add("stalls_then_ok")
    if job.stalls and len(job.results) > 1:
        kinds.add("stall_multi_stage")
    if job.stalls and tables.profiles[job.desc.profile].window == 15:
        kinds.add("window15")
    return kinds


def stall_cases(kind=None):
    """Codewords found to meet a stall case: (kind, setting, ptype, profile, seed)."""
    cases = []
    with open(STALL_CASES) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if words and (kind is None or words[0] == kind):
                cases.append((words[0], words[1], int(words[2]), int(words[3]), int(words[4])))
    if not cases:
        raise RuntimeError(f"no stall case {kind} in {STALL_CASES}")
    return cases


def codeword_of(test, setting, seed):
    rng = np.random.default_rng(seed)
    info = lsh_code.make_info(rng)
    return info, SETTINGS[setting].sample(rng, lsh_code.encode(test.tables.code, info))


def case_job(test, queue, case, run=True, **extra):
    """A job on the codeword of one stall case, checked to meet it."""
    kind, setting, ptype, profile, seed = case
    job = test.new_job(queue, profile, ptype, None, **extra)
    job.info, job.volts = codeword_of(test, setting, seed)
    job.setting = setting
    if run:
        test.run(job)
        if kind not in job_kinds(job, test.tables):
            raise AssertionError(f"stall case {case} gives {sorted(job_kinds(job, test.tables))}")
    return job


def require_kinds(test, kinds):
    seen = set()
    for job in test.jobs:
        seen |= job_kinds(job, test.tables)
    missing = set(kinds) - seen
    if missing:
        raise AssertionError(f"no decode of the kinds {sorted(missing)}")
    return seen


def kind_note(jobs):
    counts = {}
    for job in jobs:
        for end in job.results:
            kind = decode_kind(end)
            counts[kind] = counts.get(kind, 0) + 1
    return " ".join(f"{k}={v}" for k, v in sorted(counts.items()))


def test_stall_wear(test, count=40):
    """Use case 1 with stall detection on in five of the eight profiles."""
    queues = list(range(8))
    stall_tables(test.tables)
    test.stall_queues = queues
    test.setup(queues=queues, ring_log2=4)
    cases = stall_cases()
    every = max(1, count // len(cases))
    mixed = 0
    for case in cases:
        mixed_jobs(test, every, queues)
        mixed += every
        case_job(test, queues[len(test.jobs) % len(queues)], case)
    mixed_jobs(test, max(0, count - mixed), queues)
    require_kinds(test, ["stalled", "deferred", "overtaken", "capped", "stall_multi_stage", "window15"])
    assert any(j.decodes > 1 for j in test.jobs if test.tables.profiles[j.desc.profile].window == 0)
    assert any(j.stalls and test.tables.profiles[j.desc.profile].margin for j in test.jobs), "no M > 0 stall"
    test.program.add("BP", 1)
    test.program.add("NAND", 40, 1500)
    test.program.add("LIMIT", m.QUEUE_DEPTH)
    test.send(test.jobs)
    test.finish()
    test.note = kind_note(test.jobs)


def test_stall_counters(test):
    """QSTALL against the records, with a job that stalls twice and then converges."""
    p = test.program
    queues = [0, 1, 2, 9, 31]
    stall_tables(test.tables)
    test.stall_queues = range(m.NUM_QUEUES)
    test.setup(queues=queues, ring_log2=5)

    p.comment("a parity error on the first load of a stalling job")
    stalling = case_job(test, 2, stall_cases("stalled")[0], run=False)
    m.parity_on_first_load(stalling, test.tables, test.cache, 1)
    assert stalling.stalls >= 1 and stalling.decodes >= 1, status_text(stalling)
    test.send([stalling])
    p.add("PARITY")
    p.add("WAIT_IDLE")
    p.read(m.REG_ERR_COUNT, 1)
    test.drain_log([(m.EV_BUF_PARITY, m.UNIT_CWBUF)])

    p.comment("stalls at two stages, then converged")
    twice = [case_job(test, 1, case) for case in stall_cases("stalls_then_ok")]
    for job in twice:
        assert job.status == m.OK and job.stalls >= 2 and job.decodes >= 3, status_text(job)
    traffic = []
    for n in range(18):
        setting, ptype, _ = MIX[(3 * n + 1) % len(MIX)]
        traffic.append(test.run(test.new_job(queues[n % len(queues)], n % 8, ptype, setting)))
    traffic += [case_job(test, 9, case) for case in stall_cases("deferred")[:1] + stall_cases("overtaken")[:1]]
    test.send(twice + traffic)
    p.add("WAIT_IDLE")
    stalls = m.queue_stalls(test.jobs)
    assert stalls.get(1, 0) >= 2 and sum(1 for q in stalls if stalls[q]) >= 3, stalls
    p.add("BP", 2)
    p.add("NAND", 10, 900)
    tail = []
    for n in range(10):
        setting = [WORN_RETAINED, DEAD, WORN][n % 3]
        tail.append(test.run(test.new_job(queues[n % len(queues)], (n * 3) % 8, n % 3, setting)))
    test.send(tail)
    test.finish()
    test.note = kind_note(test.jobs) + f"; QSTALL {sorted(stalls.items())}"


# =============================================================================
# Stall case search
# =============================================================================

CASE_SETTINGS = ["worn", "retained", "worn_retained", "soft_eight", "long_retained", "dead"]
CASE_WANTED = {"deferred": 3, "overtaken": 3, "stalls_then_ok": 2, "window15": 1, "stalled": 1}


def screen(profile, statuses):
    """Stall kind of a decode from the layer statuses of its run without detection."""
    rule = lsh_decoder.StopRule(profile.cap, profile.window, profile.margin)
    for unsat, clean in statuses:
        end = rule.layer(unsat, clean)
        if end is not None:
            break
    if rule.deferred:
        return "overtaken" if end == lsh_decoder.END_CONVERGED else "deferred"
    return "stalled" if end == lsh_decoder.END_STALLED else "other"


def find_stall_cases(first_seed, count):
    """Seeds whose codewords meet each stall case, printed as lines of the case file.

    Each codeword is decoded once per schedule without stall detection, every
    profile is screened on its layer statuses (a layer without unsatisfied
    checks taken as clean), and a hit is confirmed by the full walk.
    """
    test = TopTest("find_stall_cases", 0)
    stall_tables(test.tables)
    scales = sorted({fields[3] for fields in STALL_PROFILES})
    open_run = {scale: stall_profile(32, scale=scale) for scale in scales}
    found = {kind: 0 for kind in CASE_WANTED}
    for seed in range(first_seed, first_seed + count):
        setting = CASE_SETTINGS[seed % len(CASE_SETTINGS)]
        ptype = (seed // len(CASE_SETTINGS)) % 3
        info, volts = codeword_of(test, setting, seed)
        stage = test.tables.retry[ptype][0]
        bins = m.stage_bins(m.Job(desc=None, volts=volts), 0, stage.strobe_offsets(0))
        llr = test.tables.llr_table(ptype, stage.llr_class)
        statuses = {}
        for scale, probe in open_run.items():
            result = lsh_decoder.decode(test.tables.code, llr, bins, probe)
            statuses[scale] = [(u, u == 0) for u in result.layer_unsat]
        for number, fields in enumerate(STALL_PROFILES):
            profile = test.tables.profiles[number]
            if not profile.window:
                continue
            kind = screen(profile, statuses[fields[3]])
            if kind == "stalled" and profile.window == 15:
                kind = "window15"
            if kind == "stalled" and found["stalls_then_ok"] < CASE_WANTED["stalls_then_ok"]:
                kind = "stalls_then_ok"
            if kind == "other" or found[kind] >= CASE_WANTED[kind]:
                continue
            job = test.new_job(0, number, ptype, None)
            job.info, job.volts = info, volts
            test.run(job)
            if kind in job_kinds(job, test.tables):
                found[kind] += 1
                print(f"{kind} {setting} {ptype} {number} {seed}", flush=True)
        if all(found[k] >= n for k, n in CASE_WANTED.items()):
            break
    return found


# =============================================================================
# First pass
# =============================================================================


def fp_setup(test, queues, **options):
    test.first_pass = True
    if test.tables.fp_profiles is None:
        test.tables.fp_profiles = m.default_fp_profiles()
    test.setup(queues=queues, **options)


def fp_kind(job):
    """Outcome of an opcode-2 job, as the tests sort them."""
    r = job.fp_result
    if job.fp_decoded:
        return "fp_ok"
    if r is not None and r.converged:
        return "fp_miscorrected"
    if job.status in (m.OK, m.DMA_ERROR):
        return "walk_ok"
    return "every_stage_failed"


def fp_note(jobs):
    kinds = {}
    for job in jobs:
        if job.desc.opcode == m.OP_FIRST_PASS and job.status is not None and job.fp_ran:
            kinds[fp_kind(job)] = kinds.get(fp_kind(job), 0) + 1
    return "first pass " + " ".join(f"{k}={v}" for k, v in sorted(kinds.items()))


def require_fp_kinds(jobs, kinds):
    seen = {fp_kind(j) for j in jobs if j.desc.opcode == m.OP_FIRST_PASS and j.fp_ran}
    missing = set(kinds) - seen
    if missing:
        raise RuntimeError(f"no first-pass job of kind {sorted(missing)}")


def solve_gf2(matrix, target):
    """One solution x of matrix . x = target over GF(2), or None."""
    a = np.concatenate([matrix, target[:, None]], axis=1).astype(np.uint8) & 1
    rows, cols = matrix.shape
    pivots = []
    r = 0
    for c in range(cols):
        if r == rows:
            break
        hit = np.nonzero(a[r:, c])[0]
        if hit.size == 0:
            continue
        k = r + int(hit[0])
        a[[r, k]] = a[[k, r]]
        for o in np.nonzero(a[:, c])[0]:
            if o != r:
                a[o] ^= a[r]
        pivots.append(c)
        r += 1
    if a[r:, cols].any():
        return None
    x = np.zeros(cols, dtype=np.uint8)
    for i, c in enumerate(pivots):
        x[c] = a[i, cols]
    return x


def info_of_payload(payload):
    block = bytes(payload) + lsh_code.crc32c(bytes(payload)).to_bytes(4, "little")
    return lsh_code.bytes_to_bits(block)


def miscorrected_codeword(test, tries=10):
    """miscorrection_pair of the first payload bit for which it has a solution."""
    for _ in range(tries):
        found = miscorrection_pair(test)
        if found is not None:
            return found
    raise RuntimeError("no payload makes the codeword zero on the miscorrection support")


def miscorrection_pair(test, free=240):
    """Data c and a codeword c' = c ^ d whose CRC-32C fails, with c zero on d.

    d is the codeword of one payload bit, so c' differs from c in that bit
    and the parity bits it reaches. c is solved over GF(2) from free payload
    bits to be zero wherever d is one, so a cell between two read offsets
    reads as c' at the higher one and as c at the lower one. Returns None
    when the free bits have no solution.
    """
    code = test.tables.code
    payload_bytes = lsh_code.DATA_BYTES + lsh_code.META_BYTES
    k = int(test.rng.integers(0, 8 * payload_bytes))
    unit = np.zeros(lsh_code.K_BITS, dtype=np.uint8)
    unit[k] = 1
    support = np.nonzero(lsh_code.encode(code, unit))[0]

    payload = test.rng.integers(0, 256, payload_bytes, dtype=np.uint8)
    payload[k // 8] &= np.uint8(0xFF ^ (1 << (k % 8)))
    base = lsh_code.encode(code, info_of_payload(payload.tobytes()))
    # free bits whose checks fall on the lanes of the support's parity bits
    lanes = {int(j) % lsh_code.Z for j in support if j >= lsh_code.K_BITS}
    base_matrix = code.base_matrix()
    candidates = set()
    for col in range(8 * payload_bytes // lsh_code.Z):
        for layer in np.nonzero(base_matrix[:, col] >= 0)[0]:
            for lane in lanes:
                bit = col * lsh_code.Z + (lane + int(base_matrix[layer, col])) % lsh_code.Z
                if bit != k:
                    candidates.add(bit)
    choices = [int(b) for b in test.rng.permutation(sorted(candidates))[:free]]
    columns = []
    for b in choices:
        trial = payload.copy()
        trial[b // 8] ^= np.uint8(1 << (b % 8))
        columns.append(lsh_code.encode(code, info_of_payload(trial.tobytes()))[support] ^ base[support])
    x = solve_gf2(np.array(columns, dtype=np.uint8).T, base[support])
    if x is None:
        return None
    for b, bit in zip(choices, x):
        if bit:
            payload[b // 8] ^= np.uint8(1 << (b % 8))
    info = info_of_payload(payload.tobytes())
    word = lsh_code.encode(code, info)
    assert not word[support].any()
    return info, word, support


def miscorrection_job(test, queue, profile):
    """A job whose stage F read decodes to another codeword.

    Page type 2 reads its first stage at offset 0 and its second at -6. The
    cells of d sit at -3, so the read at 0 returns c' and the read at -6
    returns c. The first pass converges to c' and fails its CRC-32C, the
    min-sum decode of stage 0 does the same, and stage 1 recovers c.
    """
    info, word, support = miscorrected_codeword(test)
    job = test.new_job(queue, profile, 2, None, opcode=m.OP_FIRST_PASS)
    job.info = info
    job.volts = FRESH.sample(test.rng, word)
    job.volts[support] = -3
    job.setting = "miscorrected"
    test.run(job)
    r = job.fp_result
    assert r is not None and r.converged and not job.fp_decoded, status_text(job)
    assert job.status == m.OK and job.stage == 1, status_text(job)
    return job


def poll_unusable(program, value):
    """STATUS.FP_UNUSABLE once the column walk of the last enable is done."""
    flag = m.STATUS_FP_UNUSABLE
    program.add("POLL", f"{m.REG_STATUS:04x}", f"{flag * value:08x}", f"{flag:08x}", 2000)


def fp_mixed_jobs(test, count, queues, share=0.6):
    """Use-case-1 jobs, opcode 2 at the given share and opcode 1 otherwise."""
    weights = np.array([w for _, _, w in MIX], dtype=float)
    weights /= weights.sum()
    jobs = []
    for n in range(count):
        setting, ptype, _ = MIX[int(test.rng.choice(len(MIX), p=weights))]
        profile = int(test.rng.integers(0, 8))
        queue = int(test.rng.choice(queues))
        opcode = m.OP_FIRST_PASS if test.rng.random() < share else m.OP_RECOVER
        jobs.append(test.run(test.new_job(queue, profile, ptype, setting, opcode=opcode)))
    return jobs


def test_fp_wear(test, count=120):
    """First-pass jobs over the wear sets of use case 1, with opcode-1 jobs."""
    queues = list(range(8))
    fp_setup(test, queues, ring_log2=4)
    jobs = fp_mixed_jobs(test, count, queues)
    jobs.append(miscorrection_job(test, 3, 5))
    jobs += fp_mixed_jobs(test, count // 6, queues, share=1.0)
    require_fp_kinds(jobs, ["fp_ok", "walk_ok", "fp_miscorrected", "every_stage_failed"])
    test.program.add("BP", 1)
    test.program.add("NAND", 40, 1500)
    test.program.add("LIMIT", m.QUEUE_DEPTH)
    test.send(test.jobs)
    test.finish()
    test.note = fp_note(test.jobs)


def commit_tables(test):
    """Every banked table written to the inactive bank and committed."""
    p = test.program
    for addr, data in test.tables.banked_writes():
        p.write(addr, data)
    for addr, data in test.tables.fp_writes():
        p.write(addr, data)
    p.write(m.REG_COMMIT, 1)
    # a commit clears the history cache
    test.cache.clear()


def test_fp_events(test):
    """Abort, watchdog, a sense error and buffer parity errors in stage F."""
    p = test.program
    # Profile 7 runs 32 first-pass iterations without a flip (about 4,900
    # cycles), so a stop 2,500 cycles after admission lands in its decode for
    # any read latency up to the default 400 cycles.
    test.tables.fp_profiles = m.default_fp_profiles()
    test.tables.fp_profiles[7] = lsh_bf.Profile(32, [5] * 32)
    queues = [0, 1, 12]
    fp_setup(test, queues)
    enabled = sum(1 << q for q in queues)
    first_pass = dict(opcode=m.OP_FIRST_PASS)

    p.comment("abort while the stage F read is out, then its late packet")
    held = test.new_job(12, 0, 1, FRESH, **first_pass)
    m.end_waiting(held, test.tables, test.cache, m.ABORTED)
    n = test.jobs.index(held)
    p.add("HOLD", n)
    test.send([held])
    p.add("WAIT_READS", n, 1)
    p.write(m.REG_QUEUE_ABORT, 1 << 12)
    p.add("WAIT_IDLE")
    p.add("RELEASE", n)
    p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << 12:08x}", f"{1 << 12:08x}", 2000)
    p.write(m.REG_ABORT_DONE, 1 << 12)
    # the abort cleared the queue's enable
    p.write(m.REG_QUEUE_ENABLE, enabled)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    test.drain_log([(m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])

    p.comment("watchdog expiry while the stage F read is out")
    p.write(m.REG_WATCHDOG, 20000)
    timed = test.new_job(1, 0, 0, FRESH, **first_pass)
    m.end_waiting(timed, test.tables, test.cache, m.TIMEOUT)
    n = test.jobs.index(timed)
    p.add("HOLD", n)
    test.send([timed])
    p.add("WAIT_IDLE")
    p.add("RELEASE", n)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    p.write(m.REG_WATCHDOG, 0)
    test.drain_log([(m.EV_WATCHDOG, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])

    p.comment("watchdog expiry in the first-pass decode")
    p.write(m.REG_WATCHDOG, 2500)
    decoding = test.new_job(1, 7, 0, DEAD, **first_pass)
    m.end_waiting(decoding, test.tables, test.cache, m.TIMEOUT)
    test.send([decoding])
    p.add("WAIT_IDLE")
    p.write(m.REG_WATCHDOG, 0)
    test.drain_log([(m.EV_WATCHDOG, m.UNIT_RETRY)])

    p.comment("abort of the queue in the first-pass decode")
    aborted = test.new_job(12, 7, 0, DEAD, **first_pass)
    m.end_waiting(aborted, test.tables, test.cache, m.ABORTED)
    n = test.jobs.index(aborted)
    test.send([aborted])
    p.add("WAIT_READS", n, 1)
    p.add("CYCLES", 2500)
    p.write(m.REG_QUEUE_ABORT, 1 << 12)
    p.add("WAIT_IDLE")
    p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << 12:08x}", f"{1 << 12:08x}", 2000)
    p.write(m.REG_ABORT_DONE, 1 << 12)
    # the abort cleared the queue's enable
    p.write(m.REG_QUEUE_ENABLE, enabled)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    test.drain_log([])

    p.comment("a malformed stage F packet")
    short = test.run(test.new_job(0, 0, 1, FRESH, malformed=(0, 0, 100), **first_pass))
    assert short.status == m.SENSE_ERROR and not short.fp_ran, status_text(short)
    test.send([short])
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_SENSE_MALFORMED, m.UNIT_ASSEMBLER)])

    # With every other job idle, the first buffer read after the release is
    # the first-pass load of row 0, because a stage's first packet is written
    # without a merge read.
    p.comment("one parity error on the stage F load: the read is reissued")
    once = test.new_job(0, 0, 0, FRESH, **first_pass)
    m.parity_on_stage_f(once, test.tables, test.cache, 1)
    assert once.status == m.OK and once.fp_decoded, status_text(once)
    n = test.jobs.index(once)
    p.add("HOLD", n)
    test.send([once])
    p.add("WAIT_READS", n, 1)
    p.add("PARITY_RELEASE", n)
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_BUF_PARITY, m.UNIT_CWBUF)])

    p.comment("one parity error, then a first pass that fails and a walk")
    walked = test.new_job(1, 0, 1, WORN_RETAINED, **first_pass)
    m.parity_on_stage_f(walked, test.tables, test.cache, 1)
    assert walked.fp_ran and not walked.fp_decoded and walked.decodes >= 1, status_text(walked)
    n = test.jobs.index(walked)
    p.add("HOLD", n)
    test.send([walked])
    p.add("WAIT_READS", n, 1)
    p.add("PARITY_RELEASE", n)
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_BUF_PARITY, m.UNIT_CWBUF)])

    p.comment("a second parity error on the reissued read ends the job")
    twice = test.new_job(0, 0, 0, FRESH, **first_pass)
    m.parity_on_stage_f(twice, test.tables, test.cache, 2)
    n = test.jobs.index(twice)
    p.add("HOLD", n)
    test.send([twice])
    p.add("WAIT_READS", n, 1)
    p.add("PARITY_RELEASE", n)
    p.add("HOLD", n)
    p.add("WAIT_READS", n, 2)
    p.add("PARITY_RELEASE", n)
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_BUF_PARITY, m.UNIT_CWBUF)] * 2)

    p.comment("data write errors after a first-pass success and after a walk")
    written = test.job_where(0, 1, 0, [FRESH], lambda j: j.fp_decoded, dma_error=True, **first_pass)
    walked_dma = test.job_where(
        1, 2, 2, [WORN, RETAINED], lambda j: j.fp_ran and not j.fp_decoded and j.decodes >= 1,
        dma_error=True, **first_pass
    )
    for job in (written, walked_dma):
        assert job.status == m.DMA_ERROR, status_text(job)
    test.send([written, walked_dma])
    p.add("WAIT_IDLE")
    test.drain_log([(m.EV_DMA_ERROR, m.UNIT_OUTPUT)] * 2)

    p.comment("the block still works")
    after = []
    for k in range(8):
        setting = [FRESH, WORN][k % 2]
        after.append(test.run(test.new_job(k % 2, k % 7, k % 3, setting, opcode=1 + k % 2)))
    test.send(after)
    test.finish()
    test.note = fp_note(test.jobs)


def fp_profile_set(rng):
    """Another first-pass profile set, with short caps and random thresholds."""
    profiles = []
    for p in range(8):
        cap = [1, 2, 3, 4, 6, 8, 12, 32][p]
        profiles.append(lsh_bf.Profile(cap, [int(v) for v in rng.integers(0, 6, 32)]))
    return profiles


def test_fp_tables(test):
    """First-pass profiles rewritten and committed under traffic, and enables."""
    p = test.program
    queues = [0, 1, 2, 3]
    fp_setup(test, queues)
    fp_jobs = dict(opcode=m.OP_FIRST_PASS)

    p.comment("out-of-range profile words are refused")
    p.write(m.WIN_FP_PROFILE, 0, m.RESP_SLVERR)
    p.write(m.WIN_FP_PROFILE + 32 * 3, 33, m.RESP_SLVERR)
    p.write(m.WIN_FP_PROFILE + 32 * 5 + 4, 0x00000006, m.RESP_SLVERR)
    p.write(m.WIN_FP_PROFILE + 32 * 6 + 16, 0x70000000, m.RESP_SLVERR)

    p.comment("traffic on the first profile set")
    first = []
    for n in range(12):
        setting = [FRESH, WORN, RETAINED][n % 3]
        first.append(test.run(test.new_job(n % 4, n % 8, n % 3, setting, **fp_jobs)))
    test.send(first)

    p.comment("two jobs hold their bank across a commit of new profiles")
    held = [test.new_job(n, 2 + n, 0, FRESH, **fp_jobs) for n in range(2)]
    old_tables = test.tables.copy()
    for job in held:
        m.run_job(job, old_tables, test.cache)
        p.add("HOLD", test.jobs.index(job))
    test.send(held)
    # a read shows that a job was admitted before the commit
    for job in first + held:
        p.add("WAIT_READS", test.jobs.index(job), 1)
    test.tables.fp_profiles = fp_profile_set(test.rng)
    commit_tables(test)
    # the held jobs keep the old bank, so the window refuses writes
    p.write(m.WIN_FP_PROFILE, 16, m.RESP_SLVERR)
    second = []
    for n in range(16):
        setting = [FRESH, WORN][n % 2]
        second.append(test.run(test.new_job(n % 4, n % 8, n % 3, setting, **fp_jobs)))
    second += [test.run(test.new_job(n % 4, n % 8, n % 3, WORN)) for n in range(4)]
    test.send(second)
    for job in held:
        p.add("RELEASE", test.jobs.index(job))
    p.add("WAIT_IDLE")

    p.comment("disabled and enabled with no code-table write")
    p.write(m.REG_CTRL, 0)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000001", "00000001", 2000)
    p.write(m.REG_CTRL, 1)
    poll_unusable(p, 0)
    again = [test.run(test.new_job(n % 4, n % 8, 0, FRESH, **fp_jobs)) for n in range(6)]
    test.send(again)
    p.add("WAIT_IDLE")

    p.comment("disabled, the code table written again, enabled")
    p.write(m.REG_CTRL, 0)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000001", "00000001", 2000)
    for addr, data in test.tables.code_writes():
        p.write(addr, data)
    p.write(m.REG_CTRL, 1)
    poll_unusable(p, 0)
    last = []
    for n in range(8):
        setting = [FRESH, WORN][n % 2]
        last.append(test.run(test.new_job(n % 4, n % 8, n % 3, setting, **fp_jobs)))
    last += [test.run(test.new_job(n % 4, n % 8, 1, WORN)) for n in range(2)]
    test.send(last)
    test.finish()
    test.note = f"before the commit {fp_note(first + held)}; after it {fp_note(second + again + last)}"


def weight_five_code(rng):
    code = lsh_code.load(CODE_TABLE)
    for col in rng.permutation(lsh_code.INFO_COLS):
        try:
            return lsh_code.add_circulant(code, int(col), rng), int(col)
        except RuntimeError:
            continue
    raise RuntimeError("no column takes a fifth circulant")


def test_fp_weight5(test):
    """A code table with a column of weight five, opcode 1 and then opcode 2."""
    p = test.program
    heavy, col = weight_five_code(test.rng)
    assert lsh_bf.column_view(heavy).unusable
    test.tables.code = heavy
    queues = [0, 1, 2]
    fp_setup(test, queues)
    poll_unusable(p, 1)

    p.comment("opcode 1 only: min-sum decodes of the changed code, no event")
    ones = []
    for n in range(12):
        setting = [FRESH, WORN, WORN_RETAINED][n % 3]
        ones.append(test.run(test.new_job(n % 3, n % 8, n % 3, setting)))
    test.send(ones)
    p.add("WAIT_IDLE")
    p.read(m.REG_ERR_COUNT, 0)
    test.drain_log([])

    p.comment("opcode 2: each first pass fails at once and the walk recovers")
    twos = []
    for n in range(8):
        setting = [FRESH, WORN][n % 2]
        twos.append(test.run(test.new_job(n % 3, n % 8, n % 3, setting, opcode=m.OP_FIRST_PASS)))
    for job in twos:
        assert job.fp_ran and not job.fp_decoded and job.fp_result.unusable, status_text(job)
    test.send(twos)
    p.add("WAIT_IDLE")
    p.read(m.REG_ERR_COUNT, len(twos))
    test.drain_log([(m.EV_FP_UNUSABLE, m.UNIT_FIRST)] * len(twos))

    p.comment("the good table, walked at the next enable, clears the flag")
    p.write(m.REG_CTRL, 0)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000001", "00000001", 2000)
    test.tables.code = lsh_code.load(CODE_TABLE)
    for addr, data in test.tables.code_writes():
        p.write(addr, data)
    p.write(m.REG_CTRL, 1)
    poll_unusable(p, 0)
    good = [test.run(test.new_job(n % 3, n % 8, 0, FRESH, opcode=m.OP_FIRST_PASS)) for n in range(4)]
    test.send(good)
    test.finish()
    test.note = f"column {col} has weight five; {fp_note(twos + good)}"


def test_fp_history(test):
    """The history cache across first-pass successes and failures.

    Page type 0 reads far from the level in its first three stages, so a job
    of fresh cells ends at stage 3 and leaves that stage in the cache. The
    first pass of a later job on the block reads at the offset of stage 3.
    """
    p = test.program
    far = m.Stage(40, 0, 0, 0)
    soft = m.Stage(0, 3, 4, 3)
    test.tables.retry[0] = [far, far, far, soft]
    fp_setup(test, [0, 1, 2])
    fp = m.OP_FIRST_PASS

    def alone(queue, profile, settings, accept, **extra):
        job = test.job_where(queue, profile, 0, settings, accept, **extra)
        test.send([job])
        p.add("WAIT_IDLE")
        return job

    p.comment("an opcode-1 job leaves stage 3 in the cache")
    anchor = alone(0, 3, [FRESH], lambda j: j.status == m.OK and j.stage == 3)

    p.comment("a first-pass success at the cached offset leaves the entry as it was")
    entry = test.cache.lookup(anchor.desc)
    alone(1, 2, [FRESH], lambda j: j.fp_decoded, block_of=anchor, opcode=fp)
    assert test.cache.lookup(anchor.desc) == entry

    p.comment("a failed first pass walks from the cached stage and wraps")
    alone(
        2,
        0,
        [WORN, RETAINED, WORN_RETAINED],
        lambda j: j.fp_ran and not j.fp_decoded and j.status == m.OK and j.runs[0][0] == 3,
        block_of=anchor,
        opcode=fp,
    )

    p.comment("a walk that fails everywhere clears the entry")
    alone(
        0,
        1,
        [DEAD],
        lambda j: j.status == m.UNCORRECTABLE and [r[0] for r in j.runs] == [3, 0, 1, 2],
        block_of=anchor,
        opcode=fp,
    )
    assert test.cache.lookup(anchor.desc) is None

    p.comment("the next first pass reads at stage 0 and fails, and the walk ends at stage 3")
    alone(
        1,
        4,
        [FRESH],
        lambda j: j.fp_ran and not j.fp_decoded and j.status == m.OK and j.stage == 3,
        block_of=anchor,
        opcode=fp,
    )
    alone(2, 5, [FRESH], lambda j: j.fp_decoded, block_of=anchor, opcode=fp)
    test.finish()
    test.note = "; ".join(status_text(j) + f" fp {int(j.fp_ran)}{int(j.fp_decoded)}" for j in test.jobs)


def test_fp_counters(test):
    """QFPFAIL against the records, with rejected opcode-2 descriptors."""
    p = test.program
    queues = [0, 1, 2, 9, 31]
    fp_setup(test, queues, ring_log2=5)
    fp = m.OP_FIRST_PASS
    settings = [FRESH, WORN, RETAINED, WORN_RETAINED, DEAD]
    jobs = []
    for n in range(30):
        setting = settings[n % len(settings)]
        jobs.append(test.run(test.new_job(queues[n % len(queues)], n % 8, n % 3, setting, opcode=fp)))
    jobs.append(miscorrection_job(test, 9, 1))
    jobs += [test.run(test.new_job(queues[n], n % 8, 2, WORN)) for n in range(5)]
    require_fp_kinds(jobs, ["fp_ok", "walk_ok", "fp_miscorrected", "every_stage_failed"])
    test.send(jobs)
    p.add("WAIT_IDLE")

    p.comment("opcode-2 descriptors that end without a first pass")
    rejected = [
        test.reject(test.new_job(0, 0, 0, None, opcode=fp, smap=2), m.BAD_DESCRIPTOR),
        test.reject(test.new_job(5, 0, 0, None, opcode=fp), m.QUEUE_DISABLED),
        test.reject(test.new_job(1, 0, 0, None, opcode=fp, dest_offset=16), m.BAD_DESCRIPTOR),
    ]
    test.send(rejected)
    p.add("WAIT_IDLE")
    test.finish()
    failed = m.queue_fp_failed(test.jobs)
    test.note = f"{fp_note(test.jobs)}; QFPFAIL {sorted(failed.items())}"


# =============================================================================
# Neighbor stages
# =============================================================================

COUPLING_STRENGTH = 24
NBR_MIX = [(FRESH, 3), (WORN, 4), (RETAINED, 3), (WORN_RETAINED, 2), (LONG_RETAINED, 1)]
NBR_TABLE_SETTING = WORN
NBR_PAGE_MAP = lsh_coupling.PageMap()
NBR_FIRST_BLOCK = 0x200

# neighbor offsets and no-aggressor bits of the pairs, the rest 0 and 1
NBR_PAIR_OFFSETS = {(0, 2): -2, (1, 2): 0, (2, 2): 2, (1, 0): -4, (2, 1): 3}
NBR_PAIR_NBITS = {(1, 0): 0}

# tables 12 to 15 are free, because the page map has no page of type 3
TABLE_NBR_LSB = 12
TABLE_PLAIN_LSB = 13
TABLE_NBR_CSB = 14
TABLE_NBR_WEAK = 15


def coupling_of(setting):
    return lsh_coupling.Coupling(setting.name + "_coupled", setting, COUPLING_STRENGTH)


def nbr_tables(test):
    """Retry tables that mix neighbor and plain stages, with tables from the channel."""
    tables = test.tables
    tables.neighbor = NBR_PAGE_MAP.pairs(
        NBR_PAIR_OFFSETS,
        {pair: NBR_PAIR_NBITS.get(pair, 1) for pair in [(v, n) for v in range(4) for n in range(4)]},
    )
    lsb = m.Stage(8, 1, 8, 0, nbr=1, nptype=2, tsel=1, llr_table=TABLE_NBR_LSB)
    lsb_plain = m.Stage(8, 1, 8, 0, tsel=1, llr_table=TABLE_PLAIN_LSB)
    csb = m.Stage(6, 1, 7, 0, nbr=1, nptype=2, tsel=1, llr_table=TABLE_NBR_CSB)
    weak = m.Stage(8, 0, 0, 0, nbr=1, nptype=0, tsel=1, llr_table=TABLE_NBR_WEAK)
    tables.retry = [
        [m.Stage(0, 0, 0, 0), lsb, m.Stage(0, 3, 4, 3), lsb_plain],
        [csb, m.Stage(0, 3, 4, 3), weak],
        [m.Stage(0, 0, 0, 0), m.Stage(-6, 1, 5, 1), lsb, m.Stage(8, 0, 0, 0, nbr=1, nptype=1)],
        [m.Stage(0, 1, 4, 1), m.Stage(-8, 3, 4, 3)],
    ]
    coupling = coupling_of(NBR_TABLE_SETTING)
    pair = tables.neighbor
    neighbor, plain = lsh_coupling.stage_tables(coupling, lsb, 2, pair[0][2].offset, NBR_PAGE_MAP)
    tables.llr[TABLE_NBR_LSB] = neighbor
    tables.llr[TABLE_PLAIN_LSB] = plain
    tables.llr[TABLE_NBR_CSB] = lsh_coupling.stage_tables(coupling, csb, 2, pair[1][2].offset, NBR_PAGE_MAP)[0]
    tables.llr[TABLE_NBR_WEAK] = lsh_coupling.stage_tables(coupling, weak, 0, pair[1][0].offset, NBR_PAGE_MAP)[0]


def nbr_block(test, setting, first_wordline, job_pages):
    """A coupled block of two programmed wordlines with its own history-cache index."""
    b = NBR_FIRST_BLOCK + test.nbr_block_count
    test.nbr_block_count += 1
    channel = b % 16
    die = (b // 16) % 16
    number = ((int(test.rng.integers(0, 16)) << 12) | (b ^ (channel << 8) ^ (die << 4))) & 0xFFFF
    block = lsh_coupling.CoupledBlock(channel, die, number, coupling_of(setting), NBR_PAGE_MAP, first_wordline, 2)
    block.program(test.rng, test.tables.code, job_pages, cws=(int(test.rng.integers(0, 16)),))
    return block


def nbr_kind(job, tables):
    """How the last decode of a job took its neighbor bits."""
    if not job.runs:
        return "none"
    stage = tables.retry[job.desc.ptype][job.stage]
    if not stage.nbr:
        return "plain"
    if job.desc.noagg:
        return "noagg"
    if job.desc.aggressor_page(tables.pair(job.desc.ptype, stage.nptype)) is None:
        return "out_of_range"
    return "neighbor"


def nbr_note(test):
    kinds = {}
    for job in test.jobs:
        key = f"{nbr_kind(job, test.tables)}_{m.STATUS_NAMES[job.status]}"
        kinds[key] = kinds.get(key, 0) + 1
    reads = sum(1 for job in test.jobs for r in job.reads if r[1] == m.NEIGHBOR_STROBE)
    return "last stage " + " ".join(f"{k}={v}" for k, v in sorted(kinds.items())) + f"; neighbor reads {reads}"


def nbr_wear(test, count=60):
    """Coupled jobs over the wear sets of use case 1, in three ordered phases.

    A regular block has wordlines w and w + 1 programmed. Phase A decodes a
    page of w, phase B another page of w (the same aggressor wordline) and
    phase C a page of w + 1, the block's last programmed wordline, with noagg
    set. An end block has wordlines 1364 and 1365, whose only page is 4095,
    so its victims on 1364 have no aggressor page beyond 4095 for some page
    types. The phases wait for each other because the jobs of a block share
    a history-cache index.
    """
    queues = list(range(8))
    test.nbr_block_count = 0
    nbr_tables(test)
    fp_setup(test, queues, ring_log2=4)
    test.program.add("BP", 1)
    test.program.add("NAND", 40, 1500)
    test.program.add("LIMIT", m.QUEUE_DEPTH)
    ending = count * 3 // 20
    regular = (count - 2 * ending) // 3
    weights = np.array([w for _, w in NBR_MIX], dtype=float)
    weights /= weights.sum()
    plan = []
    for n in range(regular + ending):
        setting = NBR_MIX[int(test.rng.choice(len(NBR_MIX), p=weights))][0]
        first, second = (int(k) for k in test.rng.permutation(3)[:2])
        if n < regular:
            wordline = int(test.rng.integers(0, 1300))
            pages = [NBR_PAGE_MAP.page(wordline, first), NBR_PAGE_MAP.page(wordline, second)]
            pages.append(NBR_PAGE_MAP.page(wordline + 1, int(test.rng.integers(0, 3))))
        else:
            wordline = 1364
            pages = [NBR_PAGE_MAP.page(wordline, first), NBR_PAGE_MAP.page(wordline, second)]
        plan.append((nbr_block(test, setting, wordline, pages), pages))
    for phase in range(3):
        jobs = []
        for block, pages in plan:
            if phase >= len(pages):
                continue
            opcode = m.OP_FIRST_PASS if test.rng.random() < 0.4 else m.OP_RECOVER
            queue = int(test.rng.choice(queues))
            profile = int(test.rng.integers(0, 8))
            noagg = int(phase == 2)
            jobs.append(test.run(test.coupled_job(block, queue, profile, pages[phase], noagg=noagg, opcode=opcode)))
        test.send(jobs)
        test.program.add("WAIT_IDLE")
    kinds = {nbr_kind(job, test.tables) for job in test.jobs if job.status == m.OK}
    for kind in ("plain", "neighbor", "noagg", "out_of_range"):
        if kind not in kinds:
            raise RuntimeError(f"no job ended OK on a stage of kind {kind}")
    test.finish()
    test.note = nbr_note(test) + "; " + fp_note(test.jobs)


def test_nbr_wear(test):
    nbr_wear(test, 60)


def rescue_block(test, setting, tries=200):
    """A coupled page whose plain stage fails and whose neighbor stage converges."""
    for _ in range(tries):
        wordline = int(test.rng.integers(0, 1300))
        page = NBR_PAGE_MAP.page(wordline, 0)
        block = nbr_block(test, setting, wordline, [page])
        job = test.coupled_job(block, 0, 2, page)
        trial = m.HistoryCache()
        m.run_job(job, test.tables, trial)
        test.jobs.pop()
        if job.status == m.OK and [(r[0], r[1]) for r in job.runs] == [(0, False), (1, True)]:
            return block, page
    raise RuntimeError("no coupled page is rescued by the neighbor stage")


def test_nbr_rescue(test):
    """The same victim reads fail with the plain stage's best table and pass with the neighbor bit."""
    nbr_tables(test)
    test.nbr_block_count = 0
    lsb = test.tables.retry[0][1]
    plain = test.tables.retry[0][3]
    test.tables.retry[0] = [plain, lsb]
    fp_setup(test, [0, 1], ring_log2=3)
    p = test.program
    rescued = [rescue_block(test, WORN) for _ in range(2)]
    p.comment("opcode 1, then opcode 2 on another rescued page")
    for (block, page), opcode in zip(rescued, (m.OP_RECOVER, m.OP_FIRST_PASS)):
        job = test.run(test.coupled_job(block, opcode - 1, 2, page, opcode=opcode))
        if job.stage != 1 or job.status != m.OK or job.decodes != 2:
            raise RuntimeError(f"the rescue walks {job.runs} with {m.STATUS_NAMES[job.status]}")
        test.send([job])
    p.add("WAIT_IDLE")
    test.finish()
    test.note = nbr_note(test)


TESTS = {
    "top_smoke": (test_smoke, 11),
    "top_e2e_wear": (test_e2e_wear, 12),
    "top_backpressure": (test_backpressure, 13),
    "top_decode_corners": (test_decode_corners, 14),
    "top_intake_errors": (test_intake_errors, 15),
    "top_ring_full": (test_ring_full, 16),
    "top_dma_error": (test_dma_error, 17),
    "top_sense_errors": (test_sense_errors, 18),
    "top_reset_traffic": (test_reset_traffic, 19),
    "top_random_init": (test_random_init, 20),
    "top_throughput": (test_throughput, 21),
    "top_history_cache": (test_history_cache, 24),
    "top_sense_duplicate": (test_sense_duplicate, 27),
    "top_hcache_page_type": (test_hcache_page_type, 29),
    "top_sense_stale_copy": (test_sense_stale_copy, 28),
    "top_cex_stage_drain": (test_cex_stage_drain, 35),
    "top_cex_sensing_upset": (test_cex_sensing_upset, 36),
    "top_cex_issue_upset": (test_cex_issue_upset, 37),
    "top_cex_packet_in_flight": (test_cex_packet_in_flight, 31),
    "top_cex_ready_timeout": (test_cex_ready_timeout, 32),
    "top_cex_result_race": (test_cex_result_race, 33),
    "top_cex_abort_unload": (test_cex_abort_unload, 34),
    "top_full_table": (test_full_table, 41),
    "top_queue_disable_reserved": (test_queue_disable_reserved, 42),
    "top_read_lost": (test_read_lost, 43),
    "top_buf_parity": (test_buf_parity, 44),
    "top_ptr_fatal": (test_ptr_fatal, 45),
    "top_reset_offer": (test_reset_offer, 46),
    "top_stall_wear": (test_stall_wear, 47),
    "top_stall_counters": (test_stall_counters, 48),
    "top_throughput_long": (lambda t: test_throughput(t, 400), 22),
    "top_e2e_long": (lambda t: test_e2e_wear(t, 700), 23),
    "top_e2e_long_2": (lambda t: test_e2e_wear(t, 700), 25),
    "top_e2e_long_3": (lambda t: test_e2e_wear(t, 700), 26),
    "top_e2e_stall_long": (lambda t: test_stall_wear(t, 700), 49),
    "top_fp_wear": (test_fp_wear, 61),
    "top_fp_events": (test_fp_events, 62),
    "top_fp_tables": (test_fp_tables, 63),
    "top_fp_weight5": (test_fp_weight5, 64),
    "top_fp_counters": (test_fp_counters, 65),
    "top_fp_history": (test_fp_history, 67),
    "top_fp_long": (lambda t: test_fp_wear(t, 600), 66),
    "top_nbr_wear": (test_nbr_wear, 71),
    "top_nbr_rescue": (test_nbr_rescue, 72),
    "top_nbr_wear_long": (lambda t: nbr_wear(t, 600), 73),
}


def all_tests():
    """TESTS with the directed neighbor tests of lsh_nbr_tests, when that module exists.

    The import is left to run time because lsh_nbr_tests builds on this module.
    """
    sys.modules.setdefault("lsh_top_tests", sys.modules[__name__])
    tests = dict(TESTS)
    try:
        import lsh_nbr_tests
    except ImportError as error:
        if error.name != "lsh_nbr_tests":
            raise
        return tests
    for name in lsh_nbr_tests.NBR_TESTS:
        if name in tests:
            raise ValueError(f"test {name} is defined twice")
    tests.update(lsh_nbr_tests.NBR_TESTS)
    return tests


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if argv[:1] == ["--find-stall-cases"]:
        first, count = int(argv[1]), int(argv[2])
        found = find_stall_cases(first, count)
        print("# found " + " ".join(f"{k}={v}" for k, v in sorted(found.items())))
        return 0
    parser = argparse.ArgumentParser(description="write the vectors of one top-level test")
    tests = all_tests()
    parser.add_argument("test", choices=sorted(tests))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = tests[args.test]
    test = TopTest(args.test, seed)
    build(test)
    test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
