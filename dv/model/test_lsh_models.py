#!/usr/bin/env python3
# =============================================================================
# test_lsh_models.py : code, encoder and decoder model checks
# =============================================================================

import os
import sys
import traceback

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_bf_vectors  # noqa: E402
import gen_engine_vectors as vectors  # noqa: E402
import lsh_bf  # noqa: E402
import gen_stall_vectors  # noqa: E402
import lsh_code  # noqa: E402
import lsh_coupling  # noqa: E402
import lsh_decoder  # noqa: E402
import lsh_float  # noqa: E402
import lsh_system  # noqa: E402

TABLE = os.path.join(HERE, "..", "tests", "cases", "code_table.hex")
ALPHA_K = 13


def flat_profile(cap):
    return lsh_decoder.Profile(cap, 8, 64, 512, [[(ALPHA_K, 0)] * 4 for _ in range(32)])


def table():
    return lsh_code.load(TABLE)


# =============================================================================
# Code table and encoder
# =============================================================================


def test_crc_check_value():
    assert lsh_code.crc32c(b"123456789") == 0xE3069283


def test_table_rules():
    code = table()
    assert lsh_code.check(code) == []
    assert all(n <= lsh_code.MAX_LAYER_PAIRS for n in code.layer_pairs)


def test_table_is_reproducible():
    assert lsh_code.construct().words() == table().words()


def test_stress_table_rules():
    code = lsh_code.construct(lsh_code.STRESS_SEED, stress=True)
    assert lsh_code.check(code, stress=True) == []
    shared = 0
    base = code.base_matrix()
    for l in range(lsh_code.BASE_ROWS):
        nxt = (l + 1) % lsh_code.BASE_ROWS
        shared += int(((base[l, : lsh_code.INFO_COLS] >= 0) & (base[nxt, : lsh_code.INFO_COLS] >= 0)).sum())
    assert shared > 0


def test_encoder():
    code = table()
    rng = np.random.default_rng(1)
    for _ in range(4):
        info = lsh_code.make_info(rng)
        word = lsh_code.encode(code, info)
        assert lsh_code.is_codeword(code, word)
        assert (word[: lsh_code.K_BITS] == info).all()
        assert lsh_code.crc_ok(word)


# =============================================================================
# Decoders
# =============================================================================


def test_models_agree_at_low_error_rate():
    code = table()
    rng = np.random.default_rng(2)
    hard_llr = [8, -8, 0, 0, 0, 0, 0, 0]
    for _ in range(4):
        word = lsh_code.encode(code, lsh_code.make_info(rng))
        bins = vectors.hard_bins(word, 0.003, rng)
        exact = lsh_decoder.decode(code, hard_llr, bins, flat_profile(16))
        conv, _, hard = lsh_float.decode(code, np.where(bins == 0, 1.0, -1.0), ALPHA_K / 16, 16)
        assert exact.converged and (exact.hard == word).all()
        assert conv and (hard == word).all()

    sigma = vectors.sigma_for_ber(0.01)
    soft = vectors.bin_llrs(sigma)
    table_values = vectors.quantize(soft, 15.0 / max(abs(v) for v in soft))
    for _ in range(4):
        word = lsh_code.encode(code, lsh_code.make_info(rng))
        bins = vectors.soft_bins(word, sigma, rng)
        exact = lsh_decoder.decode(code, table_values, bins, flat_profile(16))
        conv, _, hard = lsh_float.decode(code, np.array(soft)[bins], ALPHA_K / 16, 16)
        assert exact.converged and (exact.hard == word).all()
        assert conv and (hard == word).all()


def test_all_erasure_stops_in_first_iteration():
    code = table()
    bins = np.full(lsh_code.N_BITS, 3)
    result = lsh_decoder.decode(code, [5, 3, 1, 0, -1, -3, -5, -7], bins, flat_profile(8))
    assert result.converged and result.iterations == 1 and result.stop_layer == 15
    assert not result.hard.any()
    assert result.histogram == [0, 0, 0, lsh_code.N_BITS, 0, 0, 0, 0]
    assert result.unsat == 0


def test_cap_is_reported_on_failure():
    code = table()
    rng = np.random.default_rng(3)
    word = lsh_code.encode(code, lsh_code.make_info(rng))
    bins = vectors.hard_bins(word, 0.03, rng)
    result = lsh_decoder.decode(code, [8, -8, 0, 0, 0, 0, 0, 0], bins, flat_profile(3))
    assert not result.converged and result.iterations == 3
    assert result.unsat == sum(result.layer_unsat[32:48])
    assert result.bands[0] == 3


def test_scaling_floors_and_offsets():
    magnitude = np.array([0, 1, 15, 16, 127])
    assert lsh_decoder.scale(magnitude, 16, 0).tolist() == [0, 1, 15, 16, 127]
    assert lsh_decoder.scale(magnitude, 13, 1).tolist() == [0, 0, 11, 12, 102]
    assert lsh_decoder.scale(magnitude, 1, 3).tolist() == [0, 0, 0, 0, 4]


# =============================================================================
# Stall rule
# =============================================================================

FAILED = lsh_decoder.END_FAILED
CONVERGED = lsh_decoder.END_CONVERGED
STALLED = lsh_decoder.END_STALLED


def busy_layers(*totals):
    """Iterations of 16 layers that are not clean, each carrying its U."""
    layers = []
    for total in totals:
        share, extra = divmod(total, 16)
        layers += [(share + (1 if n < extra else 0), False) for n in range(16)]
    return layers


def clean_layers(count=16):
    return [(0, True)] * count


def stall_trace(window, margin, totals, cap=32):
    """best and count after each iteration of busy layers."""
    rule = lsh_decoder.StopRule(cap, window, margin)
    trace = []
    for unsat, clean in busy_layers(*totals):
        assert rule.layer(unsat, clean) is None
        if rule.layers % 16 == 0:
            trace.append((rule.best, rule.count))
    return trace


def outcome(cap, window, margin, layers):
    return tuple(lsh_decoder.stall_outcome(cap, window, margin, layers))


