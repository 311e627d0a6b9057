#!/usr/bin/env python3
# =============================================================================
# lsh_upset_tests.py : traffic and upset lists of the control-upset tests
# =============================================================================

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402

# =============================================================================
# Targets, shared with dv/topupset/lsh_topupset.sv
# =============================================================================

SLOT = 1
ISSUE = 2
ASSEMBLER = 3
PEEK = 4
ADMIT = 5
DECODE = 6
LOAD = 7
STAGE = 8
RECORDS = 9
WRITER = 10
QUEUE_PTR = 11
QFIFO_PTR = 12

# state bit of each one-hot FSM, bit 0 being its idle state
RETRY_PKG = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "retry", "lsh_retry_pkg.sv")


def slot_phases():
    """Every phase that the slot encoding names, read from its package."""
    phases = {}
    with open(RETRY_PKG) as handle:
        for line in handle:
            found = re.search(r"localparam logic \[PHASE_W-1:0\] PH_(\w+) = \d+'b([01]+);", line)
            if found:
                phases[found.group(1).lower()] = found.group(2)[::-1].index("1")
    if "idle" not in phases or phases["idle"] != 0:
        raise ValueError("no idle phase in bit 0 of " + RETRY_PKG)
    return phases


SLOT_STATES = slot_phases()
ISSUE_STATES = {"idle": 0, "table": 1, "expect": 2, "emit": 3}
ASSEMBLER_STATES = {"head": 0, "body": 1}
PEEK_STATES = {"idle": 0, "read": 1, "deliver": 2}
ADMIT_STATES = {"idle": 0, "wait": 1, "pop": 2}
DECODE_STATES = {"idle": 0, "run": 1, "drain": 2, "report": 3}
LOAD_STATES = {"idle": 0, "read": 1, "tail": 2, "drain": 3}
STAGE_STATES = {"free": 0, "fill": 1, "check": 2, "staged": 3, "drain": 4}
RECORD_STATES = {"idle": 0, "held": 1, "flight": 2, "settle": 3}
WRITER_STATES = {"idle": 0, "data": 1}

# pointer copies of lsh_dup_ptrs
POINTER_COPIES = {"wr_ptr_copy_a": 0, "wr_ptr_copy_b": 1, "rd_ptr_copy_a": 2, "rd_ptr_copy_b": 3, "count": 4}

# a hold on this job index tells the upset module that the run has ended
END_MARK_JOB = 2559

# sub of a slot or stage-issue upset that waits for a neighbor stage, and of
# an assembler upset whose packet must be a neighbor read
NEIGHBOR = 1

DRAIN_INTERVAL = 2000
CYCLES_PER_JOB = 1800

# Jobs whose queue is aborted while they load take the queues above the
# traffic's, and a page type whose first stage is a hard read. The dead cells
# keep such a job from ever writing data, whenever the abort lands.
ABORT_QUEUES = list(range(8, 32))
ABORT_PAGE_TYPE = 2
ABORT_PROFILE = 2


# =============================================================================
# Test builder
# =============================================================================


