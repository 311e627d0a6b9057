#!/usr/bin/env python3
# =============================================================================
# lsh_rb_event_tests.py : rebuild stops, faults, grants and latency
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_rb_tests as rb  # noqa: E402
import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_top_tests import DEAD, FRESH, WORN  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

# Page type 2 starts with a hard read at offset 0, so fresh members match at
# their first stage from a hit or a miss alike, and a restarted member walk
# reads exactly what the first one read. Profile 3 caps the dead walk at 8.
PTYPE = 2
PROFILE = 3
MEMBER_CELLS = [(FRESH, 1)]

# the shortest read latency leaves time to hold a read once it is issued
NAND_MIN = 200
NAND_MAX = 400

# time for the last walk decodes of the waiters to end
WAIT_SETTLE = 30000

# events of the bound module, with the action first
EV_ABORT_XOR = 1
EV_ABORT_FINAL = 2
EV_WDOG_XOR = 3
EV_WDOG_FINAL = 4
EV_FLIP = 5
EV_FLIP_FINAL = 6
EV_UPSET_OWNER = 7
EV_UPSET_OWNER_FINAL = 8
EV_UPSET_RETRY = 9
EV_UPSET_PASS = 10
EV_UPSET_RETRY_FINAL = 11

# job index that marks the end of the program
END_MARK_JOB = 2558

# event code of an illegal FSM encoding
CODE_FSM_ILLEGAL = 1

ACCUM_ROWS = 132
LAST_ROW = ACCUM_ROWS - 1
PARITY_GROUPS = 32

# =============================================================================
# Test builder
# =============================================================================


class EventTest(rb.RebuildTest):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.events = []
        self.checks = []
        self.grants = []
        self.latency = []

    def write(self, out_dir):
        super().write(out_dir)
        with open(os.path.join(out_dir, "rb_events.txt"), "w") as handle:
            for event in self.events:
                handle.write(" ".join(str(v) for v in event) + "\n")
            handle.write("-1 0 0 0 0 0\n")
        with open(os.path.join(out_dir, "rb_checks.txt"), "w") as handle:
            for job in self.checks:
                n = self.jobs.index(job)
                handle.write(
                    f"{n} {job.status} {job.iters} {job.stage} {job.decodes} {job.stalls} "
                    f"{job.members} {job.mdecodes} {int(job.restarted)}\n"
                )
            handle.write("-1 0 0 0 0 0 0 0 0\n")
        with open(os.path.join(out_dir, "rb_grants.txt"), "w") as handle:
            for group in self.grants:
                handle.write(f"{len(group)} " + " ".join(str(self.jobs.index(j)) for j in group) + "\n")
            handle.write("0\n")
        with open(os.path.join(out_dir, "rb_latency.txt"), "w") as handle:
            for job in self.latency:
                handle.write(f"{self.jobs.index(job)}\n")
            handle.write("-1\n")

    def index(self, job):
        return self.jobs.index(job)

    def finish(self, counters=True, irq=True):
        super().finish(counters=counters, irq=irq)
        # a hold on an index no job uses marks the end for the bound module
        self.program.add("HOLD", END_MARK_JOB)

    # -------------------------------------------------------------------------
    # jobs
    # -------------------------------------------------------------------------

    def rebuild_job(self, queue, smap, own=0, cuts=(), stop=None, final=None, profile=PROFILE):
        """A dead job whose fresh members each match at their first stage, rebuilt as staged_rebuild gives."""
        saved = dict(self.cache.entries)
        job = self.stripe_job(queue, profile, PTYPE, smap, own, settings=MEMBER_CELLS, accept=first_stage_rebuild)
        self.cache.entries = saved
        return staged_rebuild(self, job, cuts, stop, final)

    def waiting_job(self, queue, smap, status, own=0, profile=PROFILE):
        """A dead job that ends with status while it waits for the accumulator."""
        saved = dict(self.cache.entries)
        job = self.stripe_job(queue, profile, PTYPE, smap, own, settings=MEMBER_CELLS, accept=first_stage_rebuild)
        self.cache.entries = saved
        walk_only(self, job)
        job.status = status
        return job

    def bystanders(self, queues, count=3):
        """Plain jobs of other queues, decoded in their walk beside the rebuild."""
        jobs = []
        for n in range(count):
            setting = [FRESH, WORN][n % 2]
            place = self.random_places(1)[0]
            job = self.plain_job(queues[n % len(queues)], n % 8, n % 3, setting, place)
            self.run(job)
            jobs.append(job)
        return jobs

    # -------------------------------------------------------------------------
    # program steps
    # -------------------------------------------------------------------------

    def hold_at_member(self, job, reads_after_walk=1):
        """Send a rebuild job and hold its reads once the given member read is out."""
        p = self.program
        n = self.index(job)
        self.send([job])
        p.add("WAIT_READS", n, job.walk_reads + reads_after_walk)
        p.add("HOLD", n)

    def wait_walks(self, jobs):
        """Wait until every job has issued its walk and its last decode has ended."""
        for job in jobs:
            self.program.add("WAIT_READS", self.index(job), job.walk_reads)
        self.program.add("CYCLES", WAIT_SETTLE)

    def abort_done(self, queue):
        p = self.program
        p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << queue:08x}", f"{1 << queue:08x}", 4000)
        p.write(m.REG_ABORT_DONE, 1 << queue)
        p.write(m.REG_QUEUE_ENABLE, sum(1 << q for q in self.enabled))


