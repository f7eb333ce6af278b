import ml_dtypes
import numpy as np

from . import stream as st

SMALLEST_NORMAL = 2.0 ** -126
LARGEST_FINITE = float(np.finfo(ml_dtypes.bfloat16).max)


def bf16_to_float(bits):
    return np.asarray(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def scale_matrix(weights):
    """Weight scale of every element as float64, subnormal scales as zero."""
    values = bf16_to_float(weights.scales)
    values = np.where(np.abs(values) < SMALLEST_NORMAL, 0.0, values)
    n, k = weights.n, weights.k
    if weights.scale_mode == st.SCALE_TENSOR:
        return np.full((n, k), values[0])
    if weights.scale_mode == st.SCALE_ROW:
        return np.repeat(values[:, None], k, axis=1)
    return np.repeat(values, st.SCALE_GROUP, axis=1)[:, :k]


def reference_outputs(weights, q, act_scales):
    """float64 y[t][n] = sum over k of W * ws * q * as, shape (batch, N)."""
    w = weights.trits[:, :weights.k].astype(np.float64) * scale_matrix(weights)
    q = np.asarray(q, dtype=np.float64)
    return (q @ w.T) * np.asarray(act_scales, dtype=np.float64)[:, None]


def bf16_ulp(reference):
    magnitude = np.abs(reference)
    exponent = np.floor(np.log2(np.where(magnitude > 0, magnitude, SMALLEST_NORMAL)))
    return np.exp2(np.maximum(exponent, -126) - 7)


def ulp_violations(outputs, reference):
    """Indices of BF16 outputs that are not within one ulp of the reference."""
    y = bf16_to_float(outputs)
    reference = np.asarray(reference, dtype=np.float64)
    infinite = np.isinf(y)
    near = np.abs(y - reference) <= bf16_ulp(reference)
    overflow_ok = infinite & (np.sign(y) == np.sign(reference)) & (np.abs(reference) >= LARGEST_FINITE)
    bad = ~np.where(infinite, overflow_ok, near) | np.isnan(y)
    return np.argwhere(bad)
