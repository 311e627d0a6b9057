#!/usr/bin/env python3
# =============================================================================
# lsh_nbr_tests.py : directed neighbor-stage tests of the top level
# =============================================================================

import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_coupling as cp  # noqa: E402
import lsh_system as m  # noqa: E402

# lsh_top_tests imports this module at run time, so every use of it and of
# lsh_upset_tests stays inside a function.

# =============================================================================
# Channel and tables
# =============================================================================

PAGE_MAP = cp.PageMap()
STRONG = cp.Coupling("coupled_worn", m.CellSetting("worn", 0.3, 0), 8.0)
MILD = cp.Coupling("coupled_fresh", m.CellSetting("fresh", 0.0, 0), 8.0)
RETAINED = cp.Coupling("coupled_retained", m.CellSetting("retained", 0.1, 8), 10.0)

# stage 0 of page type 0 fails on this channel and stage 1 decodes
WALKING = cp.Coupling("coupled_walking", m.CellSetting("worn", 0.3, 0), 11.0)

# tables 12 to 15 belong to page type 3, which a TLC page map never names
NEIGHBOR_TABLE = {0: 12, 1: 13, 2: 14}

# first cache index of the coupled blocks, above every index of new_job
BLOCK_INDEX_BASE = 0x800
BLOCK_WORDLINES = 2
NEIGHBOR_OFFSETS = {(0, 0): 0, (1, 0): 2, (2, 2): -2, (1, 1): 0, (0, 1): 0, (2, 0): 0}
NEIGHBOR_BITS = {(2, 2): 1, (1, 0): 1}

LATE = 3000
FAR = 40
FSM_ILLEGAL = 1


def neighbor_stage(offset, code, step, nptype, ptype):
    return m.Stage(offset, code, step, 0, nbr=1, nptype=nptype, tsel=1, llr_table=NEIGHBOR_TABLE[ptype])


def plain_stage(offset, code, step, llr_class):
    return m.Stage(offset, code, step, llr_class)


def program_neighbor_table(tables, stage, ptype, coupling):
    """The neighbor table that a stage names, from the channel statistics.

    The bins under neighbor bit 1 take half the values of those under bit 0,
    so that every record shows whether the neighbor bit reached the mapper.
    The statistics alone give both halves nearly the same values.
    """
    pair = tables.pair(ptype, stage.nptype)
    values = cp.stage_tables(coupling, stage, stage.nptype, pair.offset)[0]
    tables.llr[stage.llr_table] = values[:4] + [int(v / 2) for v in values[:4]]


def neighbor_tables(test, coupling=STRONG, retry=None, nbits=None):
    """Stage 0 of page types 0 to 2 reads a neighbor, page type 3 keeps plain stages.

    Page types 0 and 1 read the page type 0 of the wordline above, so a
    victim of each on one wordline shares its aggressor page.
    """
    tables = test.tables
    tables.neighbor = PAGE_MAP.pairs(NEIGHBOR_OFFSETS, NEIGHBOR_BITS if nbits is None else nbits)
    if retry is None:
        retry = [
            [neighbor_stage(0, 1, 4, 0, 0), plain_stage(0, 3, 4, 3), plain_stage(-8, 3, 5, 3)],
            [neighbor_stage(0, 1, 4, 0, 1), plain_stage(-6, 3, 5, 3), plain_stage(-12, 1, 5, 1)],
            [neighbor_stage(0, 0, 0, 2, 2), plain_stage(0, 1, 4, 1), plain_stage(4, 3, 4, 3)],
            # page type 3 has no tables of its own left, so its stages name page type 0's
            [m.Stage(0, 1, 4, 0, tsel=1, llr_table=1), m.Stage(-8, 3, 4, 0, tsel=1, llr_table=3)],
        ]
    tables.retry = retry
    for ptype in range(3):
        for stage in retry[ptype]:
            if stage.nbr:
                program_neighbor_table(tables, stage, ptype, coupling)
    return tables


# =============================================================================
# Coupled jobs
# =============================================================================