# W = 3, M = 0: 60, 6, 6, 7, 7, count 3 at iteration 5
def test_stall_example_deferred():
    prefix = busy_layers(60, 6, 6, 7)
    fifth = [(3, False), (2, False), (2, False)] + clean_layers(13)
    # layers 0 to 2 of iteration 6 clean: converged at index 80 + 2
    assert outcome(8, 3, 0, prefix + fifth + clean_layers(3) + busy_layers(5)) == (CONVERGED, 6, 82)
    # layer 2 of iteration 6 breaks the run: the stall takes effect there
    assert outcome(8, 3, 0, prefix + fifth + clean_layers(2) + [(1, False)]) == (STALLED, 6, 82)
    # the last layer of iteration 5 not clean: at once
    assert outcome(8, 3, 0, prefix + busy_layers(7)) == (STALLED, 5, 79)
    # without the window the clean run decides alone
    assert outcome(8, 0, 0, prefix + fifth + clean_layers(3)) == (CONVERGED, 6, 82)


# W = 3, M = 8, cap 16: 300, 40, 7, 5, 3, 2
def test_stall_example_margin_limit():
    trace = stall_trace(3, 8, [300, 40, 7, 5, 3, 2], cap=16)
    assert trace == [(300, 0), (40, 0), (7, 0), (7, 1), (3, 0), (3, 1)]
    # converging in iteration 7 as in finding T2
    assert outcome(16, 3, 8, busy_layers(300, 40, 7, 5, 3, 2) + clean_layers()) == (CONVERGED, 7, 111)
    # M = 255 is limited the same way: 40 + 150 < 300 and 7 + 20 < 40
    trace = stall_trace(3, 255, [300, 40, 7, 5, 3, 2, 1], cap=16)
    assert trace == [(300, 0), (40, 0), (7, 0), (7, 1), (3, 0), (3, 1), (1, 0)]


# W = 3, M = 10: 100, 95, 92, 89
def test_stall_example_best_at_clear():
    assert stall_trace(3, 10, [100, 95, 92, 89]) == [(100, 0), (100, 1), (100, 2), (89, 0)]
    # count 3 first at iteration 7: 88, 87, 86 against best 89 with m = 10
    assert outcome(8, 3, 10, busy_layers(100, 95, 92, 89, 88, 87, 86)) == (STALLED, 7, 111)
    assert outcome(6, 3, 10, busy_layers(100, 95, 92, 89, 88, 87)) == (FAILED, 6, 95)


# W = 2, M = 0: 40, 30, 45, 0, 5, 8
def test_stall_example_zero_row():
    assert stall_trace(2, 0, [40, 30, 45, 0, 5, 8]) == [(40, 0), (30, 0), (30, 1), (30, 1), (5, 0), (5, 1)]
    assert outcome(8, 2, 0, busy_layers(40, 30, 45, 0, 5, 8) + clean_layers()) == (CONVERGED, 7, 111)
    # a seventh 8 makes count 2
    assert outcome(8, 2, 0, busy_layers(40, 30, 45, 0, 5, 8, 8)) == (STALLED, 7, 111)
    # U_1 = 0 takes the first row
    assert stall_trace(2, 0, [0, 3]) == [(0, 0), (0, 1)]


# W = 1, M = 0: 50, 50
def test_stall_example_window_one():
    assert outcome(8, 1, 0, busy_layers(50, 50)) == (STALLED, 2, 31)
    assert outcome(2, 1, 0, busy_layers(50, 50)) == (FAILED, 2, 31)
    assert outcome(8, 1, 0, busy_layers(50, 49, 49)) == (STALLED, 3, 47)


# finding T1: cap 8, W = 3, M = 0, U = 60, 6, 6, 7, 7 corrected in iteration 5
def test_stall_finding_t1():
    layers = busy_layers(60, 6, 6, 7) + [(4, False), (2, False), (1, False)] + clean_layers(13)
    assert outcome(8, 3, 0, layers + clean_layers(16)) == (CONVERGED, 6, 82)
    rule = lsh_decoder.StopRule(8, 3, 0)
    assert [rule.layer(u, c) for u, c in layers] == [None] * 80
    assert rule.found_iteration == 5 and rule.deferred


# finding T2: M = 8, W = 3, cap 16, U = 300, 40, 7, 5, 3, 2, converging in iteration 7
def test_stall_finding_t2():
    sixth = [(1, False), (1, False)] + clean_layers(14)
    layers = busy_layers(300, 40, 7, 5, 3) + sixth + clean_layers(2) + busy_layers(9)
    assert outcome(16, 3, 8, layers) == (CONVERGED, 7, 97)


# finding T3: both readings of each example
def test_stall_finding_t3():
    assert outcome(4, 3, 10, busy_layers(100, 95, 92, 89)) == (FAILED, 4, 63)
    assert outcome(8, 2, 0, busy_layers(40, 30, 45, 0, 5, 8) + clean_layers()) == (CONVERGED, 7, 111)
    assert outcome(6, 2, 0, busy_layers(40, 30, 45, 0, 5, 8)) == (FAILED, 6, 95)


def test_stall_rule_limits():
    # count reaching W at the cap is a failure at the cap
    assert outcome(4, 3, 0, busy_layers(50, 50, 50, 50)) == (FAILED, 4, 63)
    tail = [(50, False)] + clean_layers(15)
    assert outcome(4, 3, 0, busy_layers(50, 50, 50) + tail) == (FAILED, 4, 63)
    # the longest wait: only the last layer clean, the run ends 15 layers on
    second = [(7, False)] * 15 + [(0, True)]
    assert outcome(8, 1, 0, busy_layers(7) + second + clean_layers(15)) == (CONVERGED, 3, 46)
    assert outcome(8, 1, 0, busy_layers(7) + second + clean_layers(14) + [(0, False)]) == (STALLED, 3, 46)
    for bad in ((1, True), (257, False), (-1, False)):
        try:
            outcome(8, 1, 0, [bad])
        except ValueError:
            continue
        raise AssertionError(f"layer {bad} accepted")
    try:
        outcome(8, 1, 0, busy_layers(50))
    except ValueError:
        pass
    else:
        raise AssertionError("a cut layer list gave an outcome")