def first_stage_rebuild(job):
    return job.status == m.REBUILT and all(len(w.runs) == 1 for w in job.member_walks)


# =============================================================================
# Model of stopped and restarted rebuilds
# =============================================================================


def walk_only(test, job):
    """The job's own walk, which fails, with its record fields and no rebuild."""
    job.desc.rebuild = 0
    m.run_job(job, test.tables, test.cache)
    job.desc.rebuild = 1
    if job.status not in (m.UNCORRECTABLE, m.CRC_MISMATCH):
        raise RuntimeError(f"walk of job {job.desc.tag} ends {top.status_text(job)}")
    job.walk_reads = len(job.reads)
    return job


def staged_rebuild(test, job, cuts=(), stop=None, final=None):
    """A rebuild whose passes end early, from the model's member walks.

    Each cut (k, decoded) ends a pass while member k is in hand: with its
    decode counted (a fault in its XOR pass) or with only its first stage
    issued. A cut restarts the rebuild from its first member, and the last
    cut ends the job with stop when stop is given. final replaces the
    outcome of the final pass (an event after the final write began, or an
    accumulator corrupted past its parity).
    """
    tables, cache = test.tables, test.cache
    walk_only(test, job)
    run = max(r[0] for r in job.reads) + 1
    members, data_count = m.stripe_members(tables.stripe[job.desc.smap], job.desc)
    passes = list(cuts) + ([] if stop is not None else [None])
    accumulator = None
    for number, cut in enumerate(passes):
        accumulator = None
        for k, entry in enumerate(members):
            member = m.member_view(job, entry)
            job.members += 1
            job.member_runs.append((run, entry.channel, entry.die))
            if cut is not None and cut == (k, False):
                # the first stage is issued and never decoded, and its entry stays
                scratch = m.HistoryCache()
                scratch.entries = dict(cache.entries)
                reads = m.walk_member(member, entry, data_count, tables, scratch, run)[1]
                job.reads += [r for r in reads if r[0] == run]
                run += 1
                break
            walk, reads, info, iters = m.walk_member(member, entry, data_count, tables, cache, run)
            if not walk.matched or len(walk.runs) != 1:
                raise RuntimeError(f"member {k} of job {job.desc.tag} does not match at its first stage")
            job.mdecodes += 1
            job.reads += reads
            job.member_walks.append(walk)
            job.iters = iters
            run += 1
            accumulator = info.copy() if accumulator is None else accumulator ^ info
            if cut is not None and k == cut[0]:
                break
        if cut is None:
            break
        if stop is not None and number == len(passes) - 1:
            job.status = stop
            job.data = None
            return job
        job.restarted = True
    job.data = accumulator
    job.status = m.REBUILT
    if final is not None:
        job.status = final
        job.data = None
    if not m.lsh_code.crc_ok(accumulator):
        raise RuntimeError("a rebuilt accumulator without a matching CRC")
    return job


