#!/usr/bin/env python3
# =============================================================================
# gen_stall_vectors.py : layer-status cases for the engine stop decision
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lsh_decoder import (  # noqa: E402
    CLEAN_RUN,
    END_CONVERGED,
    END_FAILED,
    END_STALLED,
    MAX_LAYER_UNSAT,
    StopRule,
    stall_outcome,
)

FAILED, CONVERGED, STALLED = END_FAILED, END_CONVERGED, END_STALLED
EXTRA_LIMIT = CLEAN_RUN

# =============================================================================
# Layer lists
# =============================================================================


def spread(total, count):
    """Split total unsatisfied checks over count layers, earliest first."""
    if count == 0:
        if total:
            raise ValueError("unsatisfied checks need a layer that is not clean")
        return []
    if total > count * MAX_LAYER_UNSAT:
        raise ValueError("too many unsatisfied checks for the layers")
    share, extra = divmod(total, count)
    return [share + (1 if n < extra else 0) for n in range(count)]


def iteration(total, clean_tail=0):
    """One iteration whose layers before the clean tail are not clean."""
    if not 0 <= clean_tail <= CLEAN_RUN:
        raise ValueError("tail longer than an iteration")
    layers = [(u, 0) for u in spread(total, CLEAN_RUN - clean_tail)]
    return layers + [(0, 1)] * clean_tail


def busy(*totals):
    """Iterations with every layer not clean."""
    layers = []
    for total in totals:
        layers += iteration(total)
    return layers


def flip_last(total):
    """One iteration whose last layer only flips a sign."""
    return [(u, 0) for u in spread(total, CLEAN_RUN - 1)] + [(0, 0)]


def clean(count=CLEAN_RUN):
    return [(0, 1)] * count


def unclean(count=1, unsat=0):
    return [(unsat, 0)] * count


def at(layers, index, status):
    layers = list(layers)
    layers[index] = status
    return layers


# =============================================================================
# Cases
# =============================================================================


class Case:
    def __init__(self, cap, window, margin, layers, expect, name):
        self.cap = cap
        self.window = window
        self.margin = margin
        self.layers = list(layers)
        self.expect = tuple(expect)
        self.name = name


def check(cases):
    """Compare the hand-worked expectation of every case with the model rule."""
    for case in cases:
        outcome = tuple(stall_outcome(case.cap, case.window, case.margin, case.layers))
        if outcome != case.expect:
            raise SystemExit(f"{case.name}: worked {case.expect}, model {outcome}")
        if len(case.layers) > case.expect[2] + 1 + EXTRA_LIMIT:
            raise SystemExit(f"{case.name}: more than 16 layers after the end")
    return cases


# Every row of the progress table, each shown by a stall or its absence
def cases_rows():
    return [
        # U 50, 50: the first row gives best 50, the last row count 1
        Case(8, 1, 0, busy(50, 50), (STALLED, 2, 31), "first_then_otherwise"),
        # W = 1 never stalls at iteration 1, which only sets best
        Case(8, 1, 0, busy(50) + busy(20, 20), (STALLED, 3, 47), "first_no_stall"),
        # 40, 45, 0, 46: U = 0 leaves count at 1, the next rise makes 2
        Case(8, 2, 0, busy(40, 45, 0, 46), (STALLED, 4, 63), "zero_keeps_count"),
        # W = 2, M = 0: 40, 30, 45, 0, 5, 8 then converges in iteration 7
        Case(8, 2, 0, busy(40, 30, 45, 0, 5, 8) + clean(), (CONVERGED, 7, 111), "zero_before_margin"),
        # W = 3, M = 10: 100, 95, 92, 89 clears count at 89 + 10 < 100,
        # then 70 clears it again and count is 3 at the cap only
        Case(8, 3, 10, busy(100, 95, 92, 89, 70, 72, 71, 60), (FAILED, 8, 127), "margin_clears"),
        # 40, 40, 40 with W = 2: two iterations without progress
        Case(8, 2, 0, busy(40, 40, 40), (STALLED, 3, 47), "otherwise_twice"),
        # M = 4, best 40: 36 + 4 = 40 is no progress
        Case(8, 1, 4, busy(40, 36), (STALLED, 2, 31), "margin_equal"),
        # 35 + 4 < 40 is progress, then 33 + 4 < 35 fails
        Case(8, 1, 4, busy(40, 35, 33), (STALLED, 3, 47), "margin_below"),
        # a rise counts as no progress
        Case(8, 1, 0, busy(40, 90), (STALLED, 2, 31), "rise"),
        # best 100 from the previous case must not carry over: U_1 = 0 sets
        # best 0, so 3 and 3 make count 2 at iteration 3
        Case(8, 2, 0, busy(100, 99) + clean(), (CONVERGED, 3, 47), "large_best"),
        Case(8, 2, 0, busy(0, 3, 3) + clean(), (STALLED, 3, 47), "first_row_at_zero"),
    ]


