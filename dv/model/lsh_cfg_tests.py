#!/usr/bin/env python3
# =============================================================================
# lsh_cfg_tests.py : configuration, abort and upset tests of the top level
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_code  # noqa: E402
import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_top_tests import DEAD, FRESH, LONG_RETAINED, RETAINED, WORN, WORN_RETAINED  # noqa: E402

# =============================================================================
# Flags and fields beyond the shared vectors
# =============================================================================

FLAG_STATUS_ONLY = 1 << 7
FLAG_UPSET_OK = 1 << 8
FLAG_STOP_TIMEOUT = 1 << 9
FLAG_STALL_EXACT = 1 << 10

STATUS_DISABLED = 0x001
STATUS_BANK = 0x002
STATUS_SLOTS = 0x3F00

EV_FSM_ILLEGAL = 1
EV_PTR_REPAIRED = 2
UNIT_INTAKE = 1


def bank_use_mask(bank):
    return 0x3F << (16 * bank)


def event_mask(*codes):
    mask = 0
    for code in codes:
        mask |= 1 << code
    return mask


# =============================================================================
# Table variants
# =============================================================================


def variant_tables(base, step):
    """A second table set that moves every job's reads and decode.

    Retry offsets move by a few steps, one page type gains or loses a stage,
    the LLR tables are rescaled, caps are rotated and the normalization of
    the lower bands is changed, so a job decoded with the wrong bank issues
    other read offsets or reports other iteration counts.
    """
    tables = base.copy()
    shift = [3, -4, 5, -2][step % 4]
    for ptype, stages in enumerate(tables.retry):
        moved = [m.Stage(m.sat8(s.offset + shift), s.strobe_code, max(1, (s.step + step) % 16), s.llr_class) for s in stages]
        if ptype == step % 4 and len(moved) > 1:
            moved = moved[:-1]
        elif ptype == (step + 2) % 4 and len(moved) < 16:
            moved.append(m.Stage(m.sat8(-10 - step), 3, 3 + step % 3, 3))
        tables.retry[ptype] = moved
    scale = [1.25, 0.8, 1.1, 0.9][step % 4]
    tables.llr = [[max(-16, min(15, int(round(v * scale)))) for v in table] for table in tables.llr]
    caps = [p.cap for p in tables.profiles]
    for n, profile in enumerate(tables.profiles):
        profile.cap = caps[(n + step) % len(caps)]
        for i in range(1, 33):
            for band in (0, 1):
                k, offset = profile.sched[i - 1][band]
                profile.sched[i - 1][band] = (max(1, k - 1 - step % 2), (offset + step) % 4)
    return tables


def with_one_stage(base):
    """Every page type walks one soft stage, so a restarted stage reads the same offsets."""
    tables = base.copy()
    tables.retry = [
        [m.Stage(0, 3, 4, 3)],
        [m.Stage(-4, 2, 5, 2)],
        [m.Stage(0, 1, 4, 1)],
        [m.Stage(-6, 3, 5, 3)],
    ]
    return tables


# =============================================================================
# Test builder
# =============================================================================


