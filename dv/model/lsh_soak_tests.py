#!/usr/bin/env python3
# =============================================================================
# lsh_soak_tests.py : mixed-feature soak test of the top level
# =============================================================================

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_cfg_tests as cfg  # noqa: E402
import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_top_tests import DEAD, FRESH, LONG_RETAINED, RETAINED, WORN, WORN_RETAINED  # noqa: E402

# =============================================================================
# Queues and traffic
# =============================================================================

# queue: weight, reservation, cap
QUEUES = {
    0: (1, 2, 32),
    3: (2, 0, 8),
    5: (3, 0, 32),
    12: (2, 0, 6),
    17: (4, 4, 16),
    30: (1, 0, 4),
}
VICTIM = 12
STEADY = [q for q in QUEUES if q != VICTIM]

# setting, page type, weight
MIX = [
    (FRESH, 0, 4),
    (WORN, 0, 4),
    (RETAINED, 0, 3),
    (WORN_RETAINED, 1, 3),
    (LONG_RETAINED, 1, 2),
    (FRESH, 2, 2),
    (WORN, 2, 2),
    (RETAINED, 3, 2),
    (WORN, 3, 2),
    (DEAD, 2, 1),
]

EVENTS_ALLOWED = cfg.event_mask(
    cfg.EV_FSM_ILLEGAL,
    cfg.EV_PTR_REPAIRED,
    m.EV_SENSE_STALE,
    m.EV_BUF_PARITY,
    m.EV_DMA_ERROR,
    m.EV_WATCHDOG,
    m.EV_RING_WRITE_ERR,
)

# stall level and read latency, both chosen by the seed
STALL_LEVELS = [2, 3, 1]
LATENCIES = [(20, 2500), (5, 400), (200, 6000)]

UNIT_SCHED = 2
UNIT_ENGINE0 = 6


def event_key(code, unit):
    return f"{(code << 4) | unit:x}"


# =============================================================================
# Test builder
# =============================================================================


class SoakTest(cfg.CfgTest):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.seed = seed
        self.unlatched = []

    def mixed(self, count, queues, **extra):
        weights = [w for _, _, w in MIX]
        total = float(sum(weights))
        jobs = []
        for _ in range(count):
            setting, ptype, _ = MIX[int(self.rng.choice(len(MIX), p=[w / total for w in weights]))]
            queue = int(self.rng.choice(queues))
            profile = int(self.rng.integers(0, 8))
            jobs.append(self.job(queue, profile, ptype, setting, **extra))
        return jobs

    def push(self, jobs, latched=True):
        """Sends jobs, which are the newest built, and notes them for the next COMMIT."""
        self.send(jobs)
        if latched:
            self.unlatched += jobs

    def latch(self):
        """Every job sent since the last COMMIT is admitted before the next one."""
        if self.unlatched:
            self.wait_admitted_each(self.unlatched)
        self.unlatched = []

    def wait_admitted_each(self, jobs):
        for job in jobs:
            self.program.add("WAIT_ADMIT", self.jobs.index(job), 1)

    def log(self, code=None, unit=None):
        required = "0" if code is None else event_key(code, unit)
        self.program.add("LOG_CHECK", required, f"{EVENTS_ALLOWED:08x}")

    def rewrite_under_traffic(self, step, weight_queue):
        """The inactive bank is written whole with a table variant, weights and QUANTUM midway."""
        p = self.program
        inactive = self.active_bank ^ 1
        p.comment(f"bank {inactive} free of jobs, then rewritten under traffic")
        self.poll(m.REG_BANK_USE, 0, cfg.bank_use_mask(inactive), 8000)
        tables = cfg.variant_tables(top.base_tables(), step)
        writes = tables.banked_writes()
        for n, (addr, data) in enumerate(writes):
            p.write(addr, data)
            if n == len(writes) // 2:
                weight, reservation, cap = QUEUES[weight_queue]
                p.write(m.REG_QCFG + 4 * weight_queue, (weight + step) | (reservation << 8) | (cap << 16))
                p.write(m.REG_QUANTUM, 40 + 24 * step)
        return tables

    def enable_mask(self):
        mask = 0
        for q in QUEUES:
            mask |= 1 << q
        return mask


# =============================================================================
# Soak
# =============================================================================