def cases_windows():
    plateau = busy(100) + busy(*[100] * 15)
    return [
        Case(8, 1, 0, busy(50, 50), (STALLED, 2, 31), "w1_spec"),
        Case(8, 1, 0, busy(50, 40, 40), (STALLED, 3, 47), "w1_after_progress"),
        # count 1 to 15 over iterations 2 to 16
        Case(32, 15, 0, plateau, (STALLED, 16, 255), "w15"),
        # the last layer is not clean though it has no unsatisfied check
        Case(32, 15, 0, plateau[:-16] + flip_last(100) + busy(1), (STALLED, 16, 255), "w15_flip_last"),
        # progress at iteration 10, then 15 more without
        Case(32, 15, 0, busy(100, *[100] * 8, 50, *[60] * 15), (STALLED, 25, 399), "w15_restart"),
        # count 14 at iteration 16, then progress
        Case(32, 15, 0, busy(100, *[100] * 14, 10) + clean(), (CONVERGED, 17, 271), "w15_one_short"),
        Case(8, 2, 0, busy(60, 60) + clean(), (CONVERGED, 3, 47), "w2_one_short"),
    ]


def cases_margins():
    return [
        # M = 0: only a strict fall is progress
        Case(8, 2, 0, busy(40, 39, 39, 39), (STALLED, 4, 63), "m0_strict"),
        Case(8, 2, 0, busy(40, 40, 40), (STALLED, 3, 47), "m0_equal"),
        Case(8, 2, 0, busy(40, 39, 38, 37, 36, 35, 34, 33), (FAILED, 8, 127), "m0_slow_fall"),
        # M = 8, cap 16: 300, 40, 7, 5, 3, 2, best 300, 40, 7, then
        # m = 3 and count 1, best 3, then m = 1 and count 1, converges in 7
        Case(16, 3, 8, busy(300, 40, 7, 5, 3, 2) + clean(), (CONVERGED, 7, 111), "m8_spec"),
        # M = 255 is limited to half of best: 190 < 300, 27 < 40, 5 + 3
        # is not below 7, 3 + 3 < 7, 2 + 1 is not below 3, 1 + 1 < 3
        Case(16, 3, 255, busy(300, 40, 7, 5, 3, 2, 1) + clean(), (CONVERGED, 8, 127), "m255_small_best"),
        # best 1 gives m = 0
        Case(8, 2, 255, busy(1, 1, 1), (STALLED, 3, 47), "m255_best1"),
        # best 2 gives m = 1: 1 + 1 is not below 2
        Case(8, 1, 255, busy(2, 1), (STALLED, 2, 31), "m255_best2"),
        # best 30, M = 20: m = 15 from best, so 16 is no progress
        Case(8, 1, 20, busy(30, 16), (STALLED, 2, 31), "margin_from_best"),
        # 14 + 15 < 30, then m = 7 from best 14: 14 + 7 is not below 14
        Case(8, 1, 20, busy(30, 14, 14), (STALLED, 3, 47), "margin_after_update"),
        # odd best 31: m = 15
        Case(8, 1, 100, busy(31, 16), (STALLED, 2, 31), "odd_best_no"),
        Case(8, 1, 100, busy(31, 15, 15), (STALLED, 3, 47), "odd_best_yes"),
        # U at its largest: 3840 + 255 < 4096, 3586 + 255 is not below 3840
        Case(8, 1, 255, busy(4096, 3840, 3586), (STALLED, 3, 47), "wide_sums"),
        Case(8, 1, 255, busy(4096, 3840, 3584) + clean(), (CONVERGED, 4, 63), "wide_sums_progress"),
    ]