def block_address(number):
    """Channel, die and block of coupled block number, each on a cache index of its own."""
    channel = number % 16
    die = (number // 16) % 16
    block = (BLOCK_INDEX_BASE + number) ^ (channel << 8) ^ (die << 4)
    return channel, die, block


def new_block(test, coupling, first_wordline, wordlines, pages, alias=None):
    """A coupled block on a cache index of its own, or on the address of block alias.

    An alias holds other wordlines of the same block with a setting of its
    own, so jobs of two settings can share one cache entry.
    """
    blocks = test.__dict__.setdefault("blocks", [])
    if alias is None:
        channel, die, number = block_address(len(blocks))
    else:
        channel, die, number = alias.channel, alias.die, alias.block
    block = cp.CoupledBlock(channel, die, number, coupling, PAGE_MAP, first_wordline, wordlines)
    block.program(test.rng, test.tables.code, pages)
    blocks.append(block)
    return block


def place(test, block, queue, profile, page, noagg=0, opcode=m.OP_RECOVER, **extra):
    job = test.coupled_job(block, queue, profile, page, noagg=noagg, opcode=opcode)
    for key, value in extra.items():
        setattr(job, key, value)
    return job


def victim_where(test, queue, profile, ptype, accept, coupling=None, wordline=20, below=0, model=None, tries=40,
                 **extra):
    """A coupled job on a block of its own whose model outcome meets accept.

    The block holds the victim's wordline, the one above it and below more
    wordlines under it. A one-victim stage decodes only on the milder channel.
    """
    model = model or m.run_job
    coupling = coupling or (MILD if ptype == 2 else STRONG)
    page = PAGE_MAP.page(wordline, ptype)
    for _ in range(tries):
        block = new_block(test, coupling, wordline - below, BLOCK_WORDLINES + below, [page])
        job = place(test, block, queue, profile, page, **extra)
        trial = m.HistoryCache()
        trial.entries = dict(test.cache.entries)
        model(job, test.tables, trial)
        if accept(job):
            test.cache.entries = trial.entries
            return job
        test.jobs.pop()
        test.blocks.pop()
    raise RuntimeError(f"no coupled codeword of page type {ptype} met the condition")


def ok_at(stage):
    return lambda job: job.status == m.OK and job.stage == stage and job.decodes == 1


def walks_on(job):
    return job.status == m.OK and len(job.runs) >= 2 and not job.runs[0][1]


def stage_histogram(job, tables, stage, run, tracked):
    offsets, _, neighbor = m.stage_reads(job, tables, stage, run, tracked)
    bins = m.stage_bins(job, run, offsets, neighbor)
    return np.bincount(bins, minlength=8)


def unfolded_update(tracked, stage, histogram):
    """The tracked offset that a stage would give without the fold of its neighbor bins."""
    return m.tracked_update(tracked, dataclasses.replace(stage, nbr=0), histogram)


def outcome(job):
    return (job.status, job.iters, job.stage, job.decodes)


def flipped_nbit(test, job, pair_key):
    """The model outcome of a job with the no-aggressor bit of one pair flipped."""
    tables = test.tables.copy()
    pair = tables.neighbor[pair_key[0]][pair_key[1]]
    pair.nbit ^= 1
    trial = dataclasses.replace(job)
    trial.reads, trial.runs, trial.results = [], [], []
    m.run_job(trial, tables, m.HistoryCache())
    return outcome(trial)


def logged(test, events):
    """Expected ERR_COUNT and log contents after one case, as (code, unit) pairs."""
    p = test.program
    p.add("CYCLES", 400)
    test.logged += len(events)
    p.read(m.REG_ERR_COUNT, test.logged)
    test.drain_log(events)


def sense(codes):
    return [(code, m.UNIT_ASSEMBLER) for code in codes]


def alone(test, job):
    """Send one job, wait for it, and check its sense events."""
    p = test.program
    test.send([job])
    p.add("WAIT_IDLE")
    logged(test, sense(m.sense_events(job)))


def alone_in_order(test, job, place):
    """As alone, then check where the neighbor packet of the held-back run crossed the sense port."""
    alone(test, job)
    test.program.add("NBR_ORDER", test.jobs.index(job), job.late[0], place)


# =============================================================================
# Packet order, copies and stray strobe-7 packets
# =============================================================================


def test_packets(test):
    import lsh_top_tests as top

    p = test.program
    neighbor_tables(test)
    test.setup(queues=[0, 1, 2, 3])

    # a fixed latency returns the reads in issue order unless one is held back
    p.add("NAND", 100, 100)

    p.comment("neighbor packet first: the hard read of a one-victim stage is held back")
    alone_in_order(test, victim_where(test, 0, 0, 2, ok_at(0), late=(0, 0, LATE)), "first")

    p.comment("neighbor packet last, after three victim reads")
    alone_in_order(test, victim_where(test, 1, 1, 0, ok_at(0), late=(0, 7, LATE)), "last")

    p.comment("neighbor packet between the hard read and the held-back second strobe")
    alone_in_order(test, victim_where(test, 2, 2, 1, ok_at(0), late=(0, 2, LATE)), "between")

    p.comment("neighbor packet last in a one-victim stage")
    alone_in_order(test, victim_where(test, 3, 3, 2, ok_at(0), late=(0, 7, LATE)), "last")

    p.add("NAND", 20, 400)

    p.comment("neighbor packet repeated inside its stage")
    alone(test, victim_where(test, 0, 0, 0, ok_at(0), copy=(0, 7, m.COPY_STAGE)))

    p.comment("neighbor packet repeated while its stage decodes")
    alone(test, victim_where(test, 1, 0, 0, walks_on, coupling=WALKING, copy=(0, 7, m.COPY_DECODE)))

    p.comment("neighbor packet of stage 0 after stage 1 has issued")
    late_copy = victim_where(
        test, 2, 0, 0, walks_on, coupling=WALKING, copy=(0, 7, m.COPY_NEXT_STAGE), late=(1, 6, LATE)
    )
    n = test.jobs.index(late_copy)
    test.send([late_copy])
    p.add("WAIT_IDLE")
    p.add("WAIT_COPY", n)
    logged(test, sense(m.sense_events(late_copy)))

    p.comment("neighbor packet after its job has ended and the slot is free")
    ended = victim_where(test, 3, 0, 1, ok_at(0), copy=(0, 7, m.COPY_RELEASE))
    n = test.jobs.index(ended)
    test.send([ended])
    p.add("WAIT_IDLE")
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    p.add("COPY_SEND", n)
    logged(test, sense(m.sense_events(ended)))

    p.comment("strobe-7 packet in place of strobe 1 of a plain stage")
    plain = test.job_where(0, 0, 3, [top.WORN, top.FRESH], lambda j: j.status == m.OK, dup=(0, 1, 7))
    alone(test, plain)

    p.comment("strobe-7 packet in place of strobe 2 of a neighbor stage without an aggressor")
    alone(test, victim_where(test, 1, 0, 0, lambda j: j.status == m.OK, noagg=1, dup=(0, 2, 7)))

    p.comment("the neighbor read answered as a victim strobe the stage did not read")
    alone(test, victim_where(test, 2, 0, 2, lambda j: j.status is not None, dup=(0, 7, 5)))

    p.comment("traffic with neighbor and plain stages")
    traffic = neighbor_traffic(test, 16, [0, 1, 2, 3])
    p.add("BP", 1)
    test.send(traffic)
    test.finish()
    test.note = "; ".join(f"job {n} {top.status_text(j)}" for n, j in enumerate(test.jobs))


def neighbor_traffic(test, count, queues, share=0.5):
    """Coupled victims of page types 0 to 2 mixed with plain jobs of page type 3."""
    import lsh_top_tests as top

    jobs = []
    for n in range(count):
        queue = queues[n % len(queues)]
        profile = int(test.rng.integers(0, 8))
        if test.rng.random() < share:
            ptype = int(test.rng.integers(0, 3))
            coupling = [STRONG, MILD, RETAINED][n % 3]
            page = PAGE_MAP.page(20 + n % 7, ptype)
            block = new_block(test, coupling, PAGE_MAP.wordline(page), BLOCK_WORDLINES, [page])
            jobs.append(test.run(place(test, block, queue, profile, page)))
        else:
            setting = [top.FRESH, top.WORN, top.RETAINED][n % 3]
            jobs.append(test.run(test.new_job(queue, profile, 3, setting)))
    return jobs


# =============================================================================
# No aggressor, shared aggressors and pages read both ways
# =============================================================================


def nbit_matters(test, pair_key):
    def accept(job):
        return job.status == m.OK and outcome(job) != flipped_nbit(test, job, pair_key)

    return accept


def test_pages(test):
    import lsh_top_tests as top

    p = test.program
    neighbor_tables(test)
    test.setup(queues=[0, 1, 2, 3])
    p.add("NAND", 20, 400)

    p.comment("noagg set on a victim whose aggressor is programmed, nbit 0")
    alone(test, victim_where(test, 0, 0, 0, nbit_matters(test, (0, 0)), noagg=1))

    p.comment("noagg set, nbit 1")
    alone(test, victim_where(test, 1, 1, 1, nbit_matters(test, (1, 0)), noagg=1))

    p.comment("page + delta is 4,095, the last page, which is read")
    last_read = victim_where(test, 2, 2, 0, lambda j: j.status == m.OK, wordline=1364)
    assert neighbor_pages(last_read) == [4095], last_read.reads
    alone(test, last_read)

    p.comment("page + delta is 4,097, no aggressor, nbit 1")
    alone(test, victim_where(test, 3, 2, 2, nbit_matters(test, (2, 2)), coupling=STRONG, wordline=1364))

    p.comment("two victims of one aggressor page and that page's own job, in flight together")
    shared = shared_block(test)
    for job in shared:
        p.add("HOLD", test.jobs.index(job))
    test.send(shared)
    for job in shared:
        p.add("WAIT_READS", test.jobs.index(job), len(job.reads))
    for job in shared:
        p.add("RELEASE", test.jobs.index(job))
    p.add("WAIT_IDLE")
    logged(test, [])

    p.comment("deltas below the block on the other bank: page 3 reads page 0, page 1 has none")
    pairs = {(0, 0): m.NeighborPair(-3, 0, 0), (1, 0): m.NeighborPair(-2, 2, 1), (2, 2): m.NeighborPair(4095, -2, 0)}
    commit_pairs(test, pairs, 0)
    first_read = victim_where(test, 0, 4, 0, lambda j: j.status == m.OK, wordline=1, below=1)
    assert neighbor_pages(first_read) == [0], first_read.reads
    alone(test, first_read)
    alone(test, victim_where(test, 1, 5, 1, nbit_matters(test, (1, 0)), wordline=0))

    p.comment("page 2 + 4,095 leaves the block, and a 12-bit sum would name page 1")
    alone(test, victim_where(test, 2, 2, 2, nbit_matters(test, (2, 2)), coupling=STRONG, wordline=0))

    p.comment("page 4,094 - 4,096 and page 4,093 + 3 leave the block")
    pairs = {(2, 2): m.NeighborPair(-4096, 0, 1), (1, 0): m.NeighborPair(3, 0, 0)}
    commit_pairs(test, pairs, 1)
    alone(test, victim_where(test, 3, 2, 2, nbit_matters(test, (2, 2)), coupling=STRONG, wordline=1364))
    alone(test, victim_where(test, 0, 0, 1, nbit_matters(test, (1, 0)), wordline=1364))

    after = [test.run(test.new_job(n % 4, n % 8, 3, top.WORN)) for n in range(4)]
    test.send(after)
    test.finish()
    test.note = "; ".join(f"job {n} {top.status_text(j)} reads {len(j.reads)}" for n, j in enumerate(test.jobs))


def neighbor_pages(job):
    return [r.page for r in job.reads if r[1] == m.NEIGHBOR_STROBE]


def commit_pairs(test, pairs, bank):
    """NEIGHBOR entries changed on the inactive bank, which COMMIT then makes active."""
    p = test.program
    p.add("WAIT_IDLE")
    test.tables.neighbor = PAGE_MAP.pairs(NEIGHBOR_OFFSETS, NEIGHBOR_BITS)
    for (ptype, nptype), pair in pairs.items():
        test.tables.neighbor[ptype][nptype] = pair
    for addr, data in test.tables.banked_writes():
        p.write(addr, data)
    p.write(m.REG_COMMIT, 1)
    p.read(m.REG_STATUS, bank << 1, 0x2)
    test.cache.clear()


def shared_block(test, wordline=40, tries=20):
    """Victims of page types 0 and 1 on one wordline and the aggressor page above them.

    The three are admitted before any of them ends, so each misses the
    cache, and the block's cache entry is left unknown for later jobs.
    """
    low = PAGE_MAP.page(wordline, 0)
    middle = PAGE_MAP.page(wordline, 1)
    above = PAGE_MAP.page(wordline + 1, 0)
    for _ in range(tries):
        block = new_block(test, STRONG, wordline, 3, [low, middle, above])
        jobs = [place(test, block, q, q, page) for q, page in enumerate((low, middle, above))]
        for job in jobs:
            m.run_job(job, test.tables, m.HistoryCache())
        pages = [neighbor_pages(job) for job in jobs]
        if all(job.status == m.OK for job in jobs):
            assert pages[0] == pages[1] == [above] and pages[2] == [PAGE_MAP.page(wordline + 2, 0)], pages
            test.cache.invalidate(jobs[0].desc)
            return jobs
        del test.jobs[-3:]
        test.blocks.pop()
    raise RuntimeError("no shared-aggressor block decoded")


# =============================================================================
# Abort, watchdog, malformed packets and buffer parity
# =============================================================================


def test_events(test):
    import lsh_top_tests as top

    p = test.program
    neighbor_tables(test)
    test.setup(queues=[0, 1, 2, 3, 9])
    p.add("NAND", 20, 300)

    p.comment("abort while only the neighbor read is out")
    aborted = victim_where(
        test, 9, 0, 0, lambda j: True, model=lambda j, t, c: m.end_waiting(j, t, c, m.ABORTED), late=(0, 7, 12000)
    )
    n = test.jobs.index(aborted)
    test.send([aborted])
    p.add("WAIT_READS", n, len(aborted.reads))
    p.add("CYCLES", 4000)
    p.read(m.REG_STATUS, 1 << 8, 0x3F00)
    p.write(m.REG_QUEUE_ABORT, 1 << 9)
    p.add("WAIT_IDLE")
    p.comment("the slot stays allocated until the neighbor packet has returned")
    p.read(m.REG_STATUS, 1 << 8, 0x3F00)
    p.read(m.REG_ABORT_DONE, 0, 1 << 9)
    p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << 9:08x}", f"{1 << 9:08x}", 3000)
    p.write(m.REG_ABORT_DONE, 1 << 9)
    logged(test, sense([m.EV_SENSE_STALE]))

    p.comment("watchdog expiry while only the neighbor read is out")
    p.write(m.REG_WATCHDOG, 5000)
    timed = victim_where(
        test, 1, 1, 1, lambda j: True, model=lambda j, t, c: m.end_waiting(j, t, c, m.TIMEOUT), late=(0, 7, 12000)
    )
    test.send([timed])
    p.add("WAIT_IDLE")
    p.read(m.REG_STATUS, 1 << 8, 0x3F00)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 3000)
    p.write(m.REG_WATCHDOG, 0)
    logged(test, [(m.EV_WATCHDOG, m.UNIT_RETRY)] + sense([m.EV_SENSE_STALE]))

    p.comment("short and long neighbor packets")
    short = victim_where(test, 2, 2, 0, lambda j: j.status == m.SENSE_ERROR, malformed=(0, 7, 100))
    alone(test, short)
    long_packet = victim_where(test, 3, 3, 2, lambda j: j.status == m.SENSE_ERROR, malformed=(0, 7, 160))
    alone(test, long_packet)

    p.comment("one parity error: the reissue reads the neighbor again")
    once = victim_where(
        test, 0, 0, 1, ok_at(0), model=lambda j, t, c: m.parity_on_first_load(j, t, c, 1)
    )
    assert sum(r[1] == m.NEIGHBOR_STROBE for r in once.reads) == 2, once.reads
    test.send([once])
    p.add("PARITY")
    p.add("WAIT_IDLE")
    logged(test, [(m.EV_BUF_PARITY, m.UNIT_CWBUF)])

    p.comment("one parity error in a stage without an aggressor")
    bare = victim_where(
        test, 1, 1, 0, ok_at(0), model=lambda j, t, c: m.parity_on_first_load(j, t, c, 1), noagg=1
    )
    assert not any(r[1] == m.NEIGHBOR_STROBE for r in bare.reads)
    test.send([bare])
    p.add("PARITY")
    p.add("WAIT_IDLE")
    logged(test, [(m.EV_BUF_PARITY, m.UNIT_CWBUF)])

    p.comment("a second parity error on the reissued reads ends the job")
    twice = victim_where(
        test, 2, 2, 2, lambda j: True, model=lambda j, t, c: m.parity_on_first_load(j, t, c, 2)
    )
    assert twice.status == m.BUF_PARITY
    n = test.jobs.index(twice)
    test.send([twice])
    p.add("PARITY")
    p.add("WAIT_READS", n, len(twice.reads))
    p.add("PARITY")
    p.add("WAIT_IDLE")
    logged(test, [(m.EV_BUF_PARITY, m.UNIT_CWBUF)] * 2)

    after = neighbor_traffic(test, 8, [0, 1, 2, 3])
    test.send(after)
    test.finish()
    test.note = "; ".join(f"job {n} {top.status_text(j)}" for n, j in enumerate(test.jobs))


