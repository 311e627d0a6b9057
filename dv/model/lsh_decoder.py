# =============================================================================
# lsh_decoder.py : bit-exact layered min-sum decoder model
# =============================================================================

from collections import namedtuple
from dataclasses import dataclass, field

import numpy as np

import lsh_code

# =============================================================================
# Formats
# =============================================================================

APP_MAX = 127
LLR_MIN = -16
LLR_MAX = 15
NUM_BINS = 8
MAX_ITER = 32
NUM_BANDS = 4
CLEAN_RUN = lsh_code.BASE_ROWS
MAX_WINDOW = 15
MAX_MARGIN = 255
MAX_LAYER_UNSAT = lsh_code.Z

# end kinds
END_FAILED = 0
END_CONVERGED = 1
END_STALLED = 2


@dataclass
class Profile:
    """Decoder profile: cap, band thresholds, sched[i - 1][band] = (k, offset)
    and the stall window and margin (window 0 turns stall detection off)."""

    cap: int
    t1: int
    t2: int
    t3: int
    sched: list
    window: int = 0
    margin: int = 0

    def entry(self, iteration, band):
        return self.sched[iteration - 1][band]


@dataclass
class Result:
    converged: bool
    iterations: int
    hard: np.ndarray
    unsat: int
    histogram: list
    layer_unsat: list = field(default_factory=list)
    layer_clean: list = field(default_factory=list)
    bands: list = field(default_factory=list)
    stop_layer: int = -1
    layers_run: int = 0
    stalled: bool = False
    stall_found_iteration: int = 0
    stall_deferred: bool = False


def band_of(profile, unsat_sum):
    if unsat_sum >= profile.t3:
        return 3
    if unsat_sum >= profile.t2:
        return 2
    if unsat_sum >= profile.t1:
        return 1
    return 0


def scale(magnitude, k, offset):
    return np.maximum(0, ((magnitude * k) >> 4) - offset)


def channel_values(llr8, bins):
    table = np.array([int(v) for v in llr8], dtype=np.int32)
    if table.min() < LLR_MIN or table.max() > LLR_MAX:
        raise ValueError("channel values are 5-bit signed")
    return table[np.asarray(bins, dtype=np.int64)]


# =============================================================================
# Stopping rule
# =============================================================================

Outcome = namedtuple("Outcome", "kind iteration end_layer")


