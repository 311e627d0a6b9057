# =============================================================================
# lsh_system.py : end-to-end transaction model of the block
# =============================================================================

import dataclasses
from collections import namedtuple
from dataclasses import dataclass, field

import numpy as np

import lsh_bf
import lsh_code
import lsh_decoder

# =============================================================================
# Constants
# =============================================================================

NUM_QUEUES = 32
QUEUE_DEPTH = 16
NUM_SLOTS = 32
NUM_PAGE_TYPES = 4
NUM_PROFILES = 8
MAX_STAGES = 16
READ_LOST_CYCLES = 1 << 20
STROBES_OF_CODE = (0, 2, 4, 6)
NEIGHBOR_STROBE = 7
NEIGHBOR_MAX_STROBE_CODE = 1
NUM_PAGES = 4096
STRIPE_MAPS = 4
STRIPE_ENTRIES = 16
RECORD_BYTES = 32
RESULT_BYTES = lsh_code.INFO_BYTES

OK = 0
UNCORRECTABLE = 1
CRC_MISMATCH = 2
ABORTED = 3
QUEUE_FULL = 4
QUEUE_DISABLED = 5
BAD_DESCRIPTOR = 6
TIMEOUT = 7
SENSE_ERROR = 8
BUF_PARITY = 9
CTRL_FAULT = 10
DMA_ERROR = 11
REBUILT = 12
REBUILD_MEMBER = 13
REBUILD_CRC = 14
BAD_STRIPE = 15

STATUS_NAMES = {
    OK: "OK",
    UNCORRECTABLE: "UNCORRECTABLE",
    CRC_MISMATCH: "CRC_MISMATCH",
    ABORTED: "ABORTED",
    QUEUE_FULL: "QUEUE_FULL",
    QUEUE_DISABLED: "QUEUE_DISABLED",
    BAD_DESCRIPTOR: "BAD_DESCRIPTOR",
    TIMEOUT: "TIMEOUT",
    SENSE_ERROR: "SENSE_ERROR",
    BUF_PARITY: "BUF_PARITY",
    CTRL_FAULT: "CTRL_FAULT",
    DMA_ERROR: "DMA_ERROR",
    REBUILT: "REBUILT",
    REBUILD_MEMBER: "REBUILD_MEMBER",
    REBUILD_CRC: "REBUILD_CRC",
    BAD_STRIPE: "BAD_STRIPE",
}

# register map
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_COMMIT = 0x010
REG_BANK_USE = 0x014
REG_WATCHDOG = 0x018
REG_QUANTUM = 0x01C
REG_QUEUE_ENABLE = 0x020
REG_QUEUE_ABORT = 0x024
REG_ABORT_DONE = 0x028
REG_REBUILD_WDOG = 0x02C
REG_IRQ_STATUS = 0x030
REG_IRQ_ENABLE = 0x034
REG_IRQ_COALESCE = 0x038
REG_RING_BASE_LO = 0x040
REG_RING_BASE_HI = 0x044
REG_RING_SIZE = 0x048
REG_RING_PROD = 0x04C
REG_RING_CONS = 0x050
REG_ERRLOG = 0x060
REG_ERR_COUNT = 0x064
REG_QCFG = 0x100
REG_QCOUNT = 0x200
REG_QSTALL = 0x400
REG_QFPFAIL = 0x480
REG_QREBUILT = 0x500
REG_QRBFAIL = 0x580
WIN_LLR = 0x1000
WIN_PROFILE = 0x1400
WIN_RETRY = 0x1800
WIN_RETRY_LEN = 0x1900
WIN_NEIGHBOR = 0x1A00
WIN_STRIPE = 0x1B00
WIN_SCHED = 0x2000
WIN_FP_PROFILE = 0x1500
WIN_CODE_PAIR = 0x4000
WIN_CODE_LAYER = 0x4800

ID_VALUE = 0x4C534831
VERSION_VALUE = 0x00010400
STATUS_FP_UNUSABLE = 0x8
OP_RECOVER = 1
OP_FIRST_PASS = 2
FP_EITHER = 2
RESP_OKAY = 0
RESP_SLVERR = 2

# event codes and units
EV_PTR_FATAL = 3
EV_SENSE_STALE = 4
EV_SENSE_DUPLICATE = 5
EV_SENSE_MALFORMED = 6
EV_BUF_PARITY = 7
EV_DMA_ERROR = 8
EV_WATCHDOG = 9
EV_READ_LOST = 10
EV_RING_WRITE_ERR = 11
EV_FP_UNUSABLE = 12
UNIT_INTAKE = 1
UNIT_RETRY = 3
UNIT_ASSEMBLER = 4
UNIT_CWBUF = 5
UNIT_OUTPUT = 8
UNIT_FIRST = 9


def sat8(value):
    return max(-128, min(127, int(value)))


# =============================================================================
# Tables
# =============================================================================


@dataclass
class Stage:
    offset: int
    strobe_code: int
    step: int
    llr_class: int
    nbr: int = 0
    nptype: int = 0
    tsel: int = 0
    llr_table: int = 0

    def word(self):
        return (
            (self.offset & 0xFF)
            | (self.strobe_code << 8)
            | (self.step << 10)
            | (self.llr_class << 14)
            | (self.nbr << 16)
            | (self.nptype << 17)
            | (self.tsel << 19)
            | (self.llr_table << 20)
        )

    def legal(self):
        """A neighbor stage has at most three victim reads."""
        return not self.nbr or self.strobe_code <= NEIGHBOR_MAX_STROBE_CODE

    def table_index(self, ptype):
        return self.llr_table if self.tsel else 4 * ptype + self.llr_class

    def strobe_offsets(self, tracked):
        """Offsets of the hard read and the strobes, in issue order."""
        base = self.offset + tracked
        deltas = [0]
        for j in range(1, STROBES_OF_CODE[self.strobe_code] + 1):
            size = (j + 1) // 2
            deltas.append(-size * self.step if j % 2 else size * self.step)
        return [sat8(base + d) for d in deltas]