# =============================================================================
# Retry FSM upsets in a neighbor stage, in the shared build
# =============================================================================


def test_upsets(test):
    import lsh_top_tests as top

    p = test.program
    neighbor_tables(test)
    test.setup(queues=[0, 1, 2])
    p.add("NAND", 20, 300)

    p.comment("slot phase upset while only the neighbor read is out")
    job = victim_where(test, 0, 0, 0, ok_at(0), late=(0, 7, 6000))
    n = test.jobs.index(job)
    reads = len(job.reads)
    assert reads == 4
    test.send([job])
    p.add("WAIT_READS", n, reads)
    p.add("CYCLES", 2500)
    p.add("RESTART", n, reads)
    p.add("UPSET_SLOT", n)
    p.comment("the restart waits for the neighbor packet")
    p.add("CYCLES", 1000)
    p.add("READS_EQ", n, reads)
    p.add("WAIT_IDLE")
    logged(test, [(FSM_ILLEGAL, m.UNIT_RETRY)] + sense([m.EV_SENSE_STALE]))

    p.comment("a second slot upset in the restarted neighbor stage ends the job")
    twice = victim_where(test, 1, 1, 1, lambda j: True, model=lambda j, t, c: m.end_waiting(j, t, c, m.CTRL_FAULT))
    n = test.jobs.index(twice)
    reads = len(twice.reads)
    p.add("NAND", 3000, 3000)
    p.add("HOLD", n)
    test.send([twice])
    p.add("WAIT_READS", n, reads)
    p.add("RESTART", n, reads)
    p.add("UPSET_SLOT", n)
    p.add("RELEASE", n)
    p.add("WAIT_READS", n, 2 * reads)
    p.add("HOLD", n)
    p.add("UPSET_SLOT", n)
    p.add("WAIT_IDLE")
    p.add("RELEASE", n)
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    stale = sense([m.EV_SENSE_STALE] * reads)
    logged(test, [(FSM_ILLEGAL, m.UNIT_RETRY)] + stale + [(FSM_ILLEGAL, m.UNIT_RETRY)] + stale)
    p.add("NAND", 20, 300)

    p.comment("stage-issue upset while the commands of a neighbor stage are held back")
    issued = victim_where(test, 2, 2, 2, ok_at(0))
    p.add("RCMD_HOLD", 1)
    test.send([issued])
    p.add("UPSET_ISSUE")
    p.add("RCMD_HOLD", 0)
    p.add("WAIT_IDLE")
    logged(test, [(FSM_ILLEGAL, m.UNIT_RETRY)])

    after = neighbor_traffic(test, 6, [0, 1, 2])
    test.send(after)
    test.finish()
    test.note = "; ".join(f"job {n} {top.status_text(j)}" for n, j in enumerate(test.jobs))


