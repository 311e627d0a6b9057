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

import gen_engine_vectors as vectors  # noqa: E402
import lsh_code  # noqa: E402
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
