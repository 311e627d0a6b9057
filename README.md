# Lashio-LDPC

Lashio-LDPC is a NAND read-recovery and soft-decoding subsystem for an
enterprise NVMe SSD controller. It takes codewords that failed the first-pass
hard decoder, walks programmable read-retry thresholds, gathers up to 3-bit
soft reads, decodes them with layered min-sum LDPC engines for a 4 KiB
quasi-cyclic code (Z = 256, 16 x 148 base matrix) and writes corrected data
and completion records to DRAM.

## Block diagram

```
 s_axis_desc ──► intake ──► sched ──────────────► engine ──► output ──► m_axi
                  │  ▲        │  ▲                 ▲   │       ▲
 s_axil ──► regs ─┘  │        ▼  │                 │   │       │
                     │      retry ──► m_axis_rcmd  │   ▼       │
                     │        ▲                  cwbuf ◄── assembler ◄── s_axis_sense
                     └────────┴─────────────────────────────────┘
```

## Documents

| Document | Content |
| --- | --- |
| doc/interface.rst | ports, formats, decode arithmetic, registers, statuses |
| doc/architecture.rst | units and the signals between them |
| doc/design_review.rst | faults found in the plan, their fixes and tests |
| tools/README.rst | the tools behind the make targets |

## Build and test

The test command is `make test`. CI runs `.ci/run`, which installs the
packages it needs and runs `make lint`, `make elab` and `make test`.

## Status

This section is filled as units land.