# =============================================================================
# Grant order
# =============================================================================


def test_rb_grant(test):
    """Waiters of several queues, two and then three of them in one queue.

    The owner is held at its first member read while the waiters walk and
    fail, so every waiter is waiting when the owner ends. The bound module
    checks the order of the first member reads against the round robin of
    the specification, from the slots seen on the read commands, and the
    number of rebuilds each waiter waited behind. Queue 3 is granted once
    alone before each group, so the slot it was granted last is known.
    """
    p = test.program
    test.set_map(0, test.random_places(3), 2)
    queues = list(range(8))
    top.fp_setup(test, queues=queues, ring_log2=5)
    p.add("NAND", NAND_MIN, NAND_MAX)

    def group(owner_queue, waiter_queues):
        p.comment(f"queue 3 alone, then waiters of queues {waiter_queues} behind queue {owner_queue}")
        test.send_alone(test.rebuild_job(3, 0))
        owner = test.rebuild_job(owner_queue, 0)
        test.hold_at_member(owner)
        waiters = [test.rebuild_job(q, 0) for q in waiter_queues]
        test.send(waiters)
        test.wait_walks(waiters)
        p.add("READS_EQ", test.index(owner), owner.walk_reads + 1)
        p.add("RELEASE", test.index(owner))
        p.add("WAIT_IDLE")
        test.grants.append([owner] + waiters)

    group(0, [3, 1, 3, 5, 6])
    group(5, [3, 0, 3, 2, 6, 3, 4, 7, 6])
    test.finish()
    test.note = rb.rebuild_note(test)


# =============================================================================
# Stops
# =============================================================================