@dataclass
class NeighborPair:
    """NEIGHBOR entry of one victim and neighbor page-type pair."""

    delta: int
    offset: int = 0
    nbit: int = 0

    def word(self):
        return (self.delta & 0x1FFF) | ((self.offset & 0xFF) << 16) | (self.nbit << 24)

    def page_delta(self):
        return ((self.delta & 0x1FFF) ^ 0x1000) - 0x1000

    def read_offset(self):
        return ((self.offset & 0xFF) ^ 0x80) - 0x80


@dataclass
class StripeEntry:
    """STRIPE entry of one (channel, die) of a map."""

    channel: int
    die: int
    parity: int = 0
    valid: int = 1

    def word(self):
        return (self.channel & 0xF) | ((self.die & 0xF) << 4) | (self.parity << 8) | (self.valid << 9)

    def place(self):
        return (self.channel, self.die)


def stripe_map(places, parity_index, size=STRIPE_ENTRIES):
    """A map of valid entries on places, one of them the parity entry."""
    entries = [StripeEntry(c, d, int(n == parity_index)) for n, (c, d) in enumerate(places)]
    entries += [StripeEntry(0, 0, 0, 0) for _ in range(size - len(entries))]
    return entries


def soft_llr(reads, scale, bias=0):
    """Channel values of bins 0..reads for a read count, positive for bin 0."""
    values = []
    centre = reads / 2.0
    for b in range(8):
        if b > reads:
            values.append(0)
            continue
        value = int(round((centre - b) * scale)) + bias
        values.append(max(-16, min(15, value)))
    return values


def default_llr_tables():
    tables = []
    for ptype in range(NUM_PAGE_TYPES):
        extra = ptype % 2
        tables.append(soft_llr(1, 14 + extra))
        tables.append(soft_llr(3, 7 + extra))
        tables.append(soft_llr(5, 5))
        tables.append(soft_llr(7, 4 + extra / 2))
    return tables


def default_profile(cap=20):
    sched = []
    for i in range(1, 33):
        row = []
        for band in range(4):
            k = [16, 14, 13, 12][band]
            offset = [0, 0, 1, 0][band] if i > 1 else 0
            if i > 24:
                k = 13
            row.append((k, offset))
        sched.append(row)
    return lsh_decoder.Profile(cap, 40, 300, 1500, sched)


def profile_word(profile):
    """Word 0 of a profile: cap, stall window and stall margin."""
    return profile.cap | (profile.window << 8) | (profile.margin << 16)


def default_fp_profiles():
    caps = [16, 12, 20, 8, 14, 18, 10, 16]
    return [lsh_bf.Profile.default(cap) for cap in caps]


@dataclass
class Tables:
    code: lsh_code.CodeTable
    llr: list
    profiles: list
    retry: list
    fp_profiles: list = None
    neighbor: list = None
    stripe: list = None

    def copy(self):
        return Tables(
            self.code,
            [list(t) for t in self.llr],
            [
                lsh_decoder.Profile(p.cap, p.t1, p.t2, p.t3, [list(r) for r in p.sched], p.window, p.margin)
                for p in self.profiles
            ],
            [list(r) for r in self.retry],
            None if self.fp_profiles is None else [lsh_bf.Profile(p.cap, list(p.thetas)) for p in self.fp_profiles],
            None if self.neighbor is None else [[NeighborPair(**vars(e)) for e in row] for row in self.neighbor],
            None if self.stripe is None else [[StripeEntry(**vars(e)) for e in row] for row in self.stripe],
        )

    def pair(self, ptype, nptype):
        if self.neighbor is None:
            raise ValueError("a neighbor stage runs with no NEIGHBOR table")
        return self.neighbor[ptype][nptype]

    def neighbor_writes(self):
        writes = []
        for ptype, row in enumerate(self.neighbor or []):
            for nptype, pair in enumerate(row):
                writes.append((WIN_NEIGHBOR + 4 * (4 * ptype + nptype), pair.word()))
        return writes

    def stripe_writes(self):
        writes = []
        for index, entries in enumerate(self.stripe or []):
            for e, entry in enumerate(entries):
                writes.append((WIN_STRIPE + 4 * (STRIPE_ENTRIES * index + e), entry.word()))
        return writes

    def column_view(self):
        return lsh_bf.column_view(self.code)

    def fp_writes(self):
        """FP_PROFILE window writes, words 0 to 4 of each profile."""
        writes = []
        for p, profile in enumerate(self.fp_profiles):
            for w, word in enumerate(profile.words()):
                writes.append((WIN_FP_PROFILE + 32 * p + 4 * w, word))
        return writes

    def llr_table(self, ptype, llr_class):
        return self.llr[4 * ptype + llr_class]

    def code_writes(self):
        words = self.code.words()
        writes = [(WIN_CODE_PAIR + 4 * n, w) for n, w in enumerate(words[: sum(self.code.layer_pairs)])]
        writes += [(WIN_CODE_LAYER + 4 * l, n) for l, n in enumerate(self.code.layer_pairs)]
        return writes

    def banked_writes(self):
        writes = []
        for t, table in enumerate(self.llr):
            for b, value in enumerate(table):
                writes.append((WIN_LLR + 4 * (8 * t + b), value & 0x1F))
        for p, profile in enumerate(self.profiles):
            writes.append((WIN_PROFILE + 16 * p, profile_word(profile)))
            writes.append((WIN_PROFILE + 16 * p + 4, profile.t1))
            writes.append((WIN_PROFILE + 16 * p + 8, profile.t2))
            writes.append((WIN_PROFILE + 16 * p + 12, profile.t3))
        for ptype, stages in enumerate(self.retry):
            for s, stage in enumerate(stages):
                writes.append((WIN_RETRY + 4 * (16 * ptype + s), stage.word()))
            writes.append((WIN_RETRY_LEN + 4 * ptype, len(stages)))
        writes += self.neighbor_writes()
        writes += self.stripe_writes()
        for p, profile in enumerate(self.profiles):
            for i in range(1, 33):
                for band in range(4):
                    k, offset = profile.sched[i - 1][band]
                    writes.append((WIN_SCHED + 4 * (128 * p + 4 * (i - 1) + band), (k << 2) | offset))
        return writes