# =============================================================================
# RETRY refusals and tables committed under traffic
# =============================================================================


def phase_tables(test, phase):
    """Tables of one phase: stage 0 of page types 0 to 2 moves between plain and neighbor."""
    tables = test.tables.copy()
    retry = [list(stages) for stages in tables.retry]
    if phase % 2:
        retry[0][0] = plain_stage(0, 3, 4, 3)
        retry[1][0] = neighbor_stage(2, 1, 5, 0, 1)
        retry[2][0] = plain_stage(0, 1, 4, 1)
    else:
        retry[0][0] = neighbor_stage(0, 1, 4, 0, 0)
        retry[1][0] = plain_stage(0, 3, 4, 3)
        retry[2][0] = neighbor_stage(0, 0, 0, 2, 2)
    retry[3] = [m.Stage(0, 1, 4, 0, tsel=1, llr_table=1), m.Stage(-8, 3, 4, 0, tsel=1, llr_table=3)]
    tables.retry = retry
    offsets = dict(NEIGHBOR_OFFSETS)
    offsets[(1, 0)] = 2 * phase
    offsets[(0, 0)] = -phase
    tables.neighbor = PAGE_MAP.pairs(offsets, {(2, 2): phase % 2})
    for ptype in range(3):
        for stage in retry[ptype]:
            if stage.nbr:
                program_neighbor_table(tables, stage, ptype, STRONG)
    return tables