# U = 60, 6, 6, 7, 7 with W = 3, M = 0, cap 8: count is 3 at iteration 5
def spec_prefix():
    return busy(60, 6, 6, 7)


def cases_deferred():
    tail13 = iteration(7, clean_tail=13)
    tail1 = iteration(7, clean_tail=1)
    return [
        # layers 3 to 15 of iteration 5 and 0 to 2 of iteration 6 clean
        Case(8, 3, 0, spec_prefix() + tail13 + clean(3) + unclean(13, 4), (CONVERGED, 6, 82), "spec_converges"),
        # the run breaks at layer 1 of iteration 6
        Case(8, 3, 0, spec_prefix() + tail13 + clean(1) + unclean(1, 2) + clean(), (STALLED, 6, 81),
             "breaks_unsat"),
        # a sign flip without unsatisfied checks breaks it at layer 0
        Case(8, 3, 0, spec_prefix() + tail13 + unclean(1) + clean(), (STALLED, 6, 80), "breaks_flip"),
        # last layer of iteration 5 not clean: at once
        Case(8, 3, 0, spec_prefix() + busy(7) + clean(), (STALLED, 5, 79), "at_once"),
        # a flip at layer 3 of iteration 5 restarts the run, 12 layers long
        # at the end, so convergence comes at layer 3 of iteration 6
        Case(8, 3, 0, spec_prefix() + at(tail13, 3, (0, 0)) + at(clean(), 15, (0, 0)), (CONVERGED, 6, 83),
             "run_restarts"),
        # only layer 15 of iteration 5 clean, the run then waits 15 layers
        Case(8, 3, 0, spec_prefix() + tail1 + clean(15) + unclean(1), (CONVERGED, 6, 94), "longest_wait"),
        Case(8, 3, 0, spec_prefix() + tail1 + clean(14) + unclean(1) + clean(), (STALLED, 6, 94),
             "longest_wait_breaks"),
        # a clean layer within a busy iteration does not defer
        Case(8, 3, 0, spec_prefix() + at(busy(7), 8, (0, 1)) + clean(), (STALLED, 5, 79), "clean_inside"),
        # deferral from a count reached with U = 0 in the way
        Case(8, 2, 0, busy(40, 45, 0) + iteration(50, clean_tail=4) + clean(4) + unclean(1) + clean(),
             (STALLED, 5, 68), "deferred_after_zero"),
    ]


