#!/usr/bin/env python3
# =============================================================================
# lsh_bf.py : bit-exact model of the first-pass bit-flipping engine
# =============================================================================

import dataclasses

import numpy as np

import lsh_code

# =============================================================================
# Constants
# =============================================================================

Z = lsh_code.Z
BASE_ROWS = lsh_code.BASE_ROWS
BASE_COLS = lsh_code.BASE_COLS
INFO_COLS = lsh_code.INFO_COLS

FP_VISIBLE = 4
FP_COL_WEIGHT = 4
FP_DRAIN = 16
MAX_CAP = 32
THETA_MAX = 5
THETA_FIELDS = 8
FP_PROFILE_WORDS = 8
NUM_PROFILES = 8


# Two strict iterations first, then a threshold of -1 alternating with 0,
# because a lone error in column 147 (weight 1) has an energy of 0.
DEFAULT_THETAS = [3, 3, 1] + [1, 0] * 14 + [1]
DEFAULT_CAP = 16


def fp_capped_decode(cap):
    return BASE_COLS * (cap + 1) + FP_DRAIN


# =============================================================================
# Column view
# =============================================================================


@dataclasses.dataclass
class ColumnView:
    """Circulants of each base column as (layer, shift), in table order."""

    columns: list
    unusable: bool


def column_view(table, num_cols=BASE_COLS):
    columns = [[] for _ in range(num_cols)]
    first = 0
    for layer, count in enumerate(table.layer_pairs):
        for a_valid, a_col, a_shift, b_valid, b_col, b_shift in table.pairs[first : first + count]:
            if a_valid:
                columns[2 * a_col].append((layer, a_shift))
            if b_valid:
                columns[2 * b_col + 1].append((layer, b_shift))
        first += count

    unusable = False
    for entries in columns:
        layers = [layer for layer, _ in entries]
        if len(entries) > FP_COL_WEIGHT or len(layers) != len(set(layers)):
            unusable = True
    return ColumnView(columns, unusable)


def columns_of_words(words, layer_counts):
    """Column view built from raw CODE_PAIR and CODE_LAYER words."""
    used = sum(layer_counts)
    pairs = [lsh_code.pair_from_word(w) for w in words[:used]]
    return column_view(lsh_code.CodeTable(pairs, layer_counts))


# =============================================================================
# Profiles
# =============================================================================


@dataclasses.dataclass
class Profile:
    """First-pass cap and threshold magnitudes (theta_i = -thetas[i - 1])."""

    cap: int
    thetas: list

    def words(self):
        words = [self.cap & 0x3F]
        for w in range(4):
            word = 0
            for k in range(THETA_FIELDS):
                word |= (self.thetas[THETA_FIELDS * w + k] & 0x7) << (4 * k)
            words.append(word)
        return words

    @staticmethod
    def from_words(words):
        thetas = []
        for w in range(1, 5):
            thetas += [(words[w] >> (4 * k)) & 0x7 for k in range(THETA_FIELDS)]
        return Profile(words[0] & 0x3F, thetas)

    @staticmethod
    def default(cap=DEFAULT_CAP):
        return Profile(cap, list(DEFAULT_THETAS))

    def engine_cap(self):
        return min(max(self.cap, 1), MAX_CAP)


# =============================================================================
# Decode
# =============================================================================


@dataclasses.dataclass
class BfResult:
    converged: bool
    iterations: int
    x: np.ndarray
    stop_column: int = -1
    flips: int = 0
    discarded: int = 0
    unusable: bool = False


def hard_of_bins(bins):
    return (np.asarray(bins) != 0).astype(np.uint8)


def initial_syndrome(view, y, rows=BASE_ROWS):
    z = y.size // len(view.columns)
    lanes = np.arange(z)
    syndrome = np.zeros((rows, z), dtype=np.uint8)
    for c, entries in enumerate(view.columns):
        bits = y[c * z : (c + 1) * z]
        for layer, shift in entries:
            # check r reads bit (r + s) mod Z of the column
            syndrome[layer] ^= bits[(lanes + shift) % z]
    return syndrome


def decode(view, bins, profile, visible=FP_VISIBLE, rows=BASE_ROWS):
    """Run one first-pass decode of one codeword from its bins."""
    y = hard_of_bins(bins)
    num_cols = len(view.columns)
    z = y.size // num_cols
    lanes = np.arange(z)
    x = y.copy()

    if view.unusable:
        return BfResult(False, 0, x, unusable=True)

    # syndrome pass
    syndrome = initial_syndrome(view, y, rows)
    if not syndrome.any():
        return BfResult(True, 0, x)

    cap = profile.engine_cap()
    seen = syndrome.copy()
    in_flight = []
    flips = 0
    stop = None
    discarded = 0

    # check index read by each lane of each circulant
    check_of_lane = [[(layer, (lanes - shift) % z) for layer, shift in entries] for entries in view.columns]

    for step in range(cap * num_cols):
        iteration, c = divmod(step, num_cols)
        iteration += 1
        if stop is not None and step > stop[0] + visible - 1:
            break

        # the flips of the column visible steps back become visible now
        if len(in_flight) == visible:
            for layer, checks, flip in in_flight.pop(0):
                seen[layer, checks] ^= flip

        start = c * z
        energy = np.where(x[start : start + z] == y[start : start + z], 1, -1)
        for layer, checks in check_of_lane[c]:
            energy = energy + np.where(seen[layer, checks] == 0, 1, -1)
        flip = (energy <= -profile.thetas[iteration - 1]).astype(np.uint8)

        # columns behind the stopping column are counted, not applied
        if stop is not None:
            discarded += int(flip.sum())
            in_flight.append([])
            continue

        updates = []
        if flip.any():
            x[start : start + z] ^= flip
            flips += int(flip.sum())
            for layer, checks in check_of_lane[c]:
                syndrome[layer, checks] ^= flip
                updates.append((layer, checks, flip))
        in_flight.append(updates)
        if updates and not syndrome.any():
            stop = (step, iteration, c)

    if stop is None:
        return BfResult(False, cap, x, flips=flips)
    return BfResult(True, stop[1], x, stop_column=stop[2], flips=flips, discarded=discarded)