def refused_retry_writes(test, tables):
    """RETRY words refused for a neighbor stage of more than three victim reads.

    Each refused word is preceded by a legal one for the same entry, and the
    next phase's jobs show that the legal word stayed.
    """
    p = test.program
    entry = {ptype: m.WIN_RETRY + 4 * 16 * ptype for ptype in range(3)}
    final = {ptype: tables.retry[ptype][0] for ptype in range(3)}

    p.comment("a plain six-strobe entry keeps its word when the flag is added")
    assert not final[0].nbr and final[0].strobe_code == 3
    p.write(entry[0], final[0].word())
    p.write(entry[0], final[0].word() | (1 << 16), m.RESP_SLVERR)
    p.write(entry[0], (final[0].word() & ~0x300) | (2 << 8) | (1 << 16), m.RESP_SLVERR)

    p.comment("a neighbor entry keeps two strobes when four or six are asked for")
    assert final[1].nbr and final[1].strobe_code == 1
    p.write(entry[1], final[1].word())
    p.write(entry[1], (final[1].word() & ~0x300) | (2 << 8), m.RESP_SLVERR)
    p.write(entry[1], (final[1].word() & ~0x300) | (3 << 8), m.RESP_SLVERR)

    p.comment("flag written with no strobes, then six strobes asked for")
    one_victim = dataclasses.replace(final[1], strobe_code=0, step=0)
    p.write(entry[2], one_victim.word())
    p.write(entry[2], dataclasses.replace(one_victim, strobe_code=3, step=4).word(), m.RESP_SLVERR)
    p.write(entry[2], final[2].word())