class CfgTest(top.TopTest):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.active_bank = 1

    def job(self, queue, profile, ptype, setting, **extra):
        return self.run(self.new_job(queue, profile, ptype, setting, **extra))

    def hold(self, jobs):
        self.program.add("HOLDS", self.jobs.index(jobs[0]), len(jobs))

    def release(self, jobs):
        self.program.add("RELEASES", self.jobs.index(jobs[0]), len(jobs))

    def wait_admitted(self, jobs):
        self.program.add("WAIT_ADMIT", self.jobs.index(jobs[0]), len(jobs))

    def first_stage_reads(self, job):
        return sum(1 for r in job.reads if r[0] == 0)

    def poll(self, addr, value, mask, polls=2000):
        self.program.add("POLL", f"{addr:04x}", f"{value & mask:08x}", f"{mask:08x}", polls)

    def commit(self, tables=None):
        """COMMIT flips the bank and clears the history cache."""
        self.program.write(m.REG_COMMIT, 1)
        self.active_bank ^= 1
        self.cache.clear()
        if tables is not None:
            self.tables = tables
        self.program.read(m.REG_STATUS, STATUS_BANK * self.active_bank, STATUS_BANK)

    def counters(self, queues, jobs=None, done_only=()):
        table = m.queue_counters(self.jobs if jobs is None else jobs)
        stalls = m.queue_stalls(self.jobs if jobs is None else jobs)
        for q in queues:
            done, fail, iters, retries = table.get(q, (0, 0, 0, 0))
            base = m.REG_QCOUNT + 16 * q
            self.program.read(base, done)
            if q in done_only:
                continue
            self.program.read(base + 4, fail)
            self.program.read(base + 8, iters)
            self.program.read(base + 12, retries)
            if q in self.stall_queues:
                self.program.read(m.REG_QSTALL + 4 * q, stalls.get(q, 0))

    def end(self, count_queues, jobs=None, done_only=(), log_allowed=None):
        p = self.program
        p.add("WAIT_IDLE")
        self.poll(m.REG_STATUS, 0, STATUS_SLOTS)
        self.counters(count_queues, jobs, done_only)
        if log_allowed is not None:
            p.add("LOG_CHECK", "0", f"{log_allowed:08x}")
        p.write(m.REG_CTRL, 0)
        self.poll(m.REG_STATUS, STATUS_DISABLED, STATUS_SLOTS | STATUS_DISABLED)

    def write(self, out_dir):
        super().write(out_dir)
        path = os.path.join(out_dir, "jobs.txt")
        with open(path) as handle:
            lines = handle.readlines()
        for n, job in enumerate(self.jobs):
            words = lines[n + 1].split()
            flags = int(words[7])
            if getattr(job, "status_only", False):
                flags |= FLAG_STATUS_ONLY
            if getattr(job, "upset_ok", False):
                flags |= FLAG_UPSET_OK
            if getattr(job, "stop_timeout", False):
                flags |= FLAG_STOP_TIMEOUT
            if getattr(job, "stall_exact", False):
                flags |= FLAG_STALL_EXACT
            words[7] = str(flags)
            lines[n + 1] = " ".join(words) + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)

        # offsets of restarted stages, which the read count does not include
        path = os.path.join(out_dir, "reads.txt")
        with open(path) as handle:
            lines = handle.readlines()
        extra = []
        for n, job in enumerate(self.jobs):
            for run, strobe, offset in getattr(job, "repeat_reads", []):
                extra.append(f"{n} {run} {strobe} {offset}\n")
        with open(path, "w") as handle:
            handle.writelines(lines[:-1] + extra + lines[-1:])


# =============================================================================
# Disable with jobs in flight
# =============================================================================


def test_disable_in_flight(test):
    p = test.program
    queues = [0, 1, 2, 3]
    test.setup(queues=queues, ring_log2=5)
    mix = [(FRESH, 0), (WORN, 0), (RETAINED, 2), (WORN_RETAINED, 1), (FRESH, 3)]
    waiting = []
    for n in range(20):
        setting, ptype = mix[n % len(mix)]
        waiting.append(test.job(queues[n % 4], n % 8, ptype, setting))

    p.comment("twenty jobs wait for their reads")
    test.hold(waiting)
    test.send(waiting)
    test.wait_admitted(waiting)
    for job in waiting:
        p.add("WAIT_READS", test.jobs.index(job), test.first_stage_reads(job))
    p.read(m.REG_STATUS, 20 << 8, STATUS_SLOTS | STATUS_DISABLED)

    p.comment("ENABLE cleared: no intake, no code-table writes")
    pair_word = test.tables.code.words()[5]
    p.write(m.REG_CTRL, 0)
    p.write(m.WIN_CODE_PAIR + 4 * 5, pair_word, m.RESP_SLVERR)
    late = test.job(1, 2, 0, WORN)
    test.send([late])
    p.add("CYCLES", 400)
    p.read(m.REG_STATUS, 20 << 8, STATUS_SLOTS | STATUS_DISABLED)
    p.write(m.WIN_CODE_PAIR + 4 * 5, pair_word, m.RESP_SLVERR)

    p.comment("reads return, the jobs finish, then DISABLED")
    test.release(waiting)
    p.add("DISABLE_WATCH", f"{m.WIN_CODE_PAIR + 4 * 5:04x}", f"{pair_word:08x}", 4000)

    p.comment("sense data while disabled is dropped without an event")
    p.add("STALE", "23")
    p.add("CYCLES", 400)
    p.add("STALE", "05")
    p.add("CYCLES", 400)
    p.read(m.REG_ERR_COUNT, 0)
    p.read(m.REG_ERRLOG, 0, 0x80000000)

    p.comment("enabled again: the waiting descriptor goes first")
    p.add("DESC_ARM")
    p.write(m.REG_CTRL, 1)
    p.add("DESC_FIRST")
    after = [test.job(queues[n % 4], n % 8, n % 3, [FRESH, WORN, LONG_RETAINED][n % 3]) for n in range(8)]
    test.send(after)
    test.end(queues)


