import struct
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from . import numerics as nm
from . import stream as st
from .packing import BEAT_BYTES

DESC_BYTES = 64
DESC_FORMAT = "<BBBBIIIQIIQIIQQ"

FLAG_IRQ = 1 << 0
FLAG_FENCE = 1 << 1
FLAG_AFFINE = 1 << 2
FLAG_RESIDUALS = 1 << 3

MAX_BATCH = 8
MAX_N = 65536
MIN_K = 128
MAX_K = 32768
SPAD_BYTES = 65536

# ERROR CODES
ERR_NONE = 0x00
ERR_DESC_READ = 0x01
ERR_BATCH = 0x02
ERR_N = 0x03
ERR_K = 0x04
ERR_BK = 0x05
ERR_PACKING = 0x06
ERR_SCALE = 0x07
ERR_FLAGS = 0x08
ERR_W_ADDR = 0x09
ERR_W_LEN = 0x0A
ERR_X_ADDR = 0x0B
ERR_X_STRIDE = 0x0C
ERR_Y_ADDR = 0x0D
ERR_Y_STRIDE = 0x0E
ERR_RESERVED = 0x0F
ERR_X_READ = 0x10
ERR_X_NONFINITE = 0x11
ERR_W_READ = 0x20
ERR_W_CODE = 0x21
ERR_W_SHORT = 0x22
ERR_W_LONG = 0x23
ERR_W_SCALE = 0x24
ERR_W_RES_INDEX = 0x25
ERR_W_RES_NAN = 0x26
ERR_Y_WRITE = 0x30
ERR_REC_WRITE = 0x31


def round_up(value, unit):
    return -(-value // unit) * unit


@dataclass
class Config:
    build_r: int = 0
    lanes: int = 96
    addr_w: int = 40

    @property
    def addr_mask(self):
        return (1 << self.addr_w) - 1


@dataclass
class Descriptor:
    batch: int = 1
    packing: int = 0
    scale: int = 1
    flags: int = 0
    n: int = 1
    k: int = 128
    tag: int = 0
    w_addr: int = 0
    w_len: int = 0
    reserved0: int = 0
    x_addr: int = 0
    x_stride: int = 0
    y_stride: int = 0
    y_addr: int = 0
    reserved1: int = 0

    def pack(self):
        return struct.pack(
            DESC_FORMAT,
            self.batch, self.packing, self.scale, self.flags,
            self.n, self.k, self.tag,
            self.w_addr, self.w_len, self.reserved0,
            self.x_addr, self.x_stride, self.y_stride,
            self.y_addr, self.reserved1,
        )

    @classmethod
    def unpack(cls, raw):
        values = struct.unpack(DESC_FORMAT, bytes(raw))
        return cls(*values)


def check_descriptor(d, config):
    """First failing field check as (code, field offset), or None."""
    mask = config.addr_mask

    def bad_addr(addr):
        return addr % BEAT_BYTES != 0 or addr > mask

    if not 1 <= d.batch <= MAX_BATCH:
        return ERR_BATCH, 0x00
    if d.packing > 2:
        return ERR_PACKING, 0x01
    if d.scale > 2:
        return ERR_SCALE, 0x02
    if d.flags & 0xF0 or (not config.build_r and d.flags & (FLAG_AFFINE | FLAG_RESIDUALS)):
        return ERR_FLAGS, 0x03
    if not 1 <= d.n <= MAX_N:
        return ERR_N, 0x04
    if not MIN_K <= d.k <= MAX_K:
        return ERR_K, 0x08
    if d.batch * d.k > SPAD_BYTES:
        return ERR_BK, 0x08
    if bad_addr(d.w_addr):
        return ERR_W_ADDR, 0x10
    if d.w_len == 0 or d.w_len % BEAT_BYTES:
        return ERR_W_LEN, 0x18
    if d.reserved0:
        return ERR_RESERVED, 0x1C
    if bad_addr(d.x_addr):
        return ERR_X_ADDR, 0x20
    if d.x_stride % BEAT_BYTES or (d.batch > 1 and d.x_stride < round_up(2 * d.k, BEAT_BYTES)):
        return ERR_X_STRIDE, 0x28
    if d.y_stride % BEAT_BYTES or (d.batch > 1 and d.y_stride < round_up(2 * d.n, BEAT_BYTES)):
        return ERR_Y_STRIDE, 0x2C
    if bad_addr(d.y_addr):
        return ERR_Y_ADDR, 0x30
    if d.reserved1:
        return ERR_RESERVED, 0x38
    return None


def stream_length(d, config):
    """Layout length in bytes of a descriptor's weight stream."""
    affine = bool(config.build_r and d.flags & FLAG_AFFINE)
    residuals = bool(config.build_r and d.flags & FLAG_RESIDUALS)
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale, affine, residuals)
    return st.layout_beats(tiles) * BEAT_BYTES