class UpsetTest(top.TopTest):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.upsets = []
        self.aborts = []

    def upset(self, target, state=0, index=0, sub=0, gap=1500):
        self.upsets.append((target, index, sub, state, gap))

    def walk(self, target, states, index=0, sub=0, gap=1500):
        """One upset per state, the busy states first and the idle state last."""
        for state in sorted(states.values(), key=lambda s: (s == 0, s)):
            self.upset(target, state, index, sub, gap)

    def aborted_at_load(self, queue):
        """A job that the testbench aborts, with its queue, once it loads into an engine."""
        job = self.new_job(queue, ABORT_PROFILE, ABORT_PAGE_TYPE, top.DEAD)
        assert self.cache.lookup(job.desc) is None
        m.end_waiting(job, self.tables, self.cache, m.ABORTED)
        self.aborts.append(len(self.jobs) - 1)
        return job

    def run_traffic(self, count, queues, nand=(40, 800), abort_every=0, limit=12, traffic=None):
        p = self.program
        abort_queues = ABORT_QUEUES if abort_every else []
        self.setup(queues=queues + abort_queues, ring_log2=4)
        (traffic or top.mixed_jobs)(self, count, queues)
        p.add("BP", 1)
        p.add("NAND", *nand)
        p.add("LIMIT", limit)
        if abort_every:
            # A job to be aborted follows every abort_every jobs of the traffic,
            # each on the next spare queue. The limit holds the traffic back,
            # so these jobs are sent all through the run and no queue holds two.
            traffic = list(self.jobs)
            for first in range(0, count, abort_every):
                self.send(traffic[first : first + abort_every])
                self.send([self.aborted_at_load(abort_queues[len(self.aborts) % len(abort_queues)])])
        else:
            self.send(self.jobs)
        # the event log holds 16 entries, so it is read empty while the upsets run
        for _ in range(count * CYCLES_PER_JOB // DRAIN_INTERVAL):
            p.add("CYCLES", DRAIN_INTERVAL)
            p.add("DRAIN")
        p.add("WAIT_IDLE")
        p.add("DRAIN")
        p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
        p.read(m.REG_BANK_USE, 0)
        if self.aborts:
            # the testbench enables every aborted queue again once ABORT_DONE is set
            enabled = sum(1 << q for q in queues + abort_queues)
            p.add("POLL", f"{m.REG_QUEUE_ENABLE:04x}", f"{enabled:08x}", "ffffffff", 2000)
            p.read(m.REG_ABORT_DONE, 0)
            p.read(m.REG_QUEUE_ABORT, 0)
        # completions per queue; the failure and iteration counts move with CTRL_FAULT
        for q, (done, _, _, _) in sorted(m.queue_counters(self.jobs).items()):
            p.read(m.REG_QCOUNT + 16 * q, done)
        p.add("HOLD", END_MARK_JOB)
        self.finish(counters=False)

    def write(self, out_dir):
        super().write(out_dir)
        with open(os.path.join(out_dir, "upsets.txt"), "w") as handle:
            for target, index, sub, state, gap in self.upsets:
                handle.write(f"{target} {index} {sub} {state} {gap}\n")
            handle.write("-1 0 0 0 0\n")
        with open(os.path.join(out_dir, "aborts.txt"), "w") as handle:
            for job in self.aborts:
                handle.write(f"{job}\n")
            handle.write("-1\n")
        # No upset test commits other tables, so the final ones hold for every job.
        with open(os.path.join(out_dir, "neighbor_stages.txt"), "w") as handle:
            for n, job in enumerate(self.jobs):
                stages = self.tables.retry[job.desc.ptype]
                mask = sum(1 << k for k, stage in enumerate(stages) if stage.nbr)
                if mask:
                    handle.write(f"{n} {mask}\n")
            handle.write("-1 0\n")


# =============================================================================
# Tests
# =============================================================================


def test_retry(test):
    """Every slot phase, twice, and every state of the stage issue."""
    # A slot recovers only after an upset, so its recovery phase is upset
    # straight after a queued slot is, as a second fault on that job.
    recover = SLOT_STATES.get("recover")
    others = {name: state for name, state in SLOT_STATES.items() if name != "recover"}
    for _ in range(2):
        for state in sorted(others.values(), key=lambda s: (s == 0, s)):
            if state == SLOT_STATES["queued"] and recover is not None:
                test.upset(SLOT, state, gap=0)
                test.upset(SLOT, recover)
            else:
                test.upset(SLOT, state)
    test.walk(ISSUE, ISSUE_STATES)
    test.run_traffic(100, list(range(8)))


def test_engine(test):
    """Decode and load FSMs and the Q FIFO pointers of both engines."""
    for engine in range(top.ENGINES):
        test.walk(DECODE, DECODE_STATES, index=engine)
        test.walk(LOAD, LOAD_STATES, index=engine)
        for copy in POINTER_COPIES.values():
            test.upset(QFIFO_PTR, 0, engine, copy)
    # A load drains only after a stop, so a job is aborted as it loads after
    # every two jobs of the traffic.
    test.run_traffic(110, list(range(8)), abort_every=2, limit=4)


def test_front(test):
    """Queue pointers, intake peek, scheduler admission and assembler."""
    for queue in range(4):
        for copy in POINTER_COPIES.values():
            test.upset(QUEUE_PTR, 0, queue, copy, gap=400)
    test.walk(PEEK, PEEK_STATES)
    test.walk(ADMIT, ADMIT_STATES)
    test.walk(ASSEMBLER, ASSEMBLER_STATES)
    test.run_traffic(90, list(range(4)))


def test_output(test):
    """Staging buffers of both engines, record FSM and AXI writer."""
    for engine in range(top.ENGINES):
        for buffer in range(2):
            test.walk(STAGE, STAGE_STATES, index=engine, sub=buffer)
    test.walk(RECORDS, RECORD_STATES)
    test.walk(WRITER, WRITER_STATES)
    test.run_traffic(100, list(range(8)))


TESTS = {
    "topupset_retry": (test_retry, 41),
    "topupset_engine": (test_engine, 42),
    "topupset_front": (test_front, 43),
    "topupset_output": (test_output, 44),
}


# engine unload FSM, a target of dv/topupset/lsh_topupset_unload.sv
UNLOAD = 13
UNLOAD_STATES = {"idle": 0, "read": 1, "drain": 2}


def test_unload(test):
    """Unload FSMs of both engines, each state twice."""
    for _ in range(2):
        for engine in range(top.ENGINES):
            test.walk(UNLOAD, UNLOAD_STATES, index=engine)
    test.run_traffic(100, list(range(8)))


TESTS["topupset_unload"] = (test_unload, 45)


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one control-upset test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = TESTS[args.test]
    test = UpsetTest(args.test, seed)
    build(test)
    test.write(args.out)
    print(f"{args.test}: {len(test.jobs)} jobs, {len(test.upsets)} upsets")
    return 0


# =============================================================================
# Register block upsets
# =============================================================================

# idle states of other units, upset beside the register block and changing no job
REGS_COMPANIONS = ((WRITER, 0), (RECORDS, 0), (ADMIT, 0))


def test_regs(test, count=90, queues=tuple(range(8))):
    """Register block FSMs under traffic, upset by dv/topupset/lsh_topupset_regs.sv.

    Both banks hold the same tables and no two jobs share a history-cache
    entry, so the COMMITs among the upsets change no job and every record must
    equal the model's.
    """
    queues = list(queues)
    for target, state in REGS_COMPANIONS:
        test.upset(target, state)
    p = test.program
    test.setup(queues=queues, ring_log2=4)
    for addr, data in test.tables.banked_writes():
        p.write(addr, data)
    top.mixed_jobs(test, count, queues)
    keys = {(job.desc.cache_index(), job.desc.cache_tag()) for job in test.jobs}
    if len(keys) != len(test.jobs):
        raise ValueError("two jobs share a history-cache entry, so a COMMIT could change one")
    p.add("BP", 1)
    p.add("NAND", 40, 800)
    p.add("LIMIT", 12)
    test.send(test.jobs)
    for _ in range(count * CYCLES_PER_JOB // DRAIN_INTERVAL):
        p.add("CYCLES", DRAIN_INTERVAL)
        p.add("DRAIN")
    p.add("WAIT_IDLE")
    p.add("DRAIN")
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    p.read(m.REG_BANK_USE, 0)
    p.add("HOLD", END_MARK_JOB)
    test.finish()


TESTS["topupset_regs"] = (test_regs, 45)


# =============================================================================
# Codeword buffer upsets
# =============================================================================

# Hold FSM of each engine lane of the codeword buffer, a target of
# dv/topupset/lsh_topupset_cwbuf.sv. Sense packets of full length never keep
# an engine read waiting long enough for its hold, so the traffic does not
# reach the active state, which the buffer's unit test upsets instead.
CWBUF_HOLD = 20
CWBUF_HOLD_STATES = {"idle": 0, "wait": 1}


def test_cwbuf(test):
    """Hold FSM of both engine lanes of the codeword buffer, three times each,
    and the Q FIFO pointer copies of engine 1 beside them."""
    for _ in range(3):
        for engine in range(top.ENGINES):
            test.walk(CWBUF_HOLD, CWBUF_HOLD_STATES, index=engine)
    for copy in POINTER_COPIES.values():
        test.upset(QFIFO_PTR, 0, 1, copy)
    test.run_traffic(100, list(range(8)))


TESTS["topupset_cwbuf"] = (test_cwbuf, 45)



# =============================================================================
# First-pass engine upsets
# =============================================================================

# Targets of dv/topupset/lsh_topupset_bf.sv. Sub 1 on a decode upset asks for
# the job that the previous decode upset returned, as its second fault.
BF_DECODE = 21
BF_LOAD = 22
BF_UNLOAD = 23
BF_WALK = 24
BF_DECODE_STATES = {"idle": 0, "syndrome": 1, "gap": 2, "iterate": 3, "drain": 4, "done": 5}
BF_UNLOAD_STATES = {"idle": 0, "read": 1, "flush": 2}
BF_WALK_STATES = {"idle": 0, "clear": 1, "read": 2, "finish": 3}

# The load's drain state is left out, as the traffic sends no stop and no
# buffer parity error.
BF_LOAD_STATES = {"idle": 0, "issue": 1, "wait": 2}

BF_QUEUES = list(range(8))
BF_SHARE = 0.8
BF_WALK_ROUNDS = 6
BF_ROUND_JOBS = 10


def fp_traffic_end(test, count):
    """Log drains while the upsets run, then the idle checks and the end mark."""
    p = test.program
    for _ in range(count * CYCLES_PER_JOB // DRAIN_INTERVAL):
        p.add("CYCLES", DRAIN_INTERVAL)
        p.add("DRAIN")
    p.add("WAIT_IDLE")
    p.add("DRAIN")
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    p.read(m.REG_BANK_USE, 0)
    top.poll_unusable(p, 0)
    for q, (done, _, _, _) in sorted(m.queue_counters(test.jobs).items()):
        p.read(m.REG_QCOUNT + 16 * q, done)
    p.add("HOLD", END_MARK_JOB)
    test.finish(counters=False)


def test_bf(test, count=160):
    """Decode, load and unload FSMs of the first-pass engine under mixed traffic."""
    busy = ((BF_DECODE, BF_DECODE_STATES), (BF_LOAD, BF_LOAD_STATES), (BF_UNLOAD, BF_UNLOAD_STATES))
    for _ in range(2):
        for target, states in busy:
            for state in sorted(s for s in states.values() if s):
                test.upset(target, state)

    # a decode fault and then a second one on the same job
    test.upset(BF_DECODE, BF_DECODE_STATES["iterate"], gap=0)
    test.upset(BF_DECODE, BF_DECODE_STATES["iterate"], sub=1)

    for target in (BF_DECODE, BF_LOAD, BF_UNLOAD):
        test.upset(target, 0)

    p = test.program
    top.fp_setup(test, BF_QUEUES, ring_log2=4)
    top.fp_mixed_jobs(test, count, BF_QUEUES, share=BF_SHARE)
    p.add("BP", 1)
    p.add("NAND", 40, 800)
    p.add("LIMIT", 16)
    test.send(test.jobs)
    fp_traffic_end(test, count)


def test_bf_walk(test):
    """Column walk FSM of the first-pass engine, upset in the walk of each enable."""
    for state in ("read", "clear", "finish", "read", "read"):
        test.upset(BF_WALK, BF_WALK_STATES[state], gap=3000)
    test.upset(BF_WALK, 0)

    # The code table is written again, unchanged, while the block is disabled,
    # so the enable that follows walks it and no job of the model changes.
    p = test.program
    top.fp_setup(test, BF_QUEUES, ring_log2=4)
    p.add("BP", 1)
    p.add("NAND", 40, 800)
    p.add("LIMIT", 12)
    for _ in range(BF_WALK_ROUNDS):
        batch = top.fp_mixed_jobs(test, BF_ROUND_JOBS, BF_QUEUES)
        test.send(batch)
        p.add("WAIT_IDLE")
        p.add("DRAIN")
        p.write(m.REG_CTRL, 0)
        p.add("POLL", f"{m.REG_STATUS:04x}", "00000001", "00000001", 2000)
        for addr, data in test.tables.code_writes():
            p.write(addr, data)
        p.write(m.REG_CTRL, 1)
        top.poll_unusable(p, 0)
    test.send(top.fp_mixed_jobs(test, BF_ROUND_JOBS, BF_QUEUES))
    fp_traffic_end(test, BF_ROUND_JOBS)


TESTS["topupset_bf"] = (test_bf, 46)
TESTS["topupset_bf_walk"] = (test_bf_walk, 47)

if __name__ == "__main__":
    sys.exit(main())