# =============================================================================
# NAND cells
# =============================================================================


@dataclass
class CellSetting:
    """Threshold-voltage distributions of one block, in read-offset steps.

    Bit-1 cells sit below the page's read level and bit-0 cells above it.
    Wear widens both distributions and retention moves the programmed
    (bit-0) distribution down towards the level.
    """

    name: str
    wear: float
    retention: float
    mean: float = 30.0
    sigma: float = 9.0

    def sample(self, rng, bits, shift=None):
        """Cell volts of bits, raised by a coupling shift per cell when given."""
        sigma1 = self.sigma * (1.0 + self.wear)
        sigma0 = self.sigma * (1.0 + 1.3 * self.wear + 0.02 * self.retention)
        low = rng.normal(-self.mean, sigma1, bits.size)
        high = rng.normal(self.mean - self.retention, sigma0, bits.size)
        volts = np.where(bits == 1, low, high)
        if shift is not None:
            volts = volts + shift
        return np.clip(np.rint(volts), -127, 127).astype(np.int8)


def read_cells(volts, offset):
    """A read at offset returns 1 for a cell below level + offset."""
    return (volts.astype(np.int32) < offset).astype(np.uint8)


# =============================================================================
# Descriptors
# =============================================================================


@dataclass
class Descriptor:
    queue: int
    profile: int
    ptype: int
    tag: int
    channel: int
    die: int
    block: int
    page: int
    cw: int
    dest: int
    opcode: int = 1
    reserved_hi: int = 0
    noagg: int = 0
    rebuild: int = 0
    smap: int = 0

    def pack(self):
        value = self.opcode & 0xF
        value |= (self.queue & 0x1F) << 4
        value |= (self.profile & 0x7) << 9
        value |= (self.ptype & 0x3) << 12
        value |= (self.noagg & 0x1) << 14
        value |= (self.rebuild & 0x1) << 15
        value |= (self.tag & 0xFFFF) << 16
        value |= (self.channel & 0xF) << 32
        value |= (self.die & 0xF) << 36
        value |= (self.block & 0xFFFF) << 40
        value |= (self.page & 0xFFF) << 56
        value |= (self.cw & 0xF) << 68
        value |= (self.smap & 0x3) << 72
        value |= (self.reserved_hi & 0x3FFF) << 74
        value |= (self.dest & ((1 << 40) - 1)) << 88
        return value

    def legal(self):
        return (
            self.opcode in (OP_RECOVER, OP_FIRST_PASS)
            and self.reserved_hi == 0
            and (self.rebuild or self.smap == 0)
            and self.dest % 32 == 0
        )

    def address_key(self):
        return (self.channel, self.die, self.block, self.page, self.cw, self.ptype)

    def aggressor_page(self, pair):
        """Page of the neighbor read, or None when the job has no aggressor."""
        page = self.page + pair.page_delta()
        if self.noagg or not 0 <= page < NUM_PAGES:
            return None
        return page

    def on_die(self, channel, die):
        """The same block, page, codeword and page type on another die."""
        return dataclasses.replace(self, channel=channel, die=die)

    def cache_index(self):
        return (self.block & 0xFFF) ^ (self.channel << 8) ^ (self.die << 4)

    def cache_tag(self):
        return (self.channel, self.die, self.block >> 12, self.ptype)


# =============================================================================
# Jobs
# =============================================================================


@dataclass
class Job:
    desc: Descriptor
    volts: np.ndarray = None
    info: np.ndarray = None
    setting: str = ""
    dma_error: bool = False
    record_error: bool = False
    decerr: bool = False
    nand: object = None
    dup: tuple = None
    malformed: tuple = None
    copy: tuple = None
    late: tuple = None
    optional: bool = False
    may_stop: bool = False
    status: int = None
    iters: int = 0
    stage: int = 0
    decodes: int = 0
    stalls: int = 0
    fp_ran: bool = False
    fp_decoded: bool = False
    fp_result: lsh_bf.BfResult = None
    data: np.ndarray = None
    reads: list = field(default_factory=list)
    runs: list = field(default_factory=list)
    results: list = field(default_factory=list)
    stripe: dict = field(default_factory=dict)
    members: int = 0
    mdecodes: int = 0
    restarted: bool = False
    member_runs: list = field(default_factory=list)
    member_walks: list = field(default_factory=list)
    forbidden: list = field(default_factory=list)

    @property
    def writes_data(self):
        return self.status in (OK, DMA_ERROR, REBUILT)


class HistoryCache:
    def __init__(self):
        self.entries = {}

    def clear(self):
        self.entries = {}

    def lookup(self, desc):
        entry = self.entries.get(desc.cache_index())
        if entry and entry[0] == desc.cache_tag():
            return entry[1], entry[2]
        return None

    def write(self, desc, stage, tracked):
        self.entries[desc.cache_index()] = (desc.cache_tag(), stage, tracked)

    def invalidate(self, desc):
        self.entries.pop(desc.cache_index(), None)


# =============================================================================
# Sense packets
# =============================================================================

COPY_NONE = 0
COPY_STAGE = 1
COPY_DECODE = 2
COPY_NEXT_STAGE = 3
COPY_RELEASE = 4
PACKET_BEATS = lsh_code.BASE_COLS
SENSE_EPOCHS = 1 << 14


