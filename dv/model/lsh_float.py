# =============================================================================
# lsh_float.py : floating-point normalized min-sum reference
# =============================================================================

from dataclasses import dataclass

import numpy as np

import lsh_code
import lsh_decoder


@dataclass
class Result:
    converged: bool
    stalled: bool
    iterations: int
    hard: np.ndarray
    layers: list


def decode(table, llr_float, alpha, cap, window=0, margin=0):
    """Returns (converged, iterations, hard)."""
    result = decode_result(table, llr_float, alpha, cap, window, margin)
    return result.converged, result.iterations, result.hard


def decode_result(table, llr_float, alpha, cap, window=0, margin=0):
    """Layered normalized min-sum with the engine's layer order and stop rule."""
    app = np.array(llr_float, dtype=np.float64)
    if app.shape != (lsh_code.N_BITS,):
        raise ValueError("decode takes 148 x 256 values")
    lanes = np.arange(lsh_code.Z)
    records = [None] * lsh_code.BASE_ROWS
    rule = lsh_decoder.StopRule(cap, window, margin)
    layers = []

    for iteration in range(1, cap + 1):
        for layer in range(lsh_code.BASE_ROWS):
            gather = table.layer_gather(layer)
            count = gather.shape[0]
            rows = np.arange(count)[:, None]
            read = app[gather]

            if records[layer] is None:
                r_old = np.zeros_like(read)
            else:
                r_old = records[layer]

            q = read - r_old
            q_abs = np.abs(q)
            q_negative = q < 0
            index = np.argmin(q_abs, axis=0)
            min1 = q_abs[index, lanes]
            others = q_abs.copy()
            others[index, lanes] = np.inf
            min2 = others.min(axis=0)
            sign_product = np.logical_xor.reduce(q_negative, axis=0)

            magnitude = alpha * np.where(rows == index[None, :], min2[None, :], min1[None, :])
            r_new = np.where(sign_product[None, :] ^ q_negative, -magnitude, magnitude)
            new = q + r_new
            app[gather] = new
            records[layer] = r_new

            unsat = int(np.logical_xor.reduce(read < 0, axis=0).sum())
            flipped = bool(((new < 0) != (read < 0)).any())
            clean = unsat == 0 and not flipped
            layers.append((unsat, clean))
            end = rule.layer(unsat, clean)
            if end in (lsh_decoder.END_CONVERGED, lsh_decoder.END_STALLED):
                converged = end == lsh_decoder.END_CONVERGED
                return Result(converged, not converged, iteration, (app < 0).astype(np.uint8), layers)

    return Result(False, False, cap, (app < 0).astype(np.uint8), layers)