def record_bytes(code, tag, location):
    status = (1 << 31) | code
    return struct.pack("<IIQ", status, tag, location) + bytes(48)


# MEMORY

class ModelMemory:
    """Sparse byte memory in 4 KiB blocks, addresses wrapping at 2^ADDR_W."""

    BLOCK = 4096

    def __init__(self, addr_w=40):
        self.mask = (1 << addr_w) - 1
        self.blocks = {}

    def read(self, address, length):
        out = bytearray()
        while length > 0:
            address &= self.mask
            offset = address % self.BLOCK
            take = min(self.BLOCK - offset, length)
            block = self.blocks.get(address - offset)
            out += block[offset:offset + take] if block is not None else bytes(take)
            address += take
            length -= take
        return bytes(out)

    def write(self, address, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            address &= self.mask
            offset = address % self.BLOCK
            take = min(self.BLOCK - offset, len(data) - position)
            block = self.blocks.setdefault(address - offset, bytearray(self.BLOCK))
            block[offset:offset + take] = data[position:position + take]
            address += take
            position += take

    def copy(self):
        other = ModelMemory()
        other.mask = self.mask
        other.blocks = {a: bytearray(b) for a, b in self.blocks.items()}
        return other


@dataclass
class Faults:
    """Addresses at which the testbench memories answer SLVERR.

    d_read and w_read hold beat addresses of reads on the data and weight
    ports. write holds beat addresses on the data port, so an output burst or
    a record write that covers one of them gets an error response.
    """

    d_read: set = field(default_factory=set)
    w_read: set = field(default_factory=set)
    write: set = field(default_factory=set)


# JOB

@dataclass
class RowBlockResult:
    block: int
    row0: int
    rows: int
    outputs: np.ndarray  # (batch, rows) BF16 patterns


@dataclass
class JobOutcome:
    index: int
    slot_addr: int
    desc: Descriptor = None
    code: int = ERR_NONE
    location: int = 0
    tag_known: bool = True
    irq_done: bool = False
    blocks: list = field(default_factory=list)        # row blocks written
    failed_block: RowBlockResult = None               # outputs that may or may not land
    quant: list = field(default_factory=list)
    weights: dict = field(default_factory=dict)       # decoded weights and scales per row block
    record: bytes = None


def _token_values(mem, base, k):
    raw = mem.read(base, 2 * k)
    return [int(v) for v in np.frombuffer(raw, dtype="<u2")]


def _activations(mem, d, config, faults):
    """Quantize every token or return the first activation error."""
    mask = config.addr_mask
    beats = -(-2 * d.k // BEAT_BYTES)
    tokens = []
    for t in range(d.batch):
        base = (d.x_addr + t * d.x_stride) & mask
        values = _token_values(mem, base, d.k)
        for i in range(beats):
            beat_addr = (base + i * BEAT_BYTES) & mask
            if beat_addr in faults.d_read:
                return None, (ERR_X_READ, beat_addr)
            for k in range(32 * i, min(32 * i + 32, d.k)):
                if nm.bf16_is_nonfinite(values[k]):
                    return None, (ERR_X_NONFINITE, (base + 2 * k) & mask)
        tokens.append(values)
    return [nm.quantize_token(values) for values in tokens], None


def _output_beats(d, config, block):
    """Beat addresses holding the outputs of one row block, all tokens."""
    mask = config.addr_mask
    first = st.TILE_ROWS * block
    rows = min(st.TILE_ROWS, d.n - first)
    beats = set()
    for t in range(d.batch):
        start = d.y_addr + t * d.y_stride + 2 * first
        for offset in range(0, 2 * rows, 2):
            beats.add(((start + offset) & mask) & ~(BEAT_BYTES - 1))
    return beats


def _weight_scale(bits):
    return nm.bf16_value(bits)


def _element_offsets(d, tiles, contents, rows, k_pad, tensor_offset):
    """Offset entry of every element of a row block, raw signed 8-bit values."""
    if d.scale == st.SCALE_TENSOR:
        return np.full((rows, k_pad), tensor_offset, dtype=np.int64)
    if d.scale == st.SCALE_ROW:
        return np.repeat(np.asarray(contents[-1].offsets, dtype=np.int64)[:, None], k_pad, axis=1)
    offsets = np.zeros((rows, k_pad // st.SCALE_GROUP), dtype=np.int64)
    for tile, content in zip(tiles, contents):
        first = tile.k0 // st.SCALE_GROUP
        entries = np.asarray(content.offsets, dtype=np.int64).reshape(rows, tile.scale_groups)
        offsets[:, first:first + tile.scale_groups] = entries
    return np.repeat(offsets, st.SCALE_GROUP, axis=1)


def _fixed_weights(d, tiles, contents, trits, tensor_offset, affine, residuals):
    """W + o + rho of every element in units of 2^-9, zero at and past K."""
    rows, k_pad = trits.shape
    fixed = trits << nm.FIXED_FRAC
    if affine:
        raw = _element_offsets(d, tiles, contents, rows, k_pad, tensor_offset)
        fixed += raw << (nm.FIXED_FRAC - nm.OFFSET_FRAC)
    if residuals:
        for tile, content in zip(tiles, contents):
            for r, entries in enumerate(content.residuals):
                for index, value in entries:
                    # an index into the padded tail adds zero
                    if value == 0 or index >= tile.kw:
                        continue
                    fixed[r, tile.k0 + index] += nm.e4m3_fixed(value)
    fixed[:, d.k:] = 0
    return fixed


def _block_outputs(d, tiles, contents, quant, tensor_scale, build_r=False, affine=False, residuals=False,
                   tensor_offset=0):
    """BF16 outputs of one row block from its decoded tiles."""
    rows = tiles[0].rows
    k_pad = round_up(d.k, st.SCALE_GROUP)
    trits = np.zeros((rows, k_pad), dtype=np.int64)
    for tile, content in zip(tiles, contents):
        trits[:, tile.k0:tile.k0 + 4 * tile.groups] = content.trits
    trits[:, d.k:] = 0
    q = np.zeros((d.batch, k_pad), dtype=np.int64)
    for t, token in enumerate(quant):
        q[t, :d.k] = token.q

    # build R sums are exact in units of 2^-9, build D sums are integers
    if build_r:
        weights = _fixed_weights(d, tiles, contents, trits, tensor_offset, affine, residuals)
        unit = Fraction(1, 1 << nm.FIXED_FRAC)
    else:
        weights = trits
        unit = Fraction(1)

    out = np.zeros((d.batch, rows), dtype=np.uint16)
    if d.scale == st.SCALE_GROUP_MODE:
        groups = k_pad // st.SCALE_GROUP
        partials = np.einsum("rgk,tgk->trg", weights.reshape(rows, groups, -1), q.reshape(d.batch, groups, -1))
        scales = [[None] * groups for _ in range(rows)]
        for tile, content in zip(tiles, contents):
            first = tile.k0 // st.SCALE_GROUP
            for r in range(rows):
                for c in range(tile.scale_groups):
                    scales[r][first + c] = _weight_scale(content.scales[r * tile.scale_groups + c])
        for t in range(d.batch):
            for r in range(rows):
                out[t, r] = nm.dequant_groups([int(p) * unit for p in partials[t, r]], scales[r], quant[t].scale)
        return out, weights, scales

    totals = q @ weights.T
    if d.scale == st.SCALE_TENSOR:
        scales = [_weight_scale(tensor_scale)] * rows
    else:
        scales = [_weight_scale(bits) for bits in contents[-1].scales]
    for t in range(d.batch):
        for r in range(rows):
            out[t, r] = nm.dequant_single(int(totals[t, r]) * unit, scales[r], quant[t].scale)
    return out, weights, scales


def run_job(mem, index, slot_addr, faults, config):
    """Run one job on a model memory, apply its writes and return the outcome."""
    mask = config.addr_mask
    outcome = JobOutcome(index=index, slot_addr=slot_addr)

    if slot_addr in faults.d_read:
        outcome.code, outcome.location = ERR_DESC_READ, slot_addr
        outcome.tag_known = False
        return _finish(mem, outcome, 0, faults)

    d = Descriptor.unpack(mem.read(slot_addr, DESC_BYTES))
    outcome.desc = d
    failed = check_descriptor(d, config)
    if failed:
        outcome.code, outcome.location = failed
        return _finish(mem, outcome, d.tag, faults)

    quant, failed = _activations(mem, d, config, faults)
    if failed:
        outcome.code, outcome.location = failed
        return _finish(mem, outcome, d.tag, faults)
    outcome.quant = quant

    affine = bool(config.build_r and d.flags & FLAG_AFFINE)
    residuals = bool(config.build_r and d.flags & FLAG_RESIDUALS)
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale, affine, residuals)
    layout = st.layout_beats(tiles) * BEAT_BYTES
    present = min(layout, d.w_len)
    data = mem.read(d.w_addr, present) + bytes(layout - present)

    # events in logical order, keyed (stream byte offset, rank)
    error = None
    if d.w_len < layout:
        error = ((d.w_len, -1), ERR_W_SHORT, (d.w_addr + d.w_len) & mask)
    if d.w_len > layout:
        error = ((layout, -3), ERR_W_LONG, (d.w_addr + layout) & mask)
    for beat in range(present // BEAT_BYTES):
        if ((d.w_addr + beat * BEAT_BYTES) & mask) in faults.w_read:
            key = (beat * BEAT_BYTES, 0)
            if error is None or key < error[0]:
                error = (key, ERR_W_READ, (d.w_addr + beat * BEAT_BYTES) & mask)
            break

    blocks = {}
    tensor_scale = 0
    tensor_offset = 0
    for tile in tiles:
        if error is not None and tile.start * BEAT_BYTES > error[0][0]:
            break
        content = st.parse_tile(data, tile, d.packing, affine, residuals)
        if content.first_error is not None:
            offset, code = content.first_error
            key = (offset - offset % BEAT_BYTES, 1, offset)
            if error is None or key < error[0]:
                error = (key, code, (d.w_addr + offset) & mask)
        blocks.setdefault(tile.block, []).append((tile, content))
        if tile.block == 0 and tile.slice == 0 and content.scales:
            tensor_scale = content.scales[0]
            tensor_offset = content.offsets[0] if content.offsets else 0

    for block, entries in sorted(blocks.items()):
        tile_list = [tile for tile, _ in entries]
        if not tile_list[-1].last_slice:
            break
        write_key = (tile_list[-1].end * BEAT_BYTES, -2)
        if error is not None and error[0] < write_key:
            break
        outputs, weights, scales = _block_outputs(d, tile_list, [c for _, c in entries], quant, tensor_scale,
                                                  bool(config.build_r), affine, residuals, tensor_offset)
        result = RowBlockResult(block, tile_list[0].row0, tile_list[0].rows, outputs)
        outcome.weights[block] = (weights, scales)
        hit = sorted(_output_beats(d, config, block) & faults.write)
        if hit:
            outcome.failed_block = result
            outcome.code, outcome.location = ERR_Y_WRITE, hit[0]
            return _finish(mem, outcome, d.tag, faults)
        _write_block(mem, d, config, result)
        outcome.blocks.append(result)

    if error is not None:
        outcome.code, outcome.location = error[1], error[2]
        return _finish(mem, outcome, d.tag, faults)

    outcome.irq_done = bool(d.flags & FLAG_IRQ)
    return _finish(mem, outcome, d.tag, faults)


def output_image(d, config, result):
    """(address, BF16 pattern) of every output of a row block."""
    mask = config.addr_mask
    for t in range(d.batch):
        for r in range(result.rows):
            address = (d.y_addr + t * d.y_stride + 2 * (result.row0 + r)) & mask
            yield address, int(result.outputs[t, r])


def _write_block(mem, d, config, result):
    for address, bits in output_image(d, config, result):
        mem.write(address, struct.pack("<H", bits))


def _finish(mem, outcome, tag, faults):
    # a faulted record write replaces any outcome, an error record's included
    if outcome.slot_addr in faults.write:
        outcome.code, outcome.location = ERR_REC_WRITE, outcome.slot_addr
        outcome.irq_done = False
    if outcome.code != ERR_REC_WRITE:
        outcome.record = record_bytes(outcome.code, tag, outcome.location)
        mem.write(outcome.slot_addr, outcome.record)
    return outcome


# REGISTERS AND RING

REG_ID = 0x000
REG_VERSION = 0x004
REG_BUILD = 0x008
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_RING_BASE_LO = 0x020
REG_RING_BASE_HI = 0x024
REG_RING_SIZE = 0x028
REG_RING_HEAD = 0x02C
REG_RING_TAIL = 0x030
REG_RING_DONE = 0x034
REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_ERR_CODE = 0x050
REG_ERR_LOC_LO = 0x054
REG_ERR_LOC_HI = 0x058
REG_ERR_JOB = 0x05C

ID_VALUE = 0x50525331
VERSION_VALUE = 0x00010000

RESP_OKAY = 0
RESP_SLVERR = 2

READ_ONLY = (REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_RING_TAIL, REG_RING_DONE,
             REG_ERR_CODE, REG_ERR_LOC_LO, REG_ERR_LOC_HI, REG_ERR_JOB)
READ_WRITE = (REG_CTRL, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_HEAD,
              REG_IRQ_STATUS, REG_IRQ_ENABLE)
MAPPED = READ_ONLY + READ_WRITE


def _merge(old, value, strobe):
    for lane in range(4):
        if strobe >> lane & 1:
            old = (old & ~(0xFF << 8 * lane)) | (value & (0xFF << 8 * lane))
    return old


class Engine:
    """Register file and ring sequencing of the block, one job at a time."""

    def __init__(self, config=None):
        self.config = config or Config()
        self.reset()

    def reset(self):
        self.enable = 0
        self.halted = 0
        self.ring_base = 0
        self.ring_size = 0
        self.head = 0
        self.tail = 0
        self.done = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.err_code = 0
        self.err_loc = 0
        self.err_job = 0

    @property
    def slots(self):
        return self.ring_size or 65536

    @property
    def busy(self):
        return int(self.done != self.head)

    @property
    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def read(self, offset):
        c = self.config
        values = {
            REG_ID: ID_VALUE,
            REG_VERSION: VERSION_VALUE,
            REG_BUILD: c.build_r | c.lanes << 8 | c.addr_w << 16,
            REG_CTRL: self.enable,
            REG_STATUS: self.busy | self.halted << 1,
            REG_RING_BASE_LO: self.ring_base & 0xFFFFFFC0,
            REG_RING_BASE_HI: self.ring_base >> 32,
            REG_RING_SIZE: self.ring_size,
            REG_RING_HEAD: self.head,
            REG_RING_TAIL: self.tail,
            REG_RING_DONE: self.done,
            REG_IRQ_STATUS: self.irq_status,
            REG_IRQ_ENABLE: self.irq_enable,
            REG_ERR_CODE: self.err_code,
            REG_ERR_LOC_LO: self.err_loc & 0xFFFFFFFF,
            REG_ERR_LOC_HI: self.err_loc >> 32,
            REG_ERR_JOB: self.err_job,
        }
        if offset not in values:
            return 0, RESP_SLVERR
        return values[offset], RESP_OKAY

    def write(self, offset, value, strobe=0xF):
        """Apply a register write and return its response."""
        if offset not in READ_WRITE:
            return RESP_SLVERR
        old, _ = self.read(offset)
        merged = _merge(old, value, strobe)
        hi_bits = self.config.addr_w - 32

        if offset == REG_CTRL:
            self.enable = merged & 1
            if strobe & 1 and value & 2 and self.halted:
                self.halted = 0
        elif offset in (REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE):
            if self.busy:
                return RESP_SLVERR
            if offset == REG_RING_BASE_LO:
                self.ring_base = (self.ring_base & ~0xFFFFFFFF) | (merged & 0xFFFFFFC0)
            elif offset == REG_RING_BASE_HI:
                self.ring_base = (self.ring_base & 0xFFFFFFFF) | (merged & ((1 << hi_bits) - 1)) << 32
            else:
                self.ring_size = merged & 0xFFFF
            self.head = self.tail = self.done = 0
        elif offset == REG_RING_HEAD:
            if merged & 0xFFFF >= self.slots:
                return RESP_SLVERR
            self.head = merged & 0xFFFF
        elif offset == REG_IRQ_STATUS:
            self.irq_status &= ~_merge(0, value, strobe) & 3
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = merged & 3
        return RESP_OKAY

    def slot_address(self, index):
        return (self.ring_base + DESC_BYTES * index) & self.config.addr_mask

    def run(self, mem, faults=None):
        """Run every pending job the ring allows and return their outcomes."""
        faults = faults or Faults()
        outcomes = []
        while self.enable and not self.halted and self.done != self.head:
            index = self.done
            outcome = run_job(mem, index, self.slot_address(index), faults, self.config)
            outcomes.append(outcome)
            self.done = self.tail = (index + 1) % self.slots
            if outcome.code == ERR_NONE:
                if outcome.irq_done:
                    self.irq_status |= 1
            else:
                self.err_code = outcome.code
                self.err_loc = outcome.location
                self.err_job = index
                self.halted = 1
                self.irq_status |= 2
        return outcomes
