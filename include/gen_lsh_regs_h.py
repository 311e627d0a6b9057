#!/usr/bin/env python3
# =============================================================================
# gen_lsh_regs_h.py : writes the C register header from one table
# =============================================================================

"""Write include/lsh_regs.h from the register table below.

Run from the repository root:  python3 include/gen_lsh_regs_h.py
"""

import sys
from pathlib import Path

# -----------------------------------------------------------------------------
# Register table
# -----------------------------------------------------------------------------

# name, offset, access, reset value (None when it has none), fields
# fields are (name, lsb, width)
REGISTERS = [
    ("ID",           0x000, "RO",  0x4C534831, []),
    ("VERSION",      0x004, "RO",  0x00010400, [("PATCH", 0, 8), ("MINOR", 8, 8),
                                                ("MAJOR", 16, 16)]),
    ("CTRL",         0x008, "RW",  0x0,        [("ENABLE", 0, 1)]),
    ("STATUS",       0x00C, "RO",  0x1,        [("DISABLED", 0, 1), ("ACTIVE_BANK", 1, 1),
                                                ("FATAL", 2, 1), ("FP_UNUSABLE", 3, 1),
                                                ("SLOTS_USED", 8, 6)]),
    ("COMMIT",       0x010, "WO",  None,       [("FLIP", 0, 1)]),
    ("BANK_USE",     0x014, "RO",  0x0,        [("BANK0", 0, 6), ("BANK1", 16, 6)]),
    ("WATCHDOG",     0x018, "RW",  0x0,        []),
    ("QUANTUM",      0x01C, "RW",  64,         [("QUANTUM", 0, 16)]),
    ("QUEUE_ENABLE", 0x020, "RW",  0x0,        []),
    ("QUEUE_ABORT",  0x024, "W1S", 0x0,        []),
    ("ABORT_DONE",   0x028, "W1C", 0x0,        []),
    ("REBUILD_WDOG", 0x02C, "RW",  0xFFFFFFFF, []),
    ("IRQ_STATUS",   0x030, "W1C", 0x0,        [("COMPLETION", 0, 1), ("ERROR", 1, 1),
                                                ("ABORT_DONE", 2, 1), ("FATAL", 3, 1)]),
    ("IRQ_ENABLE",   0x034, "RW",  0x0,        [("COMPLETION", 0, 1), ("ERROR", 1, 1),
                                                ("ABORT_DONE", 2, 1), ("FATAL", 3, 1)]),
    ("IRQ_COALESCE", 0x038, "RW",  0x1,        [("COUNT", 0, 8), ("TIMER", 8, 24)]),
    ("RING_BASE_LO", 0x040, "RW",  0x0,        [("ADDR", 5, 27)]),
    ("RING_BASE_HI", 0x044, "RW",  0x0,        [("ADDR", 0, 8)]),
    ("RING_SIZE",    0x048, "RW",  0x0,        [("LOG2", 0, 4)]),
    ("RING_PROD",    0x04C, "RO",  0x0,        [("INDEX", 0, 16)]),
    ("RING_CONS",    0x050, "RW",  0x0,        [("INDEX", 0, 16)]),
    ("ERRLOG",       0x060, "RO",  0x0,        [("CODE", 0, 4), ("SLOT", 8, 5), ("UNIT", 16, 4),
                                                ("VALID", 31, 1)]),
    ("ERR_COUNT",    0x064, "RO",  0x0,        [("COUNT", 0, 16)]),
]

# per-queue arrays: name, base, stride, count, access, reset, fields
QUEUE_ARRAYS = [
    ("QCFG",   0x100, 4,  32, "RW", 0x00200001, [("WEIGHT", 0, 8), ("RESERVATION", 8, 6),
                                                  ("CAP", 16, 6)]),
    ("QCOUNT", 0x200, 16, 32, "RO", 0x0,        []),
    ("QSTALL", 0x400, 4,  32, "RO", 0x0,        []),
    ("QFPFAIL", 0x480, 4, 32, "RO", 0x0,        []),
    ("QREBUILT", 0x500, 4, 32, "RO", 0x0,       []),
    ("QRBFAIL", 0x580, 4, 32, "RO", 0x0,        []),
]