def test_tables(test):
    import lsh_top_tests as top

    p = test.program
    queues = [0, 1, 2, 3]
    test.tables = phase_tables(test, 0)
    test.setup(queues=queues, ring_log2=5)
    p.add("NAND", 20, 400)
    active = 1
    held_before = []
    phases = 3
    for phase in range(phases + 1):
        p.comment(f"batch {phase} on bank {active}")
        batch = []
        for n in range(6):
            ptype = (n + phase) % 3
            queue = queues[n % 4]
            profile = (n + 3 * phase) % 8
            page = PAGE_MAP.page(30 + n, ptype)
            block = new_block(test, [STRONG, MILD, RETAINED][n % 3], PAGE_MAP.wordline(page), BLOCK_WORDLINES, [page])
            batch.append(test.run(place(test, block, queue, profile, page)))
        batch += [test.run(test.new_job(queues[phase % 4], phase, 3, top.WORN))]
        held = batch[:2]
        for job in held:
            p.add("HOLD", test.jobs.index(job))
        test.send(batch)
        for job in batch:
            p.add("WAIT_READS", test.jobs.index(job), 1)

        p.comment("the previous batch lets go of the other bank")
        for job in held_before:
            p.add("RELEASE", test.jobs.index(job))
        inactive = active ^ 1
        p.add("POLL", f"{m.REG_BANK_USE:04x}", "00000000", f"{0x3F << (16 * inactive):08x}", 4000)
        if phase == phases:
            for job in held:
                p.add("RELEASE", test.jobs.index(job))
            break

        p.comment(f"bank {inactive} rewritten under traffic")
        new_tables = phase_tables(test, phase + 1)
        for addr, data in new_tables.banked_writes():
            p.write(addr, data)
        if phase == 0:
            refused_retry_writes(test, new_tables)
        p.write(m.REG_COMMIT, 1)
        p.read(m.REG_STATUS, inactive << 1, 0x2)
        test.tables = new_tables
        test.cache.clear()
        active = inactive

        p.comment("the bank that the held jobs latched refuses window writes")
        p.write(m.WIN_NEIGHBOR + 4 * (4 * 1 + 0), 0x3, m.RESP_SLVERR)
        p.write(m.WIN_RETRY + 4 * (16 * 0), plain_stage(0, 1, 4, 1).word(), m.RESP_SLVERR)
        held_before = held

    test.finish()
    keys = {(job.desc.cache_index(), job.desc.cache_tag()) for job in test.jobs}
    if len(keys) != len(test.jobs):
        raise ValueError("two jobs share a history-cache entry, so a COMMIT could change one")
    test.note = "; ".join(f"job {n} {top.status_text(j)} reads {len(j.reads)}" for n, j in enumerate(test.jobs))


# =============================================================================
# History cache after neighbor-stage successes
# =============================================================================


def history_tables(test):
    """Stage 0 never decodes, so every success is at stage 1 or later."""
    retry = [
        [plain_stage(FAR, 0, 0, 0), neighbor_stage(0, 1, 4, 0, 0), plain_stage(-6, 3, 5, 3)],
        [plain_stage(FAR, 0, 0, 0), neighbor_stage(0, 0, 4, 0, 1)],
        [plain_stage(FAR, 0, 0, 0), neighbor_stage(0, 1, 6, 2, 2)],
        [m.Stage(0, 1, 4, 0, tsel=1, llr_table=1)],
    ]
    neighbor_tables(test, retry=retry, nbits={(2, 2): 1})


def cached_job(test, block, queue, profile, page, accept, **extra):
    job = place(test, block, queue, profile, page, **extra)
    trial = m.HistoryCache()
    trial.entries = dict(test.cache.entries)
    m.run_job(job, test.tables, trial)
    if not accept(job):
        test.jobs.pop()
        return None
    test.cache.entries = trial.entries
    return job


def moves_offset(test, stage_index):
    """OK at a neighbor stage, from a cache miss, with a new tracked offset."""

    def accept(job):
        if not (job.status == m.OK and job.stage == stage_index and test.cache.lookup(job.desc) is None):
            return False
        stage = test.tables.retry[job.desc.ptype][stage_index]
        histogram = stage_histogram(job, test.tables, stage, len(job.runs) - 1, 0)
        return m.tracked_update(0, stage, histogram) != 0

    return accept