def cases_caps():
    return [
        # cap 1: iteration 1 only sets best, the layers after are not run
        Case(1, 1, 0, busy(50) + clean(), (FAILED, 1, 15), "cap1"),
        Case(1, 15, 255, clean(), (CONVERGED, 1, 15), "cap1_clean"),
        Case(1, 1, 0, iteration(50, clean_tail=8) + clean(), (FAILED, 1, 15), "cap1_tail"),
        # count reaches W at the cap: no stall
        Case(2, 1, 0, busy(50, 50) + clean(), (FAILED, 2, 31), "cap2_at_cap"),
        Case(2, 1, 0, busy(50) + iteration(50, clean_tail=8) + clean(), (FAILED, 2, 31), "cap2_tail"),
        Case(2, 1, 0, busy(50, 40), (FAILED, 2, 31), "cap2_progress"),
        # found at cap - 1, at once, taking effect in the cap iteration, and
        # overtaken by convergence there
        Case(3, 1, 0, busy(50, 50) + clean(), (STALLED, 2, 31), "cap_minus1"),
        Case(3, 1, 0, busy(50) + iteration(50, clean_tail=8) + clean(4) + unclean(1) + clean(), (STALLED, 3, 36),
             "cap_minus1_deferred"),
        Case(3, 1, 0, busy(50) + iteration(50, clean_tail=8) + clean(8) + unclean(8, 3), (CONVERGED, 3, 39),
             "cap_minus1_overtaken"),
        # count 3 = W at iteration 4 = cap, also with a clean run open
        Case(4, 3, 0, busy(50, 50, 50, 50) + clean(), (FAILED, 4, 63), "w_at_cap"),
        Case(4, 3, 0, busy(50, 50, 50) + iteration(50, clean_tail=3) + clean(), (FAILED, 4, 63),
             "w_at_cap_tail"),
        # cap 32: progress every iteration to 31, then none
        Case(32, 1, 0, busy(*range(400, 370, -1), 371) + clean(), (STALLED, 31, 495), "cap32_at_31"),
        Case(32, 1, 0, busy(*range(400, 369, -1), 371) + clean(), (FAILED, 32, 511), "cap32_at_cap"),
    ]


def cases_zero():
    flips = unclean(16)
    return [
        # W = 2, M = 0: 40, 30, 45, 0, 5, 8: no stall, converges in 7, fails at cap 6
        Case(8, 2, 0, busy(40, 30, 45, 0, 5, 8) + clean(), (CONVERGED, 7, 111), "spec_converges"),
        Case(6, 2, 0, busy(40, 30, 45, 0, 5, 8) + clean(), (FAILED, 6, 95), "spec_cap6"),
        # three flip-only iterations keep count at 0, then 40 is no progress
        Case(8, 1, 0, busy(40) + flips * 3 + busy(40), (STALLED, 5, 79), "flips_keep_count"),
        Case(8, 1, 0, busy(5, 0, 5), (STALLED, 3, 47), "zero_between"),
        # best 100 first, so a carried best would hide the stall below
        Case(8, 1, 0, busy(100) + clean(), (CONVERGED, 2, 31), "large_best"),
        Case(8, 2, 0, flips + busy(3, 3) + clean(), (STALLED, 3, 47), "zero_first"),
        Case(8, 2, 255, busy(100, 120, 0, 110), (STALLED, 4, 63), "zero_with_margin"),
        Case(8, 1, 0, flips * 8 + clean(), (FAILED, 8, 127), "zero_only"),
        # clean layers amid flips, never 16 in a row
        Case(4, 1, 0, (clean(15) + unclean(1)) * 4 + clean(), (FAILED, 4, 63), "fifteen_clean"),
    ]


# =============================================================================
# Random cases
# =============================================================================


def random_layers(rng, total, clean_tail=0):
    """Split total over the busy layers, some of them clean."""
    busy_layers = CLEAN_RUN - clean_tail
    if total > busy_layers * MAX_LAYER_UNSAT:
        total = busy_layers * MAX_LAYER_UNSAT
    weights = rng.dirichlet(np.full(busy_layers, 1.5))
    counts = rng.multinomial(total, weights)
    while counts.max() > MAX_LAYER_UNSAT:
        high = int(counts.argmax())
        low = int(counts.argmin())
        move = counts[high] - MAX_LAYER_UNSAT
        counts[high] -= move
        counts[low] += move
    layers = []
    for unsat in counts:
        unsat = int(unsat)
        clean_layer = unsat == 0 and rng.random() < 0.3
        layers.append((unsat, int(clean_layer)))
    return layers + clean(clean_tail)


