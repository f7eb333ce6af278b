from dataclasses import dataclass, field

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


def make_weights(rng, n, k, packing, scale_mode, low_exp=-8, high_exp=0):
    groups = st.ceil_div(k, 4)
    trits = pk.random_groups(rng, n * groups, packing).reshape(n, 4 * groups)
    if scale_mode == st.SCALE_TENSOR:
        shape = (1,)
    elif scale_mode == st.SCALE_ROW:
        shape = (n,)
    else:
        shape = (n, st.ceil_div(k, st.SCALE_GROUP))
    scales = random_bf16(rng, shape, low_exp, high_exp)
    return st.WeightSet(n, k, packing, scale_mode, trits, scales)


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
             inputs_at=None, tokens=None):
        """A job with random weights and activations.

        inputs_at gives (X_ADDR, X_STRIDE) of activations that are already in
        memory, such as an earlier job's outputs, and no tokens are made.
        """
        rng = self.rng
        if weights is None:
            weights = make_weights(rng, n, k, packing, scale_mode, low_exp, high_exp)
        stream = st.encode_stream(weights, rng=rng)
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