# =============================================================================
# COMMIT while idle, then a rewrite under one job
# =============================================================================


def test_commit_idle(test):
    p = test.program
    queues = [0, 4]
    test.setup(queues=queues)
    table_a = test.tables
    table_b = variant_tables(table_a, 1)
    table_c = variant_tables(table_a, 2)

    p.comment("bank A active")
    first = [test.job(0, 0, 0, WORN), test.job(4, 2, 2, RETAINED)]
    test.send(first)
    p.add("WAIT_IDLE")

    p.comment("bank B written whole while idle, then COMMIT")
    for addr, data in table_b.banked_writes():
        p.write(addr, data)
    test.commit(table_b)

    p.comment("bank A rewritten, jobs sent halfway use bank B")
    writes = table_c.banked_writes()
    half = len(writes) // 2
    for addr, data in writes[:half]:
        p.write(addr, data)
    middle = [
        test.job(0, 1, 0, WORN_RETAINED),
        test.job(4, 5, 1, LONG_RETAINED),
        test.job(0, 2, 2, WORN),
        test.job(4, 7, 3, RETAINED),
    ]
    test.send(middle)
    for addr, data in writes[half:]:
        p.write(addr, data)
    p.add("WAIT_IDLE")

    p.comment("second COMMIT: later jobs use the rewritten bank")
    test.commit(table_c)
    last = [test.job(queues[n % 2], n % 8, n % 4, [WORN, WORN_RETAINED, FRESH][n % 3]) for n in range(6)]
    test.send(last)
    test.end(queues)


# =============================================================================
# Tables rewritten under traffic
# =============================================================================


def test_tables_under_traffic(test):
    """Every job's bank is known from the program order.

    Each batch is sent after the COMMIT that precedes it has been answered
    and is admitted in full (seen at the probe) before the next COMMIT, so a
    job latches the bank that was active when its batch was sent. Two jobs of
    each batch wait for their reads, so their bank is held at the next COMMIT
    and a window write to it must be refused.
    """
    p = test.program
    queues = [0, 1, 2, 3]
    test.setup(queues=queues, ring_log2=5)
    mix = [(WORN, 0), (FRESH, 1), (RETAINED, 2), (WORN_RETAINED, 3), (LONG_RETAINED, 1), (WORN, 2)]
    held_before = []
    phases = 3
    for phase in range(phases + 1):
        p.comment(f"batch {phase} on bank {test.active_bank}")
        batch = []
        for n in range(6):
            setting, ptype = mix[(n + phase) % len(mix)]
            batch.append(test.job(queues[(n + phase) % 4], (n + 3 * phase) % 8, ptype, setting))
        held = batch[:2]
        test.hold(held)
        test.send(batch)
        test.wait_admitted(batch)

        p.comment("the previous batch lets go of the other bank")
        if held_before:
            test.release(held_before)
        test.poll(m.REG_BANK_USE, 0, bank_use_mask(test.active_bank ^ 1), 4000)
        if phase == phases:
            test.release(held)
            break

        p.comment("the other bank rewritten under traffic, weights too")
        new_tables = variant_tables(top.base_tables(), phase + 1)
        writes = new_tables.banked_writes()
        for n, (addr, data) in enumerate(writes):
            p.write(addr, data)
            if n == len(writes) // 3:
                p.write(m.REG_QCFG + 4 * queues[phase % 4], (3 + phase) | (32 << 16))
                p.write(m.REG_QUANTUM, 32 + 48 * phase)
        old_bank = test.active_bank
        old_tables = test.tables
        test.commit(new_tables)

        p.comment("the held bank refuses writes")
        p.add("RNZ", f"{m.REG_BANK_USE:04x}", f"{bank_use_mask(old_bank):08x}")
        held_job = held[0]
        ptype = held_job.desc.ptype
        table = 4 * ptype + old_tables.retry[ptype][0].llr_class
        p.write(m.WIN_LLR + 4 * (8 * table), 0x10, m.RESP_SLVERR)
        p.write(m.WIN_RETRY_LEN + 4 * ptype, 1, m.RESP_SLVERR)
        p.write(m.WIN_SCHED + 4 * (128 * held_job.desc.profile), (1 << 2) | 3, m.RESP_SLVERR)
        held_before = held
    test.end(queues)


