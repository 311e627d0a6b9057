# =============================================================================
# lsh_coupling.py : coupled NAND channel and neighbor-stage tables
# =============================================================================
"""Wordline coupling for the neighbor-stage tests.

Use from a test builder (lsh_top_tests.TopTest or one of its own):

    page_map = PageMap()                      # TLC: page 3w + k, page type k
    block = CoupledBlock(channel, die, block_number, coupling, page_map,
                         first_wordline, wordlines)
    block.program(rng, code, job_pages)       # job_pages are encoded
    job = block.job(queue, profile, page, cw, tag, dest, noagg=0, opcode=1)
    tables.neighbor = page_map.pairs(offsets, nbits)
    neighbor, plain = stage_tables(coupling, stage, nptype, pair_offset)

A block holds cells by wordline. The volts of a page (its cells seen at its
own read level, as for an uncoupled job) include the coupling shift of the
next wordline of the block when that wordline is programmed. job.nand is the
block, so the system model reads aggressor pages from it, and
lsh_system.write_vectors puts every page of every block into cells.hex and
pages.txt, and the expected neighbor reads into neighbor.txt. Pages outside
job_pages hold random bits, because they are read only as aggressors.

Jobs of one block share a history-cache index, so a test that runs several
jobs of one block must order them (WAIT_IDLE between phases) for the model's
cache walk to hold.

Neighbor reads are lsh_system.NeighborRead entries of job.reads: they unpack
as (run, 7, offset) and carry .page and .ptype. A helper that moves reads to
another run must use lsh_system.moved_read to keep them. lsh_top_tests.main
also runs the tests of NBR_TESTS in lsh_nbr_tests (a dict of test name to
(builder, seed) as in TESTS), importing that module at run time when it
exists.
"""

from dataclasses import dataclass

import numpy as np

import lsh_code
import lsh_system as m

# =============================================================================
# Page map
# =============================================================================

LEVELS_PER_PAGE_TYPE = 2
LLR_SCALE = 2.0
STATISTICS_SAMPLES = 1 << 18
STATISTICS_SEED = 0x5EED_C0DE

# page + this delta is below page 0 for every page
NO_PAGE_DELTA = -4096


def gray_level(codes):
    """Programmed level of Gray codes, code bit k being page type k (0 = programmed)."""
    level = codes.copy()
    shift = codes >> 1
    while shift.any():
        level ^= shift
        shift >>= 1
    return level


class PageMap:
    """Pages of a block on wordlines: page P w + k is page type k of wordline w."""

    def __init__(self, pages_per_wordline=3):
        self.pages_per_wordline = pages_per_wordline
        self.levels = LEVELS_PER_PAGE_TYPE**pages_per_wordline

    def wordline(self, page):
        return page // self.pages_per_wordline

    def ptype(self, page):
        return page % self.pages_per_wordline

    def page(self, wordline, ptype):
        return self.pages_per_wordline * wordline + ptype

    def delta(self, ptype, nptype):
        """From a victim page to the page of type nptype on the next wordline."""
        if ptype >= self.pages_per_wordline or nptype >= self.pages_per_wordline:
            return NO_PAGE_DELTA
        return self.pages_per_wordline + nptype - ptype

    def pairs(self, offsets=None, nbits=None):
        """NEIGHBOR entries for this map, offsets and nbits keyed by (ptype, nptype)."""
        offsets = offsets or {}
        nbits = nbits or {}
        return [
            [
                m.NeighborPair(self.delta(v, n), offsets.get((v, n), 0), nbits.get((v, n), 0))
                for n in range(m.NUM_PAGE_TYPES)
            ]
            for v in range(m.NUM_PAGE_TYPES)
        ]

    def levels_of(self, page_bits):
        """Level of each cell from the bits of its wordline's pages, in page-type order."""
        codes = np.zeros(page_bits[0].size, dtype=np.int64)
        for k, bits in enumerate(page_bits):
            codes |= (1 - bits.astype(np.int64)) << k
        return gray_level(codes)


# =============================================================================
# Coupled channel
# =============================================================================


@dataclass
class Coupling:
    """A cell setting with a shift of strength steps from a top-level aggressor."""

    name: str
    setting: m.CellSetting
    strength: float

    def shift(self, levels, top_level):
        return self.strength * levels / top_level


