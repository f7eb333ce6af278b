from dataclasses import dataclass

import numpy as np

from . import packing as pk
from .numerics import bf16_is_nonfinite

BEAT = pk.BEAT_BYTES
TILE_ROWS = 256
SLICE_K = 384
SCALE_GROUP = 128
SCALES_PER_BEAT = 32
OFFSETS_PER_BEAT = 64
RESIDUAL_ROWS_PER_BEAT = 7
RESIDUAL_ENTRIES = 4
RESIDUAL_BITS = 17
RESIDUAL_ROW_BITS = 68

SCALE_TENSOR = 0
SCALE_ROW = 1
SCALE_GROUP_MODE = 2
SCALE_MODES = (SCALE_TENSOR, SCALE_ROW, SCALE_GROUP_MODE)
SCALE_NAMES = {SCALE_TENSOR: "tensor", SCALE_ROW: "row", SCALE_GROUP_MODE: "group"}

E4M3_NAN = (0x7F, 0xFF)


def ceil_div(a, b):
    return -(-a // b)


@dataclass
class Tile:
    block: int
    slice: int
    row0: int
    rows: int
    k0: int
    kw: int
    groups: int        # G, groups of four per row
    scale_groups: int  # C
    entries: int       # S, scale entries carried by this tile
    scale_beats: int
    offset_beats: int
    residual_beats: int
    weight_beats: int
    start: int = 0     # beat index of the tile in the stream
    last_slice: bool = False

    @property
    def scale_start(self):
        return self.start

    @property
    def offset_start(self):
        return self.scale_start + self.scale_beats

    @property
    def residual_start(self):
        return self.offset_start + self.offset_beats

    @property
    def weight_start(self):
        return self.residual_start + self.residual_beats

    @property
    def end(self):
        return self.weight_start + self.weight_beats


def tile_layout(n, k, packing, scale_mode, affine=False, residuals=False):
    """Tiles of a job in stream order, with their beat positions."""
    per_beat = pk.GROUPS_PER_BEAT[packing]
    slices = ceil_div(k, SLICE_K)
    blocks = ceil_div(n, TILE_ROWS)
    tiles = []
    position = 0
    for block in range(blocks):
        rows = min(TILE_ROWS, n - TILE_ROWS * block)
        for index in range(slices):
            k0 = SLICE_K * index
            kw = min(SLICE_K, k - k0)
            groups = ceil_div(kw, 4)
            scale_groups = ceil_div(kw, SCALE_GROUP)
            last = index == slices - 1
            if scale_mode == SCALE_TENSOR:
                entries = 1 if (block == 0 and index == 0) else 0
            elif scale_mode == SCALE_ROW:
                entries = rows if last else 0
            else:
                entries = rows * scale_groups
            tile = Tile(
                block=block,
                slice=index,
                row0=TILE_ROWS * block,
                rows=rows,
                k0=k0,
                kw=kw,
                groups=groups,
                scale_groups=scale_groups,
                entries=entries,
                scale_beats=ceil_div(entries, SCALES_PER_BEAT),
                offset_beats=ceil_div(entries, OFFSETS_PER_BEAT) if affine else 0,
                residual_beats=ceil_div(rows, RESIDUAL_ROWS_PER_BEAT) if residuals else 0,
                weight_beats=ceil_div(rows * groups, per_beat),
                start=position,
                last_slice=last,
            )
            position = tile.end
            tiles.append(tile)
    return tiles


def layout_beats(tiles):
    return tiles[-1].end if tiles else 0


def lane_row_groups(tile):
    """Groups carried by each lane row of a decoded tile at 96 lanes, in order.

    A tile with G above 32 has one lane row per row. A narrower tile packs
    three rows into a lane row, so its last lane row may carry one or two.
    """
    if tile.groups > 32:
        return [tile.groups] * tile.rows
    return [tile.groups * min(3, tile.rows - 3 * m) for m in range(ceil_div(tile.rows, 3))]


# ENCODE

def encode_scales(values, rng, junk_padding=True):
    """Scale sub-part from BF16 patterns. Padding may hold any pattern."""
    count = len(values)
    beats = ceil_div(count, SCALES_PER_BEAT)
    words = np.zeros(beats * SCALES_PER_BEAT, dtype=np.uint16)
    words[:count] = values
    if junk_padding:
        words[count:] = rng.integers(0, 1 << 16, size=len(words) - count, dtype=np.uint16)
    return words.astype("<u2").tobytes()


def encode_offsets(values, rng, junk_padding=True):
    count = len(values)
    beats = ceil_div(count, OFFSETS_PER_BEAT)
    data = np.zeros(beats * BEAT, dtype=np.uint8)
    data[:count] = np.asarray(values, dtype=np.int64) & 0xFF
    if junk_padding:
        data[count:] = rng.integers(0, 256, size=len(data) - count, dtype=np.uint8)
    return data.tobytes()


def encode_residuals(entries, rng, junk_padding=True):
    """entries[r] is a list of four (index, e4m3 byte) pairs for row r."""
    rows = len(entries)
    beats = ceil_div(rows, RESIDUAL_ROWS_PER_BEAT)
    out = bytearray()
    for beat in range(beats):
        word = 0
        for m in range(RESIDUAL_ROWS_PER_BEAT):
            r = beat * RESIDUAL_ROWS_PER_BEAT + m
            if r < rows:
                row_entries = entries[r]
            elif junk_padding:
                row_entries = [(int(rng.integers(0, 512)), int(rng.integers(0, 256))) for _ in range(RESIDUAL_ENTRIES)]
            else:
                row_entries = [(0, 0)] * RESIDUAL_ENTRIES
            for e, (index, value) in enumerate(row_entries):
                field = (int(index) & 0x1FF) | (int(value) & 0xFF) << 9
                word |= field << (RESIDUAL_ROW_BITS * m + RESIDUAL_BITS * e)
        if junk_padding:
            word |= int(rng.integers(0, 1 << 36)) << 476
        out += word.to_bytes(BEAT, "little")
    return bytes(out)


class WeightSet:
    """A ternary matrix and its scales in the layout a job will use.

    trits has shape (N, 4 * ceil(K / 4)); columns at and past K are the padding
    trits of the last group of each row. scales holds BF16 patterns with shape
    (1,), (N,) or (N, ceil(K / 128)) for the three scale modes.
    """

    def __init__(self, n, k, packing, scale_mode, trits, scales, offsets=None, residuals=None):
        self.n = n
        self.k = k
        self.packing = packing
        self.scale_mode = scale_mode
        self.trits = np.asarray(trits, dtype=np.int8)
        self.scales = np.asarray(scales, dtype=np.uint16)
        self.offsets = None if offsets is None else np.asarray(offsets, dtype=np.int64)
        self.residuals = None if residuals is None else np.asarray(residuals, dtype=np.int64)
        assert self.trits.shape == (n, 4 * ceil_div(k, 4))
        if self.offsets is not None:
            assert self.offsets.shape == self.scales.shape
        if self.residuals is not None:
            assert self.residuals.shape == (n, ceil_div(k, SLICE_K), RESIDUAL_ENTRIES, 2)

    def head(self, rows):
        """The first rows of the matrix with their scales, offsets and residuals."""
        per_row = self.scale_mode != SCALE_TENSOR
        scales = self.scales[:rows] if per_row else self.scales
        offsets = self.offsets
        if offsets is not None and per_row:
            offsets = offsets[:rows]
        residuals = None if self.residuals is None else self.residuals[:rows]
        return WeightSet(rows, self.k, self.packing, self.scale_mode, self.trits[:rows], scales, offsets, residuals)

    def scale_entries(self, tile):
        if tile.entries == 0:
            return []
        if self.scale_mode == SCALE_TENSOR:
            return [int(self.scales[0])]
        rows = range(tile.row0, tile.row0 + tile.rows)
        if self.scale_mode == SCALE_ROW:
            return [int(self.scales[r]) for r in rows]
        first = tile.k0 // SCALE_GROUP
        return [int(self.scales[r, first + c]) for r in rows for c in range(tile.scale_groups)]

    def offset_entries(self, tile):
        if tile.entries == 0:
            return []
        if self.scale_mode == SCALE_TENSOR:
            return [int(self.offsets[0])]
        rows = range(tile.row0, tile.row0 + tile.rows)
        if self.scale_mode == SCALE_ROW:
            return [int(self.offsets[r]) for r in rows]
        first = tile.k0 // SCALE_GROUP
        return [int(self.offsets[r, first + c]) for r in rows for c in range(tile.scale_groups)]

    def tile_groups(self, tile):
        cols = slice(tile.k0, tile.k0 + 4 * tile.groups)
        block = self.trits[tile.row0:tile.row0 + tile.rows, cols]
        return block.reshape(-1, 4)


def residual_entry_offset(tile, row, entry):
    """Stream byte offset of the byte holding bit 0 of a residual entry."""
    beat, m = divmod(row, RESIDUAL_ROWS_PER_BEAT)
    bit = RESIDUAL_ROW_BITS * m + RESIDUAL_BITS * entry
    return (tile.residual_start + beat) * BEAT + bit // 8


def encode_stream(weights, affine=False, residuals=False, rng=None, junk_padding=True):
    """Byte image of a weight stream."""
    if rng is None:
        rng = np.random.default_rng(1)
    tiles = tile_layout(weights.n, weights.k, weights.packing, weights.scale_mode, affine, residuals)
    out = bytearray()
    for tile in tiles:
        assert len(out) == tile.start * BEAT
        if tile.entries:
            out += encode_scales(weights.scale_entries(tile), rng, junk_padding)
            if affine:
                out += encode_offsets(weights.offset_entries(tile), rng, junk_padding)
        if residuals:
            rows = [weights.residuals[r] for r in range(tile.row0, tile.row0 + tile.rows)]
            rows = [row[tile.slice] for row in rows]
            out += encode_residuals(rows, rng, junk_padding)
        out += pk.encode_groups(weights.tile_groups(tile), weights.packing, rng, junk_padding)
    assert len(out) == layout_beats(tiles) * BEAT
    return bytes(out)


# PARSE

@dataclass
class TileContent:
    tile: Tile
    trits: np.ndarray          # (rows, 4 * G)
    scales: list               # BF16 patterns, S entries
    offsets: list
    residuals: list            # per row, four (index, value) pairs
    first_error: tuple = None  # (byte offset in stream, code)


def parse_tile(data, tile, packing, affine=False, residuals=False):
    """Decode one tile from the stream bytes and find its first content error.

    data holds the whole stream. Errors are ranked by byte offset.
    """
    errors = []

    scales = []
    if tile.entries:
        base = tile.scale_start * BEAT
        raw = np.frombuffer(data[base:base + 2 * tile.entries], dtype="<u2")
        scales = [int(v) for v in raw]
        for i, bits in enumerate(scales):
            if bf16_is_nonfinite(bits):
                errors.append((base + 2 * i, 0x24))
                break

    offsets = []
    if tile.entries and affine:
        base = tile.offset_start * BEAT
        raw = np.frombuffer(data[base:base + tile.entries], dtype=np.int8)
        offsets = [int(v) for v in raw]

    residual_rows = []
    if residuals:
        base = tile.residual_start * BEAT
        for beat in range(tile.residual_beats):
            word = int.from_bytes(data[base + beat * BEAT:base + (beat + 1) * BEAT], "little")
            for m in range(RESIDUAL_ROWS_PER_BEAT):
                if beat * RESIDUAL_ROWS_PER_BEAT + m >= tile.rows:
                    break
                row = []
                for e in range(RESIDUAL_ENTRIES):
                    bit = RESIDUAL_ROW_BITS * m + RESIDUAL_BITS * e
                    field = (word >> bit) & ((1 << RESIDUAL_BITS) - 1)
                    index = field & 0x1FF
                    value = field >> 9
                    row.append((index, value))
                    if value == 0:
                        continue
                    where = base + beat * BEAT + bit // 8
                    # an entry that is both out of range and NaN reports the index first
                    if index >= SLICE_K:
                        errors.append((where, 0x25))
                    elif value in E4M3_NAN:
                        errors.append((where, 0x26))
                residual_rows.append(row)

    base = tile.weight_start * BEAT
    part = pk.decode_groups(data[base:base + tile.weight_beats * BEAT], packing, tile.rows * tile.groups)
    if part.first_illegal is not None:
        errors.append((base + part.first_illegal, 0x21))
    trits = part.trits.reshape(tile.rows, 4 * tile.groups)

    first = min(errors) if errors else None
    return TileContent(tile, trits, scales, offsets, residual_rows, first)