# =============================================================================
# First cycle after reset
# =============================================================================


def test_reset_first_cycle(test):
    p = test.program
    queues = [0, 1, 2]
    first = test.new_job(0, 0, 0, WORN)
    p.comment("reset with a descriptor offered from the first cycle")
    p.add("RESET", 6, 0)
    p.read(m.REG_QUANTUM, 0x55)
    p.read(m.REG_ERR_COUNT, 0)
    p.read(m.REG_STATUS, STATUS_DISABLED, STATUS_DISABLED | STATUS_SLOTS)
    test.setup(queues=queues, enable=False)
    p.add("CYCLES", 200)
    p.write(m.REG_CTRL, 1)
    p.add("DESC_FIRST")
    test.run(first)
    jobs = [test.job(queues[n % 3], n % 8, n % 4, [FRESH, WORN, RETAINED][n % 3]) for n in range(6)]
    test.send(jobs)
    p.add("WAIT_IDLE")
    test.counters(queues)

    p.comment("reset in mid-traffic, again with a descriptor waiting")
    busy = []
    for n in range(10):
        job = test.job(queues[n % 3], n % 8, n % 3, [WORN, FRESH, WORN_RETAINED][n % 3])
        job.optional = True
        busy.append(job)
    test.send(busy)
    p.add("CYCLES", 6000)
    offered = test.new_job(1, 3, 1, FRESH)
    p.add("RESET", 5, test.jobs.index(offered))
    p.read(m.REG_QUANTUM, 0x55)
    p.read(m.REG_ERR_COUNT, 0)
    p.read(m.REG_RING_PROD, 0)
    test.setup(queues=queues, enable=False)
    p.write(m.REG_CTRL, 1)
    p.add("DESC_FIRST")
    test.cache.clear()
    test.run(offered)
    tail = [test.job(queues[n % 3], n % 8, n % 4, [FRESH, WORN][n % 2]) for n in range(5)]
    test.send(tail)
    test.end(queues, jobs=[offered] + tail)


# =============================================================================
# Abort of one queue
# =============================================================================