# Release 1.0: the first run of 16 clean layers, else the cap
def release_outcome(cap, layers):
    run = 0
    for index, (_, clean) in enumerate(layers[: 16 * cap]):
        run = run + 1 if clean else 0
        if run == 16:
            return (CONVERGED, index // 16 + 1, index)
    return (FAILED, cap, 16 * cap - 1)


def test_stall_window_zero_is_release():
    rng = np.random.default_rng(7)
    for _ in range(300):
        cap = int(rng.integers(1, 33))
        layers = []
        for _ in range(16 * cap):
            clean = bool(rng.random() < 0.8)
            layers.append((0 if clean else int(rng.integers(0, 4)), clean))
        assert outcome(cap, 0, int(rng.integers(0, 256)), layers) == release_outcome(cap, layers)


# The rule read off a whole trace: convergence point, stall iteration, then
# whichever of the two comes first.
def trace_outcome(cap, window, margin, layers):
    converge = None
    run = 0
    for index, (_, clean) in enumerate(layers):
        run = run + 1 if clean else 0
        if run == 16:
            converge = index
            break
    found = None
    best = count = 0
    for i in range(1, cap + 1):
        total = sum(unsat for unsat, _ in layers[16 * (i - 1) : 16 * i])
        m = min(margin, best // 2)
        if i == 1:
            best, count = total, 0
        elif total == 0:
            pass
        elif total + m < best:
            best, count = total, 0
        else:
            count += 1
        if window and count >= window and i < cap:
            found = i
            break
    if found is None or (converge is not None and converge <= 16 * found - 1):
        if converge is not None and converge < 16 * cap:
            return (CONVERGED, converge // 16 + 1, converge)
        return (FAILED, cap, 16 * cap - 1)
    end = 16 * found - 1
    breaks = next((j for j in range(end, len(layers)) if not layers[j][1]), None)
    if converge is not None and (breaks is None or converge < breaks):
        return (CONVERGED, converge // 16 + 1, converge)
    return (STALLED, breaks // 16 + 1, breaks)


def test_stall_rule_against_trace_reading():
    cases = gen_stall_vectors.cases_random(120, seed=11)
    for name, build in gen_stall_vectors.TESTS.items():
        if name != "stall_random":
            cases += build()
    for case in cases:
        layers = [(u, bool(c)) for u, c in case.layers]
        assert outcome(case.cap, case.window, case.margin, layers) == case.expect
        assert trace_outcome(case.cap, case.window, case.margin, layers) == case.expect, case.name


def check_trace(result, profile):
    kind = STALLED if result.stalled else CONVERGED if result.converged else FAILED
    layers = list(zip(result.layer_unsat, result.layer_clean))
    expected = outcome(profile.cap, profile.window, profile.margin, layers)
    assert (kind, result.iterations, result.layers_run - 1) == expected
    assert len(layers) == result.layers_run


def test_decode_stall_follows_rule():
    code = table()
    rng = np.random.default_rng(4)
    hard_llr = [8, -8, 0, 0, 0, 0, 0, 0]
    seen = set()
    for rate in (0.02, 0.004, 0.03):
        word = lsh_code.encode(code, lsh_code.make_info(rng))
        bins = vectors.hard_bins(word, rate, rng)
        plain = flat_profile(6)
        base = lsh_decoder.decode(code, hard_llr, bins, plain)
        check_trace(base, plain)
        assert not base.stalled and base.stall_found_iteration == 0
        for window, margin in ((1, 0), (2, 255)):
            profile = flat_profile(6)
            profile.window, profile.margin = window, margin
            result = lsh_decoder.decode(code, hard_llr, bins, profile)
            check_trace(result, profile)
            # the same layers run until the stall ends the decode
            assert result.layer_unsat == base.layer_unsat[: result.layers_run]
            assert result.layer_clean == base.layer_clean[: result.layers_run]
            if not result.stalled:
                assert (result.hard == base.hard).all() and result.iterations == base.iterations
            seen.add("stalled" if result.stalled else "converged" if result.converged else "failed")
    assert seen >= {"stalled", "converged"}, seen


def test_float_stall_follows_rule():
    code = table()
    rng = np.random.default_rng(5)
    word = lsh_code.encode(code, lsh_code.make_info(rng))
    bins = vectors.hard_bins(word, 0.03, rng)
    llr = np.where(bins == 0, 1.0, -1.0)
    base = lsh_float.decode_result(code, llr, ALPHA_K / 16, 6)
    result = lsh_float.decode_result(code, llr, ALPHA_K / 16, 6, window=1, margin=100)
    assert not base.stalled and not base.converged
    assert result.stalled and result.layers == base.layers[: len(result.layers)]
    assert outcome(6, 1, 100, result.layers) == (STALLED, result.iterations, len(result.layers) - 1)


# =============================================================================
# First-pass engine
# =============================================================================


def reference_bf(checks_of_column, syndrome_of, y, thetas, cap, visible):
    """Bit-serial decode that keeps every syndrome it has seen.

    checks_of_column[c][lane] lists the (layer, check) pairs of that bit, and
    syndrome_of(x) computes the syndrome from scratch. A column reads the
    syndrome as it stood after the column visible steps before it.
    """
    num_cols = len(checks_of_column)
    z = len(checks_of_column[0])
    x = y.copy()
    history = [syndrome_of(x)]
    if not history[0].any():
        return True, 0, x
    for step in range(cap * num_cols):
        iteration, c = divmod(step, num_cols)
        seen = history[max(0, step - visible + 1)]
        flips = []
        for lane in range(z):
            j = c * z + lane
            energy = 1 if x[j] == y[j] else -1
            for layer, check in checks_of_column[c][lane]:
                energy += 1 if seen[layer, check] == 0 else -1
            if energy <= -thetas[iteration]:
                flips.append(j)
        for j in flips:
            x[j] ^= 1
        history.append(syndrome_of(x))
        if flips and not history[-1].any():
            return True, iteration + 1, x
    return False, cap, x


def toy_code(rng, rows=4, num_cols=10, z=16):
    columns = []
    for c in range(num_cols):
        weight = 1 if c == num_cols - 1 else int(rng.integers(2, rows))
        layers = sorted(rng.choice(rows, weight, replace=False))
        columns.append([(int(l), int(rng.integers(0, z))) for l in layers])
    return lsh_bf.ColumnView(columns, False)


def checks_of(view, z):
    return [[[(l, (lane - s) % z) for l, s in entries] for lane in range(z)] for entries in view.columns]


def dense_syndrome(view, rows, z):
    matrix = np.zeros((rows * z, len(view.columns) * z), dtype=np.int64)
    for c, entries in enumerate(view.columns):
        for l, s in entries:
            for r in range(z):
                matrix[l * z + r, c * z + (r + s) % z] = 1
    return lambda x: ((matrix @ x) & 1).astype(np.uint8).reshape(rows, z)


def test_bf_column_view_of_table():
    code = table()
    view = lsh_bf.column_view(code)
    assert not view.unusable
    base = code.base_matrix()
    for c, entries in enumerate(view.columns):
        expected = sorted((l, int(base[l, c])) for l in range(lsh_code.BASE_ROWS) if base[l, c] >= 0)
        assert sorted(entries) == expected
        assert len(entries) == (lsh_code.COL_WEIGHT if c < lsh_code.INFO_COLS else len(lsh_code.parity_layers(c)))


def test_bf_unusable_tables():
    code = table()
    heavy = gen_bf_vectors.weight_five_table(code)
    repeat = gen_bf_vectors.repeated_column_table(code)
    assert lsh_bf.column_view(heavy).unusable
    assert max(len(e) for e in lsh_bf.column_view(repeat).columns) == lsh_code.COL_WEIGHT
    assert lsh_bf.column_view(repeat).unusable
    codeword = lsh_code.encode(code, lsh_code.make_info(np.random.default_rng(3)))
    result = lsh_bf.decode(lsh_bf.column_view(heavy), codeword, lsh_bf.Profile.default())
    assert not result.converged and result.iterations == 0 and result.unusable


def test_bf_profile_words():
    profile = lsh_bf.Profile(17, [k % 6 for k in range(32)])
    words = profile.words()
    assert words[0] == 17 and words[1] == 0x10543210
    assert lsh_bf.Profile.from_words(words) == profile
    assert lsh_bf.Profile(0, profile.thetas).engine_cap() == 1
    assert lsh_bf.Profile(40, profile.thetas).engine_cap() == 32


def test_bf_toy_codes_match_reference():
    rng = np.random.default_rng(11)
    rows, z = 4, 16
    differ = converged = 0
    for case in range(40):
        view = toy_code(rng, rows=rows, z=z)
        syndrome_of = dense_syndrome(view, rows, z)
        # the zero word plus a few errors, as bit flipping does not depend on the codeword
        y = np.zeros(len(view.columns) * z, dtype=np.uint8)
        y[rng.choice(y.size, int(rng.integers(1, 5)), replace=False)] = 1
        thetas = [int(v) for v in rng.integers(0, 3, 32)]
        profile = lsh_bf.Profile(int(rng.integers(1, 9)), thetas)
        outcomes = {}
        for visible in (1, 4):
            model = lsh_bf.decode(view, y, profile, visible=visible, rows=rows)
            expected = reference_bf(checks_of(view, z), syndrome_of, y, thetas, profile.cap, visible)
            assert (model.converged, model.iterations) == expected[:2], (case, visible)
            assert (model.x == expected[2]).all(), (case, visible)
            if model.converged:
                converged += 1
                assert not syndrome_of(model.x).any()
            outcomes[visible] = (model.converged, model.iterations, model.x.tobytes())
        differ += outcomes[1] != outcomes[4]
    # the visibility changes some outcomes, so a model that ignored it shows
    assert differ > 0 and converged >= 20


def test_bf_code_table_matches_reference():
    code = table()
    view = lsh_bf.column_view(code)
    rng = np.random.default_rng(12)
    checks = checks_of(view, lsh_code.Z)
    syndrome_of = lambda x: lsh_code.syndrome_rows(code, x)  # noqa: E731
    profile = lsh_bf.Profile(3, list(lsh_bf.DEFAULT_THETAS))
    for errors, visible in ((6, 1), (40, 1), (40, 4)):
        codeword = lsh_code.encode(code, lsh_code.make_info(rng))
        y = codeword.copy()
        y[rng.choice(lsh_code.N_BITS, errors, replace=False)] ^= 1
        model = lsh_bf.decode(view, y, profile, visible=visible)
        expected = reference_bf(checks, syndrome_of, y, profile.thetas, profile.cap, visible)
        assert (model.converged, model.iterations) == expected[:2]
        assert (model.x == expected[2]).all()


def test_bf_converged_words_are_codewords():
    code = table()
    view = lsh_bf.column_view(code)
    rng = np.random.default_rng(13)
    profile = lsh_bf.Profile.default()
    converged = 0
    for ber in (0.0, 0.001, 0.002, 0.003):
        codeword = lsh_code.encode(code, lsh_code.make_info(rng))
        bins = gen_bf_vectors.hard_read(codeword, ber, rng)
        result = lsh_bf.decode(view, bins, profile)
        if result.converged:
            converged += 1
            assert lsh_code.is_codeword(code, result.x)
        if ber == 0.0:
            assert result.converged and result.iterations == 0
    assert converged >= 3


def test_bf_bins_read_as_hard_bits():
    code = table()
    view = lsh_bf.column_view(code)
    rng = np.random.default_rng(14)
    codeword = lsh_code.encode(code, lsh_code.make_info(rng))
    bins = np.where(codeword == 1, rng.integers(1, 8, codeword.shape), 0)
    result = lsh_bf.decode(view, bins, lsh_bf.Profile.default())
    assert result.converged and result.iterations == 0 and (result.x == codeword).all()


def test_bf_cap_is_reported_on_failure():
    code = table()
    view = lsh_bf.column_view(code)
    rng = np.random.default_rng(15)
    codeword = lsh_code.encode(code, lsh_code.make_info(rng))
    bins = gen_bf_vectors.hard_read(codeword, 0.002, rng)
    result = lsh_bf.decode(view, bins, lsh_bf.Profile(7, [5] * 32))
    assert not result.converged and result.iterations == 7 and result.flips == 0


# =============================================================================
# Opcode-2 jobs in the system model
# =============================================================================


def fp_tables():
    tables = lsh_system.Tables(
        table(),
        lsh_system.default_llr_tables(),
        [lsh_system.default_profile(16) for _ in range(8)],
        [[lsh_system.Stage(-4, 0, 0, 0), lsh_system.Stage(0, 3, 4, 3)]] * 4,
        lsh_system.default_fp_profiles(),
    )
    return tables


def fp_job(tables, rng, setting, queue=0):
    desc = lsh_system.Descriptor(queue, 0, 0, 1, 2, 3, 0x123, 4, 5, 0x8000, opcode=lsh_system.OP_FIRST_PASS)
    job = lsh_system.Job(desc=desc)
    job.info = lsh_code.make_info(rng)
    job.volts = setting.sample(rng, lsh_code.encode(tables.code, job.info))
    return job


def test_first_pass_success_keeps_the_cache():
    tables = fp_tables()
    rng = np.random.default_rng(21)
    cache = lsh_system.HistoryCache()
    job = lsh_system.run_job(fp_job(tables, rng, lsh_system.CellSetting("fresh", 0.0, 0)), tables, cache)
    assert job.status == lsh_system.OK and job.fp_ran and job.fp_decoded
    assert job.reads == [(0, 0, -4)] and job.decodes == 0 and job.stage == 0
    assert job.iters == job.fp_result.iterations and (job.data == job.info).all()
    assert cache.entries == {}
    assert lsh_system.queue_fp_failed([job]) == {0: 0}


def test_first_pass_failure_walks_from_the_start_stage():
    tables = fp_tables()
    rng = np.random.default_rng(22)
    cache = lsh_system.HistoryCache()
    worn = lsh_system.CellSetting("worn", 0.35, 4)
    for _ in range(20):
        job = lsh_system.run_job(fp_job(tables, rng, worn, queue=3), tables, cache)
        if job.fp_ran and not job.fp_decoded and job.decodes >= 1:
            break
    else:
        raise AssertionError("no first-pass failure found")
    assert job.reads[0] == (0, 0, -4)
    assert [r for r in job.reads if r[0] == 1][0] == (1, 0, -4)
    assert job.iters == job.runs[-1][2]
    assert lsh_system.queue_fp_failed([job]) == {3: 1}


def test_first_pass_parity_and_fault():
    tables = fp_tables()
    rng = np.random.default_rng(23)
    fresh = lsh_system.CellSetting("fresh", 0.0, 0)
    once = lsh_system.parity_on_stage_f(fp_job(tables, rng, fresh), tables, lsh_system.HistoryCache(), 1)
    assert once.reads[:2] == [(0, 0, -4), (1, 0, -4)] and once.fp_decoded
    twice = lsh_system.parity_on_stage_f(fp_job(tables, rng, fresh), tables, lsh_system.HistoryCache(), 2)
    assert twice.status == lsh_system.BUF_PARITY and twice.reads == [(0, 0, -4), (1, 0, -4)]
    assert not twice.fp_ran
    fault = lsh_system.fault_in_first_pass(fp_job(tables, rng, fresh), tables, lsh_system.HistoryCache(), 2)
    assert fault.status == lsh_system.CTRL_FAULT and fault.reads == [(0, 0, -4)] and not fault.fp_ran


# =============================================================================
# Sense packets
# =============================================================================

STALE = lsh_system.EV_SENSE_STALE
DUPLICATE = lsh_system.EV_SENSE_DUPLICATE


def test_sense_repeat_is_not_counted():
    slot = lsh_system.SenseSlot()
    epoch = slot.start_stage([0, 1, 2])
    assert slot.packet(epoch, 0) == (True, True, None)
    assert slot.packet(epoch, 0) == (False, False, DUPLICATE)
    assert not slot.returned()
    assert slot.packet(epoch, 1) == (True, True, None)
    assert slot.packet(epoch, 2) == (True, True, None)
    assert slot.returned()
    # still a duplicate once the stage has returned and decodes
    assert slot.packet(epoch, 1) == (False, False, DUPLICATE)


def test_sense_late_copy_is_stale():
    slot = lsh_system.SenseSlot()
    first = slot.start_stage([0, 1])
    slot.packet(first, 0)
    slot.packet(first, 1)
    second = slot.start_stage([0, 1, 2])
    assert slot.packet(first, 0) == (False, False, STALE)
    assert slot.outstanding == 3
    # a read the stage did not issue counts in place of one it did
    assert slot.packet(second, 7) == (True, False, STALE)
    assert slot.packet(second, 0) == (True, True, None)
    assert slot.packet(second, 1) == (True, True, None)
    assert slot.returned()
    assert slot.packet(second, 2) == (False, False, STALE)


def test_sense_late_copies_in_the_epoch_window_are_stale():
    for late in (8, 64, lsh_system.SENSE_EPOCHS - 1):
        slot = lsh_system.SenseSlot()
        first = slot.start_stage([0])
        slot.packet(first, 0)
        for _ in range(late - 1):
            slot.packet(slot.start_stage([0]), 0)
        current = slot.start_stage([0])
        assert slot.packet(first, 0) == (False, False, STALE)
        assert slot.packet(current, 0) == (True, True, None)


def test_sense_events_of_a_walk():
    job = lsh_system.Job(desc=None)
    job.reads = [(0, 0, 0), (1, 0, 0), (1, 1, -4), (1, 2, 4)]
    job.copy = (0, 0, lsh_system.COPY_STAGE)
    assert lsh_system.sense_events(job) == [DUPLICATE]
    job.copy = (0, 0, lsh_system.COPY_NEXT_STAGE)
    assert lsh_system.sense_events(job) == [STALE]
    job.copy = (0, 0, lsh_system.COPY_RELEASE)
    assert lsh_system.sense_events(job) == [STALE]
    job.copy = None
    job.dup = (1, 2, 7)
    assert lsh_system.sense_events(job) == [STALE]


# =============================================================================
# Coupled channel
# =============================================================================

COUPLED = lsh_coupling.Coupling("worn_coupled", lsh_system.CellSetting("worn", 0.3, 0), 24)
PAGE_MAP = lsh_coupling.PageMap()


def coupled_block(rng, first_wordline=10, wordlines=2, job_pages=()):
    block = lsh_coupling.CoupledBlock(1, 2, 0x1234, COUPLED, PAGE_MAP, first_wordline, wordlines)
    block.program(rng, table(), job_pages, cws=(3,))
    return block


def test_gray_levels_erased_and_adjacent():
    levels = lsh_coupling.gray_level(np.arange(8))
    assert sorted(levels.tolist()) == list(range(8)) and levels[0] == 0
    codes = np.zeros(8, dtype=np.int64)
    codes[levels] = np.arange(8)
    assert all(bin(int(codes[k]) ^ int(codes[k + 1])).count("1") == 1 for k in range(7))
    ones = [np.ones(4, dtype=np.uint8)] * 3
    assert PAGE_MAP.levels_of(ones).tolist() == [0] * 4


def test_page_map_delta_reaches_the_next_wordline():
    for v in range(3):
        for n in range(3):
            page = PAGE_MAP.page(7, v)
            aggressor = page + PAGE_MAP.delta(v, n)
            assert PAGE_MAP.wordline(aggressor) == 8 and PAGE_MAP.ptype(aggressor) == n
    pair = PAGE_MAP.pairs()[3][0]
    assert lsh_system.Descriptor(0, 0, 3, 0, 0, 0, 0, 4095, 0, 0).aggressor_page(pair) is None


def test_coupling_shift_follows_the_aggressor_level():
    rng = np.random.default_rng(3)
    block = coupled_block(rng, wordlines=2)
    victim = block.volts(block.key(PAGE_MAP.page(10, 0), 3)).astype(float)
    bits = block.bits[(PAGE_MAP.page(10, 0), 3)]
    levels = PAGE_MAP.levels_of([block.bits[(PAGE_MAP.page(11, k), 3)] for k in range(3)])
    low = victim[(bits == 1) & (levels == 0)].mean()
    high = victim[(bits == 1) & (levels == 7)].mean()
    assert abs((high - low) - COUPLED.strength) < 1.5
    # the last programmed wordline has no aggressor, so its cells sit as uncoupled ones
    top = block.volts(block.key(PAGE_MAP.page(11, 0), 3)).astype(float)
    top_bits = block.bits[(PAGE_MAP.page(11, 0), 3)]
    assert abs(top[top_bits == 1].mean() + COUPLED.setting.mean) < 0.5


def test_shared_aggressor_and_victim_pages_are_one_store():
    rng = np.random.default_rng(4)
    block = coupled_block(rng, wordlines=3, job_pages=[PAGE_MAP.page(10, 0), PAGE_MAP.page(11, 2)])
    pages = list(block.pages())
    assert len(pages) == 9 and len({k for k, _, _ in pages}) == 9
    first = block.job(0, 0, PAGE_MAP.page(10, 0), 3, 0, 0)
    second = block.job(0, 0, PAGE_MAP.page(11, 2), 3, 1, 0)
    pair = PAGE_MAP.pairs()[0][2]
    aggressor = first.desc.aggressor_page(pair)
    assert aggressor == second.desc.page
    key = (1, 2, 0x1234, aggressor, 3, 2)
    assert block.volts(key) is second.volts
    rows = lsh_system.page_rows([first, second])
    assert {row for key, _, row, _ in rows if key == second.desc.address_key()} == {1}
    assert sorted(row for _, _, row, _ in rows) == list(range(9))


def test_stage_tables_use_the_neighbor_bit():
    stage = lsh_system.Stage(8, 1, 8, 0, nbr=1, nptype=2, tsel=1, llr_table=12)
    neighbor, plain = lsh_coupling.stage_tables(COUPLED, stage, 2, 0, samples=1 << 16)
    assert all(-16 <= v <= 15 for v in neighbor + plain)
    assert plain[4:] == [0] * 4
    assert neighbor[0] > 0 and neighbor[3] < 0 and neighbor[4] > 0 and neighbor[7] < 0
    assert neighbor[1] != neighbor[5] or neighbor[2] != neighbor[6]
    zeros, ones = lsh_coupling.stage_statistics(COUPLED, stage, 2, 0, samples=1 << 16)
    err_neighbor = sum(min(zeros[b], ones[b]) for b in range(8))
    err_plain = sum(min(zeros[b] + zeros[b + 4], ones[b] + ones[b + 4]) for b in range(4))
    assert err_neighbor < err_plain
    weak = lsh_coupling.stage_statistics(COUPLED, stage, 0, 0, samples=1 << 16)
    assert sum(min(weak[0][b], weak[1][b]) for b in range(8)) > err_neighbor


# =============================================================================
# Neighbor stages
# =============================================================================


def test_stage_word_fields():
    old = lsh_system.Stage(-6, 2, 5, 2)
    assert old.word() == (0xFA | (2 << 8) | (5 << 10) | (2 << 14))
    assert old.table_index(3) == 14
    stage = lsh_system.Stage(4, 1, 3, 1, nbr=1, nptype=2, tsel=1, llr_table=9)
    assert stage.word() >> 16 == 1 | (2 << 1) | (1 << 3) | (9 << 4)
    assert stage.table_index(0) == 9 and stage.legal()
    assert not lsh_system.Stage(0, 2, 1, 0, nbr=1).legal()
    pair = lsh_system.NeighborPair(-3, -2, 1)
    assert pair.word() == 0x1FFD | (0xFE << 16) | (1 << 24)


def test_descriptor_noagg_bit():
    desc = lsh_system.Descriptor(0, 0, 0, 0, 0, 0, 0, 5, 0, 0, noagg=1)
    assert desc.pack() == (1 | (1 << 14) | (5 << 56)) and desc.legal()
    assert desc.aggressor_page(lsh_system.NeighborPair(3)) is None
    bad = lsh_system.Descriptor(0, 0, 0, 0, 0, 0, 0, 5, 0, 0, smap=1)
    assert bad.pack() == (1 | (1 << 72) | (5 << 56)) and not bad.legal()
    desc.noagg = 0
    assert desc.aggressor_page(lsh_system.NeighborPair(3)) == 8
    assert desc.aggressor_page(lsh_system.NeighborPair(-6)) is None
    desc.page = 4093
    assert desc.aggressor_page(lsh_system.NeighborPair(2)) == 4095
    assert desc.aggressor_page(lsh_system.NeighborPair(3)) is None


def neighbor_job(rng, noagg=0):
    block = coupled_block(rng, job_pages=[PAGE_MAP.page(10, 1)])
    job = block.job(0, 0, PAGE_MAP.page(10, 1), 3, 0, 0, noagg=noagg)
    tables = lsh_system.Tables(table(), lsh_system.default_llr_tables(), [flat_profile(4)], [[]] * 4)
    tables.neighbor = PAGE_MAP.pairs({(1, 2): -5}, {(1, 2): 1})
    stage = lsh_system.Stage(6, 1, 4, 0, nbr=1, nptype=2, tsel=1, llr_table=12)
    tables.retry = [[], [stage], [], []]
    return job, tables, stage


def test_neighbor_stage_reads_and_bins():
    rng = np.random.default_rng(5)
    job, tables, stage = neighbor_job(rng)
    offsets, reads, neighbor = lsh_system.stage_reads(job, tables, stage, 0, 9)
    assert [r[1] for r in reads] == [0, 1, 2, 7]
    assert [r[2] for r in reads[:3]] == [15, 11, 19] and reads[3][2] == -5
    assert (neighbor.page, neighbor.ptype) == (PAGE_MAP.page(10, 1) + 4, 2)
    bins = lsh_system.stage_bins(job, 0, offsets, neighbor)
    count = sum(lsh_system.read_cells(job.volts, o).astype(np.int64) for o in offsets)
    top = lsh_system.read_cells(job.nand.volts(neighbor.key(job.desc)), -5)
    assert np.array_equal(bins, count + 4 * top)
    assert lsh_system.moved_read(neighbor, 3).page == neighbor.page

    job.desc.noagg = 1
    offsets, reads, neighbor = lsh_system.stage_reads(job, tables, stage, 0, 9)
    assert [r[1] for r in reads] == [0, 1, 2] and neighbor == 1
    assert np.array_equal(lsh_system.stage_bins(job, 0, offsets, neighbor), count + 4)


def test_neighbor_tracked_offset_folds_bins():
    stage = lsh_system.Stage(0, 1, 3, 0, nbr=1)
    histogram = [0, 10, 4, 0, 0, 1, 8, 0]
    assert lsh_system.tracked_update(5, stage, histogram) == 8
    plain = lsh_system.Stage(0, 1, 3, 0)
    assert lsh_system.tracked_update(5, plain, histogram) == 2
    assert lsh_system.tracked_update(5, lsh_system.Stage(0, 0, 3, 0, nbr=1), histogram) == 5
    histogram = [0, 6, 4, 0, 0, 0, 2, 0]
    assert lsh_system.tracked_update(-128, stage, histogram) == -128


def test_neighbor_read_is_one_of_the_stage_reads():
    job = lsh_system.Job(desc=None)
    job.reads = [(0, 0, 0), (0, 1, -4), (0, 2, 4), lsh_system.NeighborRead(0, 0, 30, 2), (1, 0, 0)]
    assert lsh_system.sense_events(job) == []
    job.dup = (0, 7, 3)
    assert lsh_system.sense_events(job) == [STALE]
    slot = lsh_system.SenseSlot()
    slot.start_stage([0])
    assert slot.packet(slot.epoch, 7) == (True, False, STALE)
    assert slot.packet(slot.epoch, 0) == (False, False, STALE)
    slot = lsh_system.SenseSlot()
    slot.start_stage([0, 1])
    assert slot.packet(slot.epoch, 7) == (True, False, STALE)
    assert slot.packet(slot.epoch, 0) == (True, True, None)
    assert slot.returned()


def test_neighbor_walk_and_parity_reissue():
    rng = np.random.default_rng(6)
    job, tables, stage = neighbor_job(rng)
    tables.llr[12] = [8, 3, -3, -8, 6, 2, -4, -9]
    m = lsh_system
    m.run_job(job, tables, m.HistoryCache())
    assert [r[1] for r in job.reads] == [0, 1, 2, 7] and job.decodes == 1
    m.parity_on_first_load(job, tables, m.HistoryCache(), 1)
    assert [(r[0], r[1]) for r in job.reads] == [(0, 0), (0, 1), (0, 2), (0, 7), (1, 0), (1, 1), (1, 2), (1, 7)]
    assert job.reads[7].page == job.reads[3].page
    waiting = m.end_waiting(job, tables, m.HistoryCache(), m.ABORTED)
    assert [r[1] for r in waiting.reads] == [0, 1, 2, 7]


def test_release_tables_write_no_neighbor_window():
    tables = lsh_system.Tables(table(), lsh_system.default_llr_tables(), [flat_profile(4)], [[lsh_system.Stage(0, 0, 0, 0)]] * 4)
    assert all(not (0x1A00 <= a < 0x1A40) for a, _ in tables.banked_writes())
    tables.neighbor = PAGE_MAP.pairs()
    assert sum(1 for a, _ in tables.banked_writes() if 0x1A00 <= a < 0x1A40) == 16


# =============================================================================
# Cross-die rebuild
# =============================================================================

DEAD_CELLS = lsh_system.CellSetting("dead", 0.6, 14)
MEMBER_CELLS = lsh_system.CellSetting("fresh", 0.0, 0)


def places_of(entries):
    return [e.place() for e in entries]


def test_stripe_map_rules():
    S = lsh_system.StripeEntry
    desc = lsh_system.Descriptor(0, 0, 0, 0, 2, 1, 0x40, 5, 0, 0, rebuild=1)
    good = [S(0, 0), S(2, 1), S(5, 0, 1), S(7, 3, 1, 0), S(2, 1, 0, 0), S(3, 3)]
    members, data = lsh_system.stripe_members(good, desc)
    assert places_of(members) == [(0, 0), (5, 0), (3, 3)] and data == 3
    assert [m.parity for m in members] == [0, 1, 0]
    broken = {
        "parity_count": [S(0, 0), S(2, 1), S(3, 3)],
        "repeated": [S(0, 0), S(2, 1), S(0, 0, 1)],
        "own_missing": [S(0, 0), S(3, 3), S(5, 0, 1), S(2, 1, 0, 0)],
        "own_parity": [S(0, 0), S(3, 3), S(2, 1, 1)],
        "no_other_data": [S(2, 1), S(5, 0, 1)],
    }
    for reason, entries in broken.items():
        assert lsh_system.stripe_fault(entries, desc) == reason, reason
        assert lsh_system.stripe_members(entries, desc) is None
    assert lsh_system.stripe_fault(broken["parity_count"] + [S(4, 4, 1), S(6, 6, 1)], desc) == "parity_count"
    word = S(0xA, 0x5, 1).word()
    assert word == 0xA | (0x5 << 4) | (1 << 8) | (1 << 9) and S(1, 2, 0, 0).word() == 0x21


def test_stripe_window_only_when_programmed():
    tables = lsh_system.Tables(table(), lsh_system.default_llr_tables(), [flat_profile(4)], [[lsh_system.Stage(0, 0, 0, 0)]] * 4)
    assert all(not (0x1B00 <= a < 0x1C00) for a, _ in tables.banked_writes())
    tables.stripe = [lsh_system.stripe_map([(1, 1), (2, 2)], 1) for _ in range(4)]
    writes = [(a, d) for a, d in tables.banked_writes() if 0x1B00 <= a < 0x1C00]
    assert len(writes) == 64 and writes[1] == (0x1B04, 0x322) and writes[2] == (0x1B08, 0)


def test_descriptor_rebuild_fields():
    desc = lsh_system.Descriptor(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, rebuild=1, smap=3)
    assert desc.pack() == 1 | (1 << 15) | (3 << 72) and desc.legal()
    desc.rebuild = 0
    assert not desc.legal()
    desc.smap = 0
    desc.reserved_hi = 1
    assert desc.pack() == 1 | (1 << 74) and not desc.legal()
    moved = desc.on_die(3, 9)
    assert (moved.channel, moved.die, moved.block) == (3, 9, desc.block) and desc.die == 0


def test_crc_of_zero_bytes():
    assert lsh_code.crc32c(bytes(lsh_code.CRC_OFFSET)) == lsh_system.CRC_OF_ZEROS


def test_parity_member_crc_rule():
    rng = np.random.default_rng(21)
    for count in range(1, 7):
        infos = [lsh_code.make_info(rng) for _ in range(count)]
        parity = np.bitwise_xor.reduce(np.array(infos), axis=0)
        assert lsh_system.member_crc_ok(parity, 1, count), count
        assert not lsh_system.member_crc_ok(parity, 1, count + 1), count
        assert lsh_code.crc_ok(parity) == (count % 2 == 1)
        assert all(lsh_system.member_crc_ok(info, 0, count) for info in infos)


def affine_error(rng):
    """A nonzero information part whose XOR into a matching word keeps its CRC matching."""
    payload = np.zeros(lsh_code.CRC_OFFSET, dtype=np.uint8)
    payload[int(rng.integers(0, lsh_code.CRC_OFFSET))] = 1 << int(rng.integers(0, 8))
    field = lsh_code.crc32c(payload.tobytes()) ^ lsh_system.CRC_OF_ZEROS
    return lsh_code.bytes_to_bits(payload.tobytes() + field.to_bytes(4, "little"))


def test_miscorrected_member_keeps_a_matching_crc():
    rng = np.random.default_rng(22)
    for count in (2, 3, 4):
        infos = [lsh_code.make_info(rng) for _ in range(count)]
        parity = np.bitwise_xor.reduce(np.array(infos), axis=0)
        error = affine_error(rng)
        assert not lsh_code.crc_ok(error)
        wrong = infos[1] ^ error
        assert lsh_system.member_crc_ok(wrong, 0, count)
        accumulator = np.bitwise_xor.reduce(np.array([wrong] + infos[2:] + [parity]), axis=0)
        assert lsh_code.crc_ok(accumulator)
        assert (accumulator ^ infos[0] == error).all()
        wrong_parity = parity ^ error
        assert lsh_system.member_crc_ok(wrong_parity, 1, count)


def rebuild_job(rng, code, places, own, dead=()):
    """A job on places[own] with dead cells, and a stripe whose last entry is the parity member."""
    infos = [lsh_code.make_info(rng) for _ in places[:-1]]
    infos.append(np.bitwise_xor.reduce(np.array(infos), axis=0))
    channel, die = places[own]
    desc = lsh_system.Descriptor(1, 0, 0, 5, channel, die, 0x321, 17, 2, 0, rebuild=1)
    job = lsh_system.Job(desc=desc, info=infos[own])
    job.volts = DEAD_CELLS.sample(rng, lsh_code.encode(code, infos[own]))
    for n, place in enumerate(places):
        if n != own:
            setting = DEAD_CELLS if n in dead else MEMBER_CELLS
            cells = setting.sample(rng, lsh_code.encode(code, infos[n]))
            job.stripe[place] = lsh_system.MemberCells(cells, infos[n])
    return job


def rebuild_tables(places):
    tables = lsh_system.Tables(
        table(),
        lsh_system.default_llr_tables(),
        [flat_profile(12)],
        [[lsh_system.Stage(0, 0, 0, 0), lsh_system.Stage(0, 3, 4, 3)]] * 4,
    )
    tables.stripe = [lsh_system.stripe_map(places, len(places) - 1)] * 4
    return tables


def test_rebuild_end_to_end():
    rng = np.random.default_rng(23)
    places = [(0, 0), (4, 2), (1, 1), (9, 7)]
    tables = rebuild_tables(places)
    job = rebuild_job(rng, tables.code, places, 2)
    cache = lsh_system.HistoryCache()
    cache.write(job.desc, 1, 4)
    lsh_system.run_job(job, tables, cache)
    assert job.status == lsh_system.REBUILT and (job.data == job.info).all()
    assert job.decodes == 2 and job.stage == 0 and [r[0] for r in job.runs] == [1, 0]
    assert job.members == 3 and job.mdecodes == 3 and not job.restarted
    assert [(w.channel, w.die, w.parity) for w in job.member_walks] == [(0, 0, 0), (4, 2, 0), (9, 7, 1)]
    assert [(r, c, d) for r, c, d in job.member_runs] == [(2, 0, 0), (3, 4, 2), (4, 9, 7)]
    assert [r[0] for r in job.reads] == [0] * 7 + [1] + [2, 3, 4]
    assert cache.lookup(job.desc) is None
    for place in places[:2] + places[3:]:
        assert cache.lookup(job.desc.on_die(*place)) == (0, 0)
    assert not lsh_system.rebuild_differs(job)
    assert lsh_system.queue_counters([job]) == {1: (1, 0, job.iters, 1)}
    assert lsh_system.queue_rebuilds([job]) == {1: (1, 0)}


def test_rebuild_member_failure_and_bad_map():
    rng = np.random.default_rng(24)
    places = [(0, 0), (4, 2), (1, 1), (9, 7)]
    tables = rebuild_tables(places)
    job = rebuild_job(rng, tables.code, places, 0, dead=(2,))
    cache = lsh_system.HistoryCache()
    cache.write(job.desc.on_die(1, 1), 0, 0)
    lsh_system.run_job(job, tables, cache)
    assert job.status == lsh_system.REBUILD_MEMBER and job.data is None
    assert job.members == 2 and job.mdecodes == 3 and len(job.member_runs) == 3
    assert cache.lookup(job.desc.on_die(1, 1)) is None and cache.lookup(job.desc.on_die(4, 2)) == (0, 0)
    assert lsh_system.queue_counters([job])[1][1] == 1 and lsh_system.queue_rebuilds([job]) == {1: (0, 1)}

    tables.stripe[1] = lsh_system.stripe_map(places, 0)
    own_parity = rebuild_job(rng, tables.code, places, 0)
    own_parity.desc.smap = 1
    lsh_system.run_job(own_parity, tables, lsh_system.HistoryCache())
    assert own_parity.status == lsh_system.BAD_STRIPE and own_parity.members == 0
    assert all(r[0] < 2 for r in own_parity.reads) and own_parity.member_runs == []
    assert own_parity.forbidden == [(1, 1), (4, 2), (9, 7)]

    plain = rebuild_job(rng, tables.code, places, 1)
    plain.desc.rebuild = 0
    lsh_system.run_job(plain, tables, lsh_system.HistoryCache())
    assert plain.status == lsh_system.UNCORRECTABLE and plain.members == 0 and len(plain.reads) == 8


# =============================================================================
# Runner
# =============================================================================


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    passed = failed = 0
    for name, fn in tests:
        try:
            fn()
            passed += 1
            print(f"ok   {name}")
        except Exception:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}")
            traceback.print_exc()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
