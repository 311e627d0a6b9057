#!/usr/bin/env python3
# =============================================================================
# lsh_credit_tests.py : queues whose weight or QUANTUM is written with 0
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_bf  # noqa: E402
import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_slot_tests import capped_profiles, read_cases  # noqa: E402
from lsh_top_tests import DEAD  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

ZERO_QUEUE = 5
OTHER_QUEUE = 22
JOBS_PER_QUEUE = 4
QCFG_RESET = 1 | (32 << 16)
QUANTUM_RESET = 64

# Eight capped jobs end in about 3,200 cycles at this read latency, or 5,800
# with first passes. A queue left without credit holds its jobs for good, so
# the bound only has to sit well clear of those figures.
NAND_LATENCY = 200
END_BOUND = 40000

# The weight write also carries a cap of 16, which must not take effect
# because the write is refused whole.
REGISTERS = {
    "weight": (m.REG_QCFG + 4 * ZERO_QUEUE, 16 << 16, QCFG_RESET),
    "quantum": (m.REG_QUANTUM, 0, QUANTUM_RESET),
}


def test_zero_credit(test):
    """QCFG.WEIGHT or QUANTUM written with 0, then capped decodes on two queues.

    Each case of zero_credit.txt writes the register with 0, which must be
    answered SLVERR and leave the register as it was. Four jobs of pages that
    never decode go to queue 5 and four to queue 22, one stage of one hard
    read at cap 2, and every one of them must end within END_BOUND cycles.
    The register is then written with its old value, so that a case that
    fails still ends.
    """
    p = test.program
    test.tables.retry[0] = [m.Stage(0, 0, 0, 0)]
    capped_profiles(test.tables)
    test.tables.fp_profiles = [lsh_bf.Profile.default(2) for _ in range(m.NUM_PROFILES)]
    test.first_pass = True
    test.setup(queues=[ZERO_QUEUE, OTHER_QUEUE])
    p.add("NAND", NAND_LATENCY, NAND_LATENCY)

    notes = []
    for name, register, opcode in read_cases("zero_credit.txt"):
        address, refused, value = REGISTERS[register]
        opcode = int(opcode)
        p.comment(f"case {name}: {register} written with 0, opcode-{opcode} jobs")
        p.write(address, refused, m.RESP_SLVERR)
        p.read(address, value)

        jobs = []
        for n in range(2 * JOBS_PER_QUEUE):
            queue = ZERO_QUEUE if n % 2 == 0 else OTHER_QUEUE
            job = test.run(test.new_job(queue, n % m.NUM_PROFILES, 0, DEAD, opcode=opcode))
            assert job.status == m.UNCORRECTABLE and job.decodes == 1, top.status_text(job)
            jobs.append(job)
        first = test.jobs.index(jobs[0])
        test.send(jobs)
        p.add("WAIT_RECORDS_BY", first, len(jobs), END_BOUND)

        p.write(address, value)
        p.add("WAIT_RECORDS", first, len(jobs))
        notes.append(name)

    p.read(m.REG_ERR_COUNT, 0)
    test.finish()
    test.note = "cases " + ", ".join(notes)


TESTS = {
    "top_zero_credit": (test_zero_credit, 103),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one credit test")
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