class SenseSlot:
    """Handling of the sense packets that name one slot.

    A packet is classified at its first beat by the first rule that applies:
    block disabled, epoch not current (STALE), strobe already received in the
    current stage (DUPLICATE), no read outstanding (STALE), stage left or
    strobe not read in it (counted, STALE), wrong length (counted, merged,
    MALFORMED), otherwise counted and merged. The strobes received are kept
    until the slot's next stage starts.

    The epoch wraps at SENSE_EPOCHS stages. The block paces each slot so that
    it never takes an epoch again within 2^20 cycles, which the model does not
    count, so every packet of the tests is found stale by its epoch.
    """

    def __init__(self):
        self.epoch = 0
        self.outstanding = 0
        self.received = set()
        self.strobes = set()
        self.left = False
        self.disabled = False

    def start_stage(self, strobes):
        assert self.outstanding == 0, "a stage starts only with no read outstanding"
        self.epoch = (self.epoch + 1) % SENSE_EPOCHS
        self.received = set()
        self.strobes = set(strobes)
        self.outstanding = len(self.strobes)
        self.left = False
        return self.epoch

    def leave(self):
        self.left = True

    def returned(self):
        return self.outstanding == 0

    def packet(self, epoch, strobe, beats=PACKET_BEATS):
        """Returns (counted, merged, event code or None)."""
        if self.disabled:
            return False, False, None
        if epoch != self.epoch:
            return False, False, EV_SENSE_STALE
        if strobe in self.received:
            return False, False, EV_SENSE_DUPLICATE
        if self.outstanding == 0:
            return False, False, EV_SENSE_STALE
        self.received.add(strobe)
        self.outstanding -= 1
        if self.left or strobe not in self.strobes:
            return True, False, EV_SENSE_STALE
        if beats != PACKET_BEATS:
            return True, True, EV_SENSE_MALFORMED
        return True, True, None


def sense_events(job):
    """Events of the sense packets of one job that ran its walk to the end.

    The originals of every stage arrive once each, in any order. A mislabelled
    packet (job.dup) arrives in place of one original, and the copy of
    job.copy = (run, strobe, mode) arrives at the point its mode names.
    """
    slot = SenseSlot()
    events = []
    runs = sorted({r for r, _, _ in job.reads})
    copy = job.copy
    copy_epoch = None
    for run in runs:
        strobes = [s for r, s, _ in job.reads if r == run]
        epoch = slot.start_stage(strobes)
        if copy is not None and copy[2] == COPY_NEXT_STAGE and copy[0] == run - 1:
            events.append(slot.packet(copy_epoch, copy[1])[2])
        for strobe in strobes:
            label = strobe
            if job.dup is not None and job.dup[0] == run and job.dup[1] == strobe:
                label = job.dup[2]
            beats = PACKET_BEATS
            if job.malformed is not None and job.malformed[0] == run and job.malformed[1] == strobe:
                beats = job.malformed[2]
            events.append(slot.packet(epoch, label, beats)[2])
            if copy is not None and copy[0] == run and copy[1] == strobe and copy[2] == COPY_STAGE:
                events.append(slot.packet(epoch, strobe)[2])
        if copy is not None and copy[0] == run:
            copy_epoch = epoch
            if copy[2] == COPY_DECODE:
                events.append(slot.packet(epoch, copy[1])[2])
    if copy is not None and copy[2] == COPY_RELEASE:
        events.append(slot.packet(copy_epoch, copy[1])[2])
    return [e for e in events if e is not None]


def stage_bins(job, run, offsets, neighbor=None):
    """Bins of one stage run, with the sense injections of the job applied.

    neighbor is the stage's neighbor read, or its nbit as an int when the job
    has no aggressor, or None for a plain stage.
    """
    bins = np.zeros(lsh_code.N_BITS, dtype=np.int64)
    skipped = None
    if job.dup is not None and job.dup[0] == run:
        skipped = job.dup[1]
    for strobe, offset in enumerate(offsets):
        if strobe == skipped:
            continue
        bins += read_cells(job.volts, offset)
    if isinstance(neighbor, NeighborRead):
        if skipped != NEIGHBOR_STROBE:
            bins += 4 * read_cells(job.nand.volts(neighbor.key(job.desc)), neighbor[2])
    elif neighbor is not None:
        bins += 4 * int(neighbor)
    return bins


# =============================================================================
# Neighbor reads
# =============================================================================


class NeighborRead(tuple):
    """A read of job.reads that also names the aggressor page and page type.

    It unpacks as (run, strobe, offset) like every other read.
    """

    def __new__(cls, run, offset, page, ptype):
        read = super().__new__(cls, (run, NEIGHBOR_STROBE, offset))
        read.page = page
        read.ptype = ptype
        return read

    def __getnewargs__(self):
        return (self[0], self[2], self.page, self.ptype)

    def key(self, desc):
        return (desc.channel, desc.die, desc.block, self.page, desc.cw, self.ptype)

    def moved(self, run):
        return NeighborRead(run, self[2], self.page, self.ptype)


def moved_read(read, run):
    """The same read in another run, keeping the page of a neighbor read."""
    if isinstance(read, NeighborRead):
        return read.moved(run)
    return (run, read[1], read[2])


def stage_reads(job, tables, stage, run, tracked):
    """Reads of one stage in issue order, and what its bins take as neighbor bit."""
    desc = job.desc
    if not stage.legal():
        raise ValueError("a neighbor stage with more than three victim reads")
    offsets = stage.strobe_offsets(tracked)
    reads = [(run, strobe, offset) for strobe, offset in enumerate(offsets)]
    neighbor = None
    if stage.nbr:
        pair = tables.pair(desc.ptype, stage.nptype)
        page = desc.aggressor_page(pair)
        if page is None:
            neighbor = pair.nbit
        else:
            neighbor = NeighborRead(run, pair.read_offset(), page, stage.nptype)
            reads.append(neighbor)
    return offsets, reads, neighbor