def test_abort_queue(test):
    """Queue 2 is aborted with jobs queued, waiting for sense, ready and decoding.

    Jobs waiting for held reads and descriptors still queued must end ABORTED.
    Uncorrectable jobs with a long walk are in the engine or on the ready
    list at the abort and must end ABORTED too. Two quick jobs may already be
    in their data write, so they may end with their own status or ABORTED.
    """
    p = test.program
    victim, other = 2, 6
    test.tables.profiles[3] = m.default_profile(6)
    test.setup(queues=[victim, other], qcfg={victim: (2, 0, 10), other: (1, 0, 32)}, ring_log2=5)

    p.comment("traffic on the other queue")
    early = [test.job(other, n % 8, n % 3, [WORN, FRESH, DEAD, RETAINED][n % 4]) for n in range(4)]
    test.send(early)

    p.comment("queue 2 fills its cap, the rest stays queued")
    held = []
    for _ in range(3):
        job = test.new_job(victim, 0, 0, FRESH)
        m.end_waiting(job, test.tables, test.cache, m.ABORTED)
        held.append(job)
    quick = [test.job(victim, 0, 2, FRESH) for _ in range(2)]
    for job in quick:
        job.may_stop = True
    long_walk = []
    for _ in range(5):
        job = test.job(victim, 3, 0, DEAD)
        assert job.status == m.UNCORRECTABLE and job.decodes == 4
        job.status, job.status_only = m.ABORTED, True
        long_walk.append(job)
    queued = []
    for _ in range(4):
        job = test.new_job(victim, 1, 1, FRESH)
        m.end_waiting(job, test.tables, test.cache, m.ABORTED)
        job.status_only = True
        queued.append(job)
    test.hold(held)
    test.hold(queued)
    test.send(held + quick + long_walk + queued)
    later = [test.job(other, n % 8, n % 4, [FRESH, WORN, WORN_RETAINED][n % 3]) for n in range(8)]
    test.send(later)

    p.comment("abort once the long walks have their first reads back")
    test.wait_admitted(held + quick + long_walk)
    for job in held:
        p.add("WAIT_READS", test.jobs.index(job), len(job.reads))
    for job in long_walk:
        p.add("WAIT_RETURNED", test.jobs.index(job), 1)
    p.add("SNAPSHOT", victim)
    p.write(m.REG_QUEUE_ABORT, 1 << victim)
    p.read(m.REG_QUEUE_ABORT, 1 << victim)
    p.read(m.REG_ABORT_DONE, 0, 1 << victim)

    p.comment("the abort clears the queue's enable, which cannot be set during it")
    p.read(m.REG_QUEUE_ENABLE, 1 << other)
    p.write(m.REG_QUEUE_ENABLE, (1 << victim) | (1 << other))
    p.read(m.REG_QUEUE_ENABLE, 1 << other)

    p.comment("a descriptor for the aborting queue is refused")
    refused = test.reject(test.new_job(victim, 0, 0, None), m.QUEUE_DISABLED)
    test.send([refused])
    p.add("CYCLES", 3000)
    p.read(m.REG_ABORT_DONE, 0, 1 << victim)

    p.comment("held reads return late and are dropped")
    test.release(held)
    test.release(queued)
    test.poll(m.REG_ABORT_DONE, 1 << victim, 1 << victim, 4000)
    p.read(m.REG_IRQ_STATUS, 4, 4)
    p.write(m.REG_ABORT_DONE, 1 << victim)
    p.read(m.REG_ABORT_DONE, 0, 1 << victim)
    p.read(m.REG_QUEUE_ABORT, 0, 1 << victim)
    p.read(m.REG_QUEUE_ENABLE, 1 << other)

    p.comment("software enables the queue again and it runs")
    p.write(m.REG_QUEUE_ENABLE, (1 << victim) | (1 << other))
    p.read(m.REG_QUEUE_ENABLE, (1 << victim) | (1 << other))
    again = [test.job(victim, n % 8, n % 4, [WORN, FRESH][n % 2]) for n in range(4)]
    test.send(again)
    test.end([victim, other], done_only=(victim,), log_allowed=event_mask(m.EV_SENSE_STALE))


# =============================================================================
# Control upsets
# =============================================================================

# name, value, event code, unit; a value of None names the held job
UPSETS = [
    ("sched_admit", 0x0, EV_FSM_ILLEGAL, 2),
    ("retry_issue", 0xC, EV_FSM_ILLEGAL, 3),
    ("retry_slot", None, EV_FSM_ILLEGAL, 3),
    ("assembler", 0x3, EV_FSM_ILLEGAL, 4),
    ("engine_load", 0x6, EV_FSM_ILLEGAL, 6),
    ("engine_dec", 0x6, EV_FSM_ILLEGAL, 6),
    ("engine_qfifo", 0x1, EV_PTR_REPAIRED, 6),
]


