#!/usr/bin/env python3
# =============================================================================
# lsh_rb_tests.py : cross-die rebuild tests of the top level
# =============================================================================

import argparse
import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_code  # noqa: E402
import lsh_coupling as cp  # noqa: E402
import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_top_tests import DEAD, FRESH, LONG_RETAINED, RETAINED, WORN, WORN_RETAINED  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

# member cells of use case 1, each recovered by the retry table
MEMBER_MIX = [(FRESH, 5), (WORN, 5), (RETAINED, 4), (WORN_RETAINED, 3), (LONG_RETAINED, 2)]

QUEUES = list(range(8))
PAGE_MAP = cp.PageMap()
DEAD_COUPLED = cp.Coupling("dead_coupled", DEAD, top.COUPLING_STRENGTH)


def is_rebuilt(job):
    return job.status == m.REBUILT


def status_is(status):
    return lambda job: job.status == status


# =============================================================================
# Member cells
# =============================================================================


@dataclass
class Cells:
    """How one stripe entry is programmed.

    info fixes the information of a data entry, flip is XORed into the
    information before it is encoded (a parity entry written for the other
    CRC rule), and disturb moves the volts after they are sampled.
    """

    setting: m.CellSetting
    info: np.ndarray = None
    flip: np.ndarray = None
    disturb: object = None


def field_bits(value):
    """An information part that is zero but for a CRC field of value."""
    block = bytes(lsh_code.CRC_OFFSET) + (value & 0xFFFFFFFF).to_bytes(4, "little")
    return lsh_code.bytes_to_bits(block)