QCOUNT_WORDS = [("DONE", 0x0), ("FAIL", 0x4), ("ITERS", 0x8), ("RETRIES", 0xC)]

# table windows: name, base, entries, banked, fields
WINDOWS = [
    ("LLR",        0x1000, 128,  True,  [("VALUE", 0, 5)]),
    ("PROFILE",    0x1400, 32,   True,  [("CAP", 0, 6), ("STALL_WINDOW", 8, 4),
                                         ("STALL_MARGIN", 16, 8), ("THRESH", 0, 13)]),
    ("RETRY",      0x1800, 64,   True,  [("OFFSET", 0, 8), ("STROBES", 8, 2), ("STEP", 10, 4),
                                         ("LLR_CLASS", 14, 2), ("NBR", 16, 1), ("NPTYPE", 17, 2),
                                         ("TSEL", 19, 1), ("LLR_TABLE", 20, 4)]),
    ("RETRY_LEN",  0x1900, 4,    True,  [("STAGES", 0, 5)]),
    ("NEIGHBOR",   0x1A00, 16,   True,  [("DELTA", 0, 13), ("OFFSET", 16, 8), ("NBIT", 24, 1)]),
    ("STRIPE",     0x1B00, 64,   True,  [("CHANNEL", 0, 4), ("DIE", 4, 4), ("PARITY", 8, 1),
                                         ("VALID", 9, 1)]),
    ("SCHED",      0x2000, 1024, True,  [("OFFSET", 0, 2), ("NORM", 2, 5)]),
    ("FP_PROFILE", 0x1500, 64,   True,  [("CAP", 0, 6)] +
                                        [(f"THETA{k}", 4 * k, 3) for k in range(8)]),
    ("CODE_PAIR",  0x4000, 320,  False, [("A_SHIFT", 0, 8), ("A_COL", 8, 7), ("A_VALID", 15, 1),
                                         ("B_SHIFT", 16, 8), ("B_COL", 24, 7), ("B_VALID", 31, 1)]),
    ("CODE_LAYER", 0x4800, 16,   False, [("PAIRS", 0, 5)]),
]

# address of one entry from its natural indices
WINDOW_INDEX = {
    "LLR":        ("t, b", "(8u * (t) + (b))"),
    "PROFILE":    ("p, w", "(4u * (p) + (w))"),
    "RETRY":      ("ptype, s", "(16u * (ptype) + (s))"),
    "RETRY_LEN":  ("ptype", "(ptype)"),
    "NEIGHBOR":   ("ptype, nptype", "(4u * (ptype) + (nptype))"),
    "STRIPE":     ("m, e", "(16u * (m) + (e))"),
    "SCHED":      ("p, i, b", "(128u * (p) + 4u * ((i) - 1u) + (b))"),
    "FP_PROFILE": ("p, w", "(8u * (p) + (w))"),
    "CODE_PAIR":  ("n", "(n)"),
    "CODE_LAYER": ("l", "(l)"),
}

STATUS_CODES = ["OK", "UNCORRECTABLE", "CRC_MISMATCH", "ABORTED", "QUEUE_FULL",
                "QUEUE_DISABLED", "BAD_DESCRIPTOR", "TIMEOUT", "SENSE_ERROR", "BUF_PARITY",
                "CTRL_FAULT", "DMA_ERROR", "REBUILT", "REBUILD_MEMBER", "REBUILD_CRC",
                "BAD_STRIPE"]

EVENT_CODES = [(1, "FSM_ILLEGAL"), (2, "PTR_REPAIRED"), (3, "PTR_FATAL"), (4, "SENSE_STALE"),
               (5, "SENSE_DUPLICATE"), (6, "SENSE_MALFORMED"), (7, "BUF_PARITY"),
               (8, "DMA_ERROR"), (9, "WATCHDOG"), (10, "READ_LOST"), (11, "RING_WRITE_ERR"),
               (12, "FP_UNUSABLE")]