def folded_differs(test, stage_index):
    """OK at the neighbor stage, with a fold that changes the tracked offset."""

    def accept(job):
        if not (job.status == m.OK and job.stage == stage_index):
            return False
        hit = test.cache.lookup(job.desc)
        tracked = hit[1] if hit else 0
        stage = test.tables.retry[job.desc.ptype][stage_index]
        histogram = stage_histogram(job, test.tables, stage, len(job.runs) - 1, tracked)
        return m.tracked_update(tracked, stage, histogram) != unfolded_update(tracked, stage, histogram)

    return accept


def chain(test, ptype, accepts, couplings, noagg=0, wordline=60, tries=30):
    """Jobs on one block address, run one after another, each meeting its accept.

    Job k sits on wordline wordline + 2k with couplings[k].
    """
    import lsh_top_tests as top

    p = test.program
    for _ in range(tries):
        saved = dict(test.cache.entries)
        jobs = []
        first = None
        for k, accept in enumerate(accepts):
            page = PAGE_MAP.page(wordline + 2 * k, ptype)
            block = new_block(test, couplings[k], wordline + 2 * k, BLOCK_WORDLINES, [page], alias=first)
            first = first or block
            job = cached_job(test, block, k % 3, (k + ptype) % 8, page, accept, noagg=noagg)
            if job is None:
                break
            jobs.append((job, test.cache.lookup(job.desc)))
        if len(jobs) == len(accepts):
            for job, entry in jobs:
                p.comment(f"job {test.jobs.index(job)}: {top.status_text(job)}, cache entry after it {entry}")
                alone(test, job)
            return [job for job, _ in jobs]
        test.cache.entries = saved
        del test.jobs[len(test.jobs) - len(jobs):]
        del test.blocks[test.blocks.index(first):]
    raise RuntimeError(f"no chain of page type {ptype} met its conditions")


def test_history(test):
    import lsh_top_tests as top

    p = test.program
    history_tables(test)
    test.setup(queues=[0, 1, 2])
    p.add("NAND", 20, 400)

    p.comment("a three-victim neighbor stage moves the tracked offset, which the next job reads at")
    first = chain(test, 0, [moves_offset(test, 1), ok_at(1)], [STRONG, STRONG])
    entry = test.cache.lookup(first[0].desc)

    p.comment("the same with no aggressor and nbit 1, where only the fold sees the bins")
    chain(test, 2, [folded_differs(test, 1), lambda j: j.status == m.OK], [MILD, MILD], noagg=1, wordline=70)

    p.comment("a one-victim neighbor stage keeps the tracked offset, though its step is not 0")

    def unmoved(job):
        if not (job.status == m.OK and job.stage == 1 and test.cache.lookup(job.desc) is None):
            return False
        stage = test.tables.retry[1][1]
        histogram = stage_histogram(job, test.tables, stage, 1, 0)
        return histogram[1] + histogram[5] != histogram[0] + histogram[4]

    chain(test, 1, [unmoved, ok_at(1)], [MILD, MILD], wordline=80)
    test.finish()
    test.note = f"first entry {entry}; " + "; ".join(
        f"job {n} {top.status_text(j)}" for n, j in enumerate(test.jobs)
    )


# =============================================================================
# Throughput with a quarter of the stages reading a neighbor
# =============================================================================

USE_CASE_ITERATIONS = 8.0
SOFT_NEIGHBOR_LIGHT = cp.Coupling("soft_neighbor_light", m.CellSetting("soft_light", 0.21, 3), 8.0)
SOFT_NEIGHBOR_HEAVY = cp.Coupling("soft_neighbor_heavy", m.CellSetting("soft_heavy", 0.23, 3), 8.0)


def test_throughput(test, count=48):
    """The soft workload of top_throughput with every fourth job on a neighbor stage.

    Plain jobs take page type 1's three-bit stage and neighbor jobs a
    three-victim neighbor stage on page type 0. Each job takes the heavier
    setting of its kind while the model's mean so far is below eight.
    """
    import lsh_top_tests as top

    tables = test.tables
    retry = [list(r) for r in tables.retry]
    retry[0] = [neighbor_stage(0, 1, 4, 0, 0), plain_stage(-6, 3, 5, 3)]
    neighbor_tables(test, coupling=SOFT_NEIGHBOR_LIGHT, retry=retry)
    queues = [0, 1, 2, 3]
    test.setup(queues=queues, ring_log2=6)
    iterations = []
    neighbor_decodes = 0
    for n in range(count):
        heavy = len(iterations) > 0 and np.mean(iterations) < USE_CASE_ITERATIONS
        if n % 4 == 3:
            coupling = SOFT_NEIGHBOR_HEAVY if heavy else SOFT_NEIGHBOR_LIGHT
            page = PAGE_MAP.page(100 + n, 0)
            block = new_block(test, coupling, PAGE_MAP.wordline(page), BLOCK_WORDLINES, [page])
            job = test.run(place(test, block, queues[n % 4], 2, page))
            neighbor_decodes += sum(1 for r in job.runs if retry[0][r[0]].nbr)
        else:
            job = test.run(test.new_job(queues[n % 4], 2, 1, top.SOFT_NINE if heavy else top.SOFT_EIGHT))
        iterations += [r[2] for r in job.runs]
    mean = float(np.mean(iterations))
    decodes = len(iterations) / count
    share = neighbor_decodes / len(iterations)
    assert abs(mean - USE_CASE_ITERATIONS) < 0.25, mean
    assert 0.2 <= share <= 0.3, share
    p = test.program
    p.add("BP", 0)
    p.add("NAND", 20, 300)
    p.add("LIMIT", m.QUEUE_DEPTH)
    p.add("TP_START")
    test.send(test.jobs)
    p.add("WAIT_IDLE")
    p.add("TP_STOP", top.ENGINES, 1000, 500, round(100 * mean), round(100 * decodes))
    test.finish()
    test.note = f"mean iterations per decode {mean:.2f}, decodes {len(iterations)}, neighbor share {share:.2f}"