def test_ctrl_upset(test):
    """Each upset is forced under traffic, one at a time, and its event read back.

    Every job walks one soft stage, so a job restarted from its stage reads
    the same offsets again and must decode to the model's result, or it may
    end CTRL_FAULT. At most one job may change per upset. A job hit twice in
    its stage FSM must end CTRL_FAULT.
    """
    p = test.program
    test.tables = with_one_stage(test.tables)
    queues = [0, 1, 5]
    test.setup(queues=queues, ring_log2=5, qcfg={5: (1, 0, 0)})
    p.add("NAND", 60, 600)

    def traffic(count, offset):
        jobs = []
        for n in range(count):
            setting = [WORN, FRESH, RETAINED][n % 3]
            job = test.job(queues[(n + offset) % 2], (n + offset) % 8, (n + offset) % 4, setting)
            job.upset_ok = True
            job.repeat_reads = [(r + 1, s, o) for r in range(3) for (_, s, o) in job.reads]
            jobs.append(job)
        return jobs

    allowed = event_mask(EV_FSM_ILLEGAL, EV_PTR_REPAIRED, m.EV_SENSE_STALE, m.EV_SENSE_DUPLICATE)
    for n, (name, value, code, unit) in enumerate(UPSETS):
        p.comment(f"upset {name}")
        jobs = traffic(6, n)
        target = jobs[2]
        test.hold([target])
        test.send(jobs)
        p.add("WAIT_READS", test.jobs.index(target), len(target.reads))
        p.add("UPSET", name, f"{test.jobs.index(target) if value is None else value:x}")
        p.add("CYCLES", 100)
        test.release([target])
        p.add("CYCLES", 400)
        p.add("LOG_CHECK", f"{(code << 4) | unit:x}", f"{allowed:08x}")
        p.add("WAIT_IDLE")

    p.comment("second fault on one job")
    jobs = traffic(4, 1)
    target = jobs[1]
    target.status, target.status_only, target.upset_ok = m.CTRL_FAULT, True, False
    test.hold([target])
    test.send(jobs)
    index = test.jobs.index(target)
    p.add("WAIT_READS", index, len(target.reads))
    p.add("UPSET", "retry_slot", f"{index:x}")
    p.add("CYCLES", 100)
    test.release([target])
    p.add("WAIT_READS", index, 2 * len(target.reads))
    p.add("UPSET", "retry_slot", f"{index:x}")
    p.add("WAIT_IDLE")
    p.add("LOG_CHECK", f"{(EV_FSM_ILLEGAL << 4) | 3:x}", f"{allowed:08x}")

    p.comment("pointer copy of a backed-up queue")
    backlog = [test.job(5, n % 8, n % 4, FRESH) for n in range(6)]
    test.send(backlog)
    p.add("WAIT_SENT")
    p.add("CYCLES", 100)
    for name in ("intake_wr_ptr", "intake_rd_ptr"):
        p.add("UPSET", name, "1")
        p.add("CYCLES", 50)
        p.add("LOG_CHECK", f"{(EV_PTR_REPAIRED << 4) | UNIT_INTAKE:x}", f"{event_mask(EV_PTR_REPAIRED):08x}")
    p.write(m.REG_QCFG + 4 * 5, 1 | (32 << 16))
    test.end(queues, done_only=(0, 1), log_allowed=allowed)


# =============================================================================
# Stall fields rewritten under traffic
# =============================================================================

# windows and margins of the banks written in turn, on the caps and schedules
# of the stall profiles
STALL_BANKS = [
    [(1, 0), (0, 0), (3, 0), (0, 0), (2, 40), (15, 0), (0, 0), (1, 8)],
    [(0, 0)] * 8,
    [(2, 0), (1, 255), (1, 0), (3, 0), (0, 0), (4, 10), (1, 0), (0, 0)],
    [(0, 0)] * 8,
]


# profiles of the held jobs of each batch, with a window of 1 in one of the two banks
HELD_PROFILES = [(0, 7), (1, 2), (2, 6), (3, 4)]


def stall_bank(step):
    profiles = [
        (cap, window, margin, scale)
        for (cap, _, _, scale), (window, margin) in zip(top.STALL_PROFILES, STALL_BANKS[step % len(STALL_BANKS)])
    ]
    return top.stall_tables(top.base_tables(), profiles)


def outcome(job):
    return (job.status, job.iters, job.stage, job.decodes, job.stalls)


