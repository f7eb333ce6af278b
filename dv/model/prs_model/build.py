from dataclasses import dataclass, field
from fractions import Fraction

import ml_dtypes
import numpy as np

from . import job as jb
from . import packing as pk
from . import stream as st
from .packing import BEAT_BYTES


def random_bf16(rng, size, low_exp=-8, high_exp=0, negative=True):
    """Normal BF16 patterns with exponents in [low_exp, high_exp]."""
    exponents = rng.integers(low_exp, high_exp + 1, size=size) + 127
    mantissas = rng.integers(0, 128, size=size)
    signs = rng.integers(0, 2, size=size) if negative else np.zeros(size, dtype=np.int64)
    return (signs << 15 | exponents << 7 | mantissas).astype(np.uint16)


def make_weights(rng, n, k, packing, scale_mode, low_exp=-8, high_exp=0, affine=False, residuals=None):
    """Random weights. residuals, when given, holds make_residuals keyword arguments."""
    groups = st.ceil_div(k, 4)
    trits = pk.random_groups(rng, n * groups, packing).reshape(n, 4 * groups)
    if scale_mode == st.SCALE_TENSOR:
        shape = (1,)
    elif scale_mode == st.SCALE_ROW:
        shape = (n,)
    else:
        shape = (n, st.ceil_div(k, st.SCALE_GROUP))
    scales = random_bf16(rng, shape, low_exp, high_exp)
    offsets = make_offsets(rng, shape) if affine else None
    entries = make_residuals(rng, n, k, **residuals) if residuals is not None else None
    return st.WeightSet(n, k, packing, scale_mode, trits, scales, offsets, entries)


E4M3_SPECIALS = np.array([0x01, 0x02, 0x07, 0x81, 0x86, 0x87, 0x08, 0x88, 0x7E, 0xFE, 0x80, 0x77, 0xF7],
                         dtype=np.int64)  # subnormals, smallest normals, +-448, -0, +-240
E4M3_NONEMPTY = np.array([b for b in range(1, 256) if b & 0x7F != 0x7F], dtype=np.int64)


def make_offsets(rng, shape):
    """Signed 8-bit offsets over the whole range, ends included."""
    offsets = rng.integers(-128, 128, size=shape)
    flat = offsets.reshape(-1)
    picks = rng.random(flat.size) < 0.05
    flat[picks] = rng.choice([-128, 127, 0], size=int(picks.sum()))
    return offsets


def make_residuals(rng, n, k, fill=0.5, tail=0.1, duplicate=0.1, special=0.2, values=None):
    """Residual entries of shape (N, slices, 4, 2) holding (index, E4M3 byte).

    fill is the share of nonempty entries. Of those, tail points into the
    padded tail of a short last slice, duplicate repeats the previous entry's
    index and special takes a subnormal, 448, -0 or another corner value.
    Empty entries hold random indices, which the engine must not check.
    """
    slices = st.ceil_div(k, st.SLICE_K)
    shape = (n, slices, st.RESIDUAL_ENTRIES)
    kw = np.minimum(st.SLICE_K, k - st.SLICE_K * np.arange(slices))[None, :, None]
    index = (rng.random(shape) * kw).astype(np.int64)
    short = np.broadcast_to(kw < st.SLICE_K, shape)
    in_tail = short & (rng.random(shape) < tail)
    tail_index = kw + (rng.random(shape) * (st.SLICE_K - kw)).astype(np.int64)
    index = np.where(in_tail, tail_index, index)
    for e in range(1, st.RESIDUAL_ENTRIES):
        copy = rng.random(shape[:2]) < duplicate
        index[:, :, e] = np.where(copy, index[:, :, e - 1], index[:, :, e])
    pool = E4M3_NONEMPTY if values is None else np.asarray(values, dtype=np.int64)
    value = rng.choice(pool, size=shape)
    if values is None:
        corner = rng.random(shape) < special
        value = np.where(corner, rng.choice(E4M3_SPECIALS, size=shape), value)
    empty = rng.random(shape) >= fill
    value = np.where(empty, 0, value)
    index = np.where(empty, rng.integers(0, 512, size=shape), index)
    return np.stack([index, value], axis=-1)


