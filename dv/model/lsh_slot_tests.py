#!/usr/bin/env python3
# =============================================================================
# lsh_slot_tests.py : sense data across the jobs of one slot
# =============================================================================

import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_top_tests import DEAD, FRESH, WORN  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
TB_PACKAGE = os.path.join(HERE, "..", "top", "lsh_tb_pkg.sv")
CASES = os.path.join(HERE, "..", "tests", "cases")


def tb_constant(name):
    """An integer localparam of the testbench package."""
    with open(TB_PACKAGE) as handle:
        found = re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+)\s*;", handle.read())
    if found is None:
        raise ValueError(f"no localparam int {name} in {TB_PACKAGE}")
    return int(found.group(1))


def read_cases(name):
    """Rows of words of a case file, comments left out."""
    rows = []
    with open(os.path.join(CASES, name)) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if words:
                rows.append(words)
    if not rows:
        raise ValueError(f"no case in {name}")
    return rows


def capped_profiles(tables, cap=2):
    tables.profiles = [m.default_profile(cap) for _ in range(m.NUM_PROFILES)]


def slots_used(program, count):
    program.add("POLL", f"{m.REG_STATUS:04x}", f"{count << 8:08x}", "00003f00", 2000)


# =============================================================================
# Late copy after the slot's epoch has come round
# =============================================================================

HARD = m.Stage(0, 0, 0, 0)
WALK_OFFSETS = [0, -6, 6, -12, 12, -18, 18, -24, 24, -30, 30, -36, 36, -42, 42, -48]


def decoded_at_once(job):
    return job.status == m.OK and job.decodes == 1


def walk_lengths(stages):
    """Stage counts of the walking jobs that fail the given number of stages."""
    full, rest = divmod(stages, m.MAX_STAGES)
    return [m.MAX_STAGES] * full + ([rest] if rest else [])


def test_sense_epoch_wrap(test):
    """Copies of a finished job's packet that arrive in a later job's stage of the slot.

    Every slot but one is held by a job whose read is never answered, so the
    jobs below share the last slot. In each case of sense_epoch_wrap.txt job
    A reads one hard read and ends OK, walking jobs fail the stages between,
    and job C then starts the slot's stage the case names. A second packet of
    A's read arrives while C's own read is held back. It must be dropped as
    stale, and C must decode its own codeword.
    """
    p = test.program
    epochs = 1 << tb_constant("TID_EPOCH_W")
    cases = [(name, int(stages)) for name, stages in read_cases("sense_epoch_wrap.txt")]
    for name, stages in cases:
        assert 1 <= stages < epochs, name

    # one retry table for each walk length, page type 0 being the hard read
    lengths = sorted({n for _, stages in cases for n in walk_lengths(stages - 1)})
    assert len(lengths) < len(test.tables.retry), lengths
    test.tables.retry[0] = [HARD]
    ptype_of = {}
    for ptype, length in enumerate(lengths, start=1):
        test.tables.retry[ptype] = [m.Stage(o, 0, 0, 0) for o in WALK_OFFSETS[:length]]
        ptype_of[length] = ptype
    capped_profiles(test.tables)
    test.setup(queues=[0, 1, 2, 3])

    p.comment("every slot but one held at its hard read")
    held = [test.run(test.new_job(n % 4, n % 8, 0, FRESH)) for n in range(m.NUM_SLOTS - 1)]
    for job in held:
        p.add("HOLD", test.jobs.index(job))
    test.send(held)
    for job in held:
        p.add("WAIT_READS", test.jobs.index(job), 1)
    p.read(m.REG_STATUS, len(held) << 8, 0x3F00)

    slot = m.SenseSlot()
    events = []
    notes = []
    for name, stages in cases:
        p.comment(f"case {name}: job A ends OK, its copy kept back")
        first = test.job_where(0, 0, 0, [FRESH], decoded_at_once, copy=(0, 0, m.COPY_RELEASE))
        a = test.jobs.index(first)
        test.send([first])
        p.add("WAIT_RECORDS", a, 1)
        epoch_a = slot.start_stage([0])
        events.append(slot.packet(epoch_a, 0)[2])

        p.comment(f"{stages - 1} failed stages in the same slot")
        for length in walk_lengths(stages - 1):
            job = test.run(test.new_job(1, 1, ptype_of[length], DEAD))
            assert job.status == m.UNCORRECTABLE and job.decodes == length, top.status_text(job)
            test.send([job])
            p.add("WAIT_RECORDS", test.jobs.index(job), 1)
            p.add("SAME_SLOT", a, test.jobs.index(job))
            for _ in range(length):
                events.append(slot.packet(slot.start_stage([0]), 0)[2])

        p.comment("job C starts the next stage, and A's copy arrives before C's read")
        last = test.job_where(2, 2, 0, [FRESH], decoded_at_once)
        c = test.jobs.index(last)
        p.add("HOLD", c)
        test.send([last])
        p.add("WAIT_READS", c, 1)
        p.add("SAME_SLOT", a, c)
        p.add("COPY_SEND", a)
        p.add("CYCLES", 100)
        p.add("RELEASE", c)
        p.add("WAIT_RECORDS", c, 1)
        slots_used(p, len(held))
        p.add("CYCLES", 50)
        epoch_c = slot.start_stage([0])
        events.append(slot.packet(epoch_a, 0)[2])
        events.append(slot.packet(epoch_c, 0)[2])
        notes.append(f"{name} {stages}")

    # the slot's packets in arrival order
    events = [e for e in events if e is not None]
    assert events == [m.EV_SENSE_STALE] * len(cases), events
    test.drain_log([(code, m.UNIT_ASSEMBLER) for code in events])
    p.read(m.REG_ERR_COUNT, len(events))

    p.comment("the held jobs end")
    for job in held:
        p.add("RELEASE", test.jobs.index(job))
    test.finish()
    test.note = f"stages from A's stage to C's ({', '.join(notes)}) of {epochs} epochs"