def random_case(rng, n):
    cap = int(rng.choice([1, 2, 3, 4, 6, 8, 8, 10, 12, 16, 20, 32]))
    window = int(rng.choice([0, 1, 2, 3, 3, 4, 5, 8, 15]))
    margin = int(rng.choice([0, 0, 1, 4, 8, 16, 32, 100, 255]))
    total = int(rng.integers(20, 3000))
    converge_rate = float(rng.uniform(0.0, 0.25))
    layers = []
    corrected = False

    # U falls or wanders until the codeword is corrected in mid-iteration
    while len(layers) < cap * CLEAN_RUN:
        if corrected:
            layers += clean()
        elif len(layers) >= CLEAN_RUN and rng.random() < converge_rate:
            corrected = True
            keep = int(rng.integers(1, CLEAN_RUN + 1))
            share = total if rng.random() < 0.5 else max(1, total // 3)
            layers += random_layers(rng, min(share, keep * MAX_LAYER_UNSAT), clean_tail=CLEAN_RUN - keep)
        elif rng.random() < 0.06:
            layers += unclean(CLEAN_RUN)
        else:
            tail = int(rng.integers(1, 12)) if rng.random() < 0.4 else 0
            layers += random_layers(rng, total, clean_tail=tail)
            total = int(max(1, min(4000, round(total * rng.uniform(0.7, 1.12) + rng.normal(0, 3)))))
    outcome = stall_outcome(cap, window, margin, layers)

    # up to 16 layers past the end, which the testbench must leave unread
    layers = layers[: outcome.end_layer + 1]
    for _ in range(int(rng.integers(0, EXTRA_LIMIT + 1))):
        layers.append((0, 1) if rng.random() < 0.5 else (int(rng.integers(0, 40)), 0))
    return Case(cap, window, margin, layers, outcome, f"random_{n}")


ENDINGS = {
    (FAILED, False): "a failure at the cap",
    (CONVERGED, False): "a convergence",
    (CONVERGED, True): "a deferred stall overtaken by convergence",
    (STALLED, False): "a stall at once",
    (STALLED, True): "a deferred stall",
}


def ending(case):
    rule = StopRule(case.cap, case.window, case.margin)
    for unsat, clean_layer in case.layers:
        kind = rule.layer(unsat, clean_layer)
        if kind is not None:
            return kind, rule.deferred
    raise ValueError("layer list ends before the decode does")


def cases_random(count=300, seed=0x57A11):
    rng = np.random.default_rng(seed)
    cases = [random_case(rng, n) for n in range(count)]
    seen = {ending(case) for case in cases}
    missing = sorted(set(ENDINGS) - seen)
    if missing:
        raise SystemExit("random cases miss " + ", ".join(ENDINGS[m] for m in missing))
    return cases


# =============================================================================
# Output
# =============================================================================

TESTS = {
    "stall_rows": cases_rows,
    "stall_windows": cases_windows,
    "stall_margins": cases_margins,
    "stall_deferred": cases_deferred,
    "stall_caps": cases_caps,
    "stall_zero": cases_zero,
    "stall_random": cases_random,
}


def write_cases(path, cases):
    with open(path, "w") as handle:
        handle.write(f"cases {len(cases)}\n")
        for case in cases:
            handle.write(f"case {case.cap} {case.window} {case.margin} {len(case.layers)}\n")
            for unsat, clean_layer in case.layers:
                handle.write(f"layer {unsat} {int(clean_layer)}\n")
            handle.write("expect {} {} {}\n".format(*case.expect))


def main(argv=None):
    parser = argparse.ArgumentParser(description="write stop-decision cases for the engine")
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args(argv)

    cases = TESTS[args.test]()
    if args.test != "stall_random":
        check(cases)
    os.makedirs(args.out, exist_ok=True)
    write_cases(os.path.join(args.out, "cases.txt"), cases)
    print(f"{args.test}: {len(cases)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