def double_rounding_case(scale_mode):
    """Four rows whose exact sums sit 2^-9 past a BF16 tie, and the token that makes them.

    The token has absmax 127, so q = x and the activation scale is 1. Rows 0
    and 1 sum to +-(2^15 + 2^7 + 2^-9) and rows 2 and 3 to +-(2^16 + 2^8 + 2^-9),
    all of rows 2 and 3 inside scale group 0. RNE_24 drops the 2^-9 and BF16
    then rounds the tie to even, so y is +-2^15 and +-2^16, one ulp below the
    correctly rounded values. Returns (weights, token, exact sums).
    """
    k = 384
    x = np.zeros(k, dtype=np.int64)
    x[0:100] = 127
    x[100], x[101], x[102] = 6, 1, 3
    x[128:384] = 127
    trits = np.zeros((4, k), dtype=np.int8)
    trits[0, 0:100] = 1
    trits[0, 128:287] = 1
    trits[0, 102] = 1
    trits[2, 0:70] = 1
    trits[2, 100] = 1
    trits[1], trits[3] = -trits[0], -trits[2]
    entries = np.zeros((4, 1, st.RESIDUAL_ENTRIES, 2), dtype=np.int64)
    entries[0, 0, 0] = (101, 0x01)
    entries[1, 0, 0] = (101, 0x81)
    entries[2, 0, :2] = [(0, 0x7E), (101, 0x01)]
    entries[3, 0, :2] = [(0, 0xFE), (101, 0x81)]
    shape = {st.SCALE_TENSOR: (1,), st.SCALE_ROW: (4,), st.SCALE_GROUP_MODE: (4, 3)}[scale_mode]
    scales = np.full(shape, 0x3F80, dtype=np.uint16)
    weights = st.WeightSet(4, k, pk.PACK_2BIT, scale_mode, trits, scales, None, entries)
    token = np.asarray(x, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
    tie = Fraction(1, 512)
    exact = [(1 << 15) + (1 << 7) + tie, -((1 << 15) + (1 << 7) + tie),
             (1 << 16) + (1 << 8) + tie, -((1 << 16) + (1 << 8) + tie)]
    return weights, token, exact


def make_token(rng, k, kind="normal"):
    """One token of BF16 activation patterns."""
    if kind == "zero":
        values = np.zeros(k, dtype=np.uint16)
        signs = rng.integers(0, 2, size=k).astype(np.uint16) << 15
        return values | signs
    data = rng.standard_normal(k) * np.exp2(rng.integers(-4, 5))
    bits = data.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    if kind == "sparse":
        bits[rng.random(k) < 0.7] = 0
    if kind == "mixed":
        # subnormals count as zero and must not set absmax
        picks = rng.random(k) < 0.05
        bits[picks] = rng.integers(1, 128, size=int(picks.sum())).astype(np.uint16) | (rng.integers(0, 2) << 15)
    return bits


class Allocator:
    """Bump allocator with random 64-byte offsets inside a page."""

    def __init__(self, rng, base):
        self.rng = rng
        self.next = base

    def take(self, size, offset=True):
        start = self.next
        if offset:
            start += 64 * int(self.rng.integers(0, 64))
        self.next = (start + size + 4095) // 4096 * 4096 + 4096
        return start


@dataclass
class Layout:
    """Address map of the testbench memory."""

    ring: int = 0x00_1000_0000
    weights: int = 0x02_0000_0000
    activations: int = 0x00_3000_0000
    outputs: int = 0x12_0000_0000


@dataclass
class JobImage:
    desc: jb.Descriptor
    weights: st.WeightSet
    stream: bytes
    tokens: list
    output_span: tuple = None            # (address, bytes) filled with junk before the job
    notes: dict = field(default_factory=dict)


class JobFactory:
    def __init__(self, rng, layout=None, config=None):
        self.rng = rng
        self.layout = layout or Layout()
        self.config = config or jb.Config()
        self.w_alloc = Allocator(rng, self.layout.weights)
        self.x_alloc = Allocator(rng, self.layout.activations)
        self.y_alloc = Allocator(rng, self.layout.outputs)
        self.tags = 0x1000

    def make(self, n, k, packing=pk.PACK_2BIT, scale_mode=st.SCALE_ROW, batch=1, flags=jb.FLAG_IRQ,
             act_kinds=None, x_pad=0, y_pad=0, w_len_delta=0, weights=None, low_exp=-8, high_exp=0,
             inputs_at=None, tokens=None, residuals=None):
        """A job with random weights and activations.

        inputs_at gives (X_ADDR, X_STRIDE) of activations that are already in
        memory, such as an earlier job's outputs, and no tokens are made.
        The AFFINE and RESIDUALS flags add random offsets and residuals, and
        residuals may hold make_residuals keyword arguments for them.
        """
        rng = self.rng
        affine = bool(flags & jb.FLAG_AFFINE)
        with_residuals = bool(flags & jb.FLAG_RESIDUALS)
        if weights is None:
            weights = make_weights(rng, n, k, packing, scale_mode, low_exp, high_exp, affine,
                                   (residuals or {}) if with_residuals else None)
        weights = self.match_flags(weights, flags)
        stream = st.encode_stream(weights, affine, with_residuals, rng=rng)
        act_kinds = act_kinds or ["normal"] * batch
        if tokens is None:
            tokens = [make_token(rng, k, kind) for kind in act_kinds] if inputs_at is None else []

        x_stride = jb.round_up(2 * k, BEAT_BYTES) + BEAT_BYTES * x_pad
        if inputs_at is not None:
            x_stride = inputs_at[1]
        y_stride = jb.round_up(2 * n, BEAT_BYTES) + BEAT_BYTES * y_pad
        w_len = len(stream) + BEAT_BYTES * w_len_delta
        self.tags += 1
        desc = jb.Descriptor(
            batch=batch, packing=packing, scale=scale_mode, flags=flags, n=n, k=k,
            tag=(self.tags * 0x9E3779B1) & 0xFFFFFFFF,
            w_addr=self.w_alloc.take(max(w_len, len(stream))),
            w_len=w_len,
            x_addr=self.x_alloc.take(x_stride * batch) if inputs_at is None else inputs_at[0],
            x_stride=x_stride,
            y_stride=y_stride,
            y_addr=self.y_alloc.take(y_stride * batch),
        )
        image = JobImage(desc, weights, stream, tokens)
        image.output_span = (desc.y_addr, y_stride * batch)
        return image

    def match_flags(self, weights, flags):
        """The weights with offsets and residuals kept exactly when the flags carry them."""
        affine = bool(flags & jb.FLAG_AFFINE)
        with_residuals = bool(flags & jb.FLAG_RESIDUALS)
        offsets = weights.offsets if affine else None
        entries = weights.residuals if with_residuals else None
        if affine and offsets is None:
            offsets = make_offsets(self.rng, weights.scales.shape)
        if with_residuals and entries is None:
            entries = make_residuals(self.rng, weights.n, weights.k)
        return st.WeightSet(weights.n, weights.k, weights.packing, weights.scale_mode, weights.trits,
                            weights.scales, offsets, entries)

    def encode(self, image):
        """Encode the stream again after the weights were changed in place."""
        d = image.desc
        affine = bool(d.flags & jb.FLAG_AFFINE)
        with_residuals = bool(d.flags & jb.FLAG_RESIDUALS)
        stream = st.encode_stream(image.weights, affine, with_residuals, rng=self.rng)
        assert len(stream) == len(image.stream), "layout changed"
        image.stream = stream

    def place(self, mem, image, junk_outputs=True):
        """Write a job's inputs, and junk over its output region, into a memory."""
        d = image.desc
        extra = max(0, d.w_len - len(image.stream))
        mem.write(d.w_addr, image.stream + self.rng.integers(0, 256, size=extra, dtype=np.uint8).tobytes())
        for t, token in enumerate(image.tokens):
            raw = np.asarray(token, dtype="<u2").tobytes()
            tail = jb.round_up(len(raw), BEAT_BYTES) - len(raw)
            # bytes of the last beat past 2K hold NaN patterns, which the engine must ignore
            mem.write(d.x_addr + t * d.x_stride, raw + b"\xff" * tail)
        if junk_outputs:
            address, size = image.output_span
            mem.write(address, self.rng.integers(0, 256, size=size, dtype=np.uint8).tobytes())