def test_rb_stops(test):
    """Abort and watchdog of waiting jobs and of the owner, at each place the owner can be.

    Each case runs alone, with plain jobs of other queues beside it that
    must end as the model gives. A job waiting for the accumulator has its
    watchdog held. REBUILD_WDOG ends an owner whose member read never
    returns, with WATCHDOG off, and the next waiter is then granted.
    """
    p = test.program
    test.set_map(0, test.random_places(3), 2)
    test.set_map(1, test.random_places(4), 3)
    test.set_map(2, test.random_places(5), 4)
    queues = [0, 1, 2, 3, 4, 5, 6]
    top.fp_setup(test, queues=queues, ring_log2=5)
    p.add("NAND", NAND_MIN, NAND_MAX)

    def quiet(expected):
        p.add("WAIT_IDLE")
        p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 4000)
        test.drain_log(expected)

    p.comment("abort of a job waiting for the accumulator")
    owner = test.rebuild_job(0, 1)
    test.hold_at_member(owner)
    waiting = test.waiting_job(1, 0, m.ABORTED)
    test.send([waiting] + test.bystanders([5, 6]))
    test.wait_walks([waiting])
    p.write(m.REG_QUEUE_ABORT, 1 << 1)
    p.add("WAIT_RECORDS", test.index(waiting), 1)
    p.add("READS_EQ", test.index(waiting), waiting.walk_reads)
    test.abort_done(1)
    p.add("RELEASE", test.index(owner))
    quiet([])

    p.comment("WATCHDOG is held while a job waits longer than its limit")
    p.write(m.REG_WATCHDOG, 40000)
    owner = test.rebuild_job(2, 1)
    test.hold_at_member(owner)
    waiting = test.rebuild_job(3, 0)
    test.send([waiting])
    test.wait_walks([waiting])
    p.add("CYCLES", 40000)
    p.add("RELEASE", test.index(owner))
    quiet([])
    p.write(m.REG_WATCHDOG, 0)

    p.comment("abort of the owner in a member stage")
    owner = test.rebuild_job(2, 1, cuts=[(1, False)], stop=m.ABORTED)
    test.hold_at_member(owner, 2)
    test.send(test.bystanders([5, 6]))
    p.add("CYCLES", 2000)
    p.write(m.REG_QUEUE_ABORT, 1 << 2)
    p.add("WAIT_RECORDS", test.index(owner), 1)
    p.add("RELEASE", test.index(owner))
    test.abort_done(2)
    quiet([(m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])

    p.comment("REBUILD_WDOG expiry of the owner in a member stage")
    p.write(m.REG_REBUILD_WDOG, 30000)
    owner = test.rebuild_job(3, 1, cuts=[(1, False)], stop=m.TIMEOUT)
    test.hold_at_member(owner, 2)
    p.add("WAIT_RECORDS", test.index(owner), 1)
    p.add("RELEASE", test.index(owner))
    quiet([(m.EV_WATCHDOG, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])
    p.write(m.REG_REBUILD_WDOG, 0xFFFFFFFF)

    p.comment("abort during the XOR pass of the second member")
    owner = test.rebuild_job(4, 2, cuts=[(1, True)], stop=m.ABORTED)
    test.events.append((EV_ABORT_XOR, test.index(owner), 1, 0, 0, 0))
    test.send([owner] + test.bystanders([5, 6]))
    p.add("WAIT_RECORDS", test.index(owner), 1)
    test.abort_done(4)
    quiet([])

    p.comment("REBUILD_WDOG expiry during the XOR pass of the third member")
    owner = test.rebuild_job(4, 2, cuts=[(2, True)], stop=m.TIMEOUT)
    test.events.append((EV_WDOG_XOR, test.index(owner), 2, 0, 0, 0))
    test.send([owner] + test.bystanders([5, 6]))
    p.add("WAIT_RECORDS", test.index(owner), 1)
    quiet([(m.EV_WATCHDOG, m.UNIT_RETRY)])

    p.comment("abort during the final write: the write completes REBUILT")
    owner = test.rebuild_job(0, 1)
    test.events.append((EV_ABORT_FINAL, test.index(owner), 0, 0, 0, 0))
    test.send([owner] + test.bystanders([5, 6]))
    p.add("WAIT_RECORDS", test.index(owner), 1)
    test.abort_done(0)
    quiet([])

    p.comment("REBUILD_WDOG expiry during the final write: the write completes REBUILT")
    owner = test.rebuild_job(1, 2)
    test.events.append((EV_WDOG_FINAL, test.index(owner), 0, 0, 0, 0))
    test.send([owner] + test.bystanders([5, 6]))
    p.add("WAIT_RECORDS", test.index(owner), 1)
    quiet([(m.EV_WATCHDOG, m.UNIT_RETRY)])

    p.comment("a member read that never returns, WATCHDOG off: REBUILD_WDOG frees the accumulator")
    p.write(m.REG_REBUILD_WDOG, 40000)
    owner = test.rebuild_job(0, 2, cuts=[(0, False)], stop=m.TIMEOUT)
    test.hold_at_member(owner)
    waiters = [test.rebuild_job(1, 0), test.rebuild_job(5, 1)]
    test.send(waiters)
    p.add("WAIT_RECORDS", test.index(owner), 1)
    p.add("WAIT_RECORDS", test.index(waiters[0]), 2)
    p.add("READS_EQ", test.index(owner), owner.walk_reads + 1)
    p.add("RELEASE", test.index(owner))
    test.grants.append([owner] + waiters)
    quiet([(m.EV_WATCHDOG, m.UNIT_RETRY), (m.EV_SENSE_STALE, m.UNIT_ASSEMBLER)])
    p.write(m.REG_REBUILD_WDOG, 0xFFFFFFFF)

    test.finish()
    test.note = rb.rebuild_note(test)


# =============================================================================
# Faults
# =============================================================================


def test_rb_faults(test):
    """Accumulator parity errors and control upsets of the rebuild, once, twice and in the final write.

    The bound module flips accumulator bits and deposits illegal encodings
    at the points named by each event. A restart walks every member again
    from its first stage, so the record counts both passes. Plain jobs run
    beside every case and must end as the model gives.
    """
    p = test.program
    test.set_map(0, test.random_places(3), 2)
    test.set_map(1, test.random_places(4), 1)
    test.set_map(2, test.random_places(5), 4)
    queues = [0, 1, 2, 3, 4, 5, 6]
    top.fp_setup(test, queues=queues, ring_log2=5)
    p.add("NAND", 40, NAND_MAX)
    parity = (m.EV_BUF_PARITY, m.UNIT_OUTPUT)
    output_fsm = (CODE_FSM_ILLEGAL, m.UNIT_OUTPUT)
    retry_fsm = (CODE_FSM_ILLEGAL, m.UNIT_RETRY)

    def case(comment, owner, events, logged, checked=False):
        p.comment(comment)
        n = test.index(owner)
        for event in events:
            test.events.append((event[0], n) + tuple(event[1:]))
        if checked:
            test.checks.append(owner)
        test.send([owner] + test.bystanders([5, 6]))
        p.add("WAIT_IDLE")
        test.drain_log(logged)

    row = int(test.rng.integers(0, LAST_ROW))
    bit = int(test.rng.integers(0, 256))
    case("one parity error in the second member's XOR pass: restart",
         test.rebuild_job(0, 1, cuts=[(1, True)]), [(EV_FLIP, 0, row, bit, -1)], [parity])
    case("parity errors in both passes: BUF_PARITY",
         test.rebuild_job(1, 1, cuts=[(1, True), (1, True)], stop=m.BUF_PARITY),
         [(EV_FLIP, 0, row, bit, -1), (EV_FLIP, 1, row, bit, -1)], [parity, parity])
    case("a parity error in the final write: BUF_PARITY at once",
         test.rebuild_job(2, 2, final=m.BUF_PARITY), [(EV_FLIP_FINAL, 0, LAST_ROW, bit, -1)], [parity],
         checked=True)

    group = int(test.rng.integers(0, PARITY_GROUPS))
    case("two flips of one parity group in one row: REBUILD_CRC",
         test.rebuild_job(3, 2, final=m.REBUILD_CRC), [(EV_FLIP, 2, row, group, group + PARITY_GROUPS)], [])

    case("the owner register upset in the second member's XOR pass: restart",
         test.rebuild_job(0, 2, cuts=[(1, True)]), [(EV_UPSET_OWNER, 1, 0, 0, 0)], [output_fsm])
    case("the owner register upset in both passes: CTRL_FAULT",
         test.rebuild_job(1, 1, cuts=[(1, True), (2, True)], stop=m.CTRL_FAULT),
         [(EV_UPSET_OWNER, 1, 0, 0, 0), (EV_UPSET_OWNER, 4, 0, 0, 0)], [output_fsm, output_fsm])
    case("the owner register upset in the final write: CTRL_FAULT at once",
         test.rebuild_job(2, 1, final=m.CTRL_FAULT), [(EV_UPSET_OWNER_FINAL, 0, 0, 0, 0)], [output_fsm],
         checked=True)
    case("the XOR pass state upset: restart",
         test.rebuild_job(3, 1, cuts=[(2, True)]), [(EV_UPSET_PASS, 2, 0, 0, 0)], [output_fsm])

    case("the retry sequencer's rebuild state upset in the second member's XOR pass: restart",
         test.rebuild_job(4, 2, cuts=[(1, True)]), [(EV_UPSET_RETRY, 1, 0, 0, 0)], [retry_fsm])
    case("the rebuild state upset in both passes: CTRL_FAULT",
         test.rebuild_job(0, 1, cuts=[(0, True), (1, True)], stop=m.CTRL_FAULT),
         [(EV_UPSET_RETRY, 0, 0, 0, 0), (EV_UPSET_RETRY, 2, 0, 0, 0)], [retry_fsm, retry_fsm])
    case("the rebuild state upset in the final write: CTRL_FAULT at once",
         test.rebuild_job(1, 2, final=m.CTRL_FAULT), [(EV_UPSET_RETRY_FINAL, 0, 0, 0, 0)], [retry_fsm],
         checked=True)
    test.finish()
    test.note = rb.rebuild_note(test)


# =============================================================================
# Tables and queue enables
# =============================================================================


def test_rb_tables(test):
    """Tables rewritten and committed while a rebuild runs, and a waiting job's queue disabled.

    The owner is held at a member read while every banked table is written
    to the other bank with another map and another first-stage offset, and
    committed under traffic. The owner's later members must still read the
    places and offsets of its own bank, and a STRIPE write to that bank is
    refused while it holds it.
    """
    p = test.program
    test.set_map(0, test.random_places(4), 3)
    test.set_map(1, test.random_places(3), 1)
    queues = [0, 1, 2, 3, 5, 6]
    top.fp_setup(test, queues=queues, ring_log2=5)
    p.add("NAND", NAND_MIN, NAND_MAX)

    p.comment("COMMIT under traffic while the owner walks its members")
    owner = test.rebuild_job(0, 0)
    test.hold_at_member(owner)
    before = test.bystanders([5, 6], 4)
    test.send(before)
    p.add("WAIT_SENT")
    p.add("CYCLES", 500)
    old_map = list(test.tables.stripe[0])
    test.set_map(0, test.random_places(4), 2)
    test.tables.retry[PTYPE][0] = m.Stage(2, 0, 0, 0)
    rb.commit_tables(test)
    p.write(m.WIN_STRIPE, old_map[0].word(), m.RESP_SLVERR)
    after = [test.rebuild_job(1, 0), test.rebuild_job(2, 1)] + test.bystanders([5, 6], 4)
    test.send(after)
    p.add("WAIT_SENT")
    p.add("CYCLES", 5000)
    p.add("RELEASE", test.index(owner))
    p.add("WAIT_IDLE")
    p.write(m.WIN_STRIPE, old_map[0].word())

    p.comment("a queue disabled while it holds a waiting job")
    owner = test.rebuild_job(0, 1)
    test.hold_at_member(owner)
    waiting = test.rebuild_job(3, 0)
    test.send([waiting])
    test.wait_walks([waiting])
    p.write(m.REG_QUEUE_ENABLE, sum(1 << q for q in queues if q != 3))
    refused = test.reject(test.plain_job(3, 0, 0, FRESH, test.random_places(1)[0]), m.QUEUE_DISABLED)
    test.send([refused])
    p.add("WAIT_RECORDS", test.index(refused), 1)
    p.add("RELEASE", test.index(owner))
    p.add("WAIT_RECORDS", test.index(waiting), 1)
    p.write(m.REG_QUEUE_ENABLE, sum(1 << q for q in queues))
    test.finish()
    test.note = rb.rebuild_note(test)


# =============================================================================
# Latency
# =============================================================================


def test_rb_latency(test, jobs_per_size=3):
    """Rebuild latency of stripes of 4, 8 and 16 entries, each job alone."""
    p = test.program
    sizes = (4, 8, 16)
    for smap, size in enumerate(sizes):
        test.set_map(smap, test.random_places(size), size - 1)
    top.fp_setup(test, queues=[0, 1, 2], ring_log2=4)
    p.add("NAND", 50, 400)
    for smap, size in enumerate(sizes):
        p.comment(f"stripes of {size} entries")
        for n in range(jobs_per_size):
            job = test.rebuild_job(n, smap)
            test.latency.append(job)
            test.send_alone(job)
    test.finish()
    test.note = rb.rebuild_note(test)


# =============================================================================
# Registry
# =============================================================================

TESTS = {
    "top_rb_grant": (test_rb_grant, 91),
    "top_rb_stops": (test_rb_stops, 92),
    "top_rb_faults": (test_rb_faults, 93),
    "top_rb_tables": (test_rb_tables, 94),
    "top_rb_latency": (test_rb_latency, 95),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one rebuild event test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = TESTS[args.test]
    test = EventTest(args.test, seed)
    build(test)
    test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