class CoupledBlock:
    """Cells of the programmed wordlines of one block, and their page volts."""

    def __init__(self, channel, die, block, coupling, page_map, first_wordline, wordlines):
        self.channel = channel
        self.die = die
        self.block = block
        self.coupling = coupling
        self.page_map = page_map
        self.first_wordline = first_wordline
        self.wordlines = wordlines
        self.cws = set()
        self.bits = {}
        self.info = {}
        self.page_volts = {}

    def key(self, page, cw):
        return (self.channel, self.die, self.block, page, cw, self.page_map.ptype(page))

    def wordline_pages(self, wordline):
        pages = [self.page_map.page(wordline, k) for k in range(self.page_map.pages_per_wordline)]
        return [p for p in pages if 0 <= p < m.NUM_PAGES]

    def programmed(self, wordline):
        return self.first_wordline <= wordline < self.first_wordline + self.wordlines

    def program(self, rng, code, job_pages, cws=(0,), infos=None):
        """Write every page of the block's wordlines for codewords cws.

        job_pages are the pages that jobs decode; they hold encoded codewords,
        of the information given by infos[(page, cw)] where it has one.
        """
        infos = infos or {}
        job_pages = set(job_pages)
        for cw in cws:
            self.cws.add(cw)
            for w in range(self.first_wordline, self.first_wordline + self.wordlines):
                for page in self.wordline_pages(w):
                    if page in job_pages:
                        info = infos[(page, cw)] if (page, cw) in infos else lsh_code.make_info(rng)
                        self.info[(page, cw)] = info
                        self.bits[(page, cw)] = lsh_code.encode(code, info)
                    else:
                        self.bits[(page, cw)] = rng.integers(0, 2, lsh_code.N_BITS).astype(np.uint8)
            for w in range(self.first_wordline, self.first_wordline + self.wordlines):
                shift = self.aggressor_shift(w + 1, cw)
                for page in self.wordline_pages(w):
                    self.page_volts[self.key(page, cw)] = self.coupling.setting.sample(rng, self.bits[(page, cw)], shift)

    def aggressor_shift(self, wordline, cw):
        """Coupling shift that wordline gives the cells below it, None when erased."""
        if not self.programmed(wordline):
            return None
        pages = self.wordline_pages(wordline)
        if len(pages) < self.page_map.pages_per_wordline:
            # a partial last wordline of the block programs its missing pages erased
            bits = [self.bits[(p, cw)] for p in pages]
            bits += [np.ones(lsh_code.N_BITS, dtype=np.uint8)] * (self.page_map.pages_per_wordline - len(pages))
        else:
            bits = [self.bits[(p, cw)] for p in pages]
        levels = self.page_map.levels_of(bits)
        return self.coupling.shift(levels, self.page_map.levels - 1)

    def volts(self, key):
        if key not in self.page_volts:
            raise KeyError(f"page {key} is not held by the block")
        return self.page_volts[key]

    def pages(self):
        """(key, wordline, volts) of every page held, in wordline order."""
        for key in sorted(self.page_volts, key=lambda k: (k[4], k[3])):
            yield key, self.page_map.wordline(key[3]), self.page_volts[key]

    def last_programmed(self, page):
        return not self.programmed(self.page_map.wordline(page) + 1)

    def job(self, queue, profile, page, cw, tag, dest, noagg=0, opcode=m.OP_RECOVER):
        desc = m.Descriptor(
            queue=queue,
            profile=profile,
            ptype=self.page_map.ptype(page),
            tag=tag,
            channel=self.channel,
            die=self.die,
            block=self.block,
            page=page,
            cw=cw,
            dest=dest,
            opcode=opcode,
            noagg=noagg,
        )
        key = self.key(page, cw)
        if (page, cw) not in self.info:
            raise ValueError(f"page {page} codeword {cw} was not programmed as a job page")
        return m.Job(desc=desc, volts=self.page_volts[key], info=self.info[(page, cw)], setting=self.coupling.name, nand=self)


# =============================================================================
# Channel statistics and tables
# =============================================================================


def channel_value(count_zero, count_one):
    llr = np.log((count_zero + 0.5) / (count_one + 0.5))
    return int(max(-16, min(15, round(LLR_SCALE * llr))))


def stage_statistics(coupling, stage, nptype, pair_offset, page_map=None, samples=STATISTICS_SAMPLES, seed=STATISTICS_SEED):
    """Counts of bit 0 and bit 1 per {neighbor bit, count} bin of a neighbor stage.

    The victim cells sit below a programmed aggressor wordline whose pages
    hold random data, and the aggressor wordline has no aggressor of its own.
    Reads are taken at the stage's offsets with a tracked offset of 0.
    """
    page_map = page_map or PageMap()
    rng = np.random.default_rng(seed)
    victim = rng.integers(0, 2, samples).astype(np.uint8)
    aggressor = [rng.integers(0, 2, samples).astype(np.uint8) for _ in range(page_map.pages_per_wordline)]
    shift = coupling.shift(page_map.levels_of(aggressor), page_map.levels - 1)
    volts = coupling.setting.sample(rng, victim, shift)
    aggressor_volts = coupling.setting.sample(rng, aggressor[nptype])
    count = np.zeros(samples, dtype=np.int64)
    for offset in stage.strobe_offsets(0):
        count += m.read_cells(volts, offset)
    bins = count + 4 * m.read_cells(aggressor_volts, m.sat8(pair_offset)).astype(np.int64)
    zeros = np.bincount(bins[victim == 0], minlength=8)
    ones = np.bincount(bins[victim == 1], minlength=8)
    return zeros, ones


def stage_tables(coupling, stage, nptype, pair_offset, page_map=None, samples=STATISTICS_SAMPLES, seed=STATISTICS_SEED):
    """LLR tables of a neighbor stage and of the plain stage with the same victim reads.

    The neighbor table is indexed by {neighbor bit, count} and the plain one
    by count; both hold 5-bit channel values, 0 in bins the stage never fills.
    """
    zeros, ones = stage_statistics(coupling, stage, nptype, pair_offset, page_map, samples, seed)
    reads = 1 + m.STROBES_OF_CODE[stage.strobe_code]
    neighbor = [0] * 8
    plain = [0] * 8
    for count in range(reads + 1):
        for n in range(2):
            neighbor[4 * n + count] = channel_value(zeros[4 * n + count], ones[4 * n + count])
        plain[count] = channel_value(zeros[count] + zeros[count + 4], ones[count] + ones[count + 4])
    return neighbor, plain