# =============================================================================
# Late copy after many short stages
# =============================================================================

COPY_LATE_NAND = (1, 4)

# page types of the failing jobs, three of sixteen stages and one of fifteen
COPY_LATE_WALK = [1, 1, 1, 2]
COPY_LATE_TABLES = {1: 16, 2: 15}


def test_sense_copy_late(test):
    """A copy of a finished job's packet that arrives after 64 fast stages of its slot.

    Every slot but one is held by a job whose read is never answered. In each
    case of sense_copy_late.txt job A ends OK in the last slot, four jobs on
    pages that never decode fail 63 stages there, and job C then issues its
    hard read in the same slot. A second copy of A's packet, with the TID that
    A's read command carried, arrives while C's read is held back. It reaches
    the port well within the lost-read limit of its read, so it must be
    dropped as stale and C must decode its own codeword.
    """
    p = test.program
    test.tables.retry[0] = [HARD]
    for ptype, length in COPY_LATE_TABLES.items():
        test.tables.retry[ptype] = [m.Stage(o, 0, 0, 0) for o in WALK_OFFSETS[:length]]
    walk = sum(COPY_LATE_TABLES[ptype] for ptype in COPY_LATE_WALK)
    capped_profiles(test.tables)
    test.setup(queues=[0, 1, 2, 3])
    p.add("NAND", *COPY_LATE_NAND)

    p.comment("every slot but one held at its hard read")
    held = [test.run(test.new_job(n % 4, n % 8, 0, FRESH)) for n in range(m.NUM_SLOTS - 1)]
    for job in held:
        p.add("HOLD", test.jobs.index(job))
    test.send(held)
    for job in held:
        p.add("WAIT_READS", test.jobs.index(job), 1)
    p.read(m.REG_STATUS, len(held) << 8, 0x3F00)

    events = []
    notes = []
    for name, seed in read_cases("sense_copy_late.txt"):
        test.rng = np.random.default_rng(int(seed))
        p.comment(f"case {name}: job A ends OK, its copy kept back")
        first = test.job_where(0, 0, 0, [FRESH], decoded_at_once, copy=(0, 0, m.COPY_RELEASE))
        a = test.jobs.index(first)
        p.add("MARK")
        test.send([first])
        p.add("WAIT_RECORDS", a, 1)

        p.comment(f"{walk} failed stages in the same slot")
        for ptype in COPY_LATE_WALK:
            job = test.run(test.new_job(1, 1, ptype, DEAD))
            length = COPY_LATE_TABLES[ptype]
            assert job.status == m.UNCORRECTABLE and job.decodes == length, top.status_text(job)
            test.send([job])
            p.add("WAIT_RECORDS", test.jobs.index(job), 1)
            p.add("SAME_SLOT", a, test.jobs.index(job))

        p.comment("job C issues its hard read, and A's copy arrives before C's packet")
        last = test.job_where(2, 2, 0, [FRESH], decoded_at_once)
        assert not np.array_equal(first.info, last.info), name
        c = test.jobs.index(last)
        p.add("HOLD", c)
        test.send([last])
        p.add("WAIT_READS", c, 1)
        p.add("SAME_SLOT", a, c)
        p.add("COPY_SEND", a)
        p.add("WITHIN", m.READ_LOST_CYCLES)
        p.add("CYCLES", 100)
        p.add("RELEASE", c)
        p.add("WAIT_RECORDS", c, 1)
        slots_used(p, len(held))
        p.add("CYCLES", 50)

        # a copy within the lost-read limit of its read is stale (section 5.3)
        events.append(m.EV_SENSE_STALE)
        notes.append(name)

    test.drain_log([(code, m.UNIT_ASSEMBLER) for code in events])
    p.read(m.REG_ERR_COUNT, len(events))

    p.comment("the held jobs end")
    for job in held:
        p.add("RELEASE", test.jobs.index(job))
    test.finish()
    test.note = f"copy of A after {walk + 1} stages of its slot ({', '.join(notes)})"


