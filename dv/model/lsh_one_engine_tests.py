#!/usr/bin/env python3
# =============================================================================
# lsh_one_engine_tests.py : stimulus of the one-engine top-level tests
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_system as m  # noqa: E402
from lsh_top_tests import DEAD, MIX, TopTest, mixed_jobs  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

E2E_QUEUES = [0, 5, 12, 20]
E2E_PROFILES = [0, 2, 4, 5]
E2E_MIN_UNCORRECTABLE = 2
E2E_MIN_RETRIES = 8

# share tolerance of use case 2, in percent of each queue's weight
SHARE_TOLERANCE = 10

# =============================================================================
# Mixed end-to-end set
# =============================================================================


def test_e2e(test, count=64):
    test.setup(queues=E2E_QUEUES, ring_log2=4)
    mixed_jobs(test, count, E2E_QUEUES, bp_profiles=E2E_PROFILES)

    # top up with dead codewords until the set holds its failures
    dead_ptypes = [ptype for setting, ptype, _ in MIX if setting is DEAD]
    while sum(job.status == m.UNCORRECTABLE for job in test.jobs) < E2E_MIN_UNCORRECTABLE:
        test.job_where(
            E2E_QUEUES[len(test.jobs) % len(E2E_QUEUES)],
            E2E_PROFILES[len(test.jobs) % len(E2E_PROFILES)],
            dead_ptypes[0],
            [DEAD],
            lambda job: job.status == m.UNCORRECTABLE,
        )
    retried = sum(job.decodes > 1 for job in test.jobs)
    assert retried >= E2E_MIN_RETRIES, f"only {retried} jobs retried"

    p = test.program
    p.add("BP", 1)
    p.add("NAND", 40, 1500)
    p.add("LIMIT", m.QUEUE_DEPTH)
    test.send(test.jobs)
    test.finish()

    # no event of any unit, the absent engine included
    p.read(m.REG_ERR_COUNT, 0, 0xFFFF)
    p.read(m.REG_ERRLOG, 0, 0x80000000)

    statuses = {}
    for job in test.jobs:
        name = m.STATUS_NAMES[job.status]
        statuses[name] = statuses.get(name, 0) + 1
    test.note = (
        f"queues {E2E_QUEUES}, profiles {E2E_PROFILES}, {retried} jobs with retries, "
        + ", ".join(f"{name} {n}" for name, n in sorted(statuses.items()))
    )


# =============================================================================
# Fairness and light-queue latency
# =============================================================================


def programmed_weights(program):
    """QCFG weight of every queue that the program writes, the last write winning."""
    weights = {}
    for line in program.lines:
        words = line.split()
        if len(words) < 3 or words[0] != "W":
            continue
        address = int(words[1], 16)
        if m.REG_QCFG <= address < m.REG_QCFG + 4 * m.NUM_QUEUES:
            weights[(address - m.REG_QCFG) // 4] = int(words[2], 16) & 0xFF
    return weights


def test_fairness(test, out_dir, **settings):
    # The fairness module keeps a decode cache that holds profiles by id, so it
    # is loaded only for this test.
    import lsh_fair_tests as fair

    fair.build(test, **settings)
    fair.write(test, out_dir)

    # Limits of use case 2, from the weights that the program writes
    weights = programmed_weights(test.program)
    light_share = weights[fair.LIGHT_QUEUE] / (weights[fair.LIGHT_QUEUE] + weights[fair.HEAVY_QUEUE])
    low = light_share * (100 - SHARE_TOLERANCE) / 100
    high = light_share * (100 + SHARE_TOLERANCE) / 100

    # One capped decode of the heavy profile at one pair of circulants a
    # cycle, with no hazard stall for a table of ten or more pairs a layer.
    heavy_profile = test.tables.profiles[fair.PROFILE if settings.get("stall") is None else fair.STALL_PROFILE]
    pairs = len(test.tables.code.pairs)
    assert min(test.tables.code.layer_pairs) >= 10
    capped = heavy_profile.cap * pairs

    with open(os.path.join(out_dir, "limits.txt"), "w") as handle:
        handle.write(f"{low:.4f} {high:.4f} {capped}\n")
    with open(os.path.join(out_dir, "summary.txt"), "a") as handle:
        handle.write(f"light share {low:.4f} to {high:.4f}, capped decode {capped} cycles ({pairs} pairs)\n")


# =============================================================================
# Test list
# =============================================================================

TESTS = {
    "top_one_engine": (test_e2e, 61),
    "top_one_engine_fairness": (
        lambda t, out: test_fairness(t, out, isolated=32, windows=2, warmup=48, cap=16),
        62,
    ),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one one-engine test")
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("out", help="output folder")
    args = parser.parse_args(argv)
    builder, seed = TESTS[args.test]
    test = TopTest(args.test, seed)
    if args.test == "top_one_engine":
        builder(test)
        test.write(args.out)
    else:
        builder(test, args.out)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        print(args.test + ": " + "".join(handle.readlines()[:2]).strip().replace("\n", "; "))
    return 0


if __name__ == "__main__":
    sys.exit(main())
