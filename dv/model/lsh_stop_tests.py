#!/usr/bin/env python3
# =============================================================================
# lsh_stop_tests.py : stops aimed between a job's pop and its hand-over
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lsh_system as m  # noqa: E402
import lsh_top_tests as top  # noqa: E402
from lsh_top_tests import FRESH  # noqa: E402

# =============================================================================
# Aims
# =============================================================================

# The measuring jobs are stopped this many cycles after their pop, in the
# load of their engine. The aimed jobs are stopped in the cycle of their pop,
# of the context read and of the hand-over.
MEASURE_AFTER_POP = 60
WINDOW = (0, 1, 2)

# A fixed NAND latency keeps each pop as long after its admission as the last.
NAND_LATENCY = 200

# Each job has a queue of its own, so that both deficits of its queue start
# from zero, and the aborted queues stay disabled.
JOBS_PER_KIND = 2 + 2 * len(WINDOW)
KINDS = ((m.OP_RECOVER, "min-sum"), (m.OP_FIRST_PASS, "first-pass"))
QUEUES = list(range(len(KINDS) * JOBS_PER_KIND))


# =============================================================================
# Steps
# =============================================================================


def stopped_job(test, queue, opcode, status):
    """A job whose stop meets it before any decode, as the model ends it."""
    job = test.new_job(queue, 0, 0, FRESH, opcode=opcode)
    m.end_waiting(job, test.tables, test.cache, status)
    return test.jobs.index(job), job


def settle(test):
    p = test.program
    p.add("WAIT_IDLE")
    p.add("POLL", f"{m.REG_STATUS:04x}", "00000000", "00003f00", 2000)


def abort_done(test, queue):
    p = test.program
    p.add("POLL", f"{m.REG_ABORT_DONE:04x}", f"{1 << queue:08x}", f"{1 << queue:08x}", 2000)
    p.write(m.REG_ABORT_DONE, 1 << queue)


def watchdog_job(test, queue, opcode, aim, window):
    p = test.program
    n, job = stopped_job(test, queue, opcode, m.TIMEOUT)
    p.add(aim, n, window)
    test.send([job])
    settle(test)
    p.write(m.REG_WATCHDOG, 0)
    p.add("STOP_MEASURE" if window == MEASURE_AFTER_POP else "STOP_WINDOW", n)
    test.drain_log([(m.EV_WATCHDOG, m.UNIT_RETRY)])


def abort_job(test, queue, opcode, aim, window):
    p = test.program
    n, job = stopped_job(test, queue, opcode, m.ABORTED)
    test.send([job])
    p.add(aim, n, queue, window)
    settle(test)
    p.add("STOP_MEASURE" if window == MEASURE_AFTER_POP else "STOP_WINDOW", n)
    abort_done(test, queue)
    test.drain_log([])


# =============================================================================
# Tests
# =============================================================================


def test_stop_window(test):
    """Watchdog and abort stops in each cycle from the pop to the hand-over.

    Min-sum jobs run first, so that the first-pass engine has built its
    column view before its first job.
    """
    p = test.program
    top.fp_setup(test, QUEUES)
    p.add("NAND", NAND_LATENCY, NAND_LATENCY)
    queues = iter(QUEUES)
    for opcode, kind in KINDS:
        p.comment(f"{kind}: pop and abort delay, abort in the load")
        abort_job(test, next(queues), opcode, "ABORT_AT_POP", MEASURE_AFTER_POP)
        p.comment(f"{kind}: watchdog delay, expiry in the load")
        watchdog_job(test, next(queues), opcode, "WATCHDOG_AT_POP", MEASURE_AFTER_POP)
        for window in WINDOW:
            p.comment(f"{kind}: watchdog stop {window} cycles after the pop")
            watchdog_job(test, next(queues), opcode, "WATCHDOG_AIM", window)
        for window in WINDOW:
            p.comment(f"{kind}: abort stop {window} cycles after the pop")
            abort_job(test, next(queues), opcode, "ABORT_AIM", window)
    test.note = "stops aimed at the pop of min-sum and first-pass jobs"
    test.finish()


TESTS = {
    "top_stop_window": (test_stop_window, 81),
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the vectors of one stop-window test")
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