# =============================================================================
# Short first packet of a stage
# =============================================================================

SHORT_STAGE = m.Stage(0, 1, 3, 1)

# A fixed read latency returns a stage's packets in the order of its reads,
# so the hard read's packet is the stage's first.
SHORT_NAND_LATENCY = 200


def test_sense_short_first(test):
    """A stage whose hard read returns a short packet before its two strobes.

    Each case of sense_short_first.txt runs one job of a one-stage table with
    strobe code 1. A fresh case takes a slot that no job has held since
    power-up, the first of them right after reset and bring-up, and each
    later one holds the slot of the case before with a job whose reads are
    never answered. A reused case runs a job to its end in the slot first.
    The job must end SENSE_ERROR with SENSE_MALFORMED alone in the log.
    """
    p = test.program
    test.tables.retry[0] = [SHORT_STAGE]
    capped_profiles(test.tables)
    test.setup(queues=[0, 1])
    p.add("NAND", SHORT_NAND_LATENCY, SHORT_NAND_LATENCY)

    held = []
    fresh_cases = 0
    logged = 0
    notes = []
    for name, beats, kind, seed in read_cases("sense_short_first.txt"):
        beats = int(beats)
        assert 1 <= beats < m.PACKET_BEATS and kind in ("fresh", "reused"), name
        test.rng = np.random.default_rng(int(seed))
        p.comment(f"case {name}: {beats}-beat hard read in a {kind} slot")

        if kind == "fresh" and fresh_cases > 0:
            holder = test.run(test.new_job(1, 0, 0, FRESH))
            p.add("HOLD", test.jobs.index(holder))
            test.send([holder])
            p.add("WAIT_READS", test.jobs.index(holder), 1)
            held.append(holder)
        earlier = None
        if kind == "reused":
            earlier = test.run(test.new_job(1, 1, 0, WORN))
            test.send([earlier])
            p.add("WAIT_RECORDS", test.jobs.index(earlier), 1)
            slots_used(p, len(held))

        job = test.run(test.new_job(0, 2, 0, FRESH, malformed=(0, 0, beats)))
        assert job.status == m.SENSE_ERROR and len(job.reads) == 3, top.status_text(job)
        events = m.sense_events(job)
        assert events == [m.EV_SENSE_MALFORMED], events
        n = test.jobs.index(job)
        test.send([job])
        p.add("WAIT_RECORDS", n, 1)
        if earlier is None:
            p.add("FRESH_SLOT", n)
            fresh_cases += 1
        else:
            p.add("SAME_SLOT", test.jobs.index(earlier), n)
        slots_used(p, len(held))
        p.add("CYCLES", 50)
        logged += len(events)
        test.drain_log([(code, m.UNIT_ASSEMBLER) for code in events])
        p.read(m.REG_ERR_COUNT, logged)
        # entries left by a failed check stay out of the next case
        p.add("DRAIN")
        notes.append(f"{name} {beats} beats")

    p.comment("the held jobs end")
    for job in held:
        p.add("RELEASE", test.jobs.index(job))
    test.finish()
    test.note = "; ".join(notes)


TESTS = {
    "top_sense_epoch_wrap": (test_sense_epoch_wrap, 101),
    "top_sense_short_first": (test_sense_short_first, 102),
    "top_sense_copy_late": (test_sense_copy_late, 104),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one slot test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = TESTS[args.test]
    test = top.TopTest(args.test, seed)
    build(test)
    test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