class StopRule:
    """Convergence, cap and stall decision, fed one layer status at a time."""

    def __init__(self, cap, window=0, margin=0):
        if not 1 <= cap <= MAX_ITER:
            raise ValueError("cap is 1 to 32")
        if not 0 <= window <= MAX_WINDOW:
            raise ValueError("stall window is 0 to 15")
        if not 0 <= margin <= MAX_MARGIN:
            raise ValueError("stall margin is 0 to 255")
        self.cap = cap
        self.window = window
        self.margin = margin
        self.layers = 0
        self.run = 0
        self.iteration_sum = 0
        self.best = 0
        self.count = 0
        self.pending = False
        self.found_iteration = 0
        self.deferred = False

    def progress(self, iteration, total):
        margin = min(self.margin, self.best // 2)
        if iteration == 1:
            self.best, self.count = total, 0
        elif total == 0:
            pass
        elif total + margin < self.best:
            self.best, self.count = total, 0
        else:
            self.count += 1

    def layer(self, unsat, clean):
        """Count one layer. Returns the end kind, or None while the decode goes on."""
        if not 0 <= unsat <= MAX_LAYER_UNSAT:
            raise ValueError("layer unsatisfied count is 0 to 256")
        if clean and unsat:
            raise ValueError("a clean layer has no unsatisfied check")
        iteration = self.layers // CLEAN_RUN + 1
        last = self.layers % CLEAN_RUN == CLEAN_RUN - 1
        self.layers += 1
        self.iteration_sum += unsat
        self.run = self.run + 1 if clean else 0

        if self.run >= CLEAN_RUN:
            return END_CONVERGED
        if self.pending and not clean:
            return END_STALLED
        if not last:
            return None

        # end of iteration
        total, self.iteration_sum = self.iteration_sum, 0
        self.progress(iteration, total)
        if self.window and self.count >= self.window and iteration < self.cap:
            self.found_iteration = iteration
            self.deferred = bool(clean)
            if not clean:
                return END_STALLED
            self.pending = True
            return None
        if iteration == self.cap:
            return END_FAILED
        return None


def stall_outcome(cap, window, margin, layers):
    """End of a decode from its (unsat, clean) layer statuses in processing order.

    end_layer is the processing-order index of the last layer run.
    """
    rule = StopRule(cap, window, margin)
    for index, (unsat, clean) in enumerate(layers):
        kind = rule.layer(int(unsat), bool(clean))
        if kind is not None:
            return Outcome(kind, index // CLEAN_RUN + 1, index)
    raise ValueError("layer list ends before the decode does")


# =============================================================================
# Decode
# =============================================================================


def decode(table, llr8, bins, profile, max_layers=None):
    """Decode one codeword as the engine does.

    unsat is the sum of the unsatisfied counts of the last iteration that
    ran all 16 layers (0 when none did). max_layers stops the decode after
    that many layers, for cycle-level stimulus only.
    """
    bins = np.asarray(bins, dtype=np.int64)
    if bins.shape != (lsh_code.N_BITS,):
        raise ValueError("decode takes 148 x 256 bins")
    app = channel_values(llr8, bins)
    histogram = np.bincount(bins, minlength=NUM_BINS).tolist()

    lanes = np.arange(lsh_code.Z)
    records = [None] * lsh_code.BASE_ROWS
    rule = StopRule(profile.cap, profile.window, profile.margin)
    last_sum = 0
    result = Result(False, profile.cap, None, 0, histogram)

    for iteration in range(1, profile.cap + 1):
        band = 3 if iteration == 1 else band_of(profile, last_sum)
        k, offset = profile.entry(iteration, band)
        result.bands.append(band)
        iteration_sum = 0

        for layer in range(lsh_code.BASE_ROWS):
            gather = table.layer_gather(layer)
            count = gather.shape[0]
            read = app[gather]

            # old messages
            if records[layer] is None:
                r_old = np.zeros_like(read)
            else:
                min1, min2, index, sign_product, q_sign = records[layer]
                rows = np.arange(count)[:, None]
                magnitude = np.where(rows == index[None, :], min2[None, :], min1[None, :])
                r_old = np.where(sign_product[None, :] ^ q_sign, -magnitude, magnitude)

            q = np.clip(read - r_old, -APP_MAX, APP_MAX)

            # check node
            q_abs = np.abs(q)
            q_sign = (q < 0).astype(np.int32)
            index = np.argmin(q_abs, axis=0)
            min1 = q_abs[index, lanes]
            if count > 1:
                others = q_abs.copy()
                others[index, lanes] = APP_MAX + 1
                min2 = others.min(axis=0)
            else:
                min2 = np.full(lsh_code.Z, APP_MAX, dtype=q_abs.dtype)
            sign_product = np.bitwise_xor.reduce(q_sign, axis=0)
            min1 = scale(min1, k, offset)
            min2 = scale(min2, k, offset)

            # APP update
            rows = np.arange(count)[:, None]
            magnitude = np.where(rows == index[None, :], min2[None, :], min1[None, :])
            r_new = np.where(sign_product[None, :] ^ q_sign, -magnitude, magnitude)
            new = np.clip(q + r_new, -APP_MAX, APP_MAX)
            app[gather] = new
            records[layer] = (min1, min2, index, sign_product, q_sign)

            # layer status
            read_hard = (read < 0).astype(np.int32)
            unsat = int(np.bitwise_xor.reduce(read_hard, axis=0).sum())
            flipped = bool(((new < 0) != (read < 0)).any())
            iteration_sum += unsat
            result.layer_unsat.append(unsat)
            result.layers_run += 1
            clean = unsat == 0 and not flipped
            result.layer_clean.append(clean)
            end = rule.layer(unsat, clean)
            result.stall_found_iteration = rule.found_iteration
            result.stall_deferred = rule.deferred

            if end in (END_CONVERGED, END_STALLED):
                result.converged = end == END_CONVERGED
                result.stalled = end == END_STALLED
                result.iterations = iteration
                if result.converged:
                    result.stop_layer = layer
                result.hard = (app < 0).astype(np.uint8)
                result.unsat = iteration_sum if layer == lsh_code.BASE_ROWS - 1 else last_sum
                return result
            if max_layers is not None and result.layers_run >= max_layers:
                result.iterations = iteration
                result.hard = (app < 0).astype(np.uint8)
                result.unsat = last_sum
                return result

        last_sum = iteration_sum

    result.hard = (app < 0).astype(np.uint8)
    result.unsat = last_sum
    return result