UNITS = ["REGS", "INTAKE", "SCHED", "RETRY", "ASSEMBLER", "CWBUF", "ENGINE0", "ENGINE1",
         "OUTPUT", "FIRST"]

# -----------------------------------------------------------------------------
# Writer
# -----------------------------------------------------------------------------

COLUMN = 48


def define(name, value):
    return f"#define {name:<{COLUMN}} {value}"


def field_lines(prefix, fields):
    lines = []
    for name, lsb, width in fields:
        mask = ((1 << width) - 1) << lsb
        lines.append(define(f"{prefix}_{name}_SHIFT", f"{lsb}u"))
        lines.append(define(f"{prefix}_{name}_MASK", f"0x{mask:08X}u"))
    return lines


def render():
    out = [
        "/* =========================================================================",
        " * lsh_regs.h : Lashio-LDPC register map",
        " * =========================================================================",
        " * Generated by include/gen_lsh_regs_h.py. Edit the table there, not here.",
        " */",
        "",
        "#ifndef LSH_REGS_H",
        "#define LSH_REGS_H",
        "",
        "/* Control and status registers */",
    ]
    for name, offset, access, reset, fields in REGISTERS:
        out.append("")
        out.append(f"/* {name}, {access} */")
        out.append(define(f"LSH_REG_{name}", f"0x{offset:04X}u"))
        if reset is not None:
            out.append(define(f"LSH_{name}_RESET", f"0x{reset:08X}u"))
        out.extend(field_lines(f"LSH_{name}", fields))

    out.append("")
    out.append("/* Per-queue registers */")
    for name, base, stride, count, access, reset, fields in QUEUE_ARRAYS:
        out.append("")
        out.append(f"/* {name}[0..{count - 1}], {access} */")
        out.append(define(f"LSH_REG_{name}(q)", f"(0x{base:04X}u + {stride}u * (q))"))
        out.append(define(f"LSH_{name}_RESET", f"0x{reset:08X}u"))
        out.extend(field_lines(f"LSH_{name}", fields))
        if name == "QCOUNT":
            for word, offset in QCOUNT_WORDS:
                out.append(define(f"LSH_QCOUNT_{word}", f"0x{offset:X}u"))

    out.append("")
    out.append("/* Table windows, written with WSTRB = 0xF */")
    for name, base, entries, banked, fields in WINDOWS:
        args, index = WINDOW_INDEX[name]
        bank_text = "banked" if banked else "one bank, written while disabled"
        out.append("")
        out.append(f"/* {name}, {entries} entries, {bank_text} */")
        out.append(define(f"LSH_WIN_{name}", f"0x{base:04X}u"))
        out.append(define(f"LSH_WIN_{name}_ENTRIES", f"{entries}u"))
        out.append(define(f"LSH_WIN_{name}_ADDR({args})", f"(0x{base:04X}u + 4u * {index})"))
        out.extend(field_lines(f"LSH_{name}", fields))

    out.append("")
    out.append("/* Completion status codes */")
    for value, name in enumerate(STATUS_CODES):
        out.append(define(f"LSH_COMPL_STATUS_{name}", f"{value}u"))

    out.append("")
    out.append("/* Event codes */")
    for value, name in EVENT_CODES:
        out.append(define(f"LSH_EVENT_{name}", f"{value}u"))

    out.append("")
    out.append("/* Event units */")
    for value, name in enumerate(UNITS):
        out.append(define(f"LSH_UNIT_{name}", f"{value}u"))

    out.append("")
    out.append("#endif /* LSH_REGS_H */")
    return "\n".join(out) + "\n"


def main():
    target = Path(__file__).resolve().parent / "lsh_regs.h"
    target.write_text(render())
    return 0


if __name__ == "__main__":
    sys.exit(main())