def tracked_update(tracked, stage, histogram):
    strobes = STROBES_OF_CODE[stage.strobe_code]
    if strobes == 0:
        return tracked
    low = histogram[strobes // 2 + 1]
    high = histogram[strobes // 2]
    if stage.nbr:
        low += histogram[strobes // 2 + 5]
        high += histogram[strobes // 2 + 4]
    if low > high:
        return sat8(tracked + stage.step)
    if high > low:
        return sat8(tracked - stage.step)
    return tracked


# stall outcome of one counted decode, kept with its job
DecodeEnd = namedtuple("DecodeEnd", "converged stalled deferred found iterations layers")


def first_pass_read(job, tables, cache):
    """Start stage, tracked offset and stage F read offset of a job."""
    stages = tables.retry[job.desc.ptype]
    hit = cache.lookup(job.desc)
    start, tracked = (min(hit[0], len(stages) - 1), hit[1]) if hit else (0, 0)
    return start, tracked, sat8(stages[start].offset + tracked)


def first_pass(job, tables, offset):
    """Stage F of an opcode-2 job. Returns True when it ends the job."""
    job.reads.append((0, 0, offset))
    if job.malformed is not None and job.malformed[0] == 0:
        job.status = SENSE_ERROR
        return True
    bins = stage_bins(job, 0, [offset])
    result = lsh_bf.decode(tables.column_view(), bins, tables.fp_profiles[job.desc.profile])
    job.fp_ran = True
    job.fp_result = result
    if not result.converged:
        return False
    info = result.x[: lsh_code.K_BITS]
    if not lsh_code.is_codeword(tables.code, result.x):
        raise AssertionError("first pass reports convergence on a non-codeword")
    if not lsh_code.crc_ok(info):
        return False
    # the history cache is left as it was
    job.fp_decoded = True
    job.data = info.copy()
    job.iters = result.iterations
    job.status = DMA_ERROR if job.dma_error else OK
    return True


def run_job(job, tables, cache):
    """Walk the retry table of one admitted job and fill its expectation."""
    desc = job.desc
    stages = tables.retry[desc.ptype]
    profile = tables.profiles[desc.profile]
    hit = cache.lookup(desc)
    start, tracked = (min(hit[0], len(stages) - 1), hit[1]) if hit else (0, 0)
    job.reads = []
    job.runs = []
    job.decodes = 0
    job.stalls = 0
    job.iters = 0
    job.stage = 0
    job.data = None
    job.results = []
    job.fp_ran = job.fp_decoded = False
    job.fp_result = None
    job.members = job.mdecodes = 0
    job.restarted = False
    job.member_runs = []
    job.member_walks = []
    job.forbidden = []

    # stage F takes read run 0 and the walk follows from run 1
    first = 0
    if desc.opcode == OP_FIRST_PASS:
        if first_pass(job, tables, sat8(stages[start].offset + tracked)):
            return job
        first = 1

    for step in range(len(stages)):
        run = first + step
        index = (start + step) % len(stages)
        stage = stages[index]
        offsets, reads, neighbor = stage_reads(job, tables, stage, run, tracked)
        job.reads += reads
        if job.malformed is not None and job.malformed[0] == run:
            job.status = SENSE_ERROR
            return job
        bins = stage_bins(job, run, offsets, neighbor)
        llr = tables.llr[stage.table_index(desc.ptype)]
        result = lsh_decoder.decode(tables.code, llr, bins, profile)
        job.decodes += 1
        job.stalls += int(result.stalled)
        job.iters = result.iterations
        job.stage = index
        job.runs.append((index, result.converged, result.iterations))
        job.results.append(
            DecodeEnd(
                result.converged,
                result.stalled,
                result.stall_deferred,
                result.stall_found_iteration,
                result.iterations,
                result.layers_run,
            )
        )
        last = step == len(stages) - 1
        if result.converged:
            info = result.hard[: lsh_code.K_BITS]
            if not lsh_code.is_codeword(tables.code, result.hard):
                raise AssertionError("decoder reports convergence on a non-codeword")
            if lsh_code.crc_ok(info):
                job.data = info.copy()
                if job.dma_error:
                    job.status = DMA_ERROR
                    return job
                job.status = OK
                cache.write(desc, index, tracked_update(tracked, stage, result.histogram))
                return job
            if last:
                return walk_failed(job, tables, cache, CRC_MISMATCH, run + 1)
        elif last:
            return walk_failed(job, tables, cache, UNCORRECTABLE, run + 1)
    raise AssertionError("retry walk ended without a status")


# =============================================================================
# Cross-die rebuild
# =============================================================================

# CRC-32C of 4,220 zero bytes, the parity member's adjust for an even N
CRC_OF_ZEROS = 0xA68164CE


@dataclass
class MemberCells:
    """Cells of one stripe member, with the coupled block of a member that has one."""

    volts: np.ndarray
    info: np.ndarray = None
    nand: object = None
    setting: str = ""


# outcome of one member walk, kept with its job
MemberWalk = namedtuple("MemberWalk", "channel die parity runs matched")


def stripe_fault(entries, desc):
    """The first rule of a stripe map that the job breaks, or None when it can be used."""
    valid = [e for e in entries if e.valid]
    places = [e.place() for e in valid]
    if len(set(places)) != len(places):
        return "repeated"
    if sum(e.parity for e in valid) != 1:
        return "parity_count"
    own = [e for e in valid if e.place() == (desc.channel, desc.die)]
    if not own:
        return "own_missing"
    if own[0].parity:
        return "own_parity"
    if sum(1 for e in valid if not e.parity) < 2:
        return "no_other_data"
    return None


def stripe_members(entries, desc):
    """(members in map order, N) of a usable map, or None."""
    if stripe_fault(entries, desc) is not None:
        return None
    valid = [e for e in entries if e.valid]
    members = [e for e in valid if e.place() != (desc.channel, desc.die)]
    return members, sum(1 for e in valid if not e.parity)


def crc_field(info_bits):
    block = lsh_code.bits_to_bytes(info_bits[: lsh_code.K_BITS])
    return lsh_code.crc32c(block[: lsh_code.CRC_OFFSET]), int.from_bytes(block[lsh_code.CRC_OFFSET :], "little")


def member_crc_ok(info_bits, parity, data_members):
    """CRC rule of a member, with the adjust of a parity member over an even N."""
    crc, stored = crc_field(info_bits)
    if parity and data_members % 2 == 0:
        crc ^= CRC_OF_ZEROS
    return crc == stored


def member_view(job, entry):
    """A job on the member's die that reads the member's cells."""
    cells = job.stripe.get(entry.place())
    if cells is None:
        raise ValueError(f"job {job.desc.tag} has no cells for member {entry.place()}")
    return Job(desc=job.desc.on_die(entry.channel, entry.die), volts=cells.volts, info=cells.info, nand=cells.nand)


def walk_member(member, entry, data_count, tables, cache, run):
    """One member walk from the member's own cache entry, first stage in run.

    Returns the MemberWalk, its reads, the information of the match (None
    without one) and the iterations of its last decode. The cache entry is
    written on a match and cleared otherwise.
    """
    stages = tables.retry[member.desc.ptype]
    profile = tables.profiles[member.desc.profile]
    hit = cache.lookup(member.desc)
    start, tracked = (min(hit[0], len(stages) - 1), hit[1]) if hit else (0, 0)
    runs = []
    reads = []
    iters = 0
    for step in range(len(stages)):
        index = (start + step) % len(stages)
        stage = stages[index]
        offsets, stage_list, neighbor = stage_reads(member, tables, stage, run + step, tracked)
        reads += stage_list
        bins = stage_bins(member, run + step, offsets, neighbor)
        llr = tables.llr[stage.table_index(member.desc.ptype)]
        result = lsh_decoder.decode(tables.code, llr, bins, profile)
        iters = result.iterations
        runs.append((index, result.converged, result.iterations))
        if not result.converged:
            continue
        if not lsh_code.is_codeword(tables.code, result.hard):
            raise AssertionError("decoder reports convergence on a non-codeword")
        info = result.hard[: lsh_code.K_BITS]
        if member_crc_ok(info, entry.parity, data_count):
            cache.write(member.desc, index, tracked_update(tracked, stage, result.histogram))
            return MemberWalk(entry.channel, entry.die, entry.parity, runs, True), reads, info, iters
    cache.invalidate(member.desc)
    return MemberWalk(entry.channel, entry.die, entry.parity, runs, False), reads, None, iters


def walk_failed(job, tables, cache, status, run):
    """End of a walk without a match, and the rebuild of a job that asks for one."""
    job.status = status
    cache.invalidate(job.desc)
    if job.desc.rebuild:
        rebuild(job, tables, cache, run)
    return job


def rebuild(job, tables, cache, run):
    """Member walks in map order and the accumulator's final check."""
    desc = job.desc
    if tables.stripe is None:
        raise ValueError("a rebuild runs with no STRIPE table")
    entries = tables.stripe[desc.smap]
    found = stripe_members(entries, desc)
    if found is None:
        job.status = BAD_STRIPE
        job.forbidden = sorted({e.place() for e in entries} - {(desc.channel, desc.die)})
        return job
    members, data_count = found
    accumulator = None
    for entry in members:
        member = member_view(job, entry)
        walk, reads, info, iters = walk_member(member, entry, data_count, tables, cache, run)
        job.members += 1
        job.mdecodes += len(walk.runs)
        job.reads += reads
        job.member_runs += [(run + n, entry.channel, entry.die) for n in range(len(walk.runs))]
        job.member_walks.append(walk)
        # iters names the job's last decode, a member decode included
        job.iters = iters
        run += len(walk.runs)
        if not walk.matched:
            job.status = REBUILD_MEMBER
            return job
        accumulator = info.copy() if accumulator is None else accumulator ^ info
    if not lsh_code.crc_ok(accumulator):
        job.status = REBUILD_CRC
        return job
    job.data = accumulator
    job.status = DMA_ERROR if job.dma_error else REBUILT
    return job


def end_waiting(job, tables, cache, status):
    """A job ended (abort, watchdog) while its first stage waits for sense data."""
    desc = job.desc
    stages = tables.retry[desc.ptype]
    hit = cache.lookup(desc)
    start, tracked = (min(hit[0], len(stages) - 1), hit[1]) if hit else (0, 0)
    job.reads = stage_reads(job, tables, stages[start], 0, tracked)[1]
    if job.desc.opcode == OP_FIRST_PASS:
        job.reads = [(0, 0, sat8(stages[start].offset + tracked))]
    job.fp_ran = job.fp_decoded = False
    job.status = status
    job.iters = job.stage = job.decodes = job.stalls = 0
    return job


def stop_after_decode(job, tables, cache, status):
    """A job stopped after its first decode, before the next stage decodes.

    The next stage's reads may or may not have been issued, so they are
    listed as allowed.
    """
    saved = job.malformed
    run_job(job, tables, HistoryCache() if cache is None else cache)
    job.malformed = saved
    first = job.runs[0]
    stages = tables.retry[job.desc.ptype]
    keep = [r for r in job.reads if r[0] <= 1]
    job.reads = keep
    job.status = status
    job.iters = first[2]
    job.stage = first[0]
    job.decodes = 1
    job.stalls = int(job.results[0].stalled)
    job.data = None
    job.runs = job.runs[:1]
    job.results = job.results[:1]
    if len(stages) < 2:
        job.reads = [r for r in keep if r[0] == 0]
    return job


def parity_on_first_load(job, tables, cache, errors):
    """A job whose first stage load fails its buffer parity check once or twice.

    The first error reissues the stage's reads, which the read list holds as
    a run of their own. A second one ends the job with BUF_PARITY before any
    decode is counted.
    """
    run_job(job, tables, cache)
    first = [moved_read(read, 1) for read in job.reads if read[0] == 0]
    later = [moved_read(read, read[0] + 1) for read in job.reads if read[0] > 0]
    job.reads = [r for r in job.reads if r[0] == 0] + first + later
    if errors == 2:
        job.status = BUF_PARITY
        job.iters = job.stage = job.decodes = job.stalls = 0
        job.data = None
        job.runs = []
        job.reads = job.reads[: 2 * len(first)]
    return job


def parity_on_stage_f(job, tables, cache, errors):
    """An opcode-2 job whose stage F load fails its parity check once or twice.

    The first error reissues the one read of stage F with a new epoch. The
    second ends the job with BUF_PARITY before any decode is counted.
    """
    assert job.desc.opcode == OP_FIRST_PASS
    if errors == 2:
        # the job never decodes, so its walk must leave the cache alone
        trial = HistoryCache()
        trial.entries = dict(cache.entries)
        cache = trial
    run_job(job, tables, cache)
    stage_f = job.reads[0]
    later = [moved_read(read, read[0] + 1) for read in job.reads]
    job.reads = [stage_f] + later
    if errors == 2:
        job.status = BUF_PARITY
        job.iters = job.stage = job.decodes = job.stalls = 0
        job.fp_ran = job.fp_decoded = False
        job.data = None
        job.runs = []
        job.results = []
        job.reads = job.reads[:2]
    return job


def fault_in_first_pass(job, tables, cache, faults):
    """An opcode-2 job whose first-pass decode ends with a fault once or twice.

    The first fault hands the job to the first-pass engine again with the
    same load, which is not counted. The second ends it with CTRL_FAULT.
    """
    assert job.desc.opcode == OP_FIRST_PASS
    if faults == 1:
        return run_job(job, tables, cache)
    job.reads = [(0, 0, first_pass_read(job, tables, cache)[2])]
    job.status = CTRL_FAULT
    job.iters = job.stage = job.decodes = job.stalls = 0
    job.fp_ran = job.fp_decoded = False
    job.fp_result = None
    job.data = None
    job.runs = []
    job.results = []
    return job


def reject(job, status):
    job.status = status
    job.iters = job.stage = job.decodes = job.stalls = 0
    job.reads = []
    return job


# =============================================================================
# Per-queue counters
# =============================================================================


def queue_counters(jobs):
    counters = {}
    for job in jobs:
        if job.status is None or job.optional:
            continue
        done, fail, iters, retries = counters.get(job.desc.queue, (0, 0, 0, 0))
        done += 1
        fail += int(job.status not in (OK, REBUILT))
        iters += job.iters
        retries += max(0, job.decodes - 1)
        counters[job.desc.queue] = (done, fail, iters, retries)
    return counters


def queue_fp_failed(jobs):
    """QFPFAIL of every queue that has a counted record."""
    counters = {}
    for job in jobs:
        if job.status is None or job.optional:
            continue
        counters[job.desc.queue] = counters.get(job.desc.queue, 0) + int(job.fp_ran and not job.fp_decoded)
    return counters


def queue_rebuilds(jobs):
    """(QREBUILT, QRBFAIL) of every queue that has a counted record."""
    counters = {}
    for job in jobs:
        if job.status is None or job.optional:
            continue
        rebuilt, failed = counters.get(job.desc.queue, (0, 0))
        rebuilt += int(job.status == REBUILT)
        failed += int(job.status in (REBUILD_MEMBER, REBUILD_CRC))
        counters[job.desc.queue] = (rebuilt, failed)
    return counters


def queue_stalls(jobs):
    """QSTALL of every queue that has a counted record: the sum of the stalls fields."""
    counters = {}
    for job in jobs:
        if job.status is None or job.optional:
            continue
        counters[job.desc.queue] = counters.get(job.desc.queue, 0) + job.stalls
    return counters


# =============================================================================
# Vector files
# =============================================================================


def column_hex(bits_row):
    """One 256-bit column, lane 0 in bit 0."""
    packed = np.packbits(np.asarray(bits_row, dtype=np.uint8), bitorder="little")
    return packed[::-1].tobytes().hex()


def volts_hex(volts_row):
    return volts_row.astype(np.int8).view(np.uint8)[::-1].tobytes().hex()


class Program:
    """Command list that the testbench runs in order."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def write(self, addr, data, resp=RESP_OKAY):
        self.add("W", f"{addr:04x}", f"{data & 0xFFFFFFFF:08x}", resp)

    def read(self, addr, value, mask=0xFFFFFFFF):
        self.add("R", f"{addr:04x}", f"{value & mask:08x}", f"{mask:08x}")

    def comment(self, text):
        self.add("#", text)


MAX_CODEWORDS = 1536
MAX_RUNS = 80


def page_rows(codewords):
    """(key, wordline, cells row, volts) of every page of the jobs' coupled blocks and stripes.

    A job's own page keeps the row of the job, and the other pages follow
    the jobs in block order, then the coupled blocks of stripe members and
    last the other member pages.
    """
    own = {}
    for n, job in enumerate(codewords):
        own.setdefault(job.desc.address_key(), n)
    blocks = []
    for job in codewords:
        if job.nand is not None and all(job.nand is not b for b in blocks):
            blocks.append(job.nand)
    loose = {}
    for job in codewords:
        for (channel, die), cells in job.stripe.items():
            if cells.nand is not None:
                if all(cells.nand is not b for b in blocks):
                    blocks.append(cells.nand)
                continue
            key = job.desc.on_die(channel, die).address_key()
            if key in loose and loose[key] is not cells.volts:
                raise ValueError(f"two stripes hold different cells for page {key}")
            loose[key] = cells.volts
    rows = []
    next_row = len(codewords)
    for block in blocks:
        for key, wordline, volts in block.pages():
            if key in own:
                rows.append((key, wordline, own[key], volts))
            else:
                rows.append((key, wordline, next_row, volts))
                next_row += 1
    held = {key for key, _, _, _ in rows}
    for key, volts in loose.items():
        if key in own or key in held:
            raise ValueError(f"member page {key} is also held as a job or block page")
        rows.append((key, 0, next_row, volts))
        next_row += 1
    return rows


def write_vectors(out_dir, jobs, program, note=""):
    import os

    os.makedirs(out_dir, exist_ok=True)
    codewords = [j for j in jobs if j.volts is not None]
    cw_index = {id(j): n for n, j in enumerate(codewords)}
    pages = page_rows(codewords)
    extra = [volts for _, _, row, volts in pages if row >= len(codewords)]
    if len(codewords) + len(extra) > MAX_CODEWORDS:
        raise ValueError(f"{len(codewords) + len(extra)} pages of cells, the testbench holds {MAX_CODEWORDS}")

    with open(os.path.join(out_dir, "cells.hex"), "w") as handle:
        for volts in [job.volts for job in codewords] + extra:
            rows = volts.reshape(lsh_code.BASE_COLS, lsh_code.Z)
            for row in rows:
                handle.write(volts_hex(row) + "\n")

    with open(os.path.join(out_dir, "pages.txt"), "w") as handle:
        for key, wordline, row, _ in pages:
            handle.write(" ".join(str(v) for v in key) + f" {wordline} {row}\n")
        handle.write("-1 0 0 0 0 0 0 0\n")

    with open(os.path.join(out_dir, "neighbor.txt"), "w") as handle:
        for n, job in enumerate(jobs):
            for read in job.reads:
                if read[1] != NEIGHBOR_STROBE:
                    continue
                if not isinstance(read, NeighborRead):
                    raise ValueError(f"job {n} has a neighbor read without its page")
                handle.write(f"{n} {read[0]} {read.page} {read.ptype}\n")
        handle.write("-1 0 0 0\n")

    zero_column = "0" * 64
    with open(os.path.join(out_dir, "data.hex"), "w") as data_file, open(
        os.path.join(out_dir, "orig.hex"), "w"
    ) as orig_file:
        for job in jobs:
            data = job.data.reshape(lsh_code.INFO_COLS, lsh_code.Z) if job.data is not None else None
            orig = job.info.reshape(lsh_code.INFO_COLS, lsh_code.Z) if job.info is not None else None
            for c in range(lsh_code.INFO_COLS):
                data_file.write((column_hex(data[c]) if data is not None else zero_column) + "\n")
                orig_file.write((column_hex(orig[c]) if orig is not None else zero_column) + "\n")

    with open(os.path.join(out_dir, "jobs.txt"), "w") as handle:
        handle.write(f"{len(jobs)}\n")
        for n, job in enumerate(jobs):
            dup = job.dup if job.dup is not None else (-1, 0, 0)
            mal = job.malformed if job.malformed is not None else (-1, 0, 0)
            flags = (
                int(job.writes_data and job.status is not None)
                | (int(job.dma_error) << 1)
                | (int(job.record_error) << 2)
                | (int(job.optional) << 3)
                | (int(job.status is not None) << 4)
                | (int(job.may_stop) << 5)
                | (int(job.decerr) << 6)
            )
            status = job.status if job.status is not None else 15
            handle.write(
                f"{n} {job.desc.pack():032x} {status} {job.iters} {job.stage} {job.decodes} "
                f"{cw_index.get(id(job), -1)} {flags} {len(job.reads)} "
                f"{dup[0]} {dup[1]} {dup[2]} {mal[0]} {mal[1]} {mal[2]} {job.stalls}\n"
            )

    with open(os.path.join(out_dir, "reads.txt"), "w") as handle:
        for n, job in enumerate(jobs):
            for run, strobe, offset in job.reads:
                handle.write(f"{n} {run} {strobe} {offset}\n")
        handle.write("-1 0 0 0\n")

    for n, job in enumerate(jobs):
        if any(read[0] >= MAX_RUNS for read in job.reads):
            raise ValueError(f"job {n} reads in more than {MAX_RUNS} stage runs")
    if any(job.desc.rebuild for job in jobs):
        write_rebuild(out_dir, jobs)

    with open(os.path.join(out_dir, "copies.txt"), "w") as handle:
        for n, job in enumerate(jobs):
            copy = job.copy if job.copy is not None else (-1, 0, COPY_NONE)
            late = job.late if job.late is not None else (-1, 0, 0)
            if job.copy is not None or job.late is not None:
                handle.write(f"{n} {copy[0]} {copy[1]} {copy[2]} {late[0]} {late[1]} {late[2]}\n")
        handle.write("-1 0 0 0 0 0 0\n")

    with open(os.path.join(out_dir, "program.txt"), "w") as handle:
        for line in program.lines:
            handle.write(line + "\n")
        handle.write("END\n")

    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        if note:
            handle.write(note + "\n")
        counts = {}
        for job in jobs:
            key = STATUS_NAMES.get(job.status, "none")
            counts[key] = counts.get(key, 0) + 1
        handle.write(" ".join(f"{k}={v}" for k, v in sorted(counts.items())) + "\n")
        for n, job in enumerate(jobs):
            first_pass = ""
            if job.desc.opcode == OP_FIRST_PASS:
                r = job.fp_result
                first_pass = f" first pass ran {int(job.fp_ran)} decoded {int(job.fp_decoded)}"
                if r is not None:
                    first_pass += f" converged {int(r.converged)} iterations {r.iterations}"
            rebuilt = ""
            if job.desc.rebuild:
                rebuilt = f" map {job.desc.smap} members {job.members} mdecodes {job.mdecodes}"
                rebuilt += "".join(
                    f" [{w.channel},{w.die}{'p' if w.parity else ''} {w.runs}]" for w in job.member_walks
                )
            handle.write(
                f"job {n} q{job.desc.queue} p{job.desc.profile} t{job.desc.ptype} {job.setting} "
                f"{STATUS_NAMES.get(job.status, 'none')} iters {job.iters} stage {job.stage} "
                f"decodes {job.decodes} stalls {job.stalls} runs {job.runs}{first_pass}{rebuilt}\n"
            )


def rebuild_differs(job):
    """A rebuilt result that is not the job's own written codeword."""
    return job.status in (REBUILT, DMA_ERROR) and job.data is not None and bool((job.data != job.info).any())


def write_rebuild(out_dir, jobs):
    """Record fields of the rebuild jobs, and the (channel, die) of each member run.

    A run of -1 names a map entry that the job must never read, written for
    a job whose map cannot be used.
    """
    import os

    with open(os.path.join(out_dir, "rebuild.txt"), "w") as handle:
        for n, job in enumerate(jobs):
            if job.desc.rebuild:
                handle.write(
                    f"{n} {job.members} {job.mdecodes} {int(job.restarted)} {int(rebuild_differs(job))}\n"
                )
        handle.write("-1 0 0 0 0\n")
    with open(os.path.join(out_dir, "members.txt"), "w") as handle:
        for n, job in enumerate(jobs):
            for run, channel, die in job.member_runs:
                handle.write(f"{n} {run} {channel} {die}\n")
            for channel, die in job.forbidden:
                handle.write(f"{n} -1 {channel} {die}\n")
        handle.write("-1 0 0 0\n")
