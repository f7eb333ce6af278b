import math

import ml_dtypes
import numpy as np

from . import stream as st

SMALLEST_NORMAL = 2.0 ** -126
LARGEST_FINITE = float(np.finfo(ml_dtypes.bfloat16).max)


def bf16_to_float(bits):
    return np.asarray(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def e4m3_to_float(codes):
    return np.asarray(codes, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)


def spread(values, weights):
    """Expand per-tensor, per-row or per-group entries to one value per element."""
    n, k = weights.n, weights.k
    if weights.scale_mode == st.SCALE_TENSOR:
        return np.full((n, k), values[0])
    if weights.scale_mode == st.SCALE_ROW:
        return np.repeat(values[:, None], k, axis=1)
    return np.repeat(values, st.SCALE_GROUP, axis=1)[:, :k]


def scale_matrix(weights):
    """Weight scale of every element as float64, subnormal scales as zero."""
    values = bf16_to_float(weights.scales)
    values = np.where(np.abs(values) < SMALLEST_NORMAL, 0.0, values)
    return spread(values, weights)


def residual_matrix(weights):
    """Sum of the residual values that point at each element, as float64."""
    n, k = weights.n, weights.k
    rho = np.zeros((n, st.ceil_div(k, st.SLICE_K) * st.SLICE_K))
    if weights.residuals is None:
        return rho[:, :k]
    index = weights.residuals[..., 0]
    value = weights.residuals[..., 1].astype(np.uint8)
    rows, slices, entries = np.indices(index.shape)
    element = slices * st.SLICE_K + index
    used = (value != 0) & (index < st.SLICE_K) & (element < k)
    np.add.at(rho, (rows[used], element[used]), e4m3_to_float(value[used]))
    return rho[:, :k]


def element_weights(weights):
    """Decoded weight ws * (t + o + rho) of every element, as float64."""
    w = weights.trits[:, :weights.k].astype(np.float64)
    if weights.offsets is not None:
        w = w + spread(np.asarray(weights.offsets, dtype=np.float64) / 64.0, weights)
    w = w + residual_matrix(weights)
    return w * scale_matrix(weights)


def reference_outputs(weights, q, act_scales):
    """float64 y[t][n] = sum over k of ws * (t + o + rho) * q * as, shape (batch, N).

    Each product is exact in float64 and fsum rounds each sum once, so a sum
    that cancels keeps its small remainder.
    """
    w = element_weights(weights)
    q = np.asarray(q, dtype=np.float64)
    sums = np.array([[math.fsum(w[n] * q[t]) for n in range(weights.n)] for t in range(q.shape[0])])
    return sums.reshape(q.shape[0], weights.n) * np.asarray(act_scales, dtype=np.float64)[:, None]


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