# =============================================================================
# Retry and assembler upsets in the control-upset build
# =============================================================================


def test_fsm_upsets(test):
    """One neighbor job at a time, each upset landing on a job chosen by the program.

    The slot upset lands as soon as the first job senses, with its neighbor
    read held back. The assembler upset is armed after that job has ended and
    before the second job is sent, whose hard read is held back, so the first
    packet to reach the assembler is that job's neighbor packet, which the
    upset module checks at the upset.
    """
    import lsh_upset_tests as upset

    p = test.program
    neighbor_tables(test)
    test.setup(queues=[0, 1, 2], ring_log2=4)
    p.add("NAND", 20, 300)
    first_gap = 20000
    second_gap = 20000
    test.upset(upset.SLOT, upset.SLOT_STATES["sense"], gap=first_gap)
    test.upset(upset.ASSEMBLER, upset.ASSEMBLER_STATES["body"], sub=upset.NEIGHBOR, gap=second_gap)
    test.upset(upset.ASSEMBLER, 0)
    test.upset(upset.SLOT, 0)

    p.comment("slot upset while the neighbor read is held back")
    first = victim_where(test, 0, 0, 0, ok_at(0), late=(0, 7, 4000))
    test.send([first])
    p.add("WAIT_IDLE")
    p.add("CYCLES", first_gap)

    p.comment("assembler upset inside the neighbor packet that arrives first")
    second = victim_where(test, 1, 1, 2, ok_at(0), late=(0, 0, 4000))
    test.send([second])
    p.add("WAIT_IDLE")
    p.add("CYCLES", second_gap)

    after = neighbor_traffic(test, 8, [0, 1, 2])
    test.send(after)
    p.add("WAIT_IDLE")
    p.add("DRAIN")
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)
    p.read(m.REG_BANK_USE, 0)
    for q, (done, _, _, _) in sorted(m.queue_counters(test.jobs).items()):
        p.read(m.REG_QCOUNT + 16 * q, done)
    p.add("HOLD", upset.END_MARK_JOB)
    test.finish(counters=False)


# =============================================================================
# Slot phases of neighbor stages under traffic, in the control-upset build
# =============================================================================

PHASE_JOBS = 100
PHASE_QUEUES = list(range(8))
PHASE_SHARE = 0.75


def phase_traffic(test, count, queues):
    return neighbor_traffic(test, count, queues, share=PHASE_SHARE)


def test_phase_upsets(test):
    """Busy slot phases and stage-issue states, twice, each upset in a neighbor stage."""
    import lsh_upset_tests as upset

    neighbor_tables(test)
    slot = upset.SLOT_STATES
    for _ in range(2):
        for name in ("start", "issue", "sense", "queued", "verdict"):
            if name == "queued":
                # the recovery phase that follows is upset as the job's second fault
                test.upset(upset.SLOT, slot[name], sub=upset.NEIGHBOR, gap=0)
                test.upset(upset.SLOT, slot["recover"], sub=upset.NEIGHBOR)
            else:
                test.upset(upset.SLOT, slot[name], sub=upset.NEIGHBOR)
        for name in ("table", "expect", "emit"):
            test.upset(upset.ISSUE, upset.ISSUE_STATES[name], sub=upset.NEIGHBOR)
    test.upset(upset.SLOT, slot["idle"])
    test.upset(upset.ISSUE, upset.ISSUE_STATES["idle"])
    test.run_traffic(PHASE_JOBS, PHASE_QUEUES, traffic=phase_traffic)
    neighbor = [j for j in test.jobs if test.tables.retry[j.desc.ptype][0].nbr]
    decoded = sum(1 for j in neighbor if j.status == m.OK and j.stage == 0)
    test.note = f"{len(neighbor)} of {len(test.jobs)} jobs start at a neighbor stage, {decoded} of them end OK there"


# =============================================================================
# Registries
# =============================================================================

# tests of the shared top-level build, run by lsh_top_tests
NBR_TESTS = {
    "top_nbr_packets": (test_packets, 71),
    "top_nbr_pages": (test_pages, 72),
    "top_nbr_events": (test_events, 73),
    "top_nbr_upsets": (test_upsets, 74),
    "top_nbr_tables": (test_tables, 75),
    "top_nbr_history": (test_history, 76),
    "top_nbr_throughput": (test_throughput, 77),
}

# tests of the control-upset build, run by main below
UPSET_TESTS = {
    "topnbr_upset": (test_fsm_upsets, 78),
    "topnbr_phases": (test_phase_upsets, 79),
}


def main(argv=None):
    import lsh_upset_tests as upset

    parser = argparse.ArgumentParser(description="write the vectors of one neighbor upset test")
    parser.add_argument("test", choices=sorted(UPSET_TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = UPSET_TESTS[args.test]
    test = upset.UpsetTest(args.test, seed)
    build(test)
    test.write(args.out)
    print(f"{args.test}: {len(test.jobs)} jobs, {len(test.upsets)} upsets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