def test_stall_rewrite(test):
    """The stall fields of every profile move between off and on at each COMMIT.

    Batches are built as in top_tables_under_traffic. The two held jobs of
    each batch decode after the next COMMIT, and each is chosen so that the
    stall fields of the new bank would give it another outcome. The banks
    that turn detection off are written with cap-only profile words.
    """
    p = test.program
    queues = [0, 1, 2, 3]
    test.tables = stall_bank(0)
    test.setup(queues=queues, ring_log2=5)
    mix = [(WORN, 0), (DEAD, 2), (WORN_RETAINED, 1), (RETAINED, 2), (LONG_RETAINED, 1), (WORN, 2)]
    stalling = [WORN_RETAINED, LONG_RETAINED, DEAD, top.SOFT_EIGHT]
    held_before = []
    phases = 3
    for phase in range(phases + 1):
        p.comment(f"batch {phase} on bank {test.active_bank}")
        following = stall_bank(phase + 1)
        held = []
        for n in range(2):
            profile = HELD_PROFILES[phase][n]
            ptype = 2 * n

            def differs(job):
                other = m.Job(desc=job.desc, volts=job.volts)
                m.run_job(other, following, m.HistoryCache())
                return phase == phases or outcome(other) != outcome(job)

            held.append(test.job_where(queues[n], profile, ptype, stalling, differs, tries=200))
        batch = list(held)
        for n in range(2, 6):
            setting, ptype = mix[(n + phase) % len(mix)]
            batch.append(test.job(queues[(n + phase) % 4], (n + 3 * phase) % 8, ptype, setting))
        if phase % 2 == 0:
            assert any(job.stalls for job in batch), "no stalled decode in a batch of a bank with detection on"
        test.hold(held)
        test.send(batch)
        test.wait_admitted(batch)

        p.comment("the previous batch lets go of the other bank")
        if held_before:
            test.release(held_before)
        test.poll(m.REG_BANK_USE, 0, bank_use_mask(test.active_bank ^ 1), 4000)
        if phase == phases:
            test.release(held)
            break

        p.comment("the other bank rewritten under traffic, stall fields " + ("off" if phase % 2 == 0 else "on"))
        writes = following.banked_writes()
        for addr, data in writes:
            p.write(addr, data)
        test.commit(following)
        held_before = held
    test.stall_queues = queues
    test.end(queues)
    p.add("COUNT_STALLS", f"{sum(1 << q for q in queues):08x}")


# =============================================================================
# Aborts, watchdog expiries and upsets that meet a deferred stall
# =============================================================================

ENGINE_DEC_ILLEGAL = 0x6
UNIT_ENGINE = 6  # engine 0, and 7 for engine 1
# engine cycles of one layer, close to a 282-cycle iteration over 16 layers
LAYER_CYCLES = 18
EVENT_STEPS = 4


def first_stage_only(tables):
    tables.retry = [[stages[0]] for stages in tables.retry]
    return tables


def pending_deltas(job):
    """Offsets from the model's result time that span the decode's pending stall."""
    end = job.results[0]
    pending = (end.layers - lsh_code.BASE_ROWS * end.found) * LAYER_CYCLES
    low = -(pending + 3 * LAYER_CYCLES)
    return [int(round(low + (0 - low) * k / (EVENT_STEPS - 1))) for k in range(EVENT_STEPS)]