def test_soak_mixed(test):
    """Traffic on six queues with every fault and table change of the top tests mixed in.

    Every job's table bank is known, because the jobs sent before a COMMIT
    are all admitted before it. Every job has a cache index of its own, so
    the order of job ends does not change any walk. The jobs that a fault is
    aimed at are held at their first-stage reads until the fault is armed.
    Jobs of the aborted queue in flight at the abort may end with their own
    result or ABORTED, and its counters are checked against its records.
    """
    p = test.program
    test.setup(queues=list(QUEUES), ring_log2=4, qcfg=QUEUES)
    step = test.seed - DEFAULT_SEED
    p.add("BP", STALL_LEVELS[step % 3])
    p.add("NAND", *LATENCIES[(step // 3) % 3])
    p.add("LIMIT", m.QUEUE_DEPTH)

    # -------------------------------------------------------------------------
    p.comment("traffic on bank 1 with write errors, then a full ring")
    batch = test.mixed(6, STEADY)
    batch.append(test.job(3, 1, 0, FRESH, dma_error=True))
    batch.append(test.job(17, 2, 2, FRESH, record_error=True))
    batch += test.mixed(4, STEADY + [VICTIM])
    batch.append(test.job(30, 4, 0, FRESH, dma_error=True, decerr=True))
    batch += test.mixed(4, STEADY)
    test.push(batch)
    early_victim = [j for j in batch if j.desc.queue == VICTIM]
    p.add("CYCLES", 3000)
    p.add("CONS", 0)
    p.add("CYCLES", 3000)
    p.add("CONS", 1)

    # -------------------------------------------------------------------------
    p.comment("first COMMIT under traffic")
    tables = test.rewrite_under_traffic(1, 5)
    more = test.mixed(4, STEADY)
    test.push(more)
    test.latch()
    test.commit(tables)

    batch = test.mixed(6, STEADY)
    test.push(batch)

    # -------------------------------------------------------------------------
    p.comment("slot phase upset while the target's reads are held")
    upset = test.new_job(5, 3, 1, WORN)
    m.parity_on_first_load(upset, test.tables, test.cache, 1)
    index = test.jobs.index(upset)
    first = sum(1 for r in upset.reads if r[0] == 0)
    test.hold([upset])
    test.push([upset])
    p.add("WAIT_READS", index, first)
    p.add("UPSET", "retry_slot", f"{index:x}")
    p.add("CYCLES", 1000)
    p.add("READS_EQ", index, first)
    test.release([upset])
    p.add("WAIT_READS", index, 2 * first)
    p.add("CYCLES", 400)
    test.log(cfg.EV_FSM_ILLEGAL, m.UNIT_RETRY)

    p.comment("pointer and admission upsets that change no job")
    batch = test.mixed(4, STEADY)
    test.push(batch)
    p.add("UPSET", "engine_qfifo", "1")
    p.add("CYCLES", 50)
    test.log(cfg.EV_PTR_REPAIRED, UNIT_ENGINE0)
    p.add("UPSET", "intake_wr_ptr", "1")
    p.add("CYCLES", 50)
    test.log(cfg.EV_PTR_REPAIRED, cfg.UNIT_INTAKE)
    p.add("UPSET", "sched_admit", "0")
    p.add("CYCLES", 50)
    test.log(cfg.EV_FSM_ILLEGAL, UNIT_SCHED)

    # -------------------------------------------------------------------------
    p.comment("watchdog armed for one held job, admitted alone")
    p.add("WAIT_SENT")
    test.wait_admitted_each(test.unlatched)
    p.write(m.REG_WATCHDOG, 8000)
    timed = test.new_job(0, 6, 3, FRESH)
    m.end_waiting(timed, test.tables, test.cache, m.TIMEOUT)
    test.hold([timed])
    test.push([timed])
    p.add("WAIT_ADMIT", test.jobs.index(timed), 1)
    p.write(m.REG_WATCHDOG, 0)
    batch = test.mixed(6, STEADY)
    test.push(batch)
    p.add("WAIT_RECORD", test.jobs.index(timed))
    test.release([timed])
    p.add("CYCLES", 400)
    test.log(m.EV_WATCHDOG, m.UNIT_RETRY)

    # -------------------------------------------------------------------------
    p.comment("buffer parity on the first load of a target, the others held at their reads")
    parity = test.new_job(0, 5, 0, RETAINED)
    m.parity_on_first_load(parity, test.tables, test.cache, 1)
    index = test.jobs.index(parity)
    first = sum(1 for r in parity.reads if r[0] == 0)
    test.hold([parity])
    test.push([parity])
    p.add("WAIT_READS", index, first)
    p.add("HOLDS", 0, len(test.jobs))
    p.add("WAIT_QUIET", index)
    test.release([parity])
    p.add("PARITY")
    p.add("RELEASES", 0, len(test.jobs))
    p.add("WAIT_READS", index, 2 * first)
    p.add("CYCLES", 200)
    test.log(m.EV_BUF_PARITY, m.UNIT_CWBUF)

    # -------------------------------------------------------------------------
    p.comment("second COMMIT under traffic")
    batch = test.mixed(4, STEADY)
    test.push(batch)
    tables = test.rewrite_under_traffic(2, 17)
    test.latch()
    test.commit(tables)

    # -------------------------------------------------------------------------
    p.comment("queue 12 aborted under traffic")
    for job in early_victim:
        p.add("WAIT_RECORD", test.jobs.index(job))
    batch = test.mixed(4, STEADY)
    test.push(batch)
    held = []
    for ptype in (0, 2):
        job = test.new_job(VICTIM, 1, ptype, WORN)
        m.end_waiting(job, test.tables, test.cache, m.ABORTED)
        held.append(job)
    loose = test.mixed(3, [VICTIM])
    for job in loose:
        job.may_stop = True
    queued = []
    for n in range(3):
        job = test.new_job(VICTIM, n, n % 4, FRESH)
        m.end_waiting(job, test.tables, test.cache, m.ABORTED)
        job.status_only = True
        queued.append(job)
    test.hold(held)
    test.hold(queued)
    test.push(held + loose + queued, latched=False)
    tail = test.mixed(4, STEADY)
    test.push(tail)
    test.wait_admitted_each(held)
    for job in held:
        p.add("WAIT_READS", test.jobs.index(job), len(job.reads))
    p.add("WAIT_RETURNED", test.jobs.index(loose[0]), 1)
    p.add("SNAPSHOT", VICTIM)
    p.write(m.REG_QUEUE_ABORT, 1 << VICTIM)
    p.read(m.REG_QUEUE_ENABLE, test.enable_mask() & ~(1 << VICTIM))
    refused = test.reject(test.new_job(VICTIM, 0, 0, None), m.QUEUE_DISABLED)
    test.push([refused], latched=False)
    p.add("WAIT_SENT")
    p.add("CYCLES", 2000)
    test.release(held)
    test.release(queued)
    test.poll(m.REG_ABORT_DONE, 1 << VICTIM, 1 << VICTIM, 4000)
    p.write(m.REG_ABORT_DONE, 1 << VICTIM)
    p.read(m.REG_QUEUE_ABORT, 0, 1 << VICTIM)
    test.log()

    p.comment("queue 12 enabled again")
    p.write(m.REG_QUEUE_ENABLE, test.enable_mask())
    again = test.mixed(3, [VICTIM]) + test.mixed(4, STEADY)
    test.push(again)

    # -------------------------------------------------------------------------
    p.comment("every slot held at once after the traffic")
    p.add("WAIT_IDLE")
    test.log()
    test.poll(m.REG_STATUS, 0, cfg.STATUS_SLOTS)
    p.write(m.REG_QCFG + 4 * 17, 4 | (16 << 16))
    last = [test.job([0, 5][n % 2], n % 8, 0, FRESH) for n in range(m.NUM_SLOTS)]
    test.hold(last)
    test.push(last)
    test.poll(m.REG_STATUS, m.NUM_SLOTS << 8, cfg.STATUS_SLOTS, 4000)
    test.release(last)

    # -------------------------------------------------------------------------
    p.add("WAIT_IDLE")
    test.poll(m.REG_STATUS, 0, cfg.STATUS_SLOTS)
    p.read(m.REG_BANK_USE, 0)
    p.read(m.REG_ABORT_DONE, 0)
    p.read(m.REG_QUEUE_ABORT, 0)
    test.counters(STEADY)
    mask = 0
    for q in QUEUES:
        mask |= 1 << q
    p.add("COUNT_RECORDS", f"{mask:08x}")
    test.log()
    p.add("EVENTS_MIN", m.EV_DMA_ERROR, m.UNIT_OUTPUT, 2)
    p.add("EVENTS_MIN", m.EV_RING_WRITE_ERR, m.UNIT_OUTPUT, 1)
    p.write(m.REG_CTRL, 0)
    test.poll(m.REG_STATUS, cfg.STATUS_DISABLED, cfg.STATUS_SLOTS | cfg.STATUS_DISABLED)

    test.note = f"{len(test.jobs)} jobs, stall level {STALL_LEVELS[step % 3]}, reads {LATENCIES[(step // 3) % 3]} cycles"


# =============================================================================
# Entry
# =============================================================================

DEFAULT_SEED = 51


def build(name):
    """top_soak_mixed runs on its own seed, top_soak_mixed_sN on seed N."""
    match = re.fullmatch(r"top_soak_mixed(?:_s(\d+))?", name)
    if not match:
        raise SystemExit(f"unknown test {name}")
    seed = int(match.group(1)) if match.group(1) else DEFAULT_SEED
    test = SoakTest(name, seed)
    test_soak_mixed(test)
    return test


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of the soak test")
    parser.add_argument("test", help="top_soak_mixed, or top_soak_mixed_sN for seed N")
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    test = build(args.test)
    test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