def affine_error(test):
    """A codeword whose XOR into a matching member keeps its CRC matching.

    Its information is one payload bit and the CRC field of that bit
    without the CRC of zero bytes, so the CRC stays matching under XOR.
    """
    payload = np.zeros(lsh_code.CRC_OFFSET, dtype=np.uint8)
    bit = int(test.rng.integers(0, 8 * lsh_code.CRC_OFFSET))
    payload[bit // 8] = 1 << (bit % 8)
    field = lsh_code.crc32c(payload.tobytes()) ^ m.CRC_OF_ZEROS
    info = lsh_code.bytes_to_bits(payload.tobytes() + field.to_bytes(4, "little"))
    return info, lsh_code.encode(test.tables.code, info)


def read_as(error_word):
    """Cells of a codeword moved just across the read level wherever error_word is set.

    A read at offset 0 then returns the codeword XOR error_word.
    """

    def disturb(volts, word):
        volts = volts.copy()
        support = error_word.astype(bool)
        volts[support & (word == 0)] = -3
        volts[support & (word == 1)] = 3
        return volts

    return disturb


def mismatch_then_recover(test):
    """Data cells that read as another codeword at offset 0 and as their own at -6.

    The other codeword differs in one payload bit and its parity, so its
    CRC does not match, and the next stage of page type 2 recovers.
    """
    info, word, support = top.miscorrected_codeword(test)

    def disturb(volts, _word):
        volts = volts.copy()
        volts[support] = -3
        return volts

    return Cells(FRESH, info=info, disturb=disturb)


# =============================================================================
# Test builder
# =============================================================================


class RebuildTest(top.TopTest):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.tables.stripe = [m.stripe_map([], 0) for _ in range(m.STRIPE_MAPS)]
        self.indices = set()

    # -------------------------------------------------------------------------
    # maps and blocks
    # -------------------------------------------------------------------------

    def random_places(self, count):
        chosen = self.rng.choice(256, count, replace=False)
        return [(int(p) // 16, int(p) % 16) for p in chosen]

    def free_block(self, places):
        """A block whose cache index is free on every place, then taken."""
        for _ in range(1000):
            block = int(self.rng.integers(0, 1 << 16))
            wanted = {(block & 0xFFF) ^ (c << 8) ^ (d << 4) for c, d in places}
            if not wanted & self.indices:
                self.indices |= wanted
                return block
        raise RuntimeError("no block leaves a free cache index on every place")

    def dest(self, n):
        return top.DATA_BASE + n * top.JOB_STRIDE + 32 * int(self.rng.integers(0, 125))

    # -------------------------------------------------------------------------
    # stripe jobs
    # -------------------------------------------------------------------------

    def stripe_job(self, queue, profile, ptype, smap, own, accept=is_rebuilt, own_setting=DEAD, cells=None,
                   settings=MEMBER_MIX, block=None, coupled=None, place=None, tries=40, **fields):
        """A job on entry own of a map, with cells for every other entry, whose model outcome meets accept.

        cells gives the Cells of chosen entries, the others draw a setting
        of settings. own_setting may be a list to draw from. coupled = (wordline, own coupling, member coupling)
        programs every entry as a coupled block of two wordlines. A job on
        a place that the map does not hold gives that place and own None.
        """
        entries = self.tables.stripe[smap]
        places = [e.place() for e in entries if e.valid]
        own_place = entries[own].place() if place is None else place
        n = len(self.jobs)
        if block is None:
            block = self.free_block(set(places) | {own_place})
        page = n & 0xFFF if coupled is None else PAGE_MAP.page(coupled[0], ptype)
        desc = m.Descriptor(
            queue=queue,
            profile=profile,
            ptype=ptype,
            tag=n,
            channel=own_place[0],
            die=own_place[1],
            block=block,
            page=page,
            cw=int(self.rng.integers(0, 16)),
            dest=self.dest(n),
            rebuild=1,
            smap=smap,
        )
        for key in list(fields):
            if hasattr(desc, key):
                setattr(desc, key, fields.pop(key))
        if not desc.rebuild:
            desc.smap = 0
        job = m.Job(desc=desc, **fields)
        self.jobs.append(job)
        for _ in range(tries):
            self.program_stripe(job, entries, own, own_setting, cells or {}, settings, coupled)
            trial = m.HistoryCache()
            trial.entries = dict(self.cache.entries)
            m.run_job(job, self.tables, trial)
            if accept(job):
                self.cache.entries = trial.entries
                return job
        raise RuntimeError(f"no stripe of map {smap} met the condition, last {top.status_text(job)}")

    def program_stripe(self, job, entries, own, own_setting, cells, settings, coupled):
        code = self.tables.code
        weights = np.array([w for _, w in settings], dtype=float)
        weights /= weights.sum()
        valid = [(n, e) for n, e in enumerate(entries) if e.valid]
        infos = {}
        for n, e in valid:
            if not e.parity:
                infos[n] = cells[n].info if n in cells and cells[n].info is not None else lsh_code.make_info(self.rng)
        parity = np.bitwise_xor.reduce(np.array(list(infos.values())), axis=0) if infos else None
        for n, e in valid:
            if e.parity:
                infos[n] = parity.copy()
        if own not in infos or entries[own].parity:
            infos[own] = lsh_code.make_info(self.rng)
        for n, entry in cells.items():
            if entry.flip is not None:
                infos[n] = infos[n] ^ entry.flip
        usable = m.stripe_fault(entries, job.desc) is None

        job.stripe = {}
        job.info = infos[own]
        if isinstance(own_setting, list):
            own_setting = own_setting[int(self.rng.integers(0, len(own_setting)))]
        if coupled is not None:
            self.program_coupled(job, entries, own, own_setting, cells, settings, coupled, infos)
            return
        word = lsh_code.encode(code, job.info)
        job.volts = own_setting.sample(self.rng, word)
        job.setting = own_setting.name
        if not usable:
            return
        data_count = sum(1 for _, e in valid if not e.parity)
        for n, e in valid:
            if n == own:
                continue
            word = lsh_code.encode(code, infos[n])
            if n in cells:
                entry = cells[n]
                volts = entry.setting.sample(self.rng, word)
                if entry.disturb is not None:
                    volts = entry.disturb(volts, word)
                job.stripe[e.place()] = m.MemberCells(volts, infos[n], setting=entry.setting.name)
                continue
            for _ in range(20):
                setting = settings[int(self.rng.choice(len(settings), p=weights))][0]
                job.stripe[e.place()] = m.MemberCells(setting.sample(self.rng, word), infos[n], setting=setting.name)
                if self.member_recovers(job, e, data_count):
                    break
            else:
                raise RuntimeError(f"no member cells of page type {job.desc.ptype} recover with profile {job.desc.profile}")

    def member_recovers(self, job, entry, data_count):
        """A member's walk from stage 0 matches, as it does from an empty cache entry."""
        walk = m.walk_member(m.member_view(job, entry), entry, data_count, self.tables, m.HistoryCache(), 0)[0]
        return walk.matched

    def program_coupled(self, job, entries, own, own_setting, cells, settings, coupled, infos):
        wordline, own_coupling, member_coupling = coupled
        desc = job.desc
        page = desc.page

        def block_on(place, coupling, info):
            block = cp.CoupledBlock(place[0], place[1], desc.block, coupling, PAGE_MAP, wordline, 2)
            block.program(self.rng, self.tables.code, [page], cws=(desc.cw,), infos={(page, desc.cw): info})
            return block

        own_block = block_on(entries[own].place(), own_coupling, infos[own])
        job.nand = own_block
        job.volts = own_block.volts(own_block.key(page, desc.cw))
        job.setting = own_coupling.name
        for n, e in enumerate(entries):
            if e.valid and n != own:
                block = block_on(e.place(), member_coupling, infos[n])
                volts = block.volts(block.key(page, desc.cw))
                job.stripe[e.place()] = m.MemberCells(volts, infos[n], nand=block, setting=member_coupling.name)

    def plain_job(self, queue, profile, ptype, setting, place, block=None, page=None, rebuild=0, smap=0, **fields):
        """A job with no stripe cells, on a place and block of its own unless given."""
        n = len(self.jobs)
        if block is None:
            block = self.free_block({place})
        desc = m.Descriptor(
            queue=queue,
            profile=profile,
            ptype=ptype,
            tag=n,
            channel=place[0],
            die=place[1],
            block=block,
            page=n & 0xFFF if page is None else page,
            cw=int(self.rng.integers(0, 16)),
            dest=self.dest(n),
            rebuild=rebuild,
            smap=smap,
        )
        for key in list(fields):
            if hasattr(desc, key):
                setattr(desc, key, fields.pop(key))
        job = m.Job(desc=desc, setting=setting.name, **fields)
        job.info = lsh_code.make_info(self.rng)
        job.volts = setting.sample(self.rng, lsh_code.encode(self.tables.code, job.info))
        self.jobs.append(job)
        return job

    def set_map(self, smap, places, parity_index):
        self.tables.stripe[smap] = m.stripe_map(places, parity_index)

    # -------------------------------------------------------------------------
    # end checks
    # -------------------------------------------------------------------------

    def finish(self, counters=True, irq=True):
        p = self.program
        p.add("WAIT_IDLE")
        counted = [j for j in self.jobs if j.status is not None and not j.optional]
        for status in sorted({j.status for j in counted}):
            p.add("STATUS_COUNT", status, sum(1 for j in counted if j.status == status))
        for n, job in enumerate(self.jobs):
            if job.desc.rebuild and job.status is not None and not job.optional:
                p.add("MEMBER_READS", n, sum(1 for r in job.reads if member_run(job, r[0])))
        p.add("MEMBER_READS", -1, sum(1 for j in self.jobs for r in j.reads if member_run(j, r[0])))
        p.add("MEMBER_NEIGHBOR_READS", sum(
            1 for j in self.jobs for r in j.reads if member_run(j, r[0]) and r[1] == m.NEIGHBOR_STROBE))
        if counters:
            rebuilds = m.queue_rebuilds(self.jobs)
            for q in range(m.NUM_QUEUES):
                rebuilt, failed = rebuilds.get(q, (0, 0))
                p.read(m.REG_QREBUILT + 4 * q, rebuilt)
                p.read(m.REG_QRBFAIL + 4 * q, failed)
        super().finish(counters=counters, irq=irq)

    def send_alone(self, job):
        self.send([job])
        self.program.add("WAIT_IDLE")


def member_run(job, run):
    return any(r == run for r, _, _ in job.member_runs)


def commit_tables(test):
    top.commit_tables(test)


def rebuild_note(test):
    walks = sum(len(j.member_walks) for j in test.jobs)
    decodes = sum(j.mdecodes for j in test.jobs)
    largest = max((j.members for j in test.jobs), default=0)
    return f"member walks {walks}, member decodes {decodes}, most members of a job {largest}"


# =============================================================================
# Wear sets
# =============================================================================

# stripe sizes of each phase, one map each, every size from 3 to 16 over the
# long run; a stripe of two entries has no other data entry (top_rb_maps)
WEAR_PHASES = [(16, 8, 4, 3), (5, 6, 11, 13), (7, 9, 10, 12), (14, 15, 3, 16)]


def set_maps(test, sizes):
    for smap, size in enumerate(sizes):
        test.set_map(smap, test.random_places(size), int(test.rng.integers(0, size)))


def wear_jobs(test, sizes, count, ok_share=0.1, plain_share=0.05):
    """Jobs on the maps of one phase, most of them on dead cells and rebuilt.

    A job picks its map with a weight of its member count, so the larger
    stripes carry most of the member walks.
    """
    weights = np.array([s - 1 for s in sizes], dtype=float)
    weights /= weights.sum()
    jobs = []
    for _ in range(count):
        queue = int(test.rng.choice(QUEUES))
        profile = int(test.rng.integers(0, 8))
        ptype = int(test.rng.integers(0, 3))
        opcode = m.OP_FIRST_PASS if test.rng.random() < 0.25 else m.OP_RECOVER
        smap = int(test.rng.choice(len(sizes), p=weights))
        entries = test.tables.stripe[smap]
        own = int(test.rng.choice([n for n, e in enumerate(entries) if e.valid and not e.parity]))
        roll = test.rng.random()
        if roll < plain_share:
            job = test.plain_job(queue, profile, ptype, FRESH, test.random_places(1)[0], opcode=opcode)
            test.run(job)
        elif roll < plain_share + ok_share:
            settings = [setting for setting, _ in MEMBER_MIX]
            job = test.stripe_job(queue, profile, ptype, smap, own, accept=status_is(m.OK), own_setting=settings,
                                  opcode=opcode)
        else:
            job = test.stripe_job(queue, profile, ptype, smap, own, opcode=opcode)
        jobs.append(job)
    return jobs


def rb_wear(test, phases=WEAR_PHASES[:2], count=12):
    """Rebuilds over the wear sets of use case 1, one set of stripe sizes a phase.

    Every job and member has a cache index of its own, so the order in
    which the jobs of a phase end changes no member walk. The maps of a
    later phase are written to the inactive bank and committed once the
    block is idle.
    """
    p = test.program
    for phase, sizes in enumerate(phases):
        set_maps(test, sizes)
        if phase == 0:
            top.fp_setup(test, QUEUES, ring_log2=4)
            p.add("BP", 1)
            p.add("NAND", 40, 1500)
            p.add("LIMIT", m.QUEUE_DEPTH)
        else:
            commit_tables(test)
        p.comment("stripes of " + ", ".join(str(s) for s in sizes) + " entries")
        test.send(wear_jobs(test, sizes, count))
        p.add("WAIT_IDLE")
    if sum(1 for j in test.jobs if j.status == m.REBUILT) < len(test.jobs) // 2:
        raise RuntimeError("fewer than half of the jobs were rebuilt")
    test.finish()
    test.note = rebuild_note(test)


def test_rb_wear(test):
    rb_wear(test, WEAR_PHASES[:2], 12)


# =============================================================================
# Outcomes
# =============================================================================


def member_walk(job, place):
    return next(w for w in job.member_walks if (w.channel, w.die) == place)


def test_rb_outcomes(test):
    """Member failures, member miscorrections and the parity rule of either N.

    Page type 2 reads its first stage at offset 0 and its second at -6, so
    cells moved just below the level read as another codeword in the first
    stage only. Every job has cache indices of its own.
    """
    p = test.program
    test.set_map(0, test.random_places(5), 4)
    test.set_map(1, test.random_places(3), 1)
    test.set_map(2, test.random_places(4), 0)
    test.set_map(3, test.random_places(6), 2)
    top.fp_setup(test, [0, 1, 2, 3], ring_log2=4)
    p.add("NAND", 40, 600)
    maps = test.tables.stripe

    p.comment("two members beyond the table: a data member, then the parity member")
    dead_data = test.stripe_job(0, 2, 0, 0, 0, accept=status_is(m.REBUILD_MEMBER), cells={2: Cells(DEAD)},
                                settings=[(FRESH, 1)])
    assert dead_data.members == 2 and not dead_data.member_walks[-1].matched
    test.send([dead_data])
    dead_parity = test.stripe_job(1, 5, 1, 0, 3, accept=status_is(m.REBUILD_MEMBER), cells={4: Cells(DEAD)},
                                  settings=[(FRESH, 1)])
    assert dead_parity.members == 4 and dead_parity.member_walks[-1].parity
    test.send([dead_parity])

    p.comment("a data member converges to a word with a CRC mismatch, then recovers at stage 1")
    recovers = test.stripe_job(2, 0, 2, 2, 2, cells={1: mismatch_then_recover(test)}, settings=[(FRESH, 1)])
    walk = member_walk(recovers, maps[2][1].place())
    assert [(r[0], r[1]) for r in walk.runs] == [(0, True), (1, True)] and walk.matched
    test.send([recovers])

    p.comment("a data member miscorrects to a word with a matching CRC: REBUILT with other data")
    error_info, error_word = affine_error(test)
    wrong = test.stripe_job(3, 1, 2, 3, 1, cells={3: Cells(FRESH, disturb=read_as(error_word))},
                            settings=[(FRESH, 1)])
    assert m.rebuild_differs(wrong) and ((wrong.data ^ wrong.info) == error_info).all()
    assert member_walk(wrong, maps[3][3].place()).runs[0][:2] == (0, True)
    test.send([wrong])

    p.comment("the parity member under both rules: N = 2 and 4 even, N = 3 and 5 odd")
    parity_jobs = []
    for smap, own in ((1, 0), (0, 1), (2, 3), (3, 4)):
        parity_jobs.append(test.stripe_job(smap, smap, int(test.rng.integers(0, 3)), smap, own))
        test.send(parity_jobs[-1:])
    p.comment("a parity member written under the rule of the other N matches at no stage")
    other_rule = field_bits(m.CRC_OF_ZEROS)
    for smap, own in ((1, 2), (2, 1)):
        parity_at = next(n for n, e in enumerate(maps[smap]) if e.valid and e.parity)
        job = test.stripe_job(smap, 3, 0, smap, own, accept=status_is(m.REBUILD_MEMBER),
                              cells={parity_at: Cells(FRESH, flip=other_rule)}, settings=[(FRESH, 1)])
        walk = member_walk(job, maps[smap][parity_at].place())
        assert walk.parity and all(r[1] for r in walk.runs) and len(walk.runs) == len(test.tables.retry[0])
        parity_jobs.append(job)
        test.send([job])

    p.comment("a rebuilt write answered SLVERR, alone, so the event log holds its DMA_ERROR only")
    p.add("WAIT_IDLE")
    written = test.stripe_job(0, 4, 1, 2, 3, accept=status_is(m.DMA_ERROR), settings=[(FRESH, 1)], dma_error=True)
    assert written.status == m.DMA_ERROR and written.members == 3

    test.send_alone(written)
    test.drain_log([(m.EV_DMA_ERROR, m.UNIT_OUTPUT)])
    test.finish()
    test.note = rebuild_note(test)


# =============================================================================
# Maps
# =============================================================================


def broken_maps(test, own):
    """One map for each rule a map can break, with the job on place own."""
    S = m.StripeEntry
    a, b, c, d = test.random_places(4)
    maps = {
        "parity_count": [S(*own), S(*a), S(*b)],
        "two_parity": [S(*own), S(*a, 1), S(*b), S(*c, 1)],
        "repeated": [S(*own), S(*a), S(*b, 1), S(*a)],
        "own_missing": [S(*a), S(*b), S(*c, 1)],
        "own_parity": [S(*a), S(*own, 1), S(*b)],
        "no_other_data": [S(*own), S(*a, 1)],
    }
    for entries in maps.values():
        entries += [S(*d, 1, 0)] + [S(0, 0, 0, 0)] * (m.STRIPE_ENTRIES - len(entries) - 1)
    return maps


def test_rb_maps(test):
    """Every map that breaks a rule ends BAD_STRIPE with no member read.

    Two banks of four maps are used in turn. Entries without the valid bit
    carry a parity bit or repeat a place and must be ignored, which the
    rebuilt jobs of the second bank show.
    """
    p = test.program
    place = test.random_places(1)[0]
    maps = broken_maps(test, place)
    S = m.StripeEntry
    a, b, c = test.random_places(3)
    good = [S(*a), S(*place), S(*b, 1), S(*c), S(*a, 1, 0), S(*c, 0, 0)] + [S(0, 0, 0, 0)] * 10
    names = list(maps)
    test.tables.stripe = [maps[n] for n in names[:4]]
    top.fp_setup(test, [0, 1, 2], ring_log2=4)
    p.add("NAND", 40, 600)

    def bad(smap, queue, opcode=m.OP_RECOVER):
        job = test.stripe_job(queue, smap, smap % 3, smap, own_index(test.tables.stripe[smap], place),
                              accept=status_is(m.BAD_STRIPE), place=place, opcode=opcode)
        assert job.members == 0 and not job.member_runs and job.forbidden
        return job

    p.comment("maps " + ", ".join(names[:4]))
    first = [bad(smap, smap % 3) for smap in range(4)]
    first.append(bad(1, 2, m.OP_FIRST_PASS))
    test.send(first)
    p.add("WAIT_IDLE")

    p.comment("maps " + ", ".join(names[4:]) + ", a map with entries to ignore, and the same map as map 3")
    test.tables.stripe = [maps[names[4]], maps[names[5]], good, list(good)]
    test.tables.stripe[3][0] = S(*a, 0, 0)
    test.tables.stripe[3][4] = S(*a)
    commit_tables(test)
    second = [bad(smap, smap) for smap in range(2)]
    second.append(test.stripe_job(2, 0, 0, 2, 1, settings=[(FRESH, 1), (WORN, 1)]))
    second.append(test.stripe_job(0, 6, 1, 3, 1, settings=[(FRESH, 1), (WORN, 1)]))
    assert [(w.channel, w.die) for w in second[-1].member_walks][:2] == [b, c]
    test.send(second)
    p.add("WAIT_IDLE")

    p.comment("a map is checked only when the walk fails, and only with rebuild set")
    passes = test.stripe_job(1, 2, 0, 0, 1, accept=status_is(m.OK), own_setting=FRESH)
    plain = test.stripe_job(2, 3, 2, 2, 1, accept=status_is(m.UNCORRECTABLE), rebuild=0)
    assert plain.members == 0 and not plain.member_runs
    refused = test.reject(test.plain_job(0, 0, 0, FRESH, test.random_places(1)[0], smap=3), m.BAD_DESCRIPTOR)
    test.send([passes, plain, refused])
    test.finish()
    kinds = sorted(names)
    test.note = f"broken maps {kinds}; " + rebuild_note(test)


def own_index(entries, place):
    for n, e in enumerate(entries):
        if e.valid and e.place() == place:
            return n
    return None


# =============================================================================
# Member walks
# =============================================================================


def soft_matches(job, tables):
    """Member walks that matched at a stage with strobes."""
    stages = tables.retry[job.desc.ptype]
    return sum(1 for w in job.member_walks if w.matched and stages[w.runs[-1][0]].strobe_code > 0)


def neighbor_matches(job, tables):
    """Member walks that matched at a neighbor stage with its neighbor read."""
    stages = tables.retry[job.desc.ptype]
    found = 0
    for w in job.member_walks:
        stage = stages[w.runs[-1][0]]
        if w.matched and stage.nbr and not job.desc.noagg:
            found += 1
    return found


def cached_job(test, queue, place, block, ptype, accept, cache=None, tries=40):
    """A plain job on a shared block whose walk, from the given cache, meets accept."""
    cache = test.cache if cache is None else cache
    job = test.plain_job(queue, 1, ptype, WORN, place, block=block)
    for _ in range(tries):
        setting = [WORN, WORN_RETAINED, RETAINED][int(test.rng.integers(0, 3))]
        job.info = lsh_code.make_info(test.rng)
        job.volts = setting.sample(test.rng, lsh_code.encode(test.tables.code, job.info))
        job.setting = setting.name
        trial = m.HistoryCache()
        trial.entries = dict(cache.entries)
        m.run_job(job, test.tables, trial)
        if accept(job):
            cache.entries = trial.entries
            return job
    raise RuntimeError(f"no job on the shared block met the condition, last {top.status_text(job)}")


def test_rb_members(test):
    """Member walks through soft stages, neighbor stages and a shared cache entry.

    The jobs of the shared block run in a fixed order, because a member walk
    and a job of the same (channel, die, block) and page type share one
    history-cache entry. The first job of the block ends alone and leaves
    its entry. The second is admitted, reads that entry and is held at its
    reads. The rebuild whose member lies on the block then starts that
    member from the same entry and writes it on the match, a third job
    reads the member's entry, and only then is the second job released, so
    its entry is the one a last job finds. Every other job and member has a
    cache index of its own.
    """
    p = test.program
    test.set_map(0, test.random_places(6), 5)
    test.set_map(1, test.random_places(4), 2)
    top.fp_setup(test, [0, 1, 2, 3], ring_log2=4)
    p.add("NAND", 40, 800)
    soft = [(WORN, 3), (WORN_RETAINED, 3), (LONG_RETAINED, 1)]

    p.comment("members that fail the hard stage and match at soft stages")
    hard = []
    for queue, ptype in ((0, 0), (1, 1)):
        hard.append(test.stripe_job(queue, 2 + queue, ptype, 0, 1, settings=soft,
                                    accept=lambda j: is_rebuilt(j) and soft_matches(j, test.tables) >= 3))
    soft_counts = [soft_matches(j, test.tables) for j in hard]
    test.send(hard)
    p.add("WAIT_IDLE")

    p.comment("a member on a block that jobs in flight share")
    entries = test.tables.stripe[1]
    shared_at = 3
    shared = entries[shared_at].place()
    block = test.free_block({e.place() for e in entries if e.valid})
    index = (block & 0xFFF) ^ (shared[0] << 8) ^ (shared[1] << 4)
    ptype = 0
    anchor = cached_job(test, 2, shared, block, ptype, lambda j: j.status == m.OK and j.stage >= 1)
    entry = test.cache.entries[index]
    test.send_alone(anchor)
    held_cache = m.HistoryCache()
    held_cache.entries = dict(test.cache.entries)
    held = cached_job(test, 3, shared, block, ptype, lambda j: j.status == m.OK and j.runs[0][0] == entry[1],
                      cache=held_cache)
    rebuilt = test.stripe_job(0, 0, ptype, 1, 0, block=block, settings=soft,
                              accept=lambda j: is_rebuilt(j) and member_walk(j, shared).runs[0][0] == entry[1])
    member_entry = test.cache.entries[index]
    reader = cached_job(test, 1, shared, block, ptype, lambda j: j.status == m.OK and j.runs[0][0] == member_entry[1])
    if held_cache.entries.get(index) is None:
        test.cache.invalidate(held.desc)
    else:
        test.cache.entries[index] = held_cache.entries[index]
    last = cached_job(test, 2, shared, block, ptype, lambda j: j.status == m.OK)
    for job in (held, rebuilt, reader, last):
        job_index = test.jobs.index(job)
        if job is held:
            p.add("HOLD", job_index)
            test.send([job])
            p.add("WAIT_READS", job_index, 1)
        elif job is last:
            p.add("RELEASE", test.jobs.index(held))
            p.add("WAIT_IDLE")
            test.send_alone(job)
        else:
            test.send([job])
            p.add("WAIT_RECORDS", job_index, 1)

    p.comment("neighbor stages on coupled members, with and without the aggressor")
    top.nbr_tables(test)
    test.set_map(0, test.random_places(5), 1)
    test.set_map(1, test.random_places(4), 3)
    commit_tables(test)
    coupled = []
    for queue, ptype, smap, own, noagg in ((0, 0, 0, 0, 0), (1, 1, 1, 2, 0), (2, 1, 0, 3, 1)):
        wordline = int(test.rng.integers(0, 1300))
        members = top.coupling_of(FRESH if noagg else top.NBR_TABLE_SETTING)
        if noagg:
            accept = is_rebuilt
        else:
            accept = lambda j: is_rebuilt(j) and neighbor_matches(j, test.tables) >= 2
        coupled.append(test.stripe_job(queue, 4 + queue, ptype, smap, own, accept=accept, noagg=noagg,
                                       coupled=(wordline, DEAD_COUPLED, members)))
    test.send(coupled)
    p.add("WAIT_IDLE")
    test.finish()
    test.note = (f"soft matches {soft_counts}; shared entry {entry[1:]} "
                 f"then {member_entry[1:]}; neighbor matches {[neighbor_matches(j, test.tables) for j in coupled]}; "
                 + rebuild_note(test))


# =============================================================================
# Registry
# =============================================================================

RB_TESTS = {
    "top_rb_wear": (test_rb_wear, 81),
    "top_rb_outcomes": (test_rb_outcomes, 82),
    "top_rb_maps": (test_rb_maps, 83),
    "top_rb_members": (test_rb_members, 84),
    "top_rb_wear_long": (lambda t: rb_wear(t, WEAR_PHASES, 30), 85),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one rebuild test")
    parser.add_argument("test", choices=sorted(RB_TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    build, seed = RB_TESTS[args.test]
    test = RebuildTest(args.test, seed)
    build(test)
    test.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