def test_stall_events(test):
    """Queue aborts, watchdog expiries and decode-FSM upsets swept across a pending stall.

    Each target job decodes a codeword whose stall is found while a clean run
    is open, one that the run then breaks and one that it completes. The same
    codeword first runs alone to measure its admission-to-result time, and
    every event is then placed at offsets from that time that span the
    pending stall. A held job and a stream of jobs on other queues are in
    flight meanwhile. A target may end with its own result or be stopped, an
    upset target must repeat its decode without counting it again, and every
    other job must match the model.
    """
    p = test.program
    test.tables = first_stage_only(top.stall_tables(test.tables))
    traffic_queues = [0, 1]
    victims = list(range(8, 8 + 2 * 2 * EVENT_STEPS))
    assert victims[-1] < m.NUM_QUEUES
    queues = traffic_queues + [4] + victims
    test.setup(queues=queues, ring_log2=5)
    p.add("NAND", 200, 200)
    cases = top.stall_cases("deferred")[:1] + top.stall_cases("overtaken")[:1]
    allowed = event_mask(EV_FSM_ILLEGAL, m.EV_WATCHDOG, m.EV_SENSE_STALE)

    def traffic(count, offset, upset=False):
        jobs = []
        for n in range(count):
            setting = [WORN, FRESH, RETAINED, WORN_RETAINED][(n + offset) % 4]
            job = test.job(traffic_queues[n % 2], (n + offset) % 8, (n + offset) % 3, setting)
            if upset:
                job.upset_ok = True
                job.repeat_reads = [(r + 1, s, o) for (r, s, o) in job.reads]
            jobs.append(job)
        return jobs

    victim = iter(victims)
    for case in cases:
        p.comment(f"{case[0]} stall measured alone")
        probe = top.case_job(test, 4, case)
        assert probe.results[0].deferred
        test.send([probe])
        p.add("WAIT_IDLE")
        p.add("MEASURE", test.jobs.index(probe))
        deltas = pending_deltas(probe)

        p.comment("queue aborts across the pending stall")
        for delta in deltas:
            queue = next(victim)
            held = traffic(1, delta)
            test.hold(held)
            target = top.case_job(test, queue, case, may_stop=True)
            stream = traffic(2, delta + 1)
            test.send(held + [target] + stream)
            p.add("AT_RESULT", test.jobs.index(target), delta)
            p.write(m.REG_QUEUE_ABORT, 1 << queue)
            test.release(held)
            p.add("WAIT_IDLE")
            test.poll(m.REG_ABORT_DONE, 1 << queue, 1 << queue, 4000)
            p.write(m.REG_ABORT_DONE, 1 << queue)
        p.add("LOG_CHECK", "0", f"{allowed:08x}")

        p.comment("watchdog expiries across the pending stall")
        for delta in deltas:
            queue = next(victim)
            held = traffic(1, delta + 2)
            test.hold(held)
            test.send(held)
            test.wait_admitted(held)
            p.add("WATCHDOG_REL", delta)
            target = top.case_job(test, queue, case, may_stop=True)
            target.stop_timeout = True
            test.send([target])
            p.add("WAIT_RECORD", test.jobs.index(target))
            p.write(m.REG_WATCHDOG, 0)
            test.release(held)
            test.send(traffic(2, delta + 3))
            p.add("WAIT_IDLE")
        p.add("LOG_CHECK", "0", f"{allowed:08x}")

        p.comment("decode-FSM upsets across the pending stall")
        for delta in deltas:
            held = traffic(1, delta + 4, upset=True)
            test.hold(held)
            target = top.case_job(test, 4, case)
            target.upset_ok = target.stall_exact = True
            target.repeat_reads = [(r + 1, s, o) for (r, s, o) in target.reads]
            stream = traffic(2, delta + 5, upset=True)
            test.send(held + [target] + stream)
            p.add("AT_RESULT", test.jobs.index(target), delta)
            p.add("UPSET_DECODE", test.jobs.index(target), f"{ENGINE_DEC_ILLEGAL:x}")
            test.release(held)
            p.add("WAIT_IDLE")
        p.add("LOG_CHECK", "0", f"{allowed:08x}")

    test.stall_queues = queues
    test.end(queues, done_only=(4,) + tuple(victims), log_allowed=allowed)
    p.add("COUNT_STALLS", f"{sum(1 << q for q in queues):08x}")

    # every upset but the last of each sweep lands inside its decode
    p.add("ENGINE_EVENTS_MIN", EV_FSM_ILLEGAL, UNIT_ENGINE, len(cases) * (EVENT_STEPS - 1))


# =============================================================================
# Entry
# =============================================================================

TESTS = {
    "top_disable_in_flight": (test_disable_in_flight, 41),
    "top_commit_idle": (test_commit_idle, 42),
    "top_tables_under_traffic": (test_tables_under_traffic, 43),
    "top_reset_first_cycle": (test_reset_first_cycle, 44),
    "top_abort_queue": (test_abort_queue, 45),
    "top_ctrl_upset": (test_ctrl_upset, 46),
    "topcfg_stall_rewrite": (test_stall_rewrite, 47),
    "topcfg_stall_events": (test_stall_events, 48),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one configuration test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = TESTS[args.test]
    test = CfgTest(args.test, seed)
    build(test)
    test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
